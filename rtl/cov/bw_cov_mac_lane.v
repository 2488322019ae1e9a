// Covariance multiply-accumulator

`include "bw_defs.vh"

module bw_cov_mac_lane #(
    parameter SUM_W = 42
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  valid,
    input  wire                  first,
    input  wire                  last,
    input  wire [           2:0] phase,
    input  wire [`BW_CPLX_W-1:0] row_lane,
    input  wire [`BW_CPLX_W-1:0] column_lane,
    output wire [   2*SUM_W-1:0] sum,
    output wire [           7:0] capture
);

  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam PAIR_W = PRODUCT_W + 1;
  localparam PHASES = 8;
  localparam [7:0] PHASE_ONE = 8'd1;

  // Control of each stage
  reg [2:0] valid_reg;
  reg [2:0] first_reg;
  reg [2:0] last_reg;
  reg [2:0] phase_reg [0:2];

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 3'd0;
    end else begin
      valid_reg <= {valid_reg[1:0], valid};
    end
  end

  always @(posedge clk) begin
    first_reg    <= {first_reg[1:0], first};
    last_reg     <= {last_reg[1:0], last};
    phase_reg[0] <= phase;
    phase_reg[1] <= phase_reg[0];
    phase_reg[2] <= phase_reg[1];
  end

  // Register the operands
  reg signed [SAMPLE_W-1:0] row_i_reg;
  reg signed [SAMPLE_W-1:0] row_q_reg;
  reg signed [SAMPLE_W-1:0] column_i_reg;
  reg signed [SAMPLE_W-1:0] column_q_reg;

  always @(posedge clk) begin
    row_i_reg    <= $signed(row_lane[SAMPLE_W-1:0]);
    row_q_reg    <= $signed(row_lane[2*SAMPLE_W-1:SAMPLE_W]);
    column_i_reg <= $signed(column_lane[SAMPLE_W-1:0]);
    column_q_reg <= $signed(column_lane[2*SAMPLE_W-1:SAMPLE_W]);
  end

  // Multiply x_row by the conjugate of x_column
  reg signed [PRODUCT_W-1:0] ii_reg;
  reg signed [PRODUCT_W-1:0] qq_reg;
  reg signed [PRODUCT_W-1:0] qi_reg;
  reg signed [PRODUCT_W-1:0] iq_reg;

  always @(posedge clk) begin
    ii_reg <= row_i_reg * column_i_reg;
    qq_reg <= row_q_reg * column_q_reg;
    qi_reg <= row_q_reg * column_i_reg;
    iq_reg <= row_i_reg * column_q_reg;
  end

  // Form the real and imaginary parts
  reg signed [PAIR_W-1:0] real_reg;
  reg signed [PAIR_W-1:0] imag_reg;

  always @(posedge clk) begin
    real_reg <= $signed({ii_reg[PRODUCT_W-1], ii_reg}) + $signed({qq_reg[PRODUCT_W-1], qq_reg});
    imag_reg <= $signed({qi_reg[PRODUCT_W-1], qi_reg}) - $signed({iq_reg[PRODUCT_W-1], iq_reg});
  end

  // Accumulate into a ring of one sum per phase. The ring turns once per
  // product, and every bin takes exactly eight products, so the head of the
  // ring always holds the sum of the product's phase.
  reg [2*SUM_W-1:0] ring_reg[0:PHASES-1];
  wire [SUM_W-1:0] head_real = first_reg[2] ? {SUM_W{1'b0}} : ring_reg[0][SUM_W-1:0];
  wire [SUM_W-1:0] head_imag = first_reg[2] ? {SUM_W{1'b0}} : ring_reg[0][2*SUM_W-1:SUM_W];
  wire [SUM_W-1:0] next_real = head_real + {{(SUM_W - PAIR_W) {real_reg[PAIR_W-1]}}, real_reg};
  wire [SUM_W-1:0] next_imag = head_imag + {{(SUM_W - PAIR_W) {imag_reg[PAIR_W-1]}}, imag_reg};

  integer position;

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      for (position = 0; position < PHASES - 1; position = position + 1) begin
        ring_reg[position] <= ring_reg[position+1];
      end
      ring_reg[PHASES-1] <= {next_imag, next_real};
    end
  end

  assign sum     = {next_imag, next_real};
  assign capture = (valid_reg[2] && last_reg[2]) ? (PHASE_ONE << phase_reg[2]) : 8'd0;

endmodule
