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
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam PAIR_W = PRODUCT_W + 1;
  localparam LEVELS = $clog2(LANES);
  localparam ACC_W = PAIR_W + LEVELS;
  localparam SHORT_W = ACC_W - 15;
  localparam SHIFT_DELAY = 2 + LEVELS;

  // Multiply every lane by its weight
  reg [LANES*PAIR_W-1:0] pair_real_reg;
  reg [LANES*PAIR_W-1:0] pair_imag_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [ SAMPLE_W-1:0] weight_i = $signed(weights[lane*32+:SAMPLE_W]);
      wire signed [ SAMPLE_W-1:0] weight_q = $signed(weights[lane*32+SAMPLE_W+:SAMPLE_W]);
      wire signed [ SAMPLE_W-1:0] lane_i = $signed(lanes[lane*32+:SAMPLE_W]);
      wire signed [ SAMPLE_W-1:0] lane_q = $signed(lanes[lane*32+SAMPLE_W+:SAMPLE_W]);

      reg signed  [PRODUCT_W-1:0] ii_reg;
      reg signed  [PRODUCT_W-1:0] qq_reg;
      reg signed  [PRODUCT_W-1:0] iq_reg;
      reg signed  [PRODUCT_W-1:0] qi_reg;

      always @(posedge clk) begin
        ii_reg <= weight_i * lane_i;
        qq_reg <= weight_q * lane_q;
        iq_reg <= weight_i * lane_q;
        qi_reg <= weight_q * lane_i;
      end

      // Combine into real and imaginary parts
      wire signed [PAIR_W-1:0] pair_real = $signed(
          {ii_reg[PRODUCT_W-1], ii_reg}
      ) - $signed(
          {qq_reg[PRODUCT_W-1], qq_reg}
      );
      wire signed [PAIR_W-1:0] pair_imag = $signed(
          {iq_reg[PRODUCT_W-1], iq_reg}
      ) + $signed(
          {qi_reg[PRODUCT_W-1], qi_reg}
      );

      always @(posedge clk) begin
        pair_real_reg[lane*PAIR_W+:PAIR_W] <= $unsigned(pair_real);
        pair_imag_reg[lane*PAIR_W+:PAIR_W] <= $unsigned(pair_imag);
      end
    end
  endgenerate

  // Add the lanes pairwise, one level per clock
  genvar level, term;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = LANES >> level;
      localparam IN_W = PAIR_W + level - 1;
      localparam OUT_W = IN_W + 1;

      wire [2*COUNT*IN_W-1:0] in_real;
      wire [2*COUNT*IN_W-1:0] in_imag;
      reg  [ COUNT*OUT_W-1:0] sum_real_reg;
      reg  [ COUNT*OUT_W-1:0] sum_imag_reg;

      if (level == 1) begin : g_first
        assign in_real = pair_real_reg;
        assign in_imag = pair_imag_reg;
      end else begin : g_next
        assign in_real = g_level[level-1].sum_real_reg;
        assign in_imag = g_level[level-1].sum_imag_reg;
      end

      for (term = 0; term < COUNT; term = term + 1) begin : g_term
        wire signed [IN_W-1:0] real_a = $signed(in_real[(2*term)*IN_W+:IN_W]);
        wire signed [IN_W-1:0] real_b = $signed(in_real[(2*term+1)*IN_W+:IN_W]);
        wire signed [IN_W-1:0] imag_a = $signed(in_imag[(2*term)*IN_W+:IN_W]);
        wire signed [IN_W-1:0] imag_b = $signed(in_imag[(2*term+1)*IN_W+:IN_W]);

        always @(posedge clk) begin
          sum_real_reg[term*OUT_W+:OUT_W] <= $unsigned(
              $signed({real_a[IN_W-1], real_a}) + $signed({real_b[IN_W-1], real_b})
          );
          sum_imag_reg[term*OUT_W+:OUT_W] <= $unsigned(
              $signed({imag_a[IN_W-1], imag_a}) + $signed({imag_b[IN_W-1], imag_b})
          );
        end
      end
    end
  endgenerate

  // Carry the shift alongside the sum
  reg [SHIFT_DELAY*4-1:0] shift_pipe_reg;
  reg [              3:0] round_shift_reg;

  always @(posedge clk) begin
    shift_pipe_reg  <= {shift_pipe_reg[(SHIFT_DELAY-1)*4-1:0], shift};
    round_shift_reg <= shift_pipe_reg[SHIFT_DELAY*4-1-:4];
  end

  // Add half an output step
  wire signed [ACC_W-1:0] total_real = $signed(g_level[LEVELS].sum_real_reg);
  wire signed [ACC_W-1:0] total_imag = $signed(g_level[LEVELS].sum_imag_reg);
  wire signed [ACC_W-1:0] round_half = $signed(
      {{(ACC_W - 1) {1'b0}}, 1'b1} << (14 + shift_pipe_reg[SHIFT_DELAY*4-1-:4])
  );

  reg signed [ACC_W-1:0] rounded_real_reg;
  reg signed [ACC_W-1:0] rounded_imag_reg;

  always @(posedge clk) begin
    rounded_real_reg <= total_real + round_half;
    rounded_imag_reg <= total_imag + round_half;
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
