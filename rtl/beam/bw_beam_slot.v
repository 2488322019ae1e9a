// Beam sum of one slot

`include "bw_defs.vh"

module bw_beam_slot #(
    parameter LANES = 16
) (
    input  wire                        clk,
    input  wire [LANES*`BW_CPLX_W-1:0] weights,
    input  wire [LANES*`BW_CPLX_W-1:0] lanes,
    input  wire [                 3:0] shift,
    output wire [      `BW_CPLX_W-1:0] beam,
    output wire                        clipping
);

  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam PAIR_W = 2 * SAMPLE_W + 1;
  localparam LEVELS = $clog2(LANES);
  localparam ACC_W = PAIR_W + LEVELS;
  localparam SHORT_W = ACC_W - 15;
  localparam DIGITS = SAMPLE_W / 2;
  localparam ROWS = 2 * (DIGITS + 1);
  localparam PAIRS = (LANES + 1) / 2;
  localparam TERMS = 2 * PAIRS + 1;
  localparam LOW_W = (ACC_W + 1) / 2;
  localparam HIGH_W = ACC_W - LOW_W;

  // Each radix-4 row is a signed 17-bit word added with its top bit
  // complemented, and -2^16 of every row goes into a constant
  function [ACC_W-1:0] digit_constant;
    input integer count;
    reg [63:0] total;
    integer step;
    begin
      total = 64'd0;
      for (step = 0; step < count; step = step + 1) begin
        total = total - (64'd1 << (SAMPLE_W + 2 * step));
      end
      digit_constant = total[ACC_W-1:0];
    end
  endfunction

  localparam [ACC_W-1:0] PRODUCT_CONSTANT = digit_constant(DIGITS);

  // Form two radix-4 products per part of every lane, as rows of partial
  // products and a row of the negation bits, so that no row needs a carry
  // chain. A subtracted product takes its digits negated.
  wire [LANES*ROWS*ACC_W-1:0] real_rows;
  wire [LANES*ROWS*ACC_W-1:0] imag_rows;

  genvar lane, digit;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SAMPLE_W-1:0] weight_i = weights[lane*32+:SAMPLE_W];
      wire [SAMPLE_W-1:0] weight_q = weights[lane*32+SAMPLE_W+:SAMPLE_W];
      wire [SAMPLE_W-1:0] lane_i = lanes[lane*32+:SAMPLE_W];
      wire [SAMPLE_W-1:0] lane_q = lanes[lane*32+SAMPLE_W+:SAMPLE_W];
      wire [  SAMPLE_W:0] single_i = {lane_i[SAMPLE_W-1], lane_i};
      wire [  SAMPLE_W:0] single_q = {lane_q[SAMPLE_W-1], lane_q};
      wire [  SAMPLE_W:0] double_i = {lane_i, 1'b0};
      wire [  SAMPLE_W:0] double_q = {lane_q, 1'b0};
      wire [  SAMPLE_W:0] weight_i_low = {weight_i, 1'b0};
      wire [  SAMPLE_W:0] weight_q_low = {weight_q, 1'b0};
      wire [ACC_W-1:0] ii_negate;
      wire [ACC_W-1:0] qq_negate;
      wire [ACC_W-1:0] qi_negate;
      wire [ACC_W-1:0] iq_negate;

      for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
        localparam BASE = lane * ROWS + 2 * digit;

        // Encode a digit of each weight
        wire [2:0] code_i = weight_i_low[2*digit+:3];
        wire [2:0] code_q = weight_q_low[2*digit+:3];
        wire one_i = code_i[1] ^ code_i[0];
        wire two_i = (code_i == 3'b100) || (code_i == 3'b011);
        wire neg_i = code_i[2];
        wire one_q = code_q[1] ^ code_q[0];
        wire two_q = (code_q == 3'b100) || (code_q == 3'b011);
        wire neg_q = code_q[2];

        // Real part adds w_I x_I and subtracts w_Q x_Q
        wire [SAMPLE_W:0] ii_bits = ((single_i & {(SAMPLE_W + 1) {one_i}}) |
            (double_i & {(SAMPLE_W + 1) {two_i}})) ^ {(SAMPLE_W + 1) {neg_i}};
        wire [SAMPLE_W:0] qq_bits = ((single_q & {(SAMPLE_W + 1) {one_q}}) |
            (double_q & {(SAMPLE_W + 1) {two_q}})) ^ {(SAMPLE_W + 1) {!neg_q}};

        // Imaginary part adds w_I x_Q and w_Q x_I
        wire [SAMPLE_W:0] qi_bits = ((single_q & {(SAMPLE_W + 1) {one_i}}) |
            (double_q & {(SAMPLE_W + 1) {two_i}})) ^ {(SAMPLE_W + 1) {neg_i}};
        wire [SAMPLE_W:0] iq_bits = ((single_i & {(SAMPLE_W + 1) {one_q}}) |
            (double_i & {(SAMPLE_W + 1) {two_q}})) ^ {(SAMPLE_W + 1) {neg_q}};

        assign real_rows[BASE*ACC_W+:ACC_W] = {{(ACC_W - SAMPLE_W - 1) {1'b0}}, !ii_bits[SAMPLE_W],
                                               ii_bits[SAMPLE_W-1:0]} << (2 * digit);
        assign real_rows[(BASE+1)*ACC_W+:ACC_W] = {{(ACC_W - SAMPLE_W - 1) {1'b0}}, !qq_bits[SAMPLE_W],
                                                   qq_bits[SAMPLE_W-1:0]} << (2 * digit);
        assign imag_rows[BASE*ACC_W+:ACC_W] = {{(ACC_W - SAMPLE_W - 1) {1'b0}}, !qi_bits[SAMPLE_W],
                                               qi_bits[SAMPLE_W-1:0]} << (2 * digit);
        assign imag_rows[(BASE+1)*ACC_W+:ACC_W] = {{(ACC_W - SAMPLE_W - 1) {1'b0}}, !iq_bits[SAMPLE_W],
                                                   iq_bits[SAMPLE_W-1:0]} << (2 * digit);

        // Add one where a digit negates
        assign ii_negate[2*digit+:2] = {1'b0, neg_i};
        assign qq_negate[2*digit+:2] = {1'b0, !neg_q};
        assign qi_negate[2*digit+:2] = {1'b0, neg_i};
        assign iq_negate[2*digit+:2] = {1'b0, neg_q};
      end

      assign ii_negate[ACC_W-1:SAMPLE_W] = {(ACC_W - SAMPLE_W) {1'b0}};
      assign qq_negate[ACC_W-1:SAMPLE_W] = {(ACC_W - SAMPLE_W) {1'b0}};
      assign qi_negate[ACC_W-1:SAMPLE_W] = {(ACC_W - SAMPLE_W) {1'b0}};
      assign iq_negate[ACC_W-1:SAMPLE_W] = {(ACC_W - SAMPLE_W) {1'b0}};

      assign real_rows[(lane*ROWS+ROWS-2)*ACC_W+:2*ACC_W] = {qq_negate, ii_negate};
      assign imag_rows[(lane*ROWS+ROWS-2)*ACC_W+:2*ACC_W] = {iq_negate, qi_negate};
    end
  endgenerate

  reg [PAIRS*2*ACC_W-1:0] real_pair_reg;
  reg [PAIRS*2*ACC_W-1:0] imag_pair_reg;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam COUNT = (2 * pair + 1 < LANES) ? 2 : 1;
      localparam PAIR_ROWS = COUNT * ROWS + 1;
      localparam [ACC_W-1:0] PAIR_CONSTANT = (COUNT == 2) ?
          PRODUCT_CONSTANT + PRODUCT_CONSTANT + PRODUCT_CONSTANT + PRODUCT_CONSTANT :
          PRODUCT_CONSTANT + PRODUCT_CONSTANT;

      wire [2*ACC_W-1:0] real_pair;
      wire [2*ACC_W-1:0] imag_pair;

      bw_csa #(
          .TERMS(PAIR_ROWS),
          .WIDTH(ACC_W)
      ) u_pair_real_csa (
          .terms({PAIR_CONSTANT, real_rows[2*pair*ROWS*ACC_W+:COUNT*ROWS*ACC_W]}),
          .pair (real_pair)
      );

      bw_csa #(
          .TERMS(PAIR_ROWS),
          .WIDTH(ACC_W)
      ) u_pair_imag_csa (
          .terms({PAIR_CONSTANT, imag_rows[2*pair*ROWS*ACC_W+:COUNT*ROWS*ACC_W]}),
          .pair (imag_pair)
      );

      always @(posedge clk) begin
        real_pair_reg[pair*2*ACC_W+:2*ACC_W] <= real_pair;
        imag_pair_reg[pair*2*ACC_W+:2*ACC_W] <= imag_pair;
      end
    end
  endgenerate

  // Carry the shift alongside the sum
  reg [3:0] shift_product_reg;
  reg [3:0] shift_carry_reg;
  reg [3:0] shift_low_reg;
  reg [3:0] round_shift_reg;

  always @(posedge clk) begin
    shift_product_reg <= shift;
    shift_carry_reg   <= shift_product_reg;
    shift_low_reg     <= shift_carry_reg;
    round_shift_reg   <= shift_low_reg;
  end

  // Reduce all lanes and half an output step to a sum and a carry word
  wire [ACC_W-1:0] round_half = {{(ACC_W - 1) {1'b0}}, 1'b1} << (14 + shift_product_reg);
  wire [2*ACC_W-1:0] real_total;
  wire [2*ACC_W-1:0] imag_total;

  bw_csa #(
      .TERMS(TERMS),
      .WIDTH(ACC_W)
  ) u_real_csa (
      .terms({round_half, real_pair_reg}),
      .pair (real_total)
  );

  bw_csa #(
      .TERMS(TERMS),
      .WIDTH(ACC_W)
  ) u_imag_csa (
      .terms({round_half, imag_pair_reg}),
      .pair (imag_total)
  );

  reg [2*ACC_W-1:0] real_total_reg;
  reg [2*ACC_W-1:0] imag_total_reg;

  always @(posedge clk) begin
    real_total_reg <= real_total;
    imag_total_reg <= imag_total;
  end

  // Add the low halves of the two words, then the high halves with the carry
  wire [LOW_W:0] real_lower = {1'b0, real_total_reg[LOW_W-1:0]} +
      {1'b0, real_total_reg[ACC_W+LOW_W-1:ACC_W]};
  wire [LOW_W:0] imag_lower = {1'b0, imag_total_reg[LOW_W-1:0]} +
      {1'b0, imag_total_reg[ACC_W+LOW_W-1:ACC_W]};

  reg  [   LOW_W:0] real_lower_reg;
  reg  [   LOW_W:0] imag_lower_reg;
  reg  [HIGH_W-1:0] real_upper_a_reg;
  reg  [HIGH_W-1:0] real_upper_b_reg;
  reg  [HIGH_W-1:0] imag_upper_a_reg;
  reg  [HIGH_W-1:0] imag_upper_b_reg;

  always @(posedge clk) begin
    real_lower_reg   <= real_lower;
    imag_lower_reg   <= imag_lower;
    real_upper_a_reg <= real_total_reg[ACC_W-1:LOW_W];
    real_upper_b_reg <= real_total_reg[2*ACC_W-1:ACC_W+LOW_W];
    imag_upper_a_reg <= imag_total_reg[ACC_W-1:LOW_W];
    imag_upper_b_reg <= imag_total_reg[2*ACC_W-1:ACC_W+LOW_W];
  end

  wire [HIGH_W-1:0] real_upper = real_upper_a_reg + real_upper_b_reg +
      {{(HIGH_W - 1) {1'b0}}, real_lower_reg[LOW_W]};
  wire [HIGH_W-1:0] imag_upper = imag_upper_a_reg + imag_upper_b_reg +
      {{(HIGH_W - 1) {1'b0}}, imag_lower_reg[LOW_W]};

  reg signed [ACC_W-1:0] rounded_real_reg;
  reg signed [ACC_W-1:0] rounded_imag_reg;

  always @(posedge clk) begin
    rounded_real_reg <= $signed({real_upper, real_lower_reg[LOW_W-1:0]});
    rounded_imag_reg <= $signed({imag_upper, imag_lower_reg[LOW_W-1:0]});
  end

  // Shift, saturate and flag a clip
  localparam signed [SHORT_W-1:0] POSITIVE_LIMIT = 32767;
  localparam signed [SHORT_W-1:0] NEGATIVE_LIMIT = -32768;

  wire signed [   ACC_W-1:0] shifted_real = rounded_real_reg >>> (5'd15 + {1'b0, round_shift_reg});
  wire signed [   ACC_W-1:0] shifted_imag = rounded_imag_reg >>> (5'd15 + {1'b0, round_shift_reg});
  wire signed [ SHORT_W-1:0] short_real = $signed(shifted_real[SHORT_W-1:0]);
  wire signed [ SHORT_W-1:0] short_imag = $signed(shifted_imag[SHORT_W-1:0]);
  wire                       real_high = short_real > POSITIVE_LIMIT;
  wire                       real_low = short_real < NEGATIVE_LIMIT;
  wire                       imag_high = short_imag > POSITIVE_LIMIT;
  wire                       imag_low = short_imag < NEGATIVE_LIMIT;

  reg         [SAMPLE_W-1:0] beam_real_reg;
  reg         [SAMPLE_W-1:0] beam_imag_reg;

  always @(posedge clk) begin
    beam_real_reg <= real_high ? 16'h7fff : real_low ? 16'h8000 : short_real[SAMPLE_W-1:0];
    beam_imag_reg <= imag_high ? 16'h7fff : imag_low ? 16'h8000 : short_imag[SAMPLE_W-1:0];
  end

  assign beam     = {beam_imag_reg, beam_real_reg};
  assign clipping = real_high || real_low || imag_high || imag_low;

endmodule
