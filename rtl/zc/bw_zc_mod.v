// Zadoff-Chu Barrett reduction

module bw_zc_mod #(
    parameter DIVIDEND_W = 13,
    parameter SCALE      = 0
) (
    input  wire                  clk,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [DIVIDEND_W-1:0] dividend_copy,
    input  wire [          11:0] modulus,
    input  wire [          25:0] recip,
    input  wire [          25:0] recip_copy,
    output wire [          12:0] quotient,
    output wire [          11:0] remainder,
    output wire [          11:0] remainder_copy,
    output wire [          11:0] modulus_out,
    output wire [          25:0] recip_out
);

  // The full dividend is dividend * 2^SCALE and stays below 2^25
  localparam RECIP_W = 26;
  localparam RECIP_SHIFT = 25;
  localparam LOW_W = 13;
  // Only a dividend that is not split may carry a scale
  localparam SPLIT = (DIVIDEND_W > LOW_W) ? 1 : 0;
  localparam SPLIT_W = 12;
  localparam WIDE_W = DIVIDEND_W + SCALE + LOW_W;

  // Low 13 bits of the full dividend, all that the remainder needs
  wire [ WIDE_W-1:0] dividend_wide = {{(SCALE + LOW_W) {1'b0}}, dividend} << SCALE;
  wire [  LOW_W-1:0] dividend_low = dividend_wide[LOW_W-1:0];

  reg  [  LOW_W-1:0] estimate_reg;
  reg  [  LOW_W-1:0] low_estimate_reg;
  reg  [       11:0] modulus_estimate_reg;
  reg  [RECIP_W-1:0] recip_estimate_reg;

  generate
    if (SPLIT) begin : g_split
      localparam HIGH_W = DIVIDEND_W - SPLIT_W;
      localparam HIGH_PRODUCT_W = HIGH_W + RECIP_W;
      localparam LOW_PRODUCT_W = SPLIT_W + RECIP_W;
      localparam SUM_W = HIGH_PRODUCT_W + 1;

      localparam PART_W = RECIP_W / 2;

      reg  [HIGH_W+PART_W-1:0] high_upper_reg;
      reg  [HIGH_W+PART_W-1:0] high_lower_reg;
      reg  [SPLIT_W+PART_W-1:0] low_upper_reg;
      reg  [SPLIT_W+PART_W-1:0] low_lower_reg;
      reg  [         LOW_W-1:0] low_part_reg;
      reg  [              11:0] modulus_part_reg;
      reg  [       RECIP_W-1:0] recip_part_reg;

      reg  [HIGH_PRODUCT_W-1:0] high_product_reg;
      reg  [ LOW_PRODUCT_W-1:0] low_product_reg;
      reg  [         LOW_W-1:0] low_split_reg;
      reg  [              11:0] modulus_split_reg;
      reg  [       RECIP_W-1:0] recip_split_reg;
      wire [         SUM_W-1:0] sum;

      wire [HIGH_W-1:0] dividend_high = dividend[DIVIDEND_W-1:SPLIT_W];
      wire [HIGH_W-1:0] copy_high = dividend_copy[DIVIDEND_W-1:SPLIT_W];
      wire [SPLIT_W-1:0] dividend_split = dividend[SPLIT_W-1:0];
      wire [SPLIT_W-1:0] copy_split = dividend_copy[SPLIT_W-1:0];
      wire [PART_W-1:0] recip_upper = recip[RECIP_W-1:PART_W];
      wire [PART_W-1:0] recip_lower = recip[PART_W-1:0];
      wire [PART_W-1:0] copy_upper = recip_copy[RECIP_W-1:PART_W];
      wire [PART_W-1:0] copy_lower = recip_copy[PART_W-1:0];

      // Multiply both halves of the dividend by both halves of the reciprocal.
      // Each operand register drives two products at most, so the lower
      // half of the reciprocal takes the copy of the dividend and the lower
      // half of the dividend the copy of the reciprocal.
      always @(posedge clk) begin
        high_upper_reg   <= {{PART_W{1'b0}}, dividend_high} * {{HIGH_W{1'b0}}, recip_upper};
        high_lower_reg   <= {{PART_W{1'b0}}, copy_high} * {{HIGH_W{1'b0}}, recip_lower};
        low_upper_reg    <= {{PART_W{1'b0}}, dividend_split} * {{SPLIT_W{1'b0}}, copy_upper};
        low_lower_reg    <= {{PART_W{1'b0}}, copy_split} * {{SPLIT_W{1'b0}}, copy_lower};
        low_part_reg     <= dividend_low;
        modulus_part_reg <= modulus;
        recip_part_reg   <= recip;
      end

      // Join the partial products of each half
      always @(posedge clk) begin
        high_product_reg  <= {high_upper_reg, {PART_W{1'b0}}} +
            {{PART_W{1'b0}}, high_lower_reg};
        low_product_reg   <= {low_upper_reg, {PART_W{1'b0}}} + {{PART_W{1'b0}}, low_lower_reg};
        low_split_reg     <= low_part_reg;
        modulus_split_reg <= modulus_part_reg;
        recip_split_reg   <= recip_part_reg;
      end

      // Add the halves, the low 12 bits of the low product never carry
      assign sum = {1'b0, high_product_reg} +
          {{(SUM_W - LOW_PRODUCT_W + SPLIT_W) {1'b0}}, low_product_reg[LOW_PRODUCT_W-1:SPLIT_W]};

      always @(posedge clk) begin
        estimate_reg         <= sum[RECIP_SHIFT-SPLIT_W+:LOW_W];
        low_estimate_reg     <= low_split_reg;
        modulus_estimate_reg <= modulus_split_reg;
        recip_estimate_reg   <= recip_split_reg;
      end
    end else begin : g_single
      localparam PART_W = RECIP_W / 2;
      localparam PRODUCT_W = DIVIDEND_W + RECIP_W;

      reg  [DIVIDEND_W+PART_W-1:0] upper_reg;
      reg  [DIVIDEND_W+PART_W-1:0] lower_reg;
      reg  [           LOW_W-1:0] low_part_reg;
      reg  [                11:0] modulus_part_reg;
      reg  [         RECIP_W-1:0] recip_part_reg;
      wire [       PRODUCT_W-1:0] product;

      wire [PART_W-1:0] recip_upper = recip[RECIP_W-1:PART_W];
      wire [PART_W-1:0] recip_lower = recip_copy[PART_W-1:0];

      // Multiply the dividend by both halves of the reciprocal, the lower half
      // by the copy of the dividend
      always @(posedge clk) begin
        upper_reg        <= {{PART_W{1'b0}}, dividend} * {{DIVIDEND_W{1'b0}}, recip_upper};
        lower_reg        <= {{PART_W{1'b0}}, dividend_copy} * {{DIVIDEND_W{1'b0}}, recip_lower};
        low_part_reg     <= dividend_low;
        modulus_part_reg <= modulus;
        recip_part_reg   <= recip;
      end

      // Join the halves
      assign product = {upper_reg, {PART_W{1'b0}}} + {{PART_W{1'b0}}, lower_reg};

      always @(posedge clk) begin
        estimate_reg         <= product[RECIP_SHIFT-SCALE+:LOW_W];
        low_estimate_reg     <= low_part_reg;
        modulus_estimate_reg <= modulus_part_reg;
        recip_estimate_reg   <= recip_part_reg;
      end
    end
  endgenerate

  reg [  LOW_W-1:0] estimate_back_reg;
  reg [  LOW_W-1:0] low_back_reg;
  reg [  LOW_W-1:0] back_product_reg;
  reg [       11:0] modulus_back_reg;
  reg [RECIP_W-1:0] recip_back_reg;

  // Multiply the estimate back, low 13 bits only
  always @(posedge clk) begin
    back_product_reg  <= estimate_reg * {1'b0, modulus_estimate_reg};
    estimate_back_reg <= estimate_reg;
    low_back_reg      <= low_estimate_reg;
    modulus_back_reg  <= modulus_estimate_reg;
    recip_back_reg    <= recip_estimate_reg;
  end

  wire [  LOW_W-1:0] first_remainder = low_back_reg - back_product_reg;
  wire [    LOW_W:0] second_remainder = {1'b0, first_remainder} - {2'b00, modulus_back_reg};
  wire               over = ~second_remainder[LOW_W];

  reg  [       12:0] quotient_reg;
  reg  [       11:0] remainder_reg;
  reg  [       11:0] modulus_out_reg;
  reg  [RECIP_W-1:0] recip_out_reg;

  // Keep a second copy of the remainder for a second reader
  (* keep *) reg [11:0] remainder_copy_reg;

  // Correct an estimate that came out one low
  always @(posedge clk) begin
    quotient_reg       <= estimate_back_reg + {{(LOW_W - 1) {1'b0}}, over};
    remainder_reg      <= over ? second_remainder[11:0] : first_remainder[11:0];
    remainder_copy_reg <= over ? second_remainder[11:0] : first_remainder[11:0];
    modulus_out_reg    <= modulus_back_reg;
    recip_out_reg      <= recip_back_reg;
  end

  assign quotient       = quotient_reg;
  assign remainder      = remainder_reg;
  assign remainder_copy = remainder_copy_reg;
  assign modulus_out    = modulus_out_reg;
  assign recip_out      = recip_out_reg;

endmodule
