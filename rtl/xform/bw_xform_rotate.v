// Twiddle multiply

module bw_xform_rotate #(
    parameter LANES   = 16,
    parameter DATA_W  = 16,
    parameter FORWARD = 1,
    parameter TAG_W   = 3,
    parameter COPIES  = 1
) (
    input  wire                                       clk,
    input  wire                                       rst,
    input  wire                                       s_valid,
    input  wire                                       s_sop,
    input  wire        [                   TAG_W-1:0] s_tag,
    input  wire        [LANES*(2*DATA_W+FORWARD)-1:0] s_data,
    input  wire        [                 16*COPIES-1:0] cosine,
    input  wire        [                 16*COPIES-1:0] sine,
    output wire                                       m_valid,
    output wire                                       m_sop,
    output wire        [                   TAG_W-1:0] m_tag,
    output wire        [LANES*(2*DATA_W+FORWARD)-1:0] m_data
);

  localparam LANE_W = 2 * DATA_W + FORWARD;
  localparam PROD_W = DATA_W + 16;
  localparam SUM_W = PROD_W + 1;
  localparam FRAC_W = 15;
  localparam ROUND_W = SUM_W - FRAC_W;
  localparam OUT_W = 16;
  localparam PIPE = 3;

  localparam signed [SUM_W-1:0] HALF = 1 <<< (FRAC_W - 1);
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
      wire signed [DATA_W-1:0] in_i = $signed(s_data[lane*LANE_W+:DATA_W]);
      wire signed [DATA_W-1:0] in_q = $signed(s_data[lane*LANE_W+DATA_W+:DATA_W]);
      wire signed [      15:0] cosine_lane = $signed(cosine[16*(lane/COPY_LANES)+:16]);
      wire signed [      15:0] sine_lane = $signed(sine[16*(lane/COPY_LANES)+:16]);

      // Widen the twiddle to the data, for a multiply of like operands
      wire signed [DATA_W-1:0] cosine_wide;
      wire signed [DATA_W-1:0] sine_wide;

      if (DATA_W > 16) begin : g_extend
        assign cosine_wide = $signed({{(DATA_W - 16) {cosine_lane[15]}}, cosine_lane});
        assign sine_wide   = $signed({{(DATA_W - 16) {sine_lane[15]}}, sine_lane});
      end else begin : g_same
        assign cosine_wide = cosine_lane;
        assign sine_wide   = sine_lane;
      end

      reg signed  [PROD_W-1:0] prod_ic_reg;
      reg signed  [PROD_W-1:0] prod_qs_reg;
      reg signed  [PROD_W-1:0] prod_qc_reg;
      reg signed  [PROD_W-1:0] prod_is_reg;
      reg signed  [ SUM_W-1:0] real_reg;
      reg signed  [ SUM_W-1:0] imag_reg;

      // Multiply
      always @(posedge clk) begin
        prod_ic_reg <= in_i * cosine_wide;
        prod_qs_reg <= in_q * sine_wide;
        prod_qc_reg <= in_q * cosine_wide;
        prod_is_reg <= in_i * sine_wide;
      end

      // Add the cross terms
      wire signed [SUM_W-1:0] ic_wide = $signed({prod_ic_reg[PROD_W-1], prod_ic_reg});
      wire signed [SUM_W-1:0] qs_wide = $signed({prod_qs_reg[PROD_W-1], prod_qs_reg});
      wire signed [SUM_W-1:0] qc_wide = $signed({prod_qc_reg[PROD_W-1], prod_qc_reg});
      wire signed [SUM_W-1:0] is_wide = $signed({prod_is_reg[PROD_W-1], prod_is_reg});

      always @(posedge clk) begin
        if (FORWARD != 0) begin
          real_reg <= ic_wide + qs_wide;
          imag_reg <= qc_wide - is_wide;
        end else begin
          real_reg <= ic_wide - qs_wide;
          imag_reg <= qc_wide + is_wide;
        end
      end

      // Round half up
      wire signed [  SUM_W-1:0] real_sum = real_reg + HALF;
      wire signed [  SUM_W-1:0] imag_sum = imag_reg + HALF;
      wire        [ROUND_W-1:0] real_round = real_sum[SUM_W-1:FRAC_W];
      wire        [ROUND_W-1:0] imag_round = imag_sum[SUM_W-1:FRAC_W];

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
