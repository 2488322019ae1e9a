// Ingress checker

module bw_ingress_checker #(
    parameter LANES  = 16,
    parameter GROUPS = 4,
    parameter SUM_W  = 24
) (
    input logic                clk,
    input logic                rst,
    input logic                s_valid,
    input logic                s_sop,
    input logic [         2:0] s_tag,
    input logic [        11:0] s_index,
    input logic                m_valid,
    input logic                m_sop,
    input logic [         2:0] m_tag,
    input logic [        11:0] m_index,
    input logic [LANES*32-1:0] m_data,
    input logic                mask_post_valid,
    input logic                flag_valid,
    input logic [   LANES-1:0] cmd_unmask,
    input logic [   LANES-1:0] lane_mask,
    input logic                event_lane_masked,
    input logic [         1:0] tone_state,
    input logic                settings_take,
    input logic [        15:0] held_sat_limit,
    input logic [        15:0] held_drop_limit,
    input logic [        31:0] held_var_floor,
    input logic                held_tone_enable,
    input logic [         3:0] held_tone_gain,
    input logic [        31:0] held_release_level,
    input logic [         3:0] held_release_periods,
    input logic [GROUPS*4-1:0] group_dc_shift,
    input logic signed [  15:0] nco_cos,
    input logic signed [  15:0] nco_sin,
    input logic [GROUPS*16-1:0] group_nco_cos,
    input logic [GROUPS*16-1:0] group_nco_sin,
    input logic [GROUPS*64-1:0] group_cross,
    input logic [GROUPS*64-1:0] group_direct,
    input logic [        4*17-1:0] lane_active_i,
    input logic [        4*17-1:0] lane_active_q,
    input logic signed [    15:0] lane_cancel_cos,
    input logic signed [    15:0] lane_cancel_sin,
    input logic signed [    18:0] lane_cancel_i,
    input logic signed [    18:0] lane_cancel_q,
    input logic signed [    15:0] lane_y_i,
    input logic signed [    15:0] lane_y_q,
    input logic signed [    15:0] lane_nco_cos,
    input logic signed [    15:0] lane_nco_sin,
    input logic signed [    17:0] lane_corr_i,
    input logic signed [    17:0] lane_corr_q,
    input logic [        4*15-1:0] lane_decay_select_i,
    input logic [        4*15-1:0] lane_decay_select_q,
    input logic [         3*2-1:0] lane_z_controls,
    input logic                    lane_dc_clear,
    input logic signed [     31:0] lane_dc_i,
    input logic signed [     31:0] lane_dc_q,
    input logic [           5:0] lane_period_controls,
    input logic [           3:0] cordic_step,
    input logic [           3:0] cordic_step_x,
    input logic [           3:0] cordic_step_y,
    input logic [   5*SUM_W-1:0] health_sum_i,
    input logic [   5*SUM_W-1:0] health_sum_q,
    input logic signed [     15:0] lane_x_i,
    input logic signed [     15:0] lane_x_q,
    input logic                    lane_drop,
    input logic                    period_last,
    input logic [   8*LANES-1:0] table_mask,
    input logic                  fft_flag_valid,
    input logic [           2:0] fft_flag_tag,
    input logic [     LANES-1:0] fft_flag_overflow,
    input logic                  tone_hint_valid,
    input logic [           2:0] tone_hint_tag,
    input logic [           7:0] overflow_bits,
    input logic [        8*32-1:0] coarse_table,
    input logic                  coarse_store,
    input logic                  coarse_zero,
    input logic [           2:0] coarse_tag,
    input logic                  hint_qualifies,
    input logic                  hint_overflow_previous,
    input logic [          31:0] start_freq,
    input logic                  start_apply,
    input logic [          31:0] tone_freq
);

  localparam [6:0] LATENCY = 7'd8;
  localparam int unsigned STORE_DELAY = 72;

  // Clocks since reset, saturating
  logic [6:0] settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= '0;
    end else if (settled != 7'h7f) begin
      settled <= settled + 7'd1;
    end
  end

  // Nothing leaves during reset
  quiet_after_reset :
  assert property (@(posedge clk) rst |=> !m_valid && !flag_valid && !mask_post_valid);

  // Fixed latency of the stream
  stream_delayed :
  assert property (@(posedge clk) disable iff (rst) settled > LATENCY |-> m_valid == $past(
      s_valid, LATENCY
  ) && m_sop == $past(
      s_valid && s_sop, LATENCY
  ));

  sideband_delayed :
  assert property (@(posedge clk) disable iff (rst) settled > LATENCY && m_valid |-> m_tag == $past(
      s_tag, LATENCY
  ) && m_index == $past(
      s_index, LATENCY
  ));

  sop_has_valid :
  assert property (@(posedge clk) disable iff (rst) m_sop |-> m_valid);

  idle_data_zero :
  assert property (@(posedge clk) disable iff (rst) !m_valid |-> m_data == '0);

  // Only the host clears a mask bit
  mask_held :
  assert property (@(posedge clk) disable iff (rst) settled > 1 |-> ($past(
      lane_mask
  ) & ~$past(
      cmd_unmask
  ) & ~lane_mask) == '0);

  masking_sets_a_bit :
  assert property (@(posedge clk) disable iff (rst) event_lane_masked |-> (lane_mask & ~$past(
      lane_mask
  )) != '0);

  state_encoded :
  assert property (@(posedge clk) disable iff (rst) tone_state != 2'd3);

  // Held settings change only where a period starts or no sample arrives
  held_between_starts :
  assert property (@(posedge clk) disable iff (rst) settled > 1 && !$past(
      settings_take
  ) |-> $stable(
      {held_sat_limit, held_drop_limit, held_var_floor, held_tone_enable, held_tone_gain,
       held_release_level, held_release_periods}
  ));

  // Every group of lanes sees the same DC shift and NCO
  group_shift_agrees :
  assert property (@(posedge clk) disable iff (rst) group_dc_shift == {GROUPS{group_dc_shift[3:0]}});

  group_nco_copied :
  assert property (@(posedge clk) disable iff (rst) settled > 1 |-> group_nco_cos == {GROUPS{$past(
      nco_cos
  )}} && group_nco_sin == {GROUPS{$past(
      nco_sin
  )}});

  cross_copies_agree :
  assert property (@(posedge clk) disable iff (rst) settled > 1 |-> group_cross == group_direct);

  // Terms that the partial products of lane 0 must add up to
  function automatic logic signed [18:0] cancel_term(
      input logic signed [16:0] first_amp, input logic signed [15:0] first_nco,
      input logic signed [16:0] second_amp, input logic signed [15:0] second_nco,
      input logic second_negative);
    logic signed [33:0] first;
    logic signed [33:0] second;
    logic signed [33:0] full;
    first  = 34'(first_amp) * 34'(first_nco);
    second = 34'(second_amp) * 34'(second_nco);
    full   = (second_negative ? first - second : first + second) + 34'sd16384;
    return $signed(full[33:15]);
  endfunction

  function automatic logic signed [17:0] corr_term(
      input logic signed [15:0] first_y, input logic signed [15:0] first_nco,
      input logic signed [15:0] second_y, input logic signed [15:0] second_nco,
      input logic second_negative);
    logic signed [32:0] first;
    logic signed [32:0] second;
    logic signed [32:0] full;
    first  = 33'(first_y) * 33'(first_nco);
    second = 33'(second_y) * 33'(second_nco);
    full   = (second_negative ? first - second : first + second) + 33'sd16384;
    return $signed(full[32:15]);
  endfunction

  logic signed [16:0] active_i;
  logic signed [16:0] active_q;

  assign active_i = $signed(lane_active_i[16:0]);
  assign active_q = $signed(lane_active_q[16:0]);

  // The partial products give the full cancel and correlation terms two clocks on
  cancel_partials_add_up :
  assert property (@(posedge clk) disable iff (rst) settled > 2 |->
      lane_cancel_i == cancel_term($past(active_i, 2), $past(lane_cancel_cos, 2),
          $past(active_q, 2), $past(lane_cancel_sin, 2), 1'b1) &&
      lane_cancel_q == cancel_term($past(active_i, 2), $past(lane_cancel_sin, 2),
          $past(active_q, 2), $past(lane_cancel_cos, 2), 1'b0));

  corr_partials_add_up :
  assert property (@(posedge clk) disable iff (rst) settled > 2 |->
      lane_corr_i == corr_term($past(lane_y_i, 2), $past(lane_nco_cos, 2),
          $past(lane_y_q, 2), $past(lane_nco_sin, 2), 1'b0) &&
      lane_corr_q == corr_term($past(lane_y_q, 2), $past(lane_nco_cos, 2),
          $past(lane_y_i, 2), $past(lane_nco_sin, 2), 1'b1));

  // A DC shift of zero clears the DC registers and holds them at zero
  dc_cleared :
  assert property (@(posedge clk) disable iff (rst) lane_dc_clear |=> lane_dc_i == '0 && lane_dc_q == '0);

  // The sample beside a registered clear passes without DC removal
  dc_clear_passes_sample :
  assert property (@(posedge clk) disable iff (rst) lane_dc_clear |=>
      lane_y_i == ($past(lane_drop) ? 16'sd0 : $past(lane_x_i)) &&
      lane_y_q == ($past(lane_drop) ? 16'sd0 : $past(lane_x_q)));

  // Overflow bits change only at a post of bw_fft, and take the OR over the
  // lanes unmasked in the post's period
  logic [LANES-1:0] post_mask;
  logic [2:0] post_tag;
  logic post_overflow;
  logic hint_overflow_now;
  logic [31:0] hint_coarse;
  logic [31:0] store_entry;
  logic [STORE_DELAY-1:0] last_history;

  assign post_mask         = table_mask[int'(fft_flag_tag)*LANES+:LANES];
  assign hint_overflow_now = overflow_bits[tone_hint_tag];
  assign hint_coarse       = coarse_table[int'(tone_hint_tag)*32+:32];
  assign store_entry       = coarse_table[int'(coarse_tag)*32+:32];

  always_ff @(posedge clk) begin
    post_tag      <= fft_flag_tag;
    post_overflow <= |(fft_flag_overflow & ~post_mask);
    last_history  <= {last_history[STORE_DELAY-2:0], period_last};
  end

  overflow_held_between_posts :
  assert property (@(posedge clk) disable iff (rst) settled > 1 && !$past(fft_flag_valid) |->
      overflow_bits == $past(overflow_bits));

  overflow_takes_post :
  assert property (@(posedge clk) disable iff (rst) settled > 1 && $past(fft_flag_valid) |->
      overflow_bits[post_tag] == post_overflow &&
      ((overflow_bits ^ $past(overflow_bits)) & ~(8'd1 << post_tag)) == 8'd0);

  // The coarse table changes only at E+72 of a complete period, and a zero
  // sum stores zero. The tag of a store stays until the next period ends.
  coarse_only_for_complete_period :
  assert property (@(posedge clk) disable iff (rst) settled > 7'(STORE_DELAY) &&
      coarse_table != $past(coarse_table) |-> last_history[STORE_DELAY-1]);

  coarse_zero_stored :
  assert property (@(posedge clk) disable iff (rst) coarse_store && coarse_zero |=>
      store_entry == 32'd0);

  // A start from an overflowed hint loads the coarse frequency of its tag
  overflowed_start_takes_coarse :
  assert property (@(posedge clk) disable iff (rst)
      hint_qualifies && (hint_overflow_now || hint_overflow_previous) |=>
      start_freq == $past(hint_coarse));

  hint_overflow_kept :
  assert property (@(posedge clk) disable iff (rst) tone_hint_valid |=>
      hint_overflow_previous == $past(hint_overflow_now));

  start_loads_frequency :
  assert property (@(posedge clk) disable iff (rst) start_apply |=>
      tone_freq == $past(start_freq) && tone_state == 2'd1);

  // Register copies made for fan-out stay equal
  active_copies_agree :
  assert property (@(posedge clk) disable iff (rst)
      lane_active_i == {4{active_i}} && lane_active_q == {4{active_q}});

  decay_copies_agree :
  assert property (@(posedge clk) disable iff (rst) settled > 1 |->
      lane_decay_select_i == {4{lane_decay_select_i[14:0]}} &&
      lane_decay_select_q == {4{lane_decay_select_q[14:0]}});

  z_controls_agree :
  assert property (@(posedge clk) disable iff (rst)
      lane_z_controls[1] == lane_z_controls[0] && lane_z_controls[3] == lane_z_controls[2] &&
      lane_z_controls[5] == lane_z_controls[4]);

  period_controls_agree :
  assert property (@(posedge clk) disable iff (rst)
      lane_period_controls[5:4] == lane_period_controls[1:0] &&
      lane_period_controls[3:2] == lane_period_controls[1:0]);

  cordic_steps_agree :
  assert property (@(posedge clk) disable iff (rst)
      cordic_step_x == cordic_step && cordic_step_y == cordic_step);

  // The held sums are unknown in a four-state run until the first period ends
  health_copies_agree :
  assert property (@(posedge clk) disable iff (rst) settled > 1 && !$isunknown(health_sum_i[SUM_W-1:0]) &&
      !$isunknown(health_sum_q[SUM_W-1:0]) |->
      health_sum_i == {5{health_sum_i[SUM_W-1:0]}} && health_sum_q == {5{health_sum_q[SUM_W-1:0]}});

  // Coverage
  lane_masked :
  cover property (@(posedge clk) disable iff (rst) event_lane_masked);

  canceller_locked :
  cover property (@(posedge clk) disable iff (rst) tone_state == 2'd2);

  unmask_meets_mask :
  cover property (@(posedge clk) disable iff (rst) event_lane_masked && $past(cmd_unmask) != '0);

  overflowed_start :
  cover property (@(posedge clk) disable iff (rst)
      hint_qualifies && (hint_overflow_now || hint_overflow_previous));

  coarse_stored :
  cover property (@(posedge clk) disable iff (rst) coarse_store && !coarse_zero);

endmodule

bind bw_ingress bw_ingress_checker #(
    .LANES (LANES),
    .GROUPS(GROUPS),
    .SUM_W (SUM_W)
) u_ingress_checker (
    .clk              (clk),
    .rst              (rst),
    .s_valid          (s_valid),
    .s_sop            (s_sop),
    .s_tag            (s_tag),
    .s_index          (s_index),
    .m_valid          (m_valid),
    .m_sop            (m_sop),
    .m_tag            (m_tag),
    .m_index          (m_index),
    .m_data           (m_data),
    .mask_post_valid  (mask_post_valid),
    .flag_valid       (flag_valid),
    .cmd_unmask       (cmd_unmask),
    .lane_mask        (lane_mask),
    .event_lane_masked(event_lane_masked),
    .tone_state       (tone_state),
    .settings_take    (settings_take),
    .held_sat_limit   (held_sat_limit_reg),
    .held_drop_limit  (held_drop_limit_reg),
    .held_var_floor   (held_var_floor_reg),
    .held_tone_enable (held_tone_enable_reg),
    .held_tone_gain   (held_tone_gain_reg),
    .held_release_level(held_release_level_reg),
    .held_release_periods(held_release_periods_reg),
    .group_dc_shift   (group_dc_shift),
    .nco_cos          (nco_cos),
    .nco_sin          (nco_sin),
    .group_nco_cos    (group_nco_cos),
    .group_nco_sin    (group_nco_sin),
    .group_cross      ({group_nco_cos_cross, group_nco_sin_cross, group_cancel_cos_cross,
                        group_cancel_sin_cross}),
    .group_direct     ({group_nco_cos, group_nco_sin, group_cancel_cos, group_cancel_sin}),
    .lane_active_i    ({g_lane[0].u_lane.u_cancel.active_i_reg[3], g_lane[0].u_lane.u_cancel.active_i_reg[2],
                        g_lane[0].u_lane.u_cancel.active_i_reg[1], g_lane[0].u_lane.u_cancel.active_i_reg[0]}),
    .lane_active_q    ({g_lane[0].u_lane.u_cancel.active_q_reg[3], g_lane[0].u_lane.u_cancel.active_q_reg[2],
                        g_lane[0].u_lane.u_cancel.active_q_reg[1], g_lane[0].u_lane.u_cancel.active_q_reg[0]}),
    .lane_cancel_cos  (g_lane[0].u_lane.cancel_cos),
    .lane_cancel_sin  (g_lane[0].u_lane.cancel_sin),
    .lane_cancel_i    (g_lane[0].u_lane.u_cancel.cancel_i_reg),
    .lane_cancel_q    (g_lane[0].u_lane.u_cancel.cancel_q_reg),
    .lane_y_i         (g_lane[0].u_lane.u_dc.y_i_reg),
    .lane_y_q         (g_lane[0].u_lane.u_dc.y_q_reg),
    .lane_nco_cos     (g_lane[0].u_lane.nco_cos),
    .lane_nco_sin     (g_lane[0].u_lane.nco_sin),
    .lane_corr_i      (g_lane[0].u_lane.u_correlate.corr_i_reg),
    .lane_corr_q      (g_lane[0].u_lane.u_correlate.corr_q_reg),
    .lane_decay_select_i({g_lane[0].u_lane.u_dc.decay_select_i_reg[3], g_lane[0].u_lane.u_dc.decay_select_i_reg[2],
                          g_lane[0].u_lane.u_dc.decay_select_i_reg[1], g_lane[0].u_lane.u_dc.decay_select_i_reg[0]}),
    .lane_decay_select_q({g_lane[0].u_lane.u_dc.decay_select_q_reg[3], g_lane[0].u_lane.u_dc.decay_select_q_reg[2],
                          g_lane[0].u_lane.u_dc.decay_select_q_reg[1], g_lane[0].u_lane.u_dc.decay_select_q_reg[0]}),
    .lane_dc_clear    (g_lane[0].u_lane.u_dc.dc_clear_reg),
    .lane_dc_i        (g_lane[0].u_lane.u_dc.dc_i_reg),
    .lane_dc_q        (g_lane[0].u_lane.u_dc.dc_q_reg),
    .lane_z_controls  ({g_lane[0].u_lane.u_estimate.z2_add_reg, g_lane[0].u_lane.u_estimate.z1_add_reg,
                        g_lane[0].u_lane.u_estimate.z1_load_reg}),
    .lane_period_controls({g_lane[0].u_lane.u_stats.first_d2_count_reg, g_lane[0].u_lane.u_stats.enable_d2_count_reg,
                           g_lane[0].u_lane.u_stats.first_d2_power_reg, g_lane[0].u_lane.u_stats.enable_d2_power_reg,
                           g_lane[0].u_lane.u_stats.first_d2_reg, g_lane[0].u_lane.u_stats.enable_d2_reg}),
    .cordic_step      (u_tone.u_cordic.step_reg),
    .cordic_step_x    (u_tone.u_cordic.step_x_reg),
    .cordic_step_y    (u_tone.u_cordic.step_y_reg),
    .health_sum_i     ({u_health.s1_sum_i_reg[4], u_health.s1_sum_i_reg[3], u_health.s1_sum_i_reg[2], u_health.s1_sum_i_reg[1],
                        u_health.s1_sum_i_reg[0]}),
    .health_sum_q     ({u_health.s1_sum_q_reg[4], u_health.s1_sum_q_reg[3], u_health.s1_sum_q_reg[2], u_health.s1_sum_q_reg[1],
                        u_health.s1_sum_q_reg[0]}),
    .lane_x_i         (g_lane[0].u_lane.u_dc.x_i_reg),
    .lane_x_q         (g_lane[0].u_lane.u_dc.x_q_reg),
    .lane_drop        (g_lane[0].u_lane.u_dc.drop),
    .period_last      (period_last),
    .table_mask       (table_mask),
    .fft_flag_valid   (fft_flag_valid),
    .fft_flag_tag     (fft_flag_tag),
    .fft_flag_overflow(fft_flag_overflow),
    .tone_hint_valid  (tone_hint_valid),
    .tone_hint_tag    (tone_hint_tag),
    .overflow_bits    (u_coarse.overflow_reg),
    .coarse_table     ({u_coarse.freq_reg[7], u_coarse.freq_reg[6], u_coarse.freq_reg[5], u_coarse.freq_reg[4],
                        u_coarse.freq_reg[3], u_coarse.freq_reg[2], u_coarse.freq_reg[1], u_coarse.freq_reg[0]}),
    .coarse_store     (u_coarse.store),
    .coarse_zero      (u_coarse.sum_zero_reg),
    .coarse_tag       (u_coarse.tag_reg),
    .hint_qualifies   (u_tone.hint_qualifies),
    .hint_overflow_previous(u_tone.hint_overflow_reg),
    .start_freq       (u_tone.start_freq_reg),
    .start_apply      (u_tone.start_apply),
    .tone_freq        (tone_freq)
);
