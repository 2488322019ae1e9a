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
  localparam PAIR_W = 2 * SAMPLE_W + 1;
  localparam PHASES = 8;
  localparam [7:0] PHASE_ONE = 8'd1;

  // Control of each stage
  reg [2:0] valid_reg;
  reg       first_reg;
  reg [1:0] last_reg;
  reg [2:0] phase_reg [0:1];

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 3'd0;
    end else begin
      valid_reg <= {valid_reg[1:0], valid};
    end
  end

  always @(posedge clk) begin
    first_reg    <= first;
    last_reg     <= {last_reg[0], last};
    phase_reg[0] <= phase;
    phase_reg[1] <= phase_reg[0];
  end

  // Split the registered operands
  wire [SAMPLE_W-1:0] row_i = row_lane[SAMPLE_W-1:0];
  wire [SAMPLE_W-1:0] row_q = row_lane[2*SAMPLE_W-1:SAMPLE_W];
  wire [SAMPLE_W-1:0] column_i = column_lane[SAMPLE_W-1:0];
  wire [SAMPLE_W-1:0] column_q = column_lane[2*SAMPLE_W-1:SAMPLE_W];

  // Multiply x_row by the conjugate of x_column in carry-save form. Each part
  // reduces the radix-4 rows of its two products to a pair of words, and the
  // next stage adds the pair, because a multiply with its own carry chain
  // does not fit the clock.
  localparam DIGITS = SAMPLE_W / 2;
  localparam ROW_W = SAMPLE_W + 1;
  localparam ROWS = 2 * DIGITS + 2;

  // Digit of the recoded operand as a multiple of the other, complemented
  // when negative
  function [ROW_W-1:0] digit_row;
    input [SAMPLE_W-1:0] multiplicand;
    input [2:0] code;
    input negative;
    reg [ROW_W-1:0] multiple;
    begin
      case (code)
        3'b001, 3'b010, 3'b101, 3'b110: multiple = {multiplicand[SAMPLE_W-1], multiplicand};
        3'b011, 3'b100: multiple = {multiplicand, 1'b0};
        default: multiple = {ROW_W{1'b0}};
      endcase
      digit_row = multiple ^ {ROW_W{negative}};
    end
  endfunction

  // Each row enters with its sign bit complemented, which adds 2^16 at the
  // row's place for each of the two products. The constant row takes all of
  // them off again.
  function [PAIR_W-1:0] row_constant;
    input integer count;
    reg [63:0] total;
    integer place;
    begin
      total = 64'd0;
      for (place = 0; place < count; place = place + 1) begin
        total = total - (64'd2 << (ROW_W - 1 + 2 * place));
      end
      row_constant = total[PAIR_W-1:0];
    end
  endfunction

  localparam [PAIR_W-1:0] CONSTANT = row_constant(DIGITS);

  // Real part ii + qq, imaginary part qi - iq
  wire [SAMPLE_W-1:0] first_multiplicand[0:1];
  wire [SAMPLE_W-1:0] first_recoded[0:1];
  wire [SAMPLE_W-1:0] second_multiplicand[0:1];
  wire [SAMPLE_W-1:0] second_recoded[0:1];

  assign first_multiplicand[0]  = row_i;
  assign first_recoded[0]       = column_i;
  assign second_multiplicand[0] = row_q;
  assign second_recoded[0]      = column_q;
  assign first_multiplicand[1]  = row_q;
  assign first_recoded[1]       = column_i;
  assign second_multiplicand[1] = row_i;
  assign second_recoded[1]      = column_q;

  wire [PAIR_W-1:0] part_sum[0:1];

  genvar part, digit;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire [ROWS*PAIR_W-1:0] rows;
      wire [     PAIR_W-1:0] negations;
      wire [   2*PAIR_W-1:0] pair;
      reg  [   2*PAIR_W-1:0] pair_reg;
      wire [     SAMPLE_W:0] first_codes = {first_recoded[part], 1'b0};
      wire [     SAMPLE_W:0] second_codes = {second_recoded[part], 1'b0};

      for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
        wire [2:0] first_code = first_codes[2*digit+:3];
        wire [2:0] second_code = second_codes[2*digit+:3];
        wire first_negative = first_code[2];
        wire second_negative = second_code[2] ^ (part == 1);
        wire [ROW_W-1:0] first_row = digit_row(
            first_multiplicand[part], first_code, first_negative
        );
        wire [ROW_W-1:0] second_row = digit_row(
            second_multiplicand[part], second_code, second_negative
        );

        assign rows[digit*PAIR_W+:PAIR_W] = {
          {(PAIR_W - ROW_W) {1'b0}}, !first_row[ROW_W-1], first_row[ROW_W-2:0]
        } << (2 * digit);
        assign rows[(DIGITS+digit)*PAIR_W+:PAIR_W] = {
          {(PAIR_W - ROW_W) {1'b0}}, !second_row[ROW_W-1], second_row[ROW_W-2:0]
        } << (2 * digit);

        // Add the ones of both negations at the digit's place
        assign negations[2*digit+:2] = {
          first_negative && second_negative, first_negative ^ second_negative
        };
      end

      assign negations[PAIR_W-1:2*DIGITS] = {(PAIR_W - 2 * DIGITS) {1'b0}};
      assign rows[2*DIGITS*PAIR_W+:2*PAIR_W] = {CONSTANT, negations};

      bw_csa #(
          .TERMS(ROWS),
          .WIDTH(PAIR_W)
      ) u_csa (
          .terms(rows),
          .pair (pair)
      );

      always @(posedge clk) begin
        pair_reg <= pair;
      end

      bw_sum #(
          .WIDTH(PAIR_W),
          .TERMS(2)
      ) u_sum (
          .terms(pair_reg),
          .sum  (part_sum[part])
      );
    end
  endgenerate

  // Form the real and imaginary parts
  reg [PAIR_W-1:0] real_reg;
  reg [PAIR_W-1:0] imag_reg;

  always @(posedge clk) begin
    real_reg <= part_sum[0];
    imag_reg <= part_sum[1];
  end

  // Accumulate into a ring of one sum per phase. The ring turns once per
  // product, and every bin takes exactly eight products, so the head of the
  // ring always holds the sum of the product's phase.
  //
  // Each sum is kept as a low and a high half in two rings. The low half is
  // added as the product arrives and the high half, with the low half's
  // carry, one clock later in a ring that turns one clock behind, because the
  // whole carry chain of the sum does not fit the clock after layout.
  localparam LOW_W = SUM_W / 2;
  localparam HIGH_W = SUM_W - LOW_W;

  wire [SUM_W-1:0] product_real = {{(SUM_W - PAIR_W) {real_reg[PAIR_W-1]}}, real_reg};
  wire [SUM_W-1:0] product_imag = {{(SUM_W - PAIR_W) {imag_reg[PAIR_W-1]}}, imag_reg};

  // Add the low halves
  reg [2*LOW_W-1:0] low_ring_reg[0:PHASES-1];
  wire [LOW_W-1:0] head_low_real = low_ring_reg[0][LOW_W-1:0];
  wire [LOW_W-1:0] head_low_imag = low_ring_reg[0][2*LOW_W-1:LOW_W];
  wire [LOW_W:0] low_real = {1'b0, head_low_real} + {1'b0, product_real[LOW_W-1:0]};
  wire [LOW_W:0] low_imag = {1'b0, head_low_imag} + {1'b0, product_imag[LOW_W-1:0]};

  // Clear the head one clock ahead for a product of a period's first bin,
  // which the product behind the accumulate stage shows, to keep the clear
  // out of the add
  wire clear_head = valid_reg[0] && first_reg;

  integer position;

  always @(posedge clk) begin
    if (valid_reg[1]) begin
      for (position = 1; position < PHASES - 1; position = position + 1) begin
        low_ring_reg[position] <= low_ring_reg[position+1];
      end
      low_ring_reg[PHASES-1] <= {low_imag[LOW_W-1:0], low_real[LOW_W-1:0]};
    end
    if (clear_head) begin
      low_ring_reg[0] <= {2 * LOW_W{1'b0}};
    end else if (valid_reg[1]) begin
      low_ring_reg[0] <= low_ring_reg[1];
    end
  end

  // Carry the high halves of the product over
  reg              clear_high_reg;
  reg              carry_real_reg;
  reg              carry_imag_reg;
  reg [HIGH_W-1:0] product_high_real_reg;
  reg [HIGH_W-1:0] product_high_imag_reg;

  always @(posedge clk) begin
    if (rst) begin
      clear_high_reg <= 1'b0;
    end else begin
      clear_high_reg <= clear_head;
    end
  end

  always @(posedge clk) begin
    carry_real_reg        <= low_real[LOW_W];
    carry_imag_reg        <= low_imag[LOW_W];
    product_high_real_reg <= product_real[SUM_W-1:LOW_W];
    product_high_imag_reg <= product_imag[SUM_W-1:LOW_W];
  end

  // Add the high halves
  reg [2*HIGH_W-1:0] high_ring_reg[0:PHASES-1];
  wire [HIGH_W-1:0] head_high_real = high_ring_reg[0][HIGH_W-1:0];
  wire [HIGH_W-1:0] head_high_imag = high_ring_reg[0][2*HIGH_W-1:HIGH_W];
  wire [HIGH_W-1:0] high_real = head_high_real + product_high_real_reg +
      {{(HIGH_W - 1) {1'b0}}, carry_real_reg};
  wire [HIGH_W-1:0] high_imag = head_high_imag + product_high_imag_reg +
      {{(HIGH_W - 1) {1'b0}}, carry_imag_reg};

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      for (position = 1; position < PHASES - 1; position = position + 1) begin
        high_ring_reg[position] <= high_ring_reg[position+1];
      end
      high_ring_reg[PHASES-1] <= {high_imag, high_real};
    end
    if (clear_high_reg) begin
      high_ring_reg[0] <= {2 * HIGH_W{1'b0}};
    end else if (valid_reg[2]) begin
      high_ring_reg[0] <= high_ring_reg[1];
    end
  end

  // Hand the last bin's sums over from the tail of the low ring one clock
  // after the accumulate. The high halves come straight from their add in
  // that clock, which leaves a chain of half the width before the capture.
  reg [7:0] capture_reg;

  always @(posedge clk) begin
    if (rst) begin
      capture_reg <= 8'd0;
    end else begin
      capture_reg <= (valid_reg[1] && last_reg[1]) ? (PHASE_ONE << phase_reg[1]) : 8'd0;
    end
  end

  wire [2*LOW_W-1:0] tail_low = low_ring_reg[PHASES-1];

  assign sum     = {high_imag, tail_low[2*LOW_W-1:LOW_W], high_real, tail_low[LOW_W-1:0]};
  assign capture = capture_reg;

endmodule
