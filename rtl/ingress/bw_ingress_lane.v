// Ingress lane

`include "bw_defs.vh"

module bw_ingress_lane #(
    parameter LOG2N_MAX = 12
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          s_lane_tvalid,
    input  wire        [           31:0] s_lane_tdata,
    input  wire                          sample_valid,
    input  wire                          stat_enable,
    input  wire                          stat_first,
    input  wire                          second_half,
    input  wire        [            3:0] dc_shift,
    input  wire        [`BW_LOG2N_W-1:0] cfg_log2n,
    input  wire signed [           15:0] nco_cos,
    input  wire signed [           15:0] nco_sin,
    input  wire signed [           15:0] cancel_cos,
    input  wire signed [           15:0] cancel_sin,
    input  wire signed [           15:0] nco_cos_cross,
    input  wire signed [           15:0] nco_sin_cross,
    input  wire signed [           15:0] cancel_cos_cross,
    input  wire signed [           15:0] cancel_sin_cross,
    input  wire                          amp_load,
    input  wire                          out_valid,
    input  wire                          snapshot,
    input  wire                          lag_snapshot,
    input  wire                          estimate_write,
    input  wire                          amp_clear,
    output wire        [           31:0] m_data,
    output wire                          flag_dropout,
    output wire                          flag_saturation,
    output wire                          period_bad,
    output wire        [ LOG2N_MAX+11:0] hold_sum_i,
    output wire        [ LOG2N_MAX+11:0] hold_sum_q,
    output wire        [ LOG2N_MAX+23:0] hold_power,
    output wire        [    LOG2N_MAX:0] hold_sat,
    output wire        [    LOG2N_MAX:0] hold_drop,
    output wire        [           15:0] hold_z1_i,
    output wire        [           15:0] hold_z1_q,
    output wire        [           15:0] hold_z2_i,
    output wire        [           15:0] hold_z2_q,
    output wire        [            3:0] hold_shift,
    output wire        [           16:0] amp_i,
    output wire        [           16:0] amp_q,
    output wire        [           36:0] hold_lag_i,
    output wire        [           36:0] hold_lag_q,
    output wire        [           36:0] hold_lag16_i,
    output wire        [           36:0] hold_lag16_q
);

  localparam ADC_W = `BW_ADC_W;
  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam CORR_W = 18;
  localparam AMP_W = 17;
  localparam CANCEL_W = 19;
  localparam Y_DELAY = 5;
  localparam DROP_DELAY = 6;

  localparam signed [ADC_W-1:0] CODE_MIN = -(1 <<< (ADC_W - 1));
  localparam signed [ADC_W-1:0] CODE_MAX = (1 <<< (ADC_W - 1)) - 1;

  // Input register
  reg        tvalid_reg;
  reg [31:0] tdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      tvalid_reg <= 1'b0;
    end else begin
      tvalid_reg <= s_lane_tvalid;
    end
    tdata_reg <= s_lane_tdata;
  end

  // Decode the codes
  wire signed [ADC_W-1:0] code_i = $signed(tdata_reg[ADC_W-1:0]);
  wire signed [ADC_W-1:0] code_q = $signed(tdata_reg[16+ADC_W-1:16]);
  wire dropped = !tvalid_reg;
  wire saturated = tvalid_reg &&
      (code_i == CODE_MIN || code_i == CODE_MAX || code_q == CODE_MIN || code_q == CODE_MAX);
  wire signed [SAMPLE_W-1:0] x_i = $signed({code_i, 4'b0000});
  wire signed [SAMPLE_W-1:0] x_q = $signed({code_q, 4'b0000});
  wire dc_track = sample_valid && !dropped && !saturated;

  // Period statistics
  wire drop_d1;
  wire period_enable;
  wire period_first;

  bw_ingress_stats #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_stats (
      .clk            (clk),
      .rst            (rst),
      .code_i         (code_i),
      .code_q         (code_q),
      .dropped        (dropped),
      .saturated      (saturated),
      .stat_enable    (stat_enable),
      .stat_first     (stat_first),
      .snapshot       (snapshot),
      .drop_delayed   (drop_d1),
      .period_enable  (period_enable),
      .period_first   (period_first),
      .flag_dropout   (flag_dropout),
      .flag_saturation(flag_saturation),
      .period_bad     (period_bad),
      .hold_sum_i     (hold_sum_i),
      .hold_sum_q     (hold_sum_q),
      .hold_power     (hold_power),
      .hold_sat       (hold_sat),
      .hold_drop      (hold_drop)
  );

  // DC removal
  wire signed [SAMPLE_W-1:0] y_i;
  wire signed [SAMPLE_W-1:0] y_q;

  bw_ingress_dc u_dc (
      .clk     (clk),
      .rst     (rst),
      .x_i     (x_i),
      .x_q     (x_q),
      .dc_shift(dc_shift),
      .track   (dc_track),
      .drop    (drop_d1),
      .y_i     (y_i),
      .y_q     (y_q)
  );

  // Lag products for the coarse frequency
  bw_ingress_lag u_lag (
      .clk          (clk),
      .rst          (rst),
      .sample_good  (!dropped && !saturated),
      .y_i          (y_i),
      .y_q          (y_q),
      .period_enable(period_enable),
      .period_first (period_first),
      .snapshot     (lag_snapshot),
      .hold_lag_i   (hold_lag_i),
      .hold_lag_q   (hold_lag_q),
      .hold_lag16_i (hold_lag16_i),
      .hold_lag16_q (hold_lag16_q)
  );

  // Tone estimate
  wire signed [CORR_W-1:0] corr_i;
  wire signed [CORR_W-1:0] corr_q;
  wire signed [ AMP_W-1:0] est_i;
  wire signed [ AMP_W-1:0] est_q;

  bw_ingress_correlate u_correlate (
      .clk          (clk),
      .y_i          (y_i),
      .y_q          (y_q),
      .nco_cos      (nco_cos),
      .nco_sin      (nco_sin),
      .nco_cos_cross(nco_cos_cross),
      .nco_sin_cross(nco_sin_cross),
      .corr_i       (corr_i),
      .corr_q       (corr_q)
  );

  bw_ingress_estimate #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_estimate (
      .clk           (clk),
      .rst           (rst),
      .cfg_log2n     (cfg_log2n),
      .second_half   (second_half),
      .period_enable (period_enable),
      .period_first  (period_first),
      .corr_i        (corr_i),
      .corr_q        (corr_q),
      .estimate_write(estimate_write),
      .est_i         (est_i),
      .est_q         (est_q),
      .hold_z1_i     (hold_z1_i),
      .hold_z1_q     (hold_z1_q),
      .hold_z2_i     (hold_z2_i),
      .hold_z2_q     (hold_z2_q),
      .hold_shift    (hold_shift)
  );

  // Tone cancel term
  wire signed [CANCEL_W-1:0] cancel_i;
  wire signed [CANCEL_W-1:0] cancel_q;

  bw_ingress_cancel u_cancel (
      .clk             (clk),
      .rst             (rst),
      .est_i           (est_i),
      .est_q           (est_q),
      .estimate_write  (estimate_write),
      .period_bad      (period_bad),
      .amp_clear       (amp_clear),
      .amp_load        (amp_load),
      .cancel_cos      (cancel_cos),
      .cancel_sin      (cancel_sin),
      .cancel_cos_cross(cancel_cos_cross),
      .cancel_sin_cross(cancel_sin_cross),
      .amp_i           (amp_i),
      .amp_q           (amp_q),
      .cancel_i        (cancel_i),
      .cancel_q        (cancel_q)
  );

  // Delay the samples to the subtraction
  reg [2*SAMPLE_W-1:0] y_delay_reg[0:Y_DELAY-1];
  reg [DROP_DELAY-1:0] drop_delay_reg;
  integer stage;

  always @(posedge clk) begin
    y_delay_reg[0] <= {y_q, y_i};
    for (stage = 1; stage < Y_DELAY; stage = stage + 1) begin
      y_delay_reg[stage] <= y_delay_reg[stage-1];
    end
    drop_delay_reg <= {drop_delay_reg[DROP_DELAY-2:0], drop_d1};
  end

  // Subtract and saturate
  wire signed [SAMPLE_W-1:0] late_i = $signed(y_delay_reg[Y_DELAY-1][SAMPLE_W-1:0]);
  wire signed [SAMPLE_W-1:0] late_q = $signed(y_delay_reg[Y_DELAY-1][2*SAMPLE_W-1:SAMPLE_W]);
  wire signed [CANCEL_W:0] out_i_full = $signed(
      {{(CANCEL_W + 1 - SAMPLE_W) {late_i[SAMPLE_W-1]}}, late_i}
  ) - $signed(
      {cancel_i[CANCEL_W-1], cancel_i}
  );
  wire signed [CANCEL_W:0] out_q_full = $signed(
      {{(CANCEL_W + 1 - SAMPLE_W) {late_q[SAMPLE_W-1]}}, late_q}
  ) - $signed(
      {cancel_q[CANCEL_W-1], cancel_q}
  );
  wire signed [SAMPLE_W-1:0] out_i_sat;
  wire signed [SAMPLE_W-1:0] out_q_sat;

  bw_ingress_sat #(
      .IN_W (CANCEL_W + 1),
      .OUT_W(SAMPLE_W)
  ) u_sat_out_i (
      .in_value (out_i_full),
      .out_value(out_i_sat)
  );

  bw_ingress_sat #(
      .IN_W (CANCEL_W + 1),
      .OUT_W(SAMPLE_W)
  ) u_sat_out_q (
      .in_value (out_q_full),
      .out_value(out_q_sat)
  );

  reg [2*SAMPLE_W-1:0] out_reg;

  always @(posedge clk) begin
    if (rst || !out_valid || drop_delay_reg[DROP_DELAY-1]) begin
      out_reg <= {2 * SAMPLE_W{1'b0}};
    end else begin
      out_reg <= {out_q_sat, out_i_sat};
    end
  end

  assign m_data = out_reg;

endmodule
