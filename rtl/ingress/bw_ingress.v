// Lane ingress

`include "bw_defs.vh"

module bw_ingress #(
    parameter LANES     = 16,
    parameter LOG2N_MAX = 12
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [                LANES-1:0] s_lane_tvalid,
    input  wire [             LANES*32-1:0] s_lane_tdata,
    input  wire                             s_valid,
    input  wire                             s_sop,
    input  wire [            `BW_TAG_W-1:0] s_tag,
    input  wire [          `BW_INDEX_W-1:0] s_index,
    output wire                             m_valid,
    output wire                             m_sop,
    output wire [            `BW_TAG_W-1:0] m_tag,
    output wire [          `BW_INDEX_W-1:0] m_index,
    output wire [             LANES*32-1:0] m_data,
    input  wire [          `BW_LOG2N_W-1:0] cfg_log2n,
    input  wire [                      3:0] cfg_dc_shift,
    input  wire [                     15:0] cfg_sat_limit,
    input  wire [                     15:0] cfg_drop_limit,
    input  wire [                     31:0] cfg_var_floor,
    input  wire                             cfg_tone_enable,
    input  wire [                      3:0] cfg_tone_gain,
    input  wire [                     31:0] cfg_tone_release_level,
    input  wire [                      3:0] cfg_tone_release_periods,
    input  wire [                LANES-1:0] cmd_unmask,
    input  wire [`BW_TABLE_DEPTH*LANES-1:0] table_mask,
    output wire                             mask_post_valid,
    output wire [            `BW_TAG_W-1:0] mask_post_tag,
    output wire [                LANES-1:0] mask_post_lanes,
    output wire                             flag_valid,
    output wire [            `BW_TAG_W-1:0] flag_tag,
    output wire [                LANES-1:0] flag_dropout,
    output wire [                LANES-1:0] flag_saturation,
    input  wire                             tone_hint_valid,
    input  wire [          `BW_INDEX_W-1:0] tone_hint_bin,
    input  wire [            `BW_TAG_W-1:0] tone_hint_tag,
    input  wire                             fft_flag_valid,
    input  wire [            `BW_TAG_W-1:0] fft_flag_tag,
    input  wire [                LANES-1:0] fft_flag_overflow,
    output wire [                LANES-1:0] lane_mask,
    output wire [             LANES*32-1:0] lane_power,
    output wire [             LANES*32-1:0] lane_variance,
    output wire [             LANES*16-1:0] lane_sat_count,
    output wire [             LANES*16-1:0] lane_drop_count,
    output wire                             event_lane_masked,
    output wire [                      1:0] tone_state,
    output wire [                     31:0] tone_freq
);

  localparam TAG_W = `BW_TAG_W;
  localparam IDX_W = `BW_INDEX_W;
  localparam SUM_W = LOG2N_MAX + 12;
  localparam POW_W = LOG2N_MAX + 24;
  localparam COUNT_W = LOG2N_MAX + 1;
  localparam AMP_W = 17;
  localparam LAG_W = 37;
  localparam LATENCY = 8;
  localparam AMP_LOAD_STAGE = 4;
  localparam MASK_POST_DELAY = 40;
  localparam SIDE_W = 2 + TAG_W + IDX_W;
  localparam GROUP_LANES = 1;
  localparam GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  // Period boundaries
  reg              in_period_reg;
  reg  [TAG_W-1:0] period_tag_reg;
  reg              complete_reg;

  wire [IDX_W-1:0] last_index = (12'd1 << cfg_log2n) - 12'd1;
  wire             in_period = s_sop || in_period_reg;
  wire             period_last = s_valid && in_period && s_index == last_index;
  wire             stat_enable = s_valid && in_period;
  wire             stat_first = s_valid && s_sop;
  wire             period_cut = in_period_reg && (!s_valid || s_sop);
  wire             period_end = complete_reg || period_cut;
  wire [     15:0] index_wide = {4'b0000, s_index};
  wire             second_half = index_wide[cfg_log2n-4'd1];

  always @(posedge clk) begin
    if (rst) begin
      in_period_reg  <= 1'b0;
      period_tag_reg <= {TAG_W{1'b0}};
      complete_reg   <= 1'b0;
    end else begin
      in_period_reg <= s_valid && in_period && !period_last;
      complete_reg  <= period_last;
      if (stat_first) begin
        period_tag_reg <= s_tag;
      end
    end
  end

  // Held settings
  reg        [15:0] held_sat_limit_reg;
  reg        [15:0] held_drop_limit_reg;
  reg        [31:0] held_var_floor_reg;
  reg               held_tone_enable_reg;
  reg        [ 3:0] held_tone_gain_reg;
  reg        [31:0] held_release_level_reg;
  reg        [ 3:0] held_release_periods_reg;

  wire              settings_take = !s_valid || s_sop;
  wire       [15:0] now_sat_limit = settings_take ? cfg_sat_limit : held_sat_limit_reg;
  wire       [15:0] now_drop_limit = settings_take ? cfg_drop_limit : held_drop_limit_reg;
  wire       [31:0] now_var_floor = settings_take ? cfg_var_floor : held_var_floor_reg;
  wire              now_tone_enable = settings_take ? cfg_tone_enable : held_tone_enable_reg;
  wire       [ 3:0] now_tone_gain = settings_take ? cfg_tone_gain : held_tone_gain_reg;
  wire       [31:0] now_release_level = settings_take ? cfg_tone_release_level : held_release_level_reg;
  wire       [ 3:0] now_release_periods = settings_take ? cfg_tone_release_periods :
      held_release_periods_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_sat_limit_reg       <= 16'hffff;
      held_drop_limit_reg      <= 16'hffff;
      held_var_floor_reg       <= 32'd0;
      held_tone_enable_reg     <= 1'b0;
      held_tone_gain_reg       <= 4'd0;
      held_release_level_reg   <= 32'd0;
      held_release_periods_reg <= 4'd0;
    end else begin
      held_sat_limit_reg       <= now_sat_limit;
      held_drop_limit_reg      <= now_drop_limit;
      held_var_floor_reg       <= now_var_floor;
      held_tone_enable_reg     <= now_tone_enable;
      held_tone_gain_reg       <= now_tone_gain;
      held_release_level_reg   <= now_release_level;
      held_release_periods_reg <= now_release_periods;
    end
  end

  // Keep the copy of the last complete period for its end work
  reg [15:0] end_sat_limit_reg;
  reg [15:0] end_drop_limit_reg;
  reg [31:0] end_var_floor_reg;
  reg [ 3:0] end_tone_gain_reg;
  reg [31:0] end_release_level_reg;
  reg [ 3:0] end_release_periods_reg;

  always @(posedge clk) begin
    if (period_last) begin
      end_sat_limit_reg       <= now_sat_limit;
      end_drop_limit_reg      <= now_drop_limit;
      end_var_floor_reg       <= now_var_floor;
      end_tone_gain_reg       <= now_tone_gain;
      end_release_level_reg   <= now_release_level;
      end_release_periods_reg <= now_release_periods;
    end
  end

  // Complete period events
  reg     [      3:0] complete_delay_reg;
  reg     [TAG_W-1:0] complete_tag_reg   [0:2];
  integer             stage;

  always @(posedge clk) begin
    if (rst) begin
      complete_delay_reg <= 4'd0;
    end else begin
      complete_delay_reg <= {complete_delay_reg[2:0], complete_reg};
    end
    complete_tag_reg[0] <= period_tag_reg;
    for (stage = 1; stage < 3; stage = stage + 1) begin
      complete_tag_reg[stage] <= complete_tag_reg[stage-1];
    end
  end

  wire snapshot = complete_delay_reg[1];
  wire period_estimate = complete_delay_reg[2];
  wire period_update = complete_delay_reg[3];
  wire [TAG_W-1:0] estimate_tag = complete_tag_reg[2];
  wire [LANES-1:0] entry_mask[0:`BW_TABLE_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < `BW_TABLE_DEPTH; entry = entry + 1) begin : g_entry
      assign entry_mask[entry] = table_mask[entry*LANES+:LANES];
    end
  endgenerate

  wire [LANES-1:0] estimate_mask = entry_mask[estimate_tag];

  // Sideband delay
  reg [SIDE_W-1:0] side_reg[0:LATENCY-1];

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        side_reg[stage] <= {SIDE_W{1'b0}};
      end
    end else begin
      side_reg[0] <= {s_valid, s_valid && s_sop, s_tag, s_index};
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        side_reg[stage] <= side_reg[stage-1];
      end
    end
  end

  wire amp_load = side_reg[AMP_LOAD_STAGE-1][SIDE_W-2];
  wire out_valid = side_reg[LATENCY-2][SIDE_W-1];

  assign m_valid = side_reg[LATENCY-1][SIDE_W-1];
  assign m_sop   = side_reg[LATENCY-1][SIDE_W-2];
  assign m_tag   = side_reg[LATENCY-1][IDX_W+TAG_W-1:IDX_W];
  assign m_index = side_reg[LATENCY-1][IDX_W-1:0];

  // Lanes
  wire signed [15:0] nco_cos;
  wire signed [15:0] nco_sin;
  wire signed [15:0] cancel_cos;
  wire signed [15:0] cancel_sin;
  wire estimate_write;
  wire amp_clear;
  wire [LANES-1:0] lane_flag_dropout;
  wire [LANES-1:0] lane_flag_saturation;
  wire [LANES-1:0] lane_period_bad;
  wire [LANES*SUM_W-1:0] hold_sum_i;
  wire [LANES*SUM_W-1:0] hold_sum_q;
  wire [LANES*POW_W-1:0] hold_power;
  wire [LANES*COUNT_W-1:0] hold_sat;
  wire [LANES*COUNT_W-1:0] hold_drop;
  wire [LANES*16-1:0] hold_z1_i;
  wire [LANES*16-1:0] hold_z1_q;
  wire [LANES*16-1:0] hold_z2_i;
  wire [LANES*16-1:0] hold_z2_q;
  wire [LANES*4-1:0] hold_shift;
  wire [LANES*AMP_W-1:0] amp_i;
  wire [LANES*AMP_W-1:0] amp_q;
  wire [LANES*LAG_W-1:0] hold_lag_i;
  wire [LANES*LAG_W-1:0] hold_lag_q;
  wire [LANES*LAG_W-1:0] hold_lag16_i;
  wire [LANES*LAG_W-1:0] hold_lag16_q;

  // Copies of the DC shift and the NCO for each lane, with a second NCO
  // copy for the cross products
  wire [GROUPS*4-1:0] group_dc_shift;
  wire [GROUPS*16-1:0] group_nco_cos;
  wire [GROUPS*16-1:0] group_nco_sin;
  wire [GROUPS*16-1:0] group_cancel_cos;
  wire [GROUPS*16-1:0] group_cancel_sin;
  wire [GROUPS*16-1:0] group_nco_cos_cross;
  wire [GROUPS*16-1:0] group_nco_sin_cross;
  wire [GROUPS*16-1:0] group_cancel_cos_cross;
  wire [GROUPS*16-1:0] group_cancel_sin_cross;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg [3:0] dc_shift_reg;
      reg [15:0] nco_cos_reg;
      reg [15:0] nco_sin_reg;
      reg [15:0] cancel_cos_reg;
      reg [15:0] cancel_sin_reg;
      reg [15:0] nco_cos_cross_reg;
      reg [15:0] nco_sin_cross_reg;
      reg [15:0] cancel_cos_cross_reg;
      reg [15:0] cancel_sin_cross_reg;

      always @(posedge clk) begin
        if (rst) begin
          dc_shift_reg <= 4'd8;
        end else begin
          dc_shift_reg <= group_dc_shift[group*4+:4];
        end
        nco_cos_reg    <= $unsigned(nco_cos);
        nco_sin_reg    <= $unsigned(nco_sin);
        cancel_cos_reg <= $unsigned(cancel_cos);
        cancel_sin_reg <= $unsigned(cancel_sin);
        nco_cos_cross_reg <= $unsigned(nco_cos);
        nco_sin_cross_reg <= $unsigned(nco_sin);
        cancel_cos_cross_reg <= $unsigned(cancel_cos);
        cancel_sin_cross_reg <= $unsigned(cancel_sin);
      end

      assign group_dc_shift[group*4+:4]     = settings_take ? cfg_dc_shift : dc_shift_reg;
      assign group_nco_cos[group*16+:16]    = nco_cos_reg;
      assign group_nco_sin[group*16+:16]    = nco_sin_reg;
      assign group_cancel_cos[group*16+:16] = cancel_cos_reg;
      assign group_cancel_sin[group*16+:16] = cancel_sin_reg;
      assign group_nco_cos_cross[group*16+:16] = nco_cos_cross_reg;
      assign group_nco_sin_cross[group*16+:16] = nco_sin_cross_reg;
      assign group_cancel_cos_cross[group*16+:16] = cancel_cos_cross_reg;
      assign group_cancel_sin_cross[group*16+:16] = cancel_sin_cross_reg;
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bw_ingress_lane #(
          .LOG2N_MAX(LOG2N_MAX)
      ) u_lane (
          .clk            (clk),
          .rst            (rst),
          .s_lane_tvalid  (s_lane_tvalid[lane]),
          .s_lane_tdata   (s_lane_tdata[lane*32+:32]),
          .sample_valid   (s_valid),
          .stat_enable    (stat_enable),
          .stat_first     (stat_first),
          .second_half    (second_half),
          .dc_shift       (group_dc_shift[(lane/GROUP_LANES)*4+:4]),
          .cfg_log2n      (cfg_log2n),
          .nco_cos        ($signed(group_nco_cos[(lane/GROUP_LANES)*16+:16])),
          .nco_sin        ($signed(group_nco_sin[(lane/GROUP_LANES)*16+:16])),
          .cancel_cos     ($signed(group_cancel_cos[(lane/GROUP_LANES)*16+:16])),
          .cancel_sin     ($signed(group_cancel_sin[(lane/GROUP_LANES)*16+:16])),
          .nco_cos_cross  ($signed(group_nco_cos_cross[(lane/GROUP_LANES)*16+:16])),
          .nco_sin_cross  ($signed(group_nco_sin_cross[(lane/GROUP_LANES)*16+:16])),
          .cancel_cos_cross($signed(group_cancel_cos_cross[(lane/GROUP_LANES)*16+:16])),
          .cancel_sin_cross($signed(group_cancel_sin_cross[(lane/GROUP_LANES)*16+:16])),
          .amp_load       (amp_load),
          .out_valid      (out_valid),
          .snapshot       (snapshot),
          .lag_snapshot   (snapshot),
          .estimate_write (estimate_write),
          .amp_clear      (amp_clear),
          .m_data         (m_data[lane*32+:32]),
          .flag_dropout   (lane_flag_dropout[lane]),
          .flag_saturation(lane_flag_saturation[lane]),
          .period_bad     (lane_period_bad[lane]),
          .hold_sum_i     (hold_sum_i[lane*SUM_W+:SUM_W]),
          .hold_sum_q     (hold_sum_q[lane*SUM_W+:SUM_W]),
          .hold_power     (hold_power[lane*POW_W+:POW_W]),
          .hold_sat       (hold_sat[lane*COUNT_W+:COUNT_W]),
          .hold_drop      (hold_drop[lane*COUNT_W+:COUNT_W]),
          .hold_z1_i      (hold_z1_i[lane*16+:16]),
          .hold_z1_q      (hold_z1_q[lane*16+:16]),
          .hold_z2_i      (hold_z2_i[lane*16+:16]),
          .hold_z2_q      (hold_z2_q[lane*16+:16]),
          .hold_shift     (hold_shift[lane*4+:4]),
          .amp_i          (amp_i[lane*AMP_W+:AMP_W]),
          .amp_q          (amp_q[lane*AMP_W+:AMP_W]),
          .hold_lag_i     (hold_lag_i[lane*LAG_W+:LAG_W]),
          .hold_lag_q     (hold_lag_q[lane*LAG_W+:LAG_W]),
          .hold_lag16_i   (hold_lag16_i[lane*LAG_W+:LAG_W]),
          .hold_lag16_q   (hold_lag16_q[lane*LAG_W+:LAG_W])
      );
    end
  endgenerate

  // Period flags
  reg             flag_valid_reg;
  reg [TAG_W-1:0] flag_tag_reg;
  reg [LANES-1:0] flag_dropout_reg;
  reg [LANES-1:0] flag_saturation_reg;

  always @(posedge clk) begin
    if (rst) begin
      flag_valid_reg <= 1'b0;
    end else begin
      flag_valid_reg <= period_end;
    end
    if (period_end) begin
      flag_tag_reg        <= period_tag_reg;
      flag_dropout_reg    <= lane_flag_dropout;
      flag_saturation_reg <= lane_flag_saturation;
    end
  end

  assign flag_valid      = flag_valid_reg;
  assign flag_tag        = flag_tag_reg;
  assign flag_dropout    = flag_dropout_reg;
  assign flag_saturation = flag_saturation_reg;

  // Lane health and mask
  bw_ingress_health #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_health (
      .clk              (clk),
      .rst              (rst),
      .cfg_log2n        (cfg_log2n),
      .cfg_sat_limit    (end_sat_limit_reg),
      .cfg_drop_limit   (end_drop_limit_reg),
      .cfg_var_floor    (end_var_floor_reg),
      .cmd_unmask       (cmd_unmask),
      .start            (period_estimate),
      .hold_sum_i       (hold_sum_i),
      .hold_sum_q       (hold_sum_q),
      .hold_power       (hold_power),
      .hold_sat         (hold_sat),
      .hold_drop        (hold_drop),
      .lane_mask        (lane_mask),
      .lane_power       (lane_power),
      .lane_variance    (lane_variance),
      .lane_sat_count   (lane_sat_count),
      .lane_drop_count  (lane_drop_count),
      .event_lane_masked(event_lane_masked)
  );

  // Mask post for every period
  reg [MASK_POST_DELAY-1:0] post_delay_reg;
  reg [TAG_W-1:0] post_tag_reg[0:MASK_POST_DELAY-1];

  always @(posedge clk) begin
    if (rst) begin
      post_delay_reg <= {MASK_POST_DELAY{1'b0}};
    end else begin
      post_delay_reg <= {post_delay_reg[MASK_POST_DELAY-2:0], stat_first};
    end
    post_tag_reg[0] <= s_tag;
    for (stage = 1; stage < MASK_POST_DELAY; stage = stage + 1) begin
      post_tag_reg[stage] <= post_tag_reg[stage-1];
    end
  end

  assign mask_post_valid = post_delay_reg[MASK_POST_DELAY-1];
  assign mask_post_tag   = post_tag_reg[MASK_POST_DELAY-1];
  assign mask_post_lanes = lane_mask;

  // Coarse tone frequency and overflow of every tag
  wire        hint_overflow;
  wire [31:0] hint_freq;

  bw_ingress_coarse #(
      .LANES(LANES)
  ) u_coarse (
      .clk              (clk),
      .rst              (rst),
      .period_estimate  (period_estimate),
      .period_update    (period_update),
      .period_tag       (estimate_tag),
      .period_mask      (estimate_mask),
      .lane_lag_i       (hold_lag_i),
      .lane_lag_q       (hold_lag_q),
      .lane_lag16_i     (hold_lag16_i),
      .lane_lag16_q     (hold_lag16_q),
      .table_mask       (table_mask),
      .fft_flag_valid   (fft_flag_valid),
      .fft_flag_tag     (fft_flag_tag),
      .fft_flag_overflow(fft_flag_overflow),
      .tone_hint_tag    (tone_hint_tag),
      .hint_overflow    (hint_overflow),
      .hint_freq        (hint_freq)
  );

  // Tone canceller
  bw_ingress_tone #(
      .LANES(LANES)
  ) u_tone (
      .clk                     (clk),
      .rst                     (rst),
      .cfg_log2n               (cfg_log2n),
      .cfg_tone_enable         (now_tone_enable),
      .cfg_tone_gain           (end_tone_gain_reg),
      .cfg_tone_release_level  (end_release_level_reg),
      .cfg_tone_release_periods(end_release_periods_reg),
      .sop_in                  (stat_first),
      .tone_hint_valid         (tone_hint_valid),
      .tone_hint_bin           (tone_hint_bin),
      .hint_overflow           (hint_overflow),
      .hint_freq               (hint_freq),
      .period_complete         (complete_reg),
      .period_estimate         (period_estimate),
      .period_update           (period_update),
      .period_mask             (estimate_mask),
      .period_bad              (lane_period_bad),
      .lane_z1_i               (hold_z1_i),
      .lane_z1_q               (hold_z1_q),
      .lane_z2_i               (hold_z2_i),
      .lane_z2_q               (hold_z2_q),
      .lane_shift              (hold_shift),
      .lane_amp_i              (amp_i),
      .lane_amp_q              (amp_q),
      .nco_cos                 (nco_cos),
      .nco_sin                 (nco_sin),
      .cancel_cos              (cancel_cos),
      .cancel_sin              (cancel_sin),
      .estimate_write          (estimate_write),
      .amp_clear               (amp_clear),
      .tone_state              (tone_state),
      .tone_freq               (tone_freq)
  );

endmodule
