// Excision checker

module bw_excise_checker #(
    parameter LANES = 16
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
    input logic                stat_valid,
    input logic [         4:0] stat_zeroed,
    input logic                tone_hint_valid,
    input logic [         2:0] tone_hint_tag
);

  localparam [4:0] LATENCY = 5'd23;

  // Clocks since reset, saturating
  logic [4:0] settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= '0;
    end else if (settled != 5'h1f) begin
      settled <= settled + 5'd1;
    end
  end

  // Nothing leaves during reset
  quiet_after_reset :
  assert property (@(posedge clk) rst |=> !m_valid && !stat_valid && !tone_hint_valid);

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

  idle_data_zero :
  assert property (@(posedge clk) disable iff (rst) !m_valid |-> m_data == '0);

  // Budget
  budget_kept :
  assert property (@(posedge clk) disable iff (rst) stat_valid |-> stat_zeroed <= 5'd16);

  hint_with_counts :
  assert property (@(posedge clk) disable iff (rst) tone_hint_valid |-> stat_valid && stat_zeroed != '0);

  // The hint carries the tag of the frame whose last bin leaves with it
  hint_tag_of_frame :
  assert property (@(posedge clk) disable iff (rst) settled > LATENCY && tone_hint_valid |->
      m_valid && tone_hint_tag == $past(s_tag, LATENCY));

  // Coverage
  budget_spent :
  cover property (@(posedge clk) disable iff (rst) stat_valid && stat_zeroed == 5'd16);

  hint_sent :
  cover property (@(posedge clk) disable iff (rst) tone_hint_valid);

endmodule

bind bw_excise bw_excise_checker #(
    .LANES(LANES)
) u_excise_checker (
    .clk            (clk),
    .rst            (rst),
    .s_valid        (s_valid),
    .s_sop          (s_sop),
    .s_tag          (s_tag),
    .s_index        (s_index),
    .m_valid        (m_valid),
    .m_sop          (m_sop),
    .m_tag          (m_tag),
    .m_index        (m_index),
    .m_data         (m_data),
    .stat_valid     (stat_valid),
    .stat_zeroed    (stat_zeroed),
    .tone_hint_valid(tone_hint_valid),
    .tone_hint_tag  (tone_hint_tag)
);
