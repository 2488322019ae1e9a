// Inverse transform checker

`include "bw_defs.vh"

module bw_ifft_checker #(
    parameter LOG2N_MAX = 12
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic [              `BW_LOG2N_W-1:0] cfg_log2n,
    input logic [`BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input logic                                 s_valid,
    input logic                                 s_sop,
    input logic [                `BW_TAG_W-1:0] s_tag,
    input logic                                 m_valid,
    input logic                                 m_sop,
    input logic [                `BW_TAG_W-1:0] m_tag,
    input logic [          `BW_WIN_INDEX_W-1:0] m_index,
    input logic                                 done_valid,
    input logic [                `BW_TAG_W-1:0] done_tag,
    input logic                                 done_complete,
    input logic                                 event_saturation
);

  localparam TAG_W = `BW_TAG_W;
  localparam CFG_W = `BW_CFG_W;
  localparam WIN_INDEX_W = `BW_WIN_INDEX_W;
  localparam COUNT_W = 16;
  localparam STAMPS = 8;
  localparam STAMP_W = 3;
  localparam logic [WIN_INDEX_W-1:0] WIN_LAST = WIN_INDEX_W'(`BW_WIN_BINS - 1);

  localparam logic [`BW_LOG2N_W-1:0] LOG2N_TOP = $unsigned(LOG2N_MAX[`BW_LOG2N_W-1:0]);

  function automatic logic [COUNT_W-1:0] latency(input logic [`BW_LOG2N_W-1:0] log2n);
    logic [COUNT_W-1:0] n;
    n = {{(COUNT_W - `BW_LOG2N_W) {1'b0}}, log2n};
    return (16'd1 << log2n) + (n << 1) + 16'd3 * ((n - 16'd1) >> 1) + 16'd1;
  endfunction

  // Count frames inside, from the input start to the done event
  logic [COUNT_W-1:0] clock_count;
  logic [COUNT_W-1:0] stamp         [STAMPS];
  logic [  TAG_W-1:0] stamp_tag     [STAMPS];
  logic [STAMP_W-1:0] stamp_write;
  logic [STAMP_W-1:0] stamp_read;
  logic [        3:0] frames_inside;
  logic [COUNT_W-1:0] window_bins;
  typedef logic [`BW_CFG_WIN_START] start_field_t;
  localparam int START_LSB = $low(start_field_t);

  logic [       11:0] head_start;
  logic               input_start;
  logic [STAMP_W-1:0] window_head;

  // A window can start in the clock in which the frame before it is done
  assign input_start = s_valid && s_sop;
  assign window_head = stamp_read + {{(STAMP_W - 1) {1'b0}}, done_valid};
  assign head_start  = table_cfg[int'(stamp_tag[window_head])*CFG_W+START_LSB+:12];

  always_ff @(posedge clk) begin
    if (rst) begin
      clock_count   <= '0;
      stamp_write   <= '0;
      stamp_read    <= '0;
      frames_inside <= '0;
      window_bins   <= '0;
    end else begin
      clock_count <= clock_count + 1'b1;
      if (input_start) begin
        stamp[stamp_write]     <= clock_count;
        stamp_tag[stamp_write] <= s_tag;
        stamp_write            <= stamp_write + 1'b1;
      end
      if (done_valid) begin
        stamp_read <= stamp_read + 1'b1;
      end
      frames_inside <= frames_inside + 4'(input_start) - 4'(done_valid);
      if (m_valid && m_sop) begin
        window_bins <= 1;
      end else if (m_valid) begin
        window_bins <= window_bins + 1'b1;
      end
    end
  end

  // Nothing leaves in reset
  reset_quiet :
  assert property (@(posedge clk) rst |=> !m_valid && !done_valid && !event_saturation);

  // Window bins are consecutive and start at bin 0
  start_is_bin_zero :
  assert property (@(posedge clk) disable iff (rst) m_sop |-> m_valid && m_index == '0);

  bins_consecutive :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_sop |-> $past(
      m_valid
  ) && m_index == $past(
      m_index
  ) + 1'b1 && m_tag == $past(
      m_tag
  ));

  saturation_in_window :
  assert property (@(posedge clk) disable iff (rst) event_saturation |-> m_valid);

  // The window starts w0 clocks after the latency, for the oldest frame inside
  window_latency :
  assert property (@(posedge clk) disable iff (rst) m_sop && frames_inside != '0 |->
      (clock_count - stamp[window_head]) ==
      latency(
      cfg_log2n
  ) + {4'd0, head_start} && m_tag == stamp_tag[window_head]);

  // One done per frame, in order, complete only after all the window's bins
  done_has_frame :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> frames_inside != '0 &&
      done_tag == stamp_tag[stamp_read]);

  complete_after_last_bin :
  assert property (@(posedge clk) disable iff (rst) done_valid && done_complete |-> $past(
      m_valid && m_index == WIN_LAST && m_tag == done_tag
  ) && window_bins == 16'd1024);

  last_bin_completes :
  assert property (@(posedge clk) disable iff (rst) m_valid && m_index == WIN_LAST |=>
      done_valid && done_complete);

  frames_in_table :
  assert property (@(posedge clk) disable iff (rst) frames_inside <= 4'd8);

  // The size is static while a frame is inside
  size_static :
  assert property (@(posedge clk) disable iff (rst) frames_inside != '0 |-> $stable(cfg_log2n));

  size_legal :
  assert property (@(posedge clk) disable iff (rst) frames_inside != '0 |->
      cfg_log2n >= `BW_LOG2N_1K && cfg_log2n <= LOG2N_TOP);

  // Coverage
  incomplete_done :
  cover property (@(posedge clk) disable iff (rst) done_valid && !done_complete);

  saturated_bin :
  cover property (@(posedge clk) disable iff (rst) event_saturation);

endmodule

bind bw_ifft bw_ifft_checker #(
    .LOG2N_MAX(LOG2N_MAX)
) u_ifft_checker (
    .clk             (clk),
    .rst             (rst),
    .cfg_log2n       (cfg_log2n),
    .table_cfg       (table_cfg),
    .s_valid         (s_valid),
    .s_sop           (s_sop),
    .s_tag           (s_tag),
    .m_valid         (m_valid),
    .m_sop           (m_sop),
    .m_tag           (m_tag),
    .m_index         (m_index),
    .done_valid      (done_valid),
    .done_tag        (done_tag),
    .done_complete   (done_complete),
    .event_saturation(event_saturation)
);
