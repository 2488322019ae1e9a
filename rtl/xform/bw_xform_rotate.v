// Twiddle multiply

module bw_xform_rotate #(
    parameter LANES   = 16,
    parameter DATA_W  = 16,
    parameter FORWARD = 1,
    parameter TAG_W   = 3,
    parameter COPIES  = 1
) (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                s_valid,
    input  wire                                s_sop,
    input  wire [                   TAG_W-1:0] s_tag,
    input  wire [LANES*(2*DATA_W+FORWARD)-1:0] s_data,
    input  wire [               16*COPIES-1:0] cosine,
    input  wire [               16*COPIES-1:0] sine,
    output wire                                m_valid,
    output wire                                m_sop,
    output wire [                   TAG_W-1:0] m_tag,
    output wire [LANES*(2*DATA_W+FORWARD)-1:0] m_data
);

  localparam LANE_W = 2 * DATA_W + FORWARD;
  localparam PROD_W = DATA_W + 16;
  localparam SUM_W = PROD_W + 1;
  localparam FRAC_W = 15;
  localparam ROUND_W = SUM_W - FRAC_W;
  localparam OUT_W = 16;
  localparam PIPE = 3;
  localparam LOW_W = 8;
  localparam HIGH_W = DATA_W - LOW_W;
  localparam LOW_PROD_W = LOW_W + 16;
  localparam HIGH_PROD_W = HIGH_W + 16;
  localparam TERMS = 5;

  // Rounding half, and one more for each of the two negated partial products
  localparam [SUM_W-1:0] HALF = 1 << (FRAC_W - 1);
  localparam [SUM_W-1:0] HALF_NEGATED = HALF + 2;
  localparam COPY_LANES = (LANES + COPIES - 1) / COPIES;

  // Delay the sideband
  reg [PIPE-1:0] valid_reg;
  reg [PIPE-1:0] sop_reg;
  reg [TAG_W-1:0] tag_reg[0:PIPE-1];

  integer stage;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {PIPE{1'b0}};
      sop_reg   <= {PIPE{1'b0}};
    end else begin
      valid_reg <= {valid_reg[PIPE-2:0], s_valid};
      sop_reg   <= {sop_reg[PIPE-2:0], s_sop};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= s_tag;
    for (stage = 1; stage < PIPE; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  assign m_valid = valid_reg[PIPE-1];
  assign m_sop   = sop_reg[PIPE-1];
  assign m_tag   = tag_reg[PIPE-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg [DATA_W-1:0] in_i_reg;
      reg [DATA_W-1:0] in_q_reg;
      reg [      15:0] cosine_reg;
      reg [      15:0] sine_reg;

      // Register the data and a twiddle copy of the lane's own. The data
      // comes from a butterfly's quantizer without a register, so the
      // multiply starts a clock later, and each copy drives the multipliers
      // of one lane only.
      always @(posedge clk) begin
        in_i_reg   <= s_data[lane*LANE_W+:DATA_W];
        in_q_reg   <= s_data[lane*LANE_W+DATA_W+:DATA_W];
        cosine_reg <= cosine[16*(lane/COPY_LANES)+:16];
        sine_reg   <= sine[16*(lane/COPY_LANES)+:16];
      end

      wire signed [15:0] cosine_lane = $signed(cosine_reg);
      wire signed [15:0] sine_lane = $signed(sine_reg);

      // Split each component into its unsigned low byte and its signed upper
      // part, so that no multiplier is wider than 16 x 16. Both parts are
      // widened to the twiddle's 16 bits, by zeros and by copies of the sign.
      wire signed [15:0] low_i = $signed({{(16 - LOW_W) {1'b0}}, in_i_reg[LOW_W-1:0]});
      wire signed [15:0] low_q = $signed({{(16 - LOW_W) {1'b0}}, in_q_reg[LOW_W-1:0]});
      wire signed [15:0] high_i = $signed(
          {{(16 - HIGH_W) {in_i_reg[DATA_W-1]}}, in_i_reg[DATA_W-1:LOW_W]}
      );
      wire signed [15:0] high_q = $signed(
          {{(16 - HIGH_W) {in_q_reg[DATA_W-1]}}, in_q_reg[DATA_W-1:LOW_W]}
      );

      reg signed [LOW_PROD_W-1:0] low_ic_reg;
      reg signed [LOW_PROD_W-1:0] low_qs_reg;
      reg signed [LOW_PROD_W-1:0] low_qc_reg;
      reg signed [LOW_PROD_W-1:0] low_is_reg;
      reg signed [HIGH_PROD_W-1:0] high_ic_reg;
      reg signed [HIGH_PROD_W-1:0] high_qs_reg;
      reg signed [HIGH_PROD_W-1:0] high_qc_reg;
      reg signed [HIGH_PROD_W-1:0] high_is_reg;

      // Multiply the partial products
      always @(posedge clk) begin
        low_ic_reg  <= low_i * cosine_lane;
        low_qs_reg  <= low_q * sine_lane;
        low_qc_reg  <= low_q * cosine_lane;
        low_is_reg  <= low_i * sine_lane;
        high_ic_reg <= high_i * cosine_lane;
        high_qs_reg <= high_q * sine_lane;
        high_qc_reg <= high_q * cosine_lane;
        high_is_reg <= high_i * sine_lane;
      end

      // Align the partial products to the sum
      wire [SUM_W-1:0] ic_low = {{(SUM_W - LOW_PROD_W) {low_ic_reg[LOW_PROD_W-1]}}, low_ic_reg};
      wire [SUM_W-1:0] qs_low = {{(SUM_W - LOW_PROD_W) {low_qs_reg[LOW_PROD_W-1]}}, low_qs_reg};
      wire [SUM_W-1:0] qc_low = {{(SUM_W - LOW_PROD_W) {low_qc_reg[LOW_PROD_W-1]}}, low_qc_reg};
      wire [SUM_W-1:0] is_low = {{(SUM_W - LOW_PROD_W) {low_is_reg[LOW_PROD_W-1]}}, low_is_reg};
      wire [SUM_W-1:0] ic_high = {high_ic_reg[HIGH_PROD_W-1], high_ic_reg, {LOW_W{1'b0}}};
      wire [SUM_W-1:0] qs_high = {high_qs_reg[HIGH_PROD_W-1], high_qs_reg, {LOW_W{1'b0}}};
      wire [SUM_W-1:0] qc_high = {high_qc_reg[HIGH_PROD_W-1], high_qc_reg, {LOW_W{1'b0}}};
      wire [SUM_W-1:0] is_high = {high_is_reg[HIGH_PROD_W-1], high_is_reg, {LOW_W{1'b0}}};

      // Reduce the cross terms and the rounding half to a sum and a carry
      // word. A negated term is inverted and its one goes into the constant.
      wire [TERMS*SUM_W-1:0] real_terms;
      wire [TERMS*SUM_W-1:0] imag_terms;
      wire [2*SUM_W-1:0] real_pair;
      wire [2*SUM_W-1:0] imag_pair;

      if (FORWARD != 0) begin : g_forward_terms
        assign real_terms = {HALF, qs_high, qs_low, ic_high, ic_low};
        assign imag_terms = {HALF_NEGATED, ~is_high, ~is_low, qc_high, qc_low};
      end else begin : g_inverse_terms
        assign real_terms = {HALF_NEGATED, ~qs_high, ~qs_low, ic_high, ic_low};
        assign imag_terms = {HALF, is_high, is_low, qc_high, qc_low};
      end

      bw_csa #(
          .TERMS(TERMS),
          .WIDTH(SUM_W)
      ) u_real_csa (
          .terms(real_terms),
          .pair (real_pair)
      );

      bw_csa #(
          .TERMS(TERMS),
          .WIDTH(SUM_W)
      ) u_imag_csa (
          .terms(imag_terms),
          .pair (imag_pair)
      );

      // Add the kept bits with the carry of the dropped ones
      wire [FRAC_W:0] real_low = {1'b0, real_pair[FRAC_W-1:0]} + {1'b0, real_pair[SUM_W+:FRAC_W]};
      wire [FRAC_W:0] imag_low = {1'b0, imag_pair[FRAC_W-1:0]} + {1'b0, imag_pair[SUM_W+:FRAC_W]};
      wire [ROUND_W-1:0] real_round = real_pair[FRAC_W+:ROUND_W] + real_pair[SUM_W+FRAC_W+:ROUND_W] +
          {{(ROUND_W - 1) {1'b0}}, real_low[FRAC_W]};
      wire [ROUND_W-1:0] imag_round = imag_pair[FRAC_W+:ROUND_W] + imag_pair[SUM_W+FRAC_W+:ROUND_W] +
          {{(ROUND_W - 1) {1'b0}}, imag_low[FRAC_W]};

      if (FORWARD != 0) begin : g_saturate
        reg  [LANE_W-1:0] out_reg;
        reg  [       1:0] flag_pipe_reg;
        wire [ OUT_W-1:0] real_out;
        wire [ OUT_W-1:0] imag_out;
        wire              real_clip;
        wire              imag_clip;

        bw_xform_saturate #(
            .IN_W (ROUND_W),
            .OUT_W(OUT_W)
        ) u_real (
            .value  (real_round),
            .result (real_out),
            .clipped(real_clip)
        );

        bw_xform_saturate #(
            .IN_W (ROUND_W),
            .OUT_W(OUT_W)
        ) u_imag (
            .value  (imag_round),
            .result (imag_out),
            .clipped(imag_clip)
        );

        // Carry the overflow bit beside the products
        always @(posedge clk) begin
          flag_pipe_reg <= {flag_pipe_reg[0], s_data[lane*LANE_W+LANE_W-1]};
          out_reg <= {flag_pipe_reg[1] | real_clip | imag_clip, imag_out, real_out};
        end

        assign m_data[lane*LANE_W+:LANE_W] = out_reg;
      end else begin : g_wrap
        reg [LANE_W-1:0] out_reg;

        // The modulus bound keeps the result inside DATA_W
        always @(posedge clk) begin
          out_reg <= {imag_round[DATA_W-1:0], real_round[DATA_W-1:0]};
        end

        assign m_data[lane*LANE_W+:LANE_W] = out_reg;
      end
    end
  endgenerate

endmodule
