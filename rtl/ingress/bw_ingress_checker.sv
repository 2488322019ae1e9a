// Ingress checker

module bw_ingress_checker #(
    parameter LANES  = 16,
    parameter GROUPS = 4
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
    input logic [GROUPS*16-1:0] group_nco_sin
);

  localparam [3:0] LATENCY = 4'd8;

  // Clocks since reset, saturating
  logic [3:0] settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= '0;
    end else if (settled != 4'hf) begin
      settled <= settled + 4'd1;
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

  // Coverage
  lane_masked :
  cover property (@(posedge clk) disable iff (rst) event_lane_masked);

  canceller_locked :
  cover property (@(posedge clk) disable iff (rst) tone_state == 2'd2);

  unmask_meets_mask :
  cover property (@(posedge clk) disable iff (rst) event_lane_masked && $past(cmd_unmask) != '0);

endmodule

bind bw_ingress bw_ingress_checker #(
    .LANES (LANES),
    .GROUPS(GROUPS)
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
    .group_nco_sin    (group_nco_sin)
);
