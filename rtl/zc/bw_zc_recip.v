// Zadoff-Chu Barrett reciprocal

module bw_zc_recip (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire [11:0] nzc,
    output wire        busy,
    output wire [31:0] recip
);

  localparam DIVISOR_W = 12;
  localparam QUOTIENT_W = 26;
  localparam PARTIAL_W = DIVISOR_W + 1;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] TOP_BIT = QUOTIENT_W - 1;

  reg                   busy_reg;
  reg  [   COUNT_W-1:0] count_reg;
  reg  [ DIVISOR_W-1:0] divisor_reg;
  reg  [ PARTIAL_W-1:0] remainder_reg;
  reg  [QUOTIENT_W-1:0] quotient_reg;
  reg  [          31:0] recip_reg;

  wire                  dividend_bit;
  wire [ PARTIAL_W-1:0] partial;
  wire                  fits;
  wire [ PARTIAL_W-1:0] remainder_next;
  wire [QUOTIENT_W-1:0] quotient_next;

  // Shift in the next bit of 2^25 and try the subtract
  assign dividend_bit   = (count_reg == TOP_BIT);
  assign partial        = {remainder_reg[PARTIAL_W-2:0], dividend_bit};
  assign fits           = (partial >= {1'b0, divisor_reg});
  assign remainder_next = fits ? (partial - {1'b0, divisor_reg}) : partial;
  assign quotient_next  = {quotient_reg[QUOTIENT_W-2:0], fits};

  // Run one quotient bit per clock
  always @(posedge clk) begin
    if (rst) begin
      busy_reg      <= 1'b0;
      count_reg     <= {COUNT_W{1'b0}};
      divisor_reg   <= {DIVISOR_W{1'b0}};
      remainder_reg <= {PARTIAL_W{1'b0}};
      quotient_reg  <= {QUOTIENT_W{1'b0}};
      recip_reg     <= 32'd0;
    end else if (start) begin
      busy_reg      <= 1'b1;
      count_reg     <= TOP_BIT;
      divisor_reg   <= nzc;
      remainder_reg <= {PARTIAL_W{1'b0}};
      quotient_reg  <= {QUOTIENT_W{1'b0}};
    end else if (busy_reg) begin
      remainder_reg <= remainder_next;
      quotient_reg  <= quotient_next;
      count_reg     <= count_reg - 1'b1;
      if (count_reg == {COUNT_W{1'b0}}) begin
        busy_reg  <= 1'b0;
        recip_reg <= {{(32 - QUOTIENT_W) {1'b0}}, quotient_next};
      end
    end
  end

  assign busy  = busy_reg;
  assign recip = recip_reg;

endmodule
