// Ingress tone correlator

`include "bw_defs.vh"

module bw_ingress_correlate (
    input  wire                           clk,
    input  wire signed [`BW_SAMPLE_W-1:0] y_i,
    input  wire signed [`BW_SAMPLE_W-1:0] y_q,
    input  wire signed [            15:0] nco_cos,
    input  wire signed [            15:0] nco_sin,
    input  wire signed [            15:0] nco_cos_cross,
    input  wire signed [            15:0] nco_sin_cross,
    output wire signed [            17:0] corr_i,
    output wire signed [            17:0] corr_q
);

  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam CORR_W = 18;
  localparam BYTE_W = 8;
  localparam LOW_PART_W = SAMPLE_W + BYTE_W + 1;
  localparam HIGH_PART_W = SAMPLE_W + BYTE_W;
  localparam CORR_SUM_W = 2 * SAMPLE_W + 1;

  localparam [CORR_SUM_W-1:0] CORR_ROUND = 1 << 14;

  // Rounding constant with the two ones that complete the complements
  localparam [CORR_SUM_W-1:0] CORR_ROUND_DIFF = (1 << 14) + 2;

  // Multiply by the NCO in partial products of its two bytes
  reg signed [LOW_PART_W-1:0] prod_ic_low_reg;
  reg signed [LOW_PART_W-1:0] prod_qs_low_reg;
  reg signed [LOW_PART_W-1:0] prod_qc_low_reg;
  reg signed [LOW_PART_W-1:0] prod_is_low_reg;
  reg signed [HIGH_PART_W-1:0] prod_ic_high_reg;
  reg signed [HIGH_PART_W-1:0] prod_qs_high_reg;
  reg signed [HIGH_PART_W-1:0] prod_qc_high_reg;
  reg signed [HIGH_PART_W-1:0] prod_is_high_reg;

  wire signed [SAMPLE_W-1:0] nco_cos_low = $signed(
      {{(SAMPLE_W - BYTE_W) {1'b0}}, nco_cos[BYTE_W-1:0]}
  );
  wire signed [SAMPLE_W-1:0] nco_sin_low = $signed(
      {{(SAMPLE_W - BYTE_W) {1'b0}}, nco_sin[BYTE_W-1:0]}
  );
  wire signed [SAMPLE_W-1:0] nco_cos_high = $signed(
      {{(SAMPLE_W - BYTE_W) {nco_cos[2*BYTE_W-1]}}, nco_cos[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [SAMPLE_W-1:0] nco_sin_high = $signed(
      {{(SAMPLE_W - BYTE_W) {nco_sin[2*BYTE_W-1]}}, nco_sin[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [SAMPLE_W-1:0] nco_cos_cross_low = $signed(
      {{(SAMPLE_W - BYTE_W) {1'b0}}, nco_cos_cross[BYTE_W-1:0]}
  );
  wire signed [SAMPLE_W-1:0] nco_sin_cross_low = $signed(
      {{(SAMPLE_W - BYTE_W) {1'b0}}, nco_sin_cross[BYTE_W-1:0]}
  );
  wire signed [SAMPLE_W-1:0] nco_cos_cross_high = $signed(
      {{(SAMPLE_W - BYTE_W) {nco_cos_cross[2*BYTE_W-1]}}, nco_cos_cross[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [SAMPLE_W-1:0] nco_sin_cross_high = $signed(
      {{(SAMPLE_W - BYTE_W) {nco_sin_cross[2*BYTE_W-1]}}, nco_sin_cross[2*BYTE_W-1:BYTE_W]}
  );

  always @(posedge clk) begin
    prod_ic_low_reg  <= y_i * nco_cos_low;
    prod_qs_low_reg  <= y_q * nco_sin_low;
    prod_qc_low_reg  <= y_q * nco_cos_cross_low;
    prod_is_low_reg  <= y_i * nco_sin_cross_low;
    prod_ic_high_reg <= y_i * nco_cos_high;
    prod_qs_high_reg <= y_q * nco_sin_high;
    prod_qc_high_reg <= y_q * nco_cos_cross_high;
    prod_is_high_reg <= y_i * nco_sin_cross_high;
  end

  // Add the partial products and round
  reg signed [CORR_W-1:0] corr_i_reg;
  reg signed [CORR_W-1:0] corr_q_reg;

  wire signed [CORR_SUM_W-1:0] prod_ic_low_wide = $signed(
      {{(CORR_SUM_W - LOW_PART_W) {prod_ic_low_reg[LOW_PART_W-1]}}, prod_ic_low_reg}
  );
  wire signed [CORR_SUM_W-1:0] prod_ic_high_wide = $signed(
      {{(CORR_SUM_W - HIGH_PART_W) {prod_ic_high_reg[HIGH_PART_W-1]}}, prod_ic_high_reg}
  );
  wire signed [CORR_SUM_W-1:0] prod_qs_low_wide = $signed(
      {{(CORR_SUM_W - LOW_PART_W) {prod_qs_low_reg[LOW_PART_W-1]}}, prod_qs_low_reg}
  );
  wire signed [CORR_SUM_W-1:0] prod_qs_high_wide = $signed(
      {{(CORR_SUM_W - HIGH_PART_W) {prod_qs_high_reg[HIGH_PART_W-1]}}, prod_qs_high_reg}
  );
  wire signed [CORR_SUM_W-1:0] prod_qc_low_wide = $signed(
      {{(CORR_SUM_W - LOW_PART_W) {prod_qc_low_reg[LOW_PART_W-1]}}, prod_qc_low_reg}
  );
  wire signed [CORR_SUM_W-1:0] prod_qc_high_wide = $signed(
      {{(CORR_SUM_W - HIGH_PART_W) {prod_qc_high_reg[HIGH_PART_W-1]}}, prod_qc_high_reg}
  );
  wire signed [CORR_SUM_W-1:0] prod_is_low_wide = $signed(
      {{(CORR_SUM_W - LOW_PART_W) {prod_is_low_reg[LOW_PART_W-1]}}, prod_is_low_reg}
  );
  wire signed [CORR_SUM_W-1:0] prod_is_high_wide = $signed(
      {{(CORR_SUM_W - HIGH_PART_W) {prod_is_high_reg[HIGH_PART_W-1]}}, prod_is_high_reg}
  );

  // Subtract each partial product as its complement plus one
  wire [CORR_SUM_W-1:0] corr_i_full;
  wire [CORR_SUM_W-1:0] corr_q_full;

  bw_sum #(
      .WIDTH(CORR_SUM_W),
      .TERMS(5)
  ) u_corr_i_sum (
      .terms({
        prod_ic_high_wide <<< BYTE_W,
        prod_ic_low_wide,
        prod_qs_high_wide <<< BYTE_W,
        prod_qs_low_wide,
        CORR_ROUND
      }),
      .sum(corr_i_full)
  );

  bw_sum #(
      .WIDTH(CORR_SUM_W),
      .TERMS(5)
  ) u_corr_q_sum (
      .terms({
        prod_qc_high_wide <<< BYTE_W,
        prod_qc_low_wide,
        ~(prod_is_high_wide <<< BYTE_W),
        ~prod_is_low_wide,
        CORR_ROUND_DIFF
      }),
      .sum(corr_q_full)
  );

  always @(posedge clk) begin
    corr_i_reg <= $signed(corr_i_full[CORR_SUM_W-1:15]);
    corr_q_reg <= $signed(corr_q_full[CORR_SUM_W-1:15]);
  end

  assign corr_i = corr_i_reg;
  assign corr_q = corr_q_reg;

endmodule
