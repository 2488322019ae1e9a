// Zadoff-Chu unit checker

`include "bw_defs.vh"

module bw_zc_checker #(
    parameter LEAD   = 26,
    parameter GROUPS = 4
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   lead_valid,
    input logic                   lead_sop,
    input logic [  `BW_TAG_W-1:0] lead_tag,
    input logic [`BW_INDEX_W-1:0] lead_index,
    input logic                   s_valid,
    input logic                   s_sop,
    input logic [  `BW_TAG_W-1:0] s_tag,
    input logic [`BW_INDEX_W-1:0] s_index,
    input logic                   m_valid,
    input logic                   m_sop,
    input logic [  `BW_TAG_W-1:0] m_tag,
    input logic [`BW_INDEX_W-1:0] m_index,
    input logic                   flag_valid,
    input logic [  `BW_TAG_W-1:0] flag_tag,
    input logic [            31:0] reference_held,
    input logic [   GROUPS*16-1:0] copy_i,
    input logic [   GROUPS*16-1:0] copy_q
);

  localparam LATENCY = 4;
  localparam LEAD_MIN = 26;

  localparam LABEL_W = `BW_TAG_W + `BW_INDEX_W;

  logic [`BW_TAG_W-1:0] frame_tag;
  logic                 frame_open;
  logic [  LABEL_W-1:0] label_history[LATENCY];

  // Keep the labels that entered, one per clock
  always_ff @(posedge clk) begin
    label_history[0] <= {s_tag, s_index};
    for (int stage = 1; stage < LATENCY; stage++) begin
      label_history[stage] <= label_history[stage-1];
    end
  end

  // Keep the early sideband, one entry per clock
  localparam SIDEBAND_W = 2 + LABEL_W;

  logic [SIDEBAND_W-1:0] lead_history[LEAD];

  always_ff @(posedge clk) begin
    lead_history[0] <= {lead_valid, lead_sop, lead_tag, lead_index};
    for (int stage = 1; stage < LEAD; stage++) begin
      lead_history[stage] <= lead_history[stage-1];
    end
  end

  // Count the clocks since reset, up to the lead
  int settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= 0;
    end else if (settled < LEAD) begin
      settled <= settled + 1;
    end
  end

  // Track the frame at the output
  always_ff @(posedge clk) begin
    if (rst) begin
      frame_open <= 1'b0;
      frame_tag  <= '0;
    end else if (m_sop) begin
      frame_open <= 1'b1;
      frame_tag  <= m_tag;
    end else if (!m_valid) begin
      frame_open <= 1'b0;
    end
  end

  // Outputs stay quiet in reset
  quiet_in_reset :
  assert property (@(posedge clk) rst |=> !m_valid && !flag_valid);

  sop_is_valid :
  assert property (@(posedge clk) disable iff (rst) m_sop |-> m_valid);

  // Fixed latency of the sideband
  valid_latency :
  assert property (@(posedge clk) disable iff (rst)
      s_valid |-> ##LATENCY m_valid && {m_tag, m_index} == label_history[LATENCY-1]);

  gap_latency :
  assert property (@(posedge clk) disable iff (rst) !s_valid |-> ##LATENCY !m_valid);

  sop_latency :
  assert property (@(posedge clk) disable iff (rst) s_valid && s_sop |-> ##LATENCY m_sop);

  // The reference is computed in time only from a lead this long
  initial begin
    lead_long_enough : assert (LEAD >= LEAD_MIN);
  end

  // The early sideband runs exactly LEAD clocks ahead of the beams
  lead_carries_valid :
  assert property (@(posedge clk) disable iff (rst)
      s_valid |-> lead_history[LEAD-1] == {1'b1, s_sop, s_tag, s_index});

  lead_carries_gap :
  assert property (@(posedge clk) disable iff (rst)
      settled >= LEAD && lead_history[LEAD-1][SIDEBAND_W-1] |-> s_valid);

  // Every group of slots gets the same reference
  copies_match :
  assert property (@(posedge clk) disable iff (rst)
      copy_i == {GROUPS{$past(reference_held[15:0])}} &&
      copy_q == {GROUPS{$past(reference_held[31:16])}});

  // One post for every frame, with the first item after it
  post_ends_frame :
  assert property (@(posedge clk) disable iff (rst)
      flag_valid |-> frame_open && flag_tag == frame_tag && (m_sop || !m_valid));

  frame_end_posts :
  assert property (@(posedge clk) disable iff (rst)
      frame_open && (m_sop || !m_valid) |-> flag_valid);

  short_frame_seen :
  cover property (@(posedge clk) disable iff (rst) m_sop ##1 m_sop);

endmodule

bind bw_zc bw_zc_checker #(
    .LEAD  (LEAD),
    .GROUPS(GROUPS)
) u_bw_zc_checker (
    .clk        (clk),
    .rst        (rst),
    .lead_valid (lead_valid),
    .lead_sop   (lead_sop),
    .lead_tag   (lead_tag),
    .lead_index (lead_index),
    .s_valid    (s_valid),
    .s_sop      (s_sop),
    .s_tag      (s_tag),
    .s_index    (s_index),
    .m_valid    (m_valid),
    .m_sop      (m_sop),
    .m_tag      (m_tag),
    .m_index    (m_index),
    .flag_valid (flag_valid),
    .flag_tag   (flag_tag),
    .reference_held(reference_held),
    .copy_i        (copy_i),
    .copy_q        (copy_q)
);
