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
  localparam UPPER_W = SAMPLE_W + 9;
  localparam LOWER_W = SAMPLE_W + 9;
  localparam TERMS = 2 * LANES + 1;
  localparam LOW_W = (ACC_W + 1) / 2;
  localparam HIGH_W = ACC_W - LOW_W;

  // Number of terms left after a given count of carry-save levels
  function integer terms_after;
    input integer depth;
    integer count;
    integer step;
    begin
      count = TERMS;
      for (step = 0; step < depth; step = step + 1) begin
        count = 2 * (count / 3) + count % 3;
      end
      terms_after = count;
    end
  endfunction

  // Number of carry-save levels that leave two terms
  function integer levels_to_two;
    input integer start;
    integer count;
    integer depth;
    begin
      count = start;
      depth = 0;
      while (count > 2) begin
        count = 2 * (count / 3) + count % 3;
        depth = depth + 1;
      end
      levels_to_two = depth;
    end
  endfunction

  localparam CSA_LEVELS = levels_to_two(TERMS);

  // Multiply every lane by its weight, one byte of the weight at a time, so
  // that each product's carry chain fits one clock at the slow corner
  reg [LANES*UPPER_W-1:0] real_upper_reg;
  reg [LANES*LOWER_W-1:0] real_lower_reg;
  reg [LANES*UPPER_W-1:0] imag_upper_reg;
  reg [LANES*LOWER_W-1:0] imag_lower_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SAMPLE_W-1:0] weight_i = weights[lane*32+:SAMPLE_W];
      wire [SAMPLE_W-1:0] weight_q = weights[lane*32+SAMPLE_W+:SAMPLE_W];
      wire [SAMPLE_W-1:0] sample_i = lanes[lane*32+:SAMPLE_W];
      wire [SAMPLE_W-1:0] sample_q = lanes[lane*32+SAMPLE_W+:SAMPLE_W];

      // Widen every operand to the width of its sum
      wire signed [UPPER_W-1:0] lane_i = $signed({{(UPPER_W - SAMPLE_W) {sample_i[15]}}, sample_i});
      wire signed [UPPER_W-1:0] lane_q = $signed({{(UPPER_W - SAMPLE_W) {sample_q[15]}}, sample_q});
      wire signed [UPPER_W-1:0] upper_i = $signed({{(UPPER_W - 8) {weight_i[15]}}, weight_i[15:8]});
      wire signed [UPPER_W-1:0] upper_q = $signed({{(UPPER_W - 8) {weight_q[15]}}, weight_q[15:8]});
      wire signed [UPPER_W-1:0] lower_i = $signed({{(UPPER_W - 8) {1'b0}}, weight_i[7:0]});
      wire signed [UPPER_W-1:0] lower_q = $signed({{(UPPER_W - 8) {1'b0}}, weight_q[7:0]});

      wire signed [UPPER_W-1:0] real_upper = lane_i * upper_i - lane_q * upper_q;
      wire signed [LOWER_W-1:0] real_lower = lane_i * lower_i - lane_q * lower_q;
      wire signed [UPPER_W-1:0] imag_upper = lane_q * upper_i + lane_i * upper_q;
      wire signed [LOWER_W-1:0] imag_lower = lane_q * lower_i + lane_i * lower_q;

      always @(posedge clk) begin
        real_upper_reg[lane*UPPER_W+:UPPER_W] <= $unsigned(real_upper);
        real_lower_reg[lane*LOWER_W+:LOWER_W] <= $unsigned(real_lower);
        imag_upper_reg[lane*UPPER_W+:UPPER_W] <= $unsigned(imag_upper);
        imag_lower_reg[lane*LOWER_W+:LOWER_W] <= $unsigned(imag_lower);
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

  // Line up every term at full width, with half an output step added
  wire [ACC_W-1:0] round_half = {{(ACC_W - 1) {1'b0}}, 1'b1} << (14 + shift_product_reg);
  wire [TERMS*ACC_W-1:0] real_terms;
  wire [TERMS*ACC_W-1:0] imag_terms;

  genvar term;
  generate
    for (term = 0; term < LANES; term = term + 1) begin : g_term
      wire [UPPER_W-1:0] real_upper = real_upper_reg[term*UPPER_W+:UPPER_W];
      wire [LOWER_W-1:0] real_lower = real_lower_reg[term*LOWER_W+:LOWER_W];
      wire [UPPER_W-1:0] imag_upper = imag_upper_reg[term*UPPER_W+:UPPER_W];
      wire [LOWER_W-1:0] imag_lower = imag_lower_reg[term*LOWER_W+:LOWER_W];

      assign real_terms[(2*term)*ACC_W+:ACC_W] =
          {{(ACC_W - UPPER_W - 8) {real_upper[UPPER_W-1]}}, real_upper, 8'd0};
      assign real_terms[(2*term+1)*ACC_W+:ACC_W] =
          {{(ACC_W - LOWER_W) {real_lower[LOWER_W-1]}}, real_lower};
      assign imag_terms[(2*term)*ACC_W+:ACC_W] =
          {{(ACC_W - UPPER_W - 8) {imag_upper[UPPER_W-1]}}, imag_upper, 8'd0};
      assign imag_terms[(2*term+1)*ACC_W+:ACC_W] =
          {{(ACC_W - LOWER_W) {imag_lower[LOWER_W-1]}}, imag_lower};
    end
  endgenerate

  assign real_terms[(TERMS-1)*ACC_W+:ACC_W] = round_half;
  assign imag_terms[(TERMS-1)*ACC_W+:ACC_W] = round_half;

  // Reduce the terms to a sum and a carry word with full adders, no carry
  // chain, modulo 2^ACC_W like the exact sum
  genvar level, group;
  generate
    for (level = 0; level <= CSA_LEVELS; level = level + 1) begin : g_csa
      localparam COUNT = terms_after(level);
      wire [COUNT*ACC_W-1:0] real_level;
      wire [COUNT*ACC_W-1:0] imag_level;

      if (level == 0) begin : g_first
        assign real_level = real_terms;
        assign imag_level = imag_terms;
      end else begin : g_next
        localparam PREVIOUS = terms_after(level - 1);
        localparam TRIPLES = PREVIOUS / 3;
        wire [PREVIOUS*ACC_W-1:0] real_in = g_csa[level-1].real_level;
        wire [PREVIOUS*ACC_W-1:0] imag_in = g_csa[level-1].imag_level;

        for (group = 0; group < TRIPLES; group = group + 1) begin : g_group
          wire [ACC_W-1:0] real_a = real_in[(3*group)*ACC_W+:ACC_W];
          wire [ACC_W-1:0] real_b = real_in[(3*group+1)*ACC_W+:ACC_W];
          wire [ACC_W-1:0] real_c = real_in[(3*group+2)*ACC_W+:ACC_W];
          wire [ACC_W-1:0] imag_a = imag_in[(3*group)*ACC_W+:ACC_W];
          wire [ACC_W-1:0] imag_b = imag_in[(3*group+1)*ACC_W+:ACC_W];
          wire [ACC_W-1:0] imag_c = imag_in[(3*group+2)*ACC_W+:ACC_W];
          wire [ACC_W-1:0] real_majority = (real_a & real_b) | (real_a & real_c) |
              (real_b & real_c);
          wire [ACC_W-1:0] imag_majority = (imag_a & imag_b) | (imag_a & imag_c) |
              (imag_b & imag_c);

          assign real_level[(2*group)*ACC_W+:ACC_W] = real_a ^ real_b ^ real_c;
          assign real_level[(2*group+1)*ACC_W+:ACC_W] = {real_majority[ACC_W-2:0], 1'b0};
          assign imag_level[(2*group)*ACC_W+:ACC_W] = imag_a ^ imag_b ^ imag_c;
          assign imag_level[(2*group+1)*ACC_W+:ACC_W] = {imag_majority[ACC_W-2:0], 1'b0};
        end

        if (PREVIOUS > 3 * TRIPLES) begin : g_pass
          assign real_level[COUNT*ACC_W-1:2*TRIPLES*ACC_W] = real_in[PREVIOUS*ACC_W-1:3*TRIPLES*ACC_W];
          assign imag_level[COUNT*ACC_W-1:2*TRIPLES*ACC_W] = imag_in[PREVIOUS*ACC_W-1:3*TRIPLES*ACC_W];
        end
      end
    end
  endgenerate

  wire [2*ACC_W-1:0] real_pair = g_csa[CSA_LEVELS].real_level;
  wire [2*ACC_W-1:0] imag_pair = g_csa[CSA_LEVELS].imag_level;

  reg  [2*ACC_W-1:0] real_pair_reg;
  reg  [2*ACC_W-1:0] imag_pair_reg;

  always @(posedge clk) begin
    real_pair_reg <= real_pair;
    imag_pair_reg <= imag_pair;
  end

  // Add the low halves of the two words, then the high halves with the carry
  wire [LOW_W:0] real_low = {1'b0, real_pair_reg[LOW_W-1:0]} +
      {1'b0, real_pair_reg[ACC_W+LOW_W-1:ACC_W]};
  wire [LOW_W:0] imag_low = {1'b0, imag_pair_reg[LOW_W-1:0]} +
      {1'b0, imag_pair_reg[ACC_W+LOW_W-1:ACC_W]};

  reg  [ LOW_W:0] real_low_reg;
  reg  [ LOW_W:0] imag_low_reg;
  reg  [HIGH_W-1:0] real_high_a_reg;
  reg  [HIGH_W-1:0] real_high_b_reg;
  reg  [HIGH_W-1:0] imag_high_a_reg;
  reg  [HIGH_W-1:0] imag_high_b_reg;

  always @(posedge clk) begin
    real_low_reg    <= real_low;
    imag_low_reg    <= imag_low;
    real_high_a_reg <= real_pair_reg[ACC_W-1:LOW_W];
    real_high_b_reg <= real_pair_reg[2*ACC_W-1:ACC_W+LOW_W];
    imag_high_a_reg <= imag_pair_reg[ACC_W-1:LOW_W];
    imag_high_b_reg <= imag_pair_reg[2*ACC_W-1:ACC_W+LOW_W];
  end

  wire [HIGH_W-1:0] real_high = real_high_a_reg + real_high_b_reg +
      {{(HIGH_W - 1) {1'b0}}, real_low_reg[LOW_W]};
  wire [HIGH_W-1:0] imag_high = imag_high_a_reg + imag_high_b_reg +
      {{(HIGH_W - 1) {1'b0}}, imag_low_reg[LOW_W]};

  reg signed [ACC_W-1:0] rounded_real_reg;
  reg signed [ACC_W-1:0] rounded_imag_reg;

  always @(posedge clk) begin
    rounded_real_reg <= $signed({real_high, real_low_reg[LOW_W-1:0]});
    rounded_imag_reg <= $signed({imag_high, imag_low_reg[LOW_W-1:0]});
  end

  // Shift, saturate and flag a clip
  localparam signed [SHORT_W-1:0] POSITIVE_LIMIT = 32767;
  localparam signed [SHORT_W-1:0] NEGATIVE_LIMIT = -32768;

  wire signed [   ACC_W-1:0] shifted_real = rounded_real_reg >>> (5'd15 + {1'b0, round_shift_reg});
  wire signed [   ACC_W-1:0] shifted_imag = rounded_imag_reg >>> (5'd15 + {1'b0, round_shift_reg});
  wire signed [ SHORT_W-1:0] short_real = $signed(shifted_real[SHORT_W-1:0]);
  wire signed [ SHORT_W-1:0] short_imag = $signed(shifted_imag[SHORT_W-1:0]);
  wire                       real_high_clip = short_real > POSITIVE_LIMIT;
  wire                       real_low_clip = short_real < NEGATIVE_LIMIT;
  wire                       imag_high_clip = short_imag > POSITIVE_LIMIT;
  wire                       imag_low_clip = short_imag < NEGATIVE_LIMIT;

  reg         [SAMPLE_W-1:0] beam_real_reg;
  reg         [SAMPLE_W-1:0] beam_imag_reg;

  always @(posedge clk) begin
    beam_real_reg <= real_high_clip ? 16'h7fff : real_low_clip ? 16'h8000 : short_real[SAMPLE_W-1:0];
    beam_imag_reg <= imag_high_clip ? 16'h7fff : imag_low_clip ? 16'h8000 : short_imag[SAMPLE_W-1:0];
  end

  assign beam     = {beam_imag_reg, beam_real_reg};
  assign clipping = real_high_clip || real_low_clip || imag_high_clip || imag_low_clip;

endmodule
