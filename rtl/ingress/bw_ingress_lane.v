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
    output wire        [           16:0] amp_q
);

  localparam ADC_W = `BW_ADC_W;
  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam DC_W = 32;
  localparam DC_PARTS = 4;
  localparam DC_PART_W = DC_W / DC_PARTS;
  localparam SUM_W = ADC_W + LOG2N_MAX;
  localparam POW_W = 2 * ADC_W + LOG2N_MAX;
  localparam COUNT_W = LOG2N_MAX + 1;
  localparam SQ_W = 2 * ADC_W;
  localparam CORR_W = 18;
  localparam Z_W = CORR_W + LOG2N_MAX - 1;
  localparam AMP_W = 17;
  localparam CANCEL_W = 19;
  localparam BYTE_W = 8;
  localparam LOW_PART_W = SAMPLE_W + BYTE_W + 1;
  localparam HIGH_PART_W = SAMPLE_W + BYTE_W;
  localparam CORR_SUM_W = 2 * SAMPLE_W + 1;
  localparam CANCEL_LOW_W = AMP_W + BYTE_W + 1;
  localparam CANCEL_HIGH_W = AMP_W + BYTE_W;
  localparam CANCEL_SUM_W = AMP_W + 17;

  localparam [CORR_SUM_W-1:0] CORR_ROUND = 1 << 14;
  localparam [CANCEL_SUM_W-1:0] CANCEL_ROUND = 1 << 14;

  // Rounding constant with the two ones that complete the complements
  localparam [CORR_SUM_W-1:0] CORR_ROUND_DIFF = (1 << 14) + 2;
  localparam [CANCEL_SUM_W-1:0] CANCEL_ROUND_DIFF = (1 << 14) + 2;
  localparam NORM_W = 16;
  localparam Y_DELAY = 5;
  localparam DROP_DELAY = 6;

  localparam [4:0] NORM_BIAS = NORM_W - 2;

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

  // Input term and decoded shift of the DC tracker
  reg signed [DC_W-1:0] term_i_reg;
  reg signed [DC_W-1:0] term_q_reg;
  reg signed [SAMPLE_W-1:0] x_i_reg;
  reg signed [SAMPLE_W-1:0] x_q_reg;
  reg [15:1] decay_select_i_reg[0:DC_PARTS-1];
  reg [15:1] decay_select_q_reg[0:DC_PARTS-1];
  reg dc_clear_reg;
  reg dc_track_reg;

  wire [4:0] dc_up_shift = 5'd16 - {1'b0, dc_shift};
  wire signed [DC_W-1:0] x_i_wide = $signed({{(DC_W - SAMPLE_W) {x_i[SAMPLE_W-1]}}, x_i});
  wire signed [DC_W-1:0] x_q_wide = $signed({{(DC_W - SAMPLE_W) {x_q[SAMPLE_W-1]}}, x_q});
  wire [15:1] decay_decoded = 15'd1 << (dc_shift - 4'd1);

  integer part;

  always @(posedge clk) begin
    term_i_reg <= x_i_wide <<< dc_up_shift;
    term_q_reg <= x_q_wide <<< dc_up_shift;
    x_i_reg <= x_i;
    x_q_reg <= x_q;
    for (part = 0; part < DC_PARTS; part = part + 1) begin
      decay_select_i_reg[part] <= decay_decoded;
      decay_select_q_reg[part] <= decay_decoded;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dc_clear_reg <= 1'b0;
      dc_track_reg <= 1'b0;
    end else begin
      dc_clear_reg <= dc_shift == 4'd0;
      dc_track_reg <= sample_valid && !dropped && !saturated;
    end
  end

  // DC tracking, one clock after the sample, with one copy of the decoded
  // shift for each byte of the decay
  reg signed [DC_W-1:0] dc_i_reg;
  reg signed [DC_W-1:0] dc_q_reg;
  reg signed [DC_W-1:0] decay_i;
  reg signed [DC_W-1:0] decay_q;
  reg signed [DC_W-1:0] shifted_i;
  reg signed [DC_W-1:0] shifted_q;
  integer shift;
  integer byte_index;

  always @(*) begin
    decay_i = {DC_W{1'b0}};
    decay_q = {DC_W{1'b0}};
    for (shift = 1; shift < 16; shift = shift + 1) begin
      shifted_i = dc_i_reg >>> shift;
      shifted_q = dc_q_reg >>> shift;
      for (byte_index = 0; byte_index < DC_PARTS; byte_index = byte_index + 1) begin
        if (decay_select_i_reg[byte_index][shift]) begin
          decay_i[byte_index*DC_PART_W+:DC_PART_W] = decay_i[byte_index*DC_PART_W+:DC_PART_W] |
              shifted_i[byte_index*DC_PART_W+:DC_PART_W];
        end
        if (decay_select_q_reg[byte_index][shift]) begin
          decay_q[byte_index*DC_PART_W+:DC_PART_W] = decay_q[byte_index*DC_PART_W+:DC_PART_W] |
              shifted_q[byte_index*DC_PART_W+:DC_PART_W];
        end
      end
    end
  end

  // Subtract the decay as its complement plus one
  wire [DC_W-1:0] dc_i_sum;
  wire [DC_W-1:0] dc_q_sum;

  bw_ingress_sum #(
      .WIDTH(DC_W),
      .TERMS(4)
  ) u_dc_i_sum (
      .terms({dc_i_reg, ~decay_i, term_i_reg, {{(DC_W - 1) {1'b0}}, 1'b1}}),
      .sum  (dc_i_sum)
  );

  bw_ingress_sum #(
      .WIDTH(DC_W),
      .TERMS(4)
  ) u_dc_q_sum (
      .terms({dc_q_reg, ~decay_q, term_q_reg, {{(DC_W - 1) {1'b0}}, 1'b1}}),
      .sum  (dc_q_sum)
  );

  wire signed [DC_W-1:0] dc_i_next = $signed(dc_i_sum);
  wire signed [DC_W-1:0] dc_q_next = $signed(dc_q_sum);

  always @(posedge clk) begin
    if (rst || dc_clear_reg) begin
      dc_i_reg <= {DC_W{1'b0}};
      dc_q_reg <= {DC_W{1'b0}};
    end else if (dc_track_reg) begin
      dc_i_reg <= dc_i_next;
      dc_q_reg <= dc_q_next;
    end
  end

  // Remove the rounded DC
  wire signed [SAMPLE_W:0] dc_i_round = $signed(
      {dc_i_reg[DC_W-1], dc_i_reg[DC_W-1:16]}
  ) + $signed(
      {{SAMPLE_W{1'b0}}, dc_i_reg[15]}
  );
  wire signed [SAMPLE_W:0] dc_q_round = $signed(
      {dc_q_reg[DC_W-1], dc_q_reg[DC_W-1:16]}
  ) + $signed(
      {{SAMPLE_W{1'b0}}, dc_q_reg[15]}
  );
  wire signed [SAMPLE_W+1:0] y_i_full = $signed(
      {{2{x_i_reg[SAMPLE_W-1]}}, x_i_reg}
  ) - $signed(
      {dc_i_round[SAMPLE_W], dc_i_round}
  );
  wire signed [SAMPLE_W+1:0] y_q_full = $signed(
      {{2{x_q_reg[SAMPLE_W-1]}}, x_q_reg}
  ) - $signed(
      {dc_q_round[SAMPLE_W], dc_q_round}
  );
  wire signed [SAMPLE_W-1:0] y_i_sat;
  wire signed [SAMPLE_W-1:0] y_q_sat;

  bw_ingress_sat #(
      .IN_W (SAMPLE_W + 2),
      .OUT_W(SAMPLE_W)
  ) u_sat_y_i (
      .in_value (y_i_full),
      .out_value(y_i_sat)
  );

  bw_ingress_sat #(
      .IN_W (SAMPLE_W + 2),
      .OUT_W(SAMPLE_W)
  ) u_sat_y_q (
      .in_value (y_q_full),
      .out_value(y_q_sat)
  );

  // Stage 1
  reg signed [   ADC_W-1:0] stat_i_reg;
  reg signed [   ADC_W-1:0] stat_q_reg;
  reg                       sat_d1_reg;
  reg                       drop_d1_reg;
  reg                       enable_d1_reg;
  reg                       first_d1_reg;
  reg                       half_d1_reg;
  reg                       flag_drop_reg;
  reg                       flag_sat_reg;

  always @(posedge clk) begin
    stat_i_reg <= dropped ? $signed({ADC_W{1'b0}}) : code_i;
    stat_q_reg <= dropped ? $signed({ADC_W{1'b0}}) : code_q;
    sat_d1_reg <= saturated;
    drop_d1_reg <= dropped;
    half_d1_reg <= second_half;
  end

  always @(posedge clk) begin
    if (rst) begin
      enable_d1_reg <= 1'b0;
      first_d1_reg  <= 1'b0;
      flag_drop_reg <= 1'b0;
      flag_sat_reg  <= 1'b0;
    end else begin
      enable_d1_reg <= stat_enable;
      first_d1_reg  <= stat_first;
      if (stat_first) begin
        flag_drop_reg <= dropped;
        flag_sat_reg  <= saturated;
      end else if (stat_enable) begin
        flag_drop_reg <= flag_drop_reg | dropped;
        flag_sat_reg  <= flag_sat_reg | saturated;
      end
    end
  end

  assign flag_dropout    = flag_drop_reg;
  assign flag_saturation = flag_sat_reg;

  // DC-free sample
  reg signed [SAMPLE_W-1:0] y_i_reg;
  reg signed [SAMPLE_W-1:0] y_q_reg;

  always @(posedge clk) begin
    y_i_reg <= drop_d1_reg ? $signed({SAMPLE_W{1'b0}}) : y_i_sat;
    y_q_reg <= drop_d1_reg ? $signed({SAMPLE_W{1'b0}}) : y_q_sat;
  end

  // Stage 2, squares of the codes
  reg         [   SQ_W-1:0] square_reg;
  reg signed  [  ADC_W-1:0] stat_i_d2_reg;
  reg signed  [  ADC_W-1:0] stat_q_d2_reg;
  reg                       sat_d2_reg;
  reg                       drop_d2_reg;
  reg                       enable_d2_reg;
  reg                       first_d2_reg;
  reg                       enable_d2_power_reg;
  reg                       first_d2_power_reg;
  reg                       enable_d2_count_reg;
  reg                       first_d2_count_reg;

  wire signed [2*ADC_W-1:0] square_i = stat_i_reg * stat_i_reg;
  wire signed [2*ADC_W-1:0] square_q = stat_q_reg * stat_q_reg;

  always @(posedge clk) begin
    square_reg    <= square_i[SQ_W-1:0] + square_q[SQ_W-1:0];
    stat_i_d2_reg <= stat_i_reg;
    stat_q_d2_reg <= stat_q_reg;
    sat_d2_reg    <= sat_d1_reg;
    drop_d2_reg   <= drop_d1_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      enable_d2_reg       <= 1'b0;
      first_d2_reg        <= 1'b0;
      enable_d2_power_reg <= 1'b0;
      first_d2_power_reg  <= 1'b0;
      enable_d2_count_reg <= 1'b0;
      first_d2_count_reg  <= 1'b0;
    end else begin
      enable_d2_reg       <= enable_d1_reg;
      first_d2_reg        <= first_d1_reg;
      enable_d2_power_reg <= enable_d1_reg;
      first_d2_power_reg  <= first_d1_reg;
      enable_d2_count_reg <= enable_d1_reg;
      first_d2_count_reg  <= first_d1_reg;
    end
  end

  // Period accumulators
  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;
  reg [POW_W-1:0] power_reg;
  reg [COUNT_W-1:0] sat_count_reg;
  reg [COUNT_W-1:0] drop_count_reg;

  wire signed [SUM_W-1:0] term_i = $signed(
      {{(SUM_W - ADC_W) {stat_i_d2_reg[ADC_W-1]}}, stat_i_d2_reg}
  );
  wire signed [SUM_W-1:0] term_q = $signed(
      {{(SUM_W - ADC_W) {stat_q_d2_reg[ADC_W-1]}}, stat_q_d2_reg}
  );
  wire [POW_W-1:0] term_power = {{(POW_W - SQ_W) {1'b0}}, square_reg};
  wire [COUNT_W-1:0] term_sat = {{(COUNT_W - 1) {1'b0}}, sat_d2_reg};
  wire [COUNT_W-1:0] term_drop = {{(COUNT_W - 1) {1'b0}}, drop_d2_reg};

  always @(posedge clk) begin
    if (first_d2_reg) begin
      sum_i_reg <= term_i;
      sum_q_reg <= term_q;
    end else if (enable_d2_reg) begin
      sum_i_reg <= sum_i_reg + term_i;
      sum_q_reg <= sum_q_reg + term_q;
    end
  end

  wire [POW_W-1:0] power_next;

  bw_ingress_sum #(
      .WIDTH(POW_W),
      .TERMS(2)
  ) u_power_sum (
      .terms({power_reg, term_power}),
      .sum  (power_next)
  );

  always @(posedge clk) begin
    if (first_d2_power_reg) begin
      power_reg <= term_power;
    end else if (enable_d2_power_reg) begin
      power_reg <= power_next;
    end
  end

  always @(posedge clk) begin
    if (first_d2_count_reg) begin
      sat_count_reg  <= term_sat;
      drop_count_reg <= term_drop;
    end else if (enable_d2_count_reg) begin
      sat_count_reg  <= sat_count_reg + term_sat;
      drop_count_reg <= drop_count_reg + term_drop;
    end
  end

  // Hold the period for the shared sequence
  reg [  SUM_W-1:0] hold_sum_i_reg;
  reg [  SUM_W-1:0] hold_sum_q_reg;
  reg [  POW_W-1:0] hold_power_reg;
  reg [COUNT_W-1:0] hold_sat_reg;
  reg [COUNT_W-1:0] hold_drop_reg;

  always @(posedge clk) begin
    if (snapshot) begin
      hold_sum_i_reg <= $unsigned(sum_i_reg);
      hold_sum_q_reg <= $unsigned(sum_q_reg);
      hold_power_reg <= power_reg;
      hold_sat_reg   <= sat_count_reg;
      hold_drop_reg  <= drop_count_reg;
    end
  end

  assign hold_sum_i = hold_sum_i_reg;
  assign hold_sum_q = hold_sum_q_reg;
  assign hold_power = hold_power_reg;
  assign hold_sat   = hold_sat_reg;
  assign hold_drop  = hold_drop_reg;

  // Correlate with the NCO, in partial products of its two bytes
  reg signed [LOW_PART_W-1:0] prod_ic_low_reg;
  reg signed [LOW_PART_W-1:0] prod_qs_low_reg;
  reg signed [LOW_PART_W-1:0] prod_qc_low_reg;
  reg signed [LOW_PART_W-1:0] prod_is_low_reg;
  reg signed [HIGH_PART_W-1:0] prod_ic_high_reg;
  reg signed [HIGH_PART_W-1:0] prod_qs_high_reg;
  reg signed [HIGH_PART_W-1:0] prod_qc_high_reg;
  reg signed [HIGH_PART_W-1:0] prod_is_high_reg;
  reg half_d2_reg;
  reg half_d3_reg;

  wire signed [SAMPLE_W-1:0] nco_cos_low = $signed({{(SAMPLE_W - BYTE_W) {1'b0}}, nco_cos[BYTE_W-1:0]});
  wire signed [SAMPLE_W-1:0] nco_sin_low = $signed({{(SAMPLE_W - BYTE_W) {1'b0}}, nco_sin[BYTE_W-1:0]});
  wire signed [SAMPLE_W-1:0] nco_cos_high = $signed(
      {{(SAMPLE_W - BYTE_W) {nco_cos[2*BYTE_W-1]}}, nco_cos[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [SAMPLE_W-1:0] nco_sin_high = $signed(
      {{(SAMPLE_W - BYTE_W) {nco_sin[2*BYTE_W-1]}}, nco_sin[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [SAMPLE_W-1:0] nco_cos_cross_low = $signed({{(SAMPLE_W - BYTE_W) {1'b0}}, nco_cos_cross[BYTE_W-1:0]});
  wire signed [SAMPLE_W-1:0] nco_sin_cross_low = $signed({{(SAMPLE_W - BYTE_W) {1'b0}}, nco_sin_cross[BYTE_W-1:0]});
  wire signed [SAMPLE_W-1:0] nco_cos_cross_high = $signed(
      {{(SAMPLE_W - BYTE_W) {nco_cos_cross[2*BYTE_W-1]}}, nco_cos_cross[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [SAMPLE_W-1:0] nco_sin_cross_high = $signed(
      {{(SAMPLE_W - BYTE_W) {nco_sin_cross[2*BYTE_W-1]}}, nco_sin_cross[2*BYTE_W-1:BYTE_W]}
  );

  always @(posedge clk) begin
    prod_ic_low_reg  <= y_i_reg * nco_cos_low;
    prod_qs_low_reg  <= y_q_reg * nco_sin_low;
    prod_qc_low_reg  <= y_q_reg * nco_cos_cross_low;
    prod_is_low_reg  <= y_i_reg * nco_sin_cross_low;
    prod_ic_high_reg <= y_i_reg * nco_cos_high;
    prod_qs_high_reg <= y_q_reg * nco_sin_high;
    prod_qc_high_reg <= y_q_reg * nco_cos_cross_high;
    prod_is_high_reg <= y_i_reg * nco_sin_cross_high;
    half_d2_reg      <= half_d1_reg;
    half_d3_reg      <= half_d2_reg;
  end

  // Add the partial products and round the correlation terms
  reg signed [CORR_W-1:0] corr_i_reg;
  reg signed [CORR_W-1:0] corr_q_reg;
  reg enable_d3_reg;
  reg first_d3_reg;

  wire signed [CORR_SUM_W-1:0] prod_ic_low_wide = $signed({{(CORR_SUM_W - LOW_PART_W) {prod_ic_low_reg[LOW_PART_W-1]}}, prod_ic_low_reg});
  wire signed [CORR_SUM_W-1:0] prod_ic_high_wide = $signed({{(CORR_SUM_W - HIGH_PART_W) {prod_ic_high_reg[HIGH_PART_W-1]}}, prod_ic_high_reg});
  wire signed [CORR_SUM_W-1:0] prod_qs_low_wide = $signed({{(CORR_SUM_W - LOW_PART_W) {prod_qs_low_reg[LOW_PART_W-1]}}, prod_qs_low_reg});
  wire signed [CORR_SUM_W-1:0] prod_qs_high_wide = $signed({{(CORR_SUM_W - HIGH_PART_W) {prod_qs_high_reg[HIGH_PART_W-1]}}, prod_qs_high_reg});
  wire signed [CORR_SUM_W-1:0] prod_qc_low_wide = $signed({{(CORR_SUM_W - LOW_PART_W) {prod_qc_low_reg[LOW_PART_W-1]}}, prod_qc_low_reg});
  wire signed [CORR_SUM_W-1:0] prod_qc_high_wide = $signed({{(CORR_SUM_W - HIGH_PART_W) {prod_qc_high_reg[HIGH_PART_W-1]}}, prod_qc_high_reg});
  wire signed [CORR_SUM_W-1:0] prod_is_low_wide = $signed({{(CORR_SUM_W - LOW_PART_W) {prod_is_low_reg[LOW_PART_W-1]}}, prod_is_low_reg});
  wire signed [CORR_SUM_W-1:0] prod_is_high_wide = $signed({{(CORR_SUM_W - HIGH_PART_W) {prod_is_high_reg[HIGH_PART_W-1]}}, prod_is_high_reg});
  // Subtract each partial product as its complement plus one
  wire [CORR_SUM_W-1:0] corr_i_full;
  wire [CORR_SUM_W-1:0] corr_q_full;

  bw_ingress_sum #(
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

  bw_ingress_sum #(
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
    corr_i_reg  <= $signed(corr_i_full[CORR_SUM_W-1:15]);
    corr_q_reg  <= $signed(corr_q_full[CORR_SUM_W-1:15]);
  end

  always @(posedge clk) begin
    if (rst) begin
      enable_d3_reg <= 1'b0;
      first_d3_reg  <= 1'b0;
    end else begin
      enable_d3_reg <= enable_d2_reg;
      first_d3_reg  <= first_d2_reg;
    end
  end

  // Decode the half-sum controls, one copy for each component
  reg [1:0] z1_load_reg;
  reg [1:0] z1_clear_reg;
  reg [1:0] z1_add_reg;
  reg [1:0] z2_load_reg;
  reg [1:0] z2_clear_reg;
  reg [1:0] z2_add_reg;

  always @(posedge clk) begin
    if (rst) begin
      z1_load_reg  <= 2'b00;
      z1_clear_reg <= 2'b00;
      z1_add_reg   <= 2'b00;
      z2_load_reg  <= 2'b00;
      z2_clear_reg <= 2'b00;
      z2_add_reg   <= 2'b00;
    end else begin
      z1_load_reg  <= {2{first_d3_reg && !half_d3_reg}};
      z1_clear_reg <= {2{first_d3_reg && half_d3_reg}};
      z1_add_reg   <= {2{!first_d3_reg && enable_d3_reg && !half_d3_reg}};
      z2_load_reg  <= {2{first_d3_reg && half_d3_reg}};
      z2_clear_reg <= {2{first_d3_reg && !half_d3_reg}};
      z2_add_reg   <= {2{!first_d3_reg && enable_d3_reg && half_d3_reg}};
    end
  end

  // Half-period sums
  reg signed [Z_W-1:0] z1_i_reg;
  reg signed [Z_W-1:0] z1_q_reg;
  reg signed [Z_W-1:0] z2_i_reg;
  reg signed [Z_W-1:0] z2_q_reg;

  wire signed [Z_W-1:0] corr_i_wide = $signed(
      {{(Z_W - CORR_W) {corr_i_reg[CORR_W-1]}}, corr_i_reg}
  );
  wire signed [Z_W-1:0] corr_q_wide = $signed(
      {{(Z_W - CORR_W) {corr_q_reg[CORR_W-1]}}, corr_q_reg}
  );

  always @(posedge clk) begin
    if (z1_clear_reg[0]) begin
      z1_i_reg <= {Z_W{1'b0}};
    end else if (z1_load_reg[0]) begin
      z1_i_reg <= corr_i_wide;
    end else if (z1_add_reg[0]) begin
      z1_i_reg <= z1_i_reg + corr_i_wide;
    end
    if (z1_clear_reg[1]) begin
      z1_q_reg <= {Z_W{1'b0}};
    end else if (z1_load_reg[1]) begin
      z1_q_reg <= corr_q_wide;
    end else if (z1_add_reg[1]) begin
      z1_q_reg <= z1_q_reg + corr_q_wide;
    end
    if (z2_clear_reg[0]) begin
      z2_i_reg <= {Z_W{1'b0}};
    end else if (z2_load_reg[0]) begin
      z2_i_reg <= corr_i_wide;
    end else if (z2_add_reg[0]) begin
      z2_i_reg <= z2_i_reg + corr_i_wide;
    end
    if (z2_clear_reg[1]) begin
      z2_q_reg <= {Z_W{1'b0}};
    end else if (z2_load_reg[1]) begin
      z2_q_reg <= corr_q_wide;
    end else if (z2_add_reg[1]) begin
      z2_q_reg <= z2_q_reg + corr_q_wide;
    end
  end

  // New amplitude estimate
  wire signed [Z_W:0] z_sum_i = z1_i_reg + z2_i_reg;
  wire signed [Z_W:0] z_sum_q = z1_q_reg + z2_q_reg;
  wire signed [Z_W:0] est_i_1k = (z_sum_i + 512) >>> 10;
  wire signed [Z_W:0] est_q_1k = (z_sum_q + 512) >>> 10;
  wire signed [Z_W:0] est_i_2k = (z_sum_i + 1024) >>> 11;
  wire signed [Z_W:0] est_q_2k = (z_sum_q + 1024) >>> 11;
  wire signed [Z_W:0] est_i_4k = (z_sum_i + 2048) >>> 12;
  wire signed [Z_W:0] est_q_4k = (z_sum_q + 2048) >>> 12;
  reg signed  [Z_W:0] est_i_full;
  reg signed  [Z_W:0] est_q_full;

  always @(*) begin
    case (cfg_log2n)
      `BW_LOG2N_1K: begin
        est_i_full = est_i_1k;
        est_q_full = est_q_1k;
      end
      `BW_LOG2N_2K: begin
        est_i_full = est_i_2k;
        est_q_full = est_q_2k;
      end
      default: begin
        est_i_full = est_i_4k;
        est_q_full = est_q_4k;
      end
    endcase
  end

  wire signed [AMP_W-1:0] est_i;
  wire signed [AMP_W-1:0] est_q;

  bw_ingress_sat #(
      .IN_W (Z_W + 1),
      .OUT_W(AMP_W)
  ) u_sat_est_i (
      .in_value (est_i_full),
      .out_value(est_i)
  );

  bw_ingress_sat #(
      .IN_W (Z_W + 1),
      .OUT_W(AMP_W)
  ) u_sat_est_q (
      .in_value (est_q_full),
      .out_value(est_q)
  );

  // Normalize the half sums for the drift
  wire    [Z_W-2:0] mag_z1_i = z1_i_reg[Z_W-2:0] ^ {(Z_W - 1) {z1_i_reg[Z_W-1]}};
  wire    [Z_W-2:0] mag_z1_q = z1_q_reg[Z_W-2:0] ^ {(Z_W - 1) {z1_q_reg[Z_W-1]}};
  wire    [Z_W-2:0] mag_z2_i = z2_i_reg[Z_W-2:0] ^ {(Z_W - 1) {z2_i_reg[Z_W-1]}};
  wire    [Z_W-2:0] mag_z2_q = z2_q_reg[Z_W-2:0] ^ {(Z_W - 1) {z2_q_reg[Z_W-1]}};
  wire    [Z_W-2:0] mag_all = mag_z1_i | mag_z1_q | mag_z2_i | mag_z2_q;
  reg     [    4:0] norm_shift;
  integer           bit_index;

  always @(*) begin
    norm_shift = 5'd0;
    for (bit_index = NORM_W - 1; bit_index < Z_W - 1; bit_index = bit_index + 1) begin
      if (mag_all[bit_index]) begin
        norm_shift = bit_index[4:0] - NORM_BIAS;
      end
    end
  end

  wire signed [   Z_W-1:0] norm_z1_i = z1_i_reg >>> norm_shift;
  wire signed [   Z_W-1:0] norm_z1_q = z1_q_reg >>> norm_shift;
  wire signed [   Z_W-1:0] norm_z2_i = z2_i_reg >>> norm_shift;
  wire signed [   Z_W-1:0] norm_z2_q = z2_q_reg >>> norm_shift;

  reg         [NORM_W-1:0] hold_z1_i_reg;
  reg         [NORM_W-1:0] hold_z1_q_reg;
  reg         [NORM_W-1:0] hold_z2_i_reg;
  reg         [NORM_W-1:0] hold_z2_q_reg;
  reg         [       3:0] hold_shift_reg;

  always @(posedge clk) begin
    if (estimate_write) begin
      hold_z1_i_reg  <= norm_z1_i[NORM_W-1:0];
      hold_z1_q_reg  <= norm_z1_q[NORM_W-1:0];
      hold_z2_i_reg  <= norm_z2_i[NORM_W-1:0];
      hold_z2_q_reg  <= norm_z2_q[NORM_W-1:0];
      hold_shift_reg <= norm_shift[3:0];
    end
  end

  assign hold_z1_i  = hold_z1_i_reg;
  assign hold_z1_q  = hold_z1_q_reg;
  assign hold_z2_i  = hold_z2_i_reg;
  assign hold_z2_q  = hold_z2_q_reg;
  assign hold_shift = hold_shift_reg;

  // Keep the flags of the last complete period
  reg flag_drop_hold_reg;
  reg flag_sat_hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      flag_drop_hold_reg <= 1'b0;
      flag_sat_hold_reg  <= 1'b0;
    end else if (snapshot) begin
      flag_drop_hold_reg <= drop_count_reg != {COUNT_W{1'b0}};
      flag_sat_hold_reg  <= sat_count_reg != {COUNT_W{1'b0}};
    end
  end

  assign period_bad = flag_drop_hold_reg || flag_sat_hold_reg;

  // Stored and active amplitudes
  reg signed [AMP_W-1:0] amp_i_reg;
  reg signed [AMP_W-1:0] amp_q_reg;

  // Keep one copy of the active amplitude for each partial product, because
  // the multipliers of the cancel term load a single register too heavily
  reg signed [AMP_W-1:0] active_i_reg[0:3];
  reg signed [AMP_W-1:0] active_q_reg[0:3];

  wire amp_write = estimate_write && !flag_drop_hold_reg && !flag_sat_hold_reg;

  always @(posedge clk) begin
    if (rst || amp_clear) begin
      amp_i_reg <= {AMP_W{1'b0}};
      amp_q_reg <= {AMP_W{1'b0}};
    end else if (amp_write) begin
      amp_i_reg <= est_i;
      amp_q_reg <= est_q;
    end
  end

  wire signed [AMP_W-1:0] load_i = amp_write ? est_i : amp_i_reg;
  wire signed [AMP_W-1:0] load_q = amp_write ? est_q : amp_q_reg;

  always @(posedge clk) begin
    for (part = 0; part < 4; part = part + 1) begin
      if (rst) begin
        active_i_reg[part] <= {AMP_W{1'b0}};
        active_q_reg[part] <= {AMP_W{1'b0}};
      end else if (amp_load) begin
        active_i_reg[part] <= load_i;
        active_q_reg[part] <= load_q;
      end
    end
  end

  assign amp_i = $unsigned(amp_i_reg);
  assign amp_q = $unsigned(amp_q_reg);

  // Cancel term, in partial products of the NCO bytes
  reg signed [CANCEL_LOW_W-1:0] cancel_ic_low_reg;
  reg signed [CANCEL_LOW_W-1:0] cancel_qs_low_reg;
  reg signed [CANCEL_LOW_W-1:0] cancel_is_low_reg;
  reg signed [CANCEL_LOW_W-1:0] cancel_qc_low_reg;
  reg signed [CANCEL_HIGH_W-1:0] cancel_ic_high_reg;
  reg signed [CANCEL_HIGH_W-1:0] cancel_qs_high_reg;
  reg signed [CANCEL_HIGH_W-1:0] cancel_is_high_reg;
  reg signed [CANCEL_HIGH_W-1:0] cancel_qc_high_reg;

  wire signed [AMP_W-1:0] cancel_cos_low = $signed({{(AMP_W - BYTE_W) {1'b0}}, cancel_cos[BYTE_W-1:0]});
  wire signed [AMP_W-1:0] cancel_sin_low = $signed({{(AMP_W - BYTE_W) {1'b0}}, cancel_sin[BYTE_W-1:0]});
  wire signed [AMP_W-1:0] cancel_cos_high = $signed(
      {{(AMP_W - BYTE_W) {cancel_cos[2*BYTE_W-1]}}, cancel_cos[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [AMP_W-1:0] cancel_sin_high = $signed(
      {{(AMP_W - BYTE_W) {cancel_sin[2*BYTE_W-1]}}, cancel_sin[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [AMP_W-1:0] cancel_cos_cross_low = $signed({{(AMP_W - BYTE_W) {1'b0}}, cancel_cos_cross[BYTE_W-1:0]});
  wire signed [AMP_W-1:0] cancel_sin_cross_low = $signed({{(AMP_W - BYTE_W) {1'b0}}, cancel_sin_cross[BYTE_W-1:0]});
  wire signed [AMP_W-1:0] cancel_cos_cross_high = $signed(
      {{(AMP_W - BYTE_W) {cancel_cos_cross[2*BYTE_W-1]}}, cancel_cos_cross[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [AMP_W-1:0] cancel_sin_cross_high = $signed(
      {{(AMP_W - BYTE_W) {cancel_sin_cross[2*BYTE_W-1]}}, cancel_sin_cross[2*BYTE_W-1:BYTE_W]}
  );

  always @(posedge clk) begin
    cancel_ic_low_reg  <= active_i_reg[0] * cancel_cos_low;
    cancel_ic_high_reg <= active_i_reg[1] * cancel_cos_high;
    cancel_is_low_reg  <= active_i_reg[2] * cancel_sin_cross_low;
    cancel_is_high_reg <= active_i_reg[3] * cancel_sin_cross_high;
    cancel_qc_low_reg  <= active_q_reg[0] * cancel_cos_cross_low;
    cancel_qc_high_reg <= active_q_reg[1] * cancel_cos_cross_high;
    cancel_qs_low_reg  <= active_q_reg[2] * cancel_sin_low;
    cancel_qs_high_reg <= active_q_reg[3] * cancel_sin_high;
  end

  // Add the partial products and round
  reg signed [CANCEL_W-1:0] cancel_i_reg;
  reg signed [CANCEL_W-1:0] cancel_q_reg;

  wire signed [CANCEL_SUM_W-1:0] cancel_ic_low_wide = $signed({{(CANCEL_SUM_W - CANCEL_LOW_W) {cancel_ic_low_reg[CANCEL_LOW_W-1]}}, cancel_ic_low_reg});
  wire signed [CANCEL_SUM_W-1:0] cancel_ic_high_wide = $signed({{(CANCEL_SUM_W - CANCEL_HIGH_W) {cancel_ic_high_reg[CANCEL_HIGH_W-1]}}, cancel_ic_high_reg});
  wire signed [CANCEL_SUM_W-1:0] cancel_qs_low_wide = $signed({{(CANCEL_SUM_W - CANCEL_LOW_W) {cancel_qs_low_reg[CANCEL_LOW_W-1]}}, cancel_qs_low_reg});
  wire signed [CANCEL_SUM_W-1:0] cancel_qs_high_wide = $signed({{(CANCEL_SUM_W - CANCEL_HIGH_W) {cancel_qs_high_reg[CANCEL_HIGH_W-1]}}, cancel_qs_high_reg});
  wire signed [CANCEL_SUM_W-1:0] cancel_is_low_wide = $signed({{(CANCEL_SUM_W - CANCEL_LOW_W) {cancel_is_low_reg[CANCEL_LOW_W-1]}}, cancel_is_low_reg});
  wire signed [CANCEL_SUM_W-1:0] cancel_is_high_wide = $signed({{(CANCEL_SUM_W - CANCEL_HIGH_W) {cancel_is_high_reg[CANCEL_HIGH_W-1]}}, cancel_is_high_reg});
  wire signed [CANCEL_SUM_W-1:0] cancel_qc_low_wide = $signed({{(CANCEL_SUM_W - CANCEL_LOW_W) {cancel_qc_low_reg[CANCEL_LOW_W-1]}}, cancel_qc_low_reg});
  wire signed [CANCEL_SUM_W-1:0] cancel_qc_high_wide = $signed({{(CANCEL_SUM_W - CANCEL_HIGH_W) {cancel_qc_high_reg[CANCEL_HIGH_W-1]}}, cancel_qc_high_reg});
  wire [CANCEL_SUM_W-1:0] cancel_i_full;
  wire [CANCEL_SUM_W-1:0] cancel_q_full;

  bw_ingress_sum #(
      .WIDTH(CANCEL_SUM_W),
      .TERMS(5)
  ) u_cancel_i_sum (
      .terms({
        cancel_ic_high_wide <<< BYTE_W,
        cancel_ic_low_wide,
        ~(cancel_qs_high_wide <<< BYTE_W),
        ~cancel_qs_low_wide,
        CANCEL_ROUND_DIFF
      }),
      .sum(cancel_i_full)
  );

  bw_ingress_sum #(
      .WIDTH(CANCEL_SUM_W),
      .TERMS(5)
  ) u_cancel_q_sum (
      .terms({
        cancel_is_high_wide <<< BYTE_W,
        cancel_is_low_wide,
        cancel_qc_high_wide <<< BYTE_W,
        cancel_qc_low_wide,
        CANCEL_ROUND
      }),
      .sum(cancel_q_full)
  );

  always @(posedge clk) begin
    cancel_i_reg <= $signed(cancel_i_full[CANCEL_SUM_W-1:15]);
    cancel_q_reg <= $signed(cancel_q_full[CANCEL_SUM_W-1:15]);
  end

  // Delay the samples to the subtraction
  reg [2*SAMPLE_W-1:0] y_delay_reg[0:Y_DELAY-1];
  reg [DROP_DELAY-1:0] drop_delay_reg;
  integer stage;

  always @(posedge clk) begin
    y_delay_reg[0] <= {y_q_reg, y_i_reg};
    for (stage = 1; stage < Y_DELAY; stage = stage + 1) begin
      y_delay_reg[stage] <= y_delay_reg[stage-1];
    end
    drop_delay_reg <= {drop_delay_reg[DROP_DELAY-2:0], drop_d1_reg};
  end

  // Subtract and saturate
  wire signed [SAMPLE_W-1:0] late_i = $signed(y_delay_reg[Y_DELAY-1][SAMPLE_W-1:0]);
  wire signed [SAMPLE_W-1:0] late_q = $signed(y_delay_reg[Y_DELAY-1][2*SAMPLE_W-1:SAMPLE_W]);
  wire signed [CANCEL_W:0] out_i_full = $signed(
      {{(CANCEL_W + 1 - SAMPLE_W) {late_i[SAMPLE_W-1]}}, late_i}
  ) - $signed(
      {cancel_i_reg[CANCEL_W-1], cancel_i_reg}
  );
  wire signed [CANCEL_W:0] out_q_full = $signed(
      {{(CANCEL_W + 1 - SAMPLE_W) {late_q[SAMPLE_W-1]}}, late_q}
  ) - $signed(
      {cancel_q_reg[CANCEL_W-1], cancel_q_reg}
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
