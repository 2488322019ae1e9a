// Record writer proof harness

`include "bw_defs.vh"

module bw_dma_formal #(
    parameter SLOTS        = 1,
    parameter BODY_BEATS   = 2,
    parameter RECORD_BEATS = BODY_BEATS + 1,
    parameter CH           = `BW_DMA_CHANNELS,
    parameter DEPTH        = `BW_TABLE_DEPTH
) (
    input logic clk,
    input logic rst,
    input logic [CH-1:0] ring_open_in,
    input logic [CH-1:0] ring_open_late,
    input logic [CH-1:0] cmd_ring_restart,
    input logic [CH-1:0] host_catch_up,
    input logic [DEPTH*`BW_CFG_W-1:0] table_cfg,
    input logic [DEPTH*64-1:0] table_timestamp,
    input logic [DEPTH*32-1:0] table_period,
    input logic [DEPTH-1:0] table_invalid,
    input logic [DEPTH-1:0] table_paused,
    input logic s_path_valid,
    input logic [255:0] s_path_data,
    input logic s_drain_valid,
    input logic s_drain_first,
    input logic s_drain_last,
    input logic [255:0] s_drain_data,
    input logic s_coh_valid,
    input logic s_coh_first,
    input logic s_coh_last,
    input logic [255:0] s_coh_data,
    input logic s_cov_valid,
    input logic [255:0] s_cov_data,
    input logic s_win_valid,
    input logic s_win_sop,
    input logic [2:0] s_win_tag,
    input logic [9:0] s_win_index,
    input logic [SLOTS*32-1:0] s_win_data,
    input logic s_win_done_valid,
    input logic [2:0] s_win_done_tag,
    input logic s_win_done_complete,
    input logic awready,
    input logic wready,
    input logic bvalid,
    input logic [3:0] bid,
    input logic [1:0] bresp
);

  // Every input is free and constrained below. The host opens any ring while
  // reset is asserted or later, and a ring that is not open has size 0. A
  // closed ring admits nothing, so its pointers are still at 0 when it opens.
  // The size is registered inside, so no record comes in the clock after a
  // change.
  logic [   CH-1:0] ring_open;
  logic             rings_changed;
  logic             record_offered;

  logic             s_drain_ready;
  logic             s_coh_ready;
  logic [     31:0] coh_written;
  logic [     31:0] cov_written;
  logic             s_cov_first;
  logic             s_cov_last;
  logic             release_valid;
  logic [      2:0] release_tag;
  logic             awvalid;
  logic [      3:0] awid;
  logic [     63:0] awaddr;
  logic [      7:0] awlen;
  logic [      2:0] awsize;
  logic [      1:0] awburst;
  logic [      3:0] awcache;
  logic [      2:0] awprot;
  logic             wvalid;
  logic [    255:0] wdata;
  logic [     31:0] wstrb;
  logic             wlast;
  logic             bready;
  logic [CH*32-1:0] ring_write;
  logic [CH*32-1:0] ring_admit;
  logic [CH*32-1:0] ring_drops;
  logic [   CH-1:0] ring_stopped;
  logic             event_error;
  logic [      2:0] error_channel;
  logic [      1:0] error_resp;
  logic [     63:0] error_addr;
  logic [CH*32-1:0] host_read;

  // Fix the ring bases so that every ring crosses a 4 KB boundary, where
  // bursts are split. Free bases made every step about three times slower,
  // and simulation covers other bases.
  localparam logic [63:0] BASE_PATH = 64'h0000_0010_0000_0FC0;
  localparam logic [63:0] BASE_DRAIN = 64'h0000_0020_0000_0F80;
  localparam logic [63:0] BASE_SNAP = 64'h0000_0030_0000_0F80;
  localparam logic [63:0] BASE_COH = 64'h0000_0040_0000_0FC0;
  localparam logic [63:0] BASE_COV = 64'h0000_0050_0000_0FC0;

  // Small rings: four path records, three covariance records and two
  // records on every other channel. The covariance ring holds one record
  // more than its FIFO, so that the FIFO rule decides some admissions.
  localparam COV_BEATS = 2;
  localparam logic [31:0] PATH_SIZE = 4 * 32;
  localparam logic [31:0] BLOCK_SIZE = 2 * RECORD_BEATS * 32;
  localparam logic [31:0] COV_SIZE = 3 * COV_BEATS * 32;

  logic [CH*32-1:0] ring_size;
  assign ring_size = {
    ring_open[4] ? COV_SIZE : 32'd0,
    ring_open[3] ? BLOCK_SIZE : 32'd0,
    ring_open[2] ? BLOCK_SIZE : 32'd0,
    ring_open[1] ? BLOCK_SIZE : 32'd0,
    ring_open[0] ? PATH_SIZE : 32'd0
  };

  bw_dma #(
      .SLOTS      (SLOTS),
      .PATH_DEPTH (4),
      .DRAIN_DEPTH(8),
      .SNAP_DEPTH (8),
      .COH_DEPTH  (8),
      .BODY_BEATS (BODY_BEATS),
      .COV_BEATS  (COV_BEATS)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .cfg_ring_base      ({BASE_COV, BASE_COH, BASE_SNAP, BASE_DRAIN, BASE_PATH}),
      .cfg_ring_size      (ring_size),
      .cfg_ring_read      (host_read),
      .cmd_ring_restart   (cmd_ring_restart),
      .table_cfg          (table_cfg),
      .table_timestamp    (table_timestamp),
      .table_period       (table_period),
      .table_set          ('0),
      .table_invalid      (table_invalid),
      .table_paused       (table_paused),
      .s_path_valid       (s_path_valid),
      .s_path_data        (s_path_data),
      .s_drain_valid      (s_drain_valid),
      .s_drain_ready      (s_drain_ready),
      .s_drain_first      (s_drain_first),
      .s_drain_last       (s_drain_last),
      .s_drain_data       (s_drain_data),
      .s_coh_valid        (s_coh_valid),
      .s_coh_ready        (s_coh_ready),
      .s_coh_first        (s_coh_first),
      .s_coh_last         (s_coh_last),
      .s_coh_data         (s_coh_data),
      .s_cov_valid        (s_cov_valid),
      .s_cov_first        (s_cov_first),
      .s_cov_last         (s_cov_last),
      .s_cov_data         (s_cov_data),
      .s_win_valid        (s_win_valid),
      .s_win_sop          (s_win_sop),
      .s_win_tag          (s_win_tag),
      .s_win_index        (s_win_index),
      .s_win_data         (s_win_data),
      .s_win_done_valid   (s_win_done_valid),
      .s_win_done_tag     (s_win_done_tag),
      .s_win_done_complete(s_win_done_complete),
      .release_valid      (release_valid),
      .release_tag        (release_tag),
      .m_axi_awvalid      (awvalid),
      .m_axi_awready      (awready),
      .m_axi_awid         (awid),
      .m_axi_awaddr       (awaddr),
      .m_axi_awlen        (awlen),
      .m_axi_awsize       (awsize),
      .m_axi_awburst      (awburst),
      .m_axi_awcache      (awcache),
      .m_axi_awprot       (awprot),
      .m_axi_wvalid       (wvalid),
      .m_axi_wready       (wready),
      .m_axi_wdata        (wdata),
      .m_axi_wstrb        (wstrb),
      .m_axi_wlast        (wlast),
      .m_axi_bvalid       (bvalid),
      .m_axi_bready       (bready),
      .m_axi_bid          (bid),
      .m_axi_bresp        (bresp),
      .ring_write         (ring_write),
      .ring_admit         (ring_admit),
      .ring_drops         (ring_drops),
      .ring_stopped       (ring_stopped),
      .coh_written        (coh_written),
      .cov_written        (cov_written),
      .event_error        (event_error),
      .error_channel      (error_channel),
      .error_resp         (error_resp),
      .error_addr         (error_addr)
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  assign record_offered = s_path_valid || s_drain_valid || s_coh_valid || s_cov_valid ||
      s_win_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      ring_open <= ring_open_in;
    end else begin
      ring_open <= ring_open | ring_open_late;
    end
    rings_changed <= !started || (rst ? (ring_open_in != ring_open) :
                                  ((ring_open | ring_open_late) != ring_open));
  end

  always_comb begin
    if (record_offered) assume (!rings_changed);
  end

  always_comb begin
    if (!started) assume (rst);
  end

  // The host catches up with the write pointer whenever it likes
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CH; channel++) begin
      if (rst) begin
        host_read[channel*32+:32] <= '0;
      end else if (host_catch_up[channel]) begin
        host_read[channel*32+:32] <= ring_write[channel*32+:32];
      end
    end
  end

  // Responses only for bursts that were issued, in the channel's own order.
  // The checker keeps the bursts that wait for a response, so its queue is
  // used here.
  always_comb begin
    if (bvalid) begin
      assume (bid < 4'd5);
      assume (dut.u_dma_checker.b_tail[bid[2:0]] != dut.u_dma_checker.b_head[bid[2:0]]);
    end
  end

  // The drain source sends whole records and holds a waiting beat. The
  // checker counts the beats of each stream's record, so its count is used.
  logic [7:0] drain_beat;
  logic       drain_waiting;
  logic       drain_first_held;
  logic       drain_last_held;
  assign drain_beat = 8'(dut.u_dma_checker.position[0]);
  always_ff @(posedge clk) begin
    if (rst) begin
      drain_waiting <= 1'b0;
    end else begin
      drain_waiting    <= s_drain_valid && !s_drain_ready;
      drain_first_held <= s_drain_first;
      drain_last_held  <= s_drain_last;
    end
  end

  always_comb begin
    if (s_drain_valid) begin
      assume (s_drain_first == (drain_beat == 8'd0));
      assume (s_drain_last == (drain_beat == 8'(RECORD_BEATS - 1)));
    end
    if (drain_waiting && !rst) begin
      assume (s_drain_valid && s_drain_first == drain_first_held &&
              s_drain_last == drain_last_held);
    end
  end

  // The coherent source follows the same rules
  logic [7:0] coh_beat;
  logic       coh_waiting;
  logic       coh_first_held;
  logic       coh_last_held;
  assign coh_beat = 8'(dut.u_dma_checker.position[1]);
  always_ff @(posedge clk) begin
    if (rst) begin
      coh_waiting <= 1'b0;
    end else begin
      coh_waiting    <= s_coh_valid && !s_coh_ready;
      coh_first_held <= s_coh_first;
      coh_last_held  <= s_coh_last;
    end
  end

  always_comb begin
    if (s_coh_valid) begin
      assume (s_coh_first == (coh_beat == 8'd0));
      assume (s_coh_last == (coh_beat == 8'(RECORD_BEATS - 1)));
    end
    if (coh_waiting && !rst) begin
      assume (s_coh_valid && s_coh_first == coh_first_held && s_coh_last == coh_last_held);
    end
  end

  // Window bins arrive in order, 16 to a window here. The checker counts
  // the bins of the window at the port, so its count is used.
  logic [4:0] window_next;
  assign window_next = 5'(dut.u_dma_checker.port_next);

  always_comb begin
    if (s_win_valid && s_win_sop) assume (s_win_index == 10'd0);
    if (s_win_valid && !s_win_sop) begin
      assume (window_next < 5'd16);
      assume (s_win_index == {5'd0, window_next});
    end
  end

  // The covariance source never waits and sends whole records, so the
  // flags follow the checker's count of the beats that it has sent
  logic [7:0] cov_beat;
  assign cov_beat = 8'(dut.u_dma_checker.position[2]);
  assign s_cov_first = (cov_beat == 8'd0);
  assign s_cov_last = (cov_beat == 8'(COV_BEATS - 1));

  // Every bin of a window carries the tag of its first bin
  always_comb begin
    if (s_win_valid && !s_win_sop) assume (s_win_tag == dut.u_dma_checker.port_tag);
  end

  // Mark every window that was cut by the next first bin or a done event
  logic windows_whole;
  always_ff @(posedge clk) begin
    if (rst) begin
      windows_whole <= 1'b1;
    end else if (((s_win_valid && s_win_sop) || s_win_done_valid) && (window_next != 5'd16)) begin
      windows_whole <= 1'b0;
    end
  end

`ifdef COVER_WHOLE_SNAPSHOT
  // Keep the other channels, restarts and the slave quiet, which keeps the
  // deep cover of a whole window fast
  always_comb begin
    assume (!s_path_valid && !s_drain_valid && !s_coh_valid && !s_cov_valid &&
            (cmd_ring_restart == '0));
    assume (awready && wready && (bresp == 2'b00));
    if (started) assume (!rst);
  end
`endif

  // Reach a committed record on each channel, and on all five at once
  path_record_written :
  cover property (@(posedge clk) !rst && (ring_write[31:0] != 32'd0));

  drain_record_written :
  cover property (@(posedge clk) !rst && (ring_write[63:32] != 32'd0));

  snap_record_written :
  cover property (@(posedge clk) !rst && (ring_write[95:64] != 32'd0));

  coh_record_written :
  cover property (@(posedge clk) !rst && (ring_write[127:96] != 32'd0));

  cov_record_written :
  cover property (@(posedge clk) !rst && (ring_write[159:128] != 32'd0));

  every_record_written :
  cover property (@(posedge clk) !rst && (ring_write[31:0] != 32'd0) &&
                  (ring_write[63:32] != 32'd0) && (ring_write[95:64] != 32'd0) &&
                  (ring_write[127:96] != 32'd0) && (ring_write[159:128] != 32'd0));

  // Every open coherent record is counted once the channel stops
  coh_lost_on_stop :
  cover property (@(posedge clk) !rst && ring_stopped[3] && (ring_drops[127:96] != 32'd0) &&
                  (ring_admit[127:96] != ring_write[127:96]));

  // Drop a covariance record for a full FIFO while the ring has room
  cov_dropped_for_fifo :
  cover property (@(posedge clk) !rst && dut.drop[4] && dut.running[4] && dut.room[4]);

  cov_lost_on_stop :
  cover property (@(posedge clk) !rst && ring_stopped[4] && (ring_drops[159:128] != 32'd0) &&
                  (ring_admit[159:128] != ring_write[159:128]));

  // Write a covariance record after a restart of its channel
  logic        cov_restarted;
  logic [31:0] cov_written_at_restart;
  always_ff @(posedge clk) begin
    if (rst) begin
      cov_restarted <= 1'b0;
    end else if (cmd_ring_restart[4]) begin
      cov_restarted          <= 1'b1;
      cov_written_at_restart <= cov_written;
    end
  end

  cov_written_after_restart :
  cover property (@(posedge clk) !rst && cov_restarted && (cov_written != cov_written_at_restart));

  // Reach a snapshot record of a whole window
  snap_whole_record_written :
  cover property (@(posedge clk) !rst && windows_whole && (ring_write[95:64] != 32'd0));

  // A snapshot is written after the path channel stopped on an error
  snap_after_path_error :
  cover property (@(posedge clk) !rst && ring_stopped[0] && (ring_write[95:64] != 32'd0));

endmodule
