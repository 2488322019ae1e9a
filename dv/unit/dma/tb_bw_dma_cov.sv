// Record writer covariance channel testbench

`timescale 1ns / 1ps
`include "bw_defs.vh"

module tb_bw_dma_cov;

  localparam CH = `BW_DMA_CHANNELS;
  localparam COV = 4;
  localparam BEATS = `BW_COV_RECORD_BEATS;
  localparam RECORD_BYTES = BEATS * 32;
  localparam RING_RECORDS = 3;
  localparam logic [63:0] BASE = 64'h0000_0005_0000_0F00;
  localparam DEPTH = `BW_TABLE_DEPTH;

  typedef logic [255:0] beat_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Unit ports
  logic  [   CH*64-1:0] cfg_ring_base;
  logic  [   CH*32-1:0] cfg_ring_size;
  logic  [   CH*32-1:0] cfg_ring_read;
  logic  [      CH-1:0] cmd_ring_restart = '0;
  logic                 s_cov_valid = 1'b0;
  logic                 s_cov_first = 1'b0;
  logic                 s_cov_last = 1'b0;
  beat_t                s_cov_data = '0;
  logic                 awvalid;
  logic                 awready;
  logic  [         3:0] awid;
  logic  [        63:0] awaddr;
  logic  [         7:0] awlen;
  logic                 wvalid;
  logic                 wready;
  beat_t                wdata;
  logic                 wlast;
  logic                 bvalid = 1'b0;
  logic  [         3:0] bid = '0;
  logic  [         1:0] bresp = '0;
  logic  [   CH*32-1:0] ring_write;
  logic  [   CH*32-1:0] ring_admit;
  logic  [   CH*32-1:0] ring_drops;
  logic  [      CH-1:0] ring_stopped;
  logic  [        31:0] cov_written;
  logic                 event_error;
  logic  [         2:0] error_channel;

  bw_dma #(
      .SLOTS(4)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .cfg_ring_base      (cfg_ring_base),
      .cfg_ring_size      (cfg_ring_size),
      .cfg_ring_read      (cfg_ring_read),
      .cmd_ring_restart   (cmd_ring_restart),
      .table_cfg          ('0),
      .table_timestamp    ('0),
      .table_period       ('0),
      .table_set          ('0),
      .table_invalid      ('0),
      .table_paused       ('0),
      .s_path_valid       (1'b0),
      .s_path_data        ('0),
      .s_drain_valid      (1'b0),
      .s_drain_ready      (),
      .s_drain_first      (1'b0),
      .s_drain_last       (1'b0),
      .s_drain_data       ('0),
      .s_coh_valid        (1'b0),
      .s_coh_ready        (),
      .s_coh_first        (1'b0),
      .s_coh_last         (1'b0),
      .s_coh_data         ('0),
      .s_cov_valid        (s_cov_valid),
      .s_cov_first        (s_cov_first),
      .s_cov_last         (s_cov_last),
      .s_cov_data         (s_cov_data),
      .s_win_valid        (1'b0),
      .s_win_sop          (1'b0),
      .s_win_tag          ('0),
      .s_win_index        ('0),
      .s_win_data         ('0),
      .s_win_done_valid   (1'b0),
      .s_win_done_tag     ('0),
      .s_win_done_complete(1'b0),
      .release_valid      (),
      .release_tag        (),
      .m_axi_awvalid      (awvalid),
      .m_axi_awready      (awready),
      .m_axi_awid         (awid),
      .m_axi_awaddr       (awaddr),
      .m_axi_awlen        (awlen),
      .m_axi_awsize       (),
      .m_axi_awburst      (),
      .m_axi_awcache      (),
      .m_axi_awprot       (),
      .m_axi_wvalid       (wvalid),
      .m_axi_wready       (wready),
      .m_axi_wdata        (wdata),
      .m_axi_wstrb        (),
      .m_axi_wlast        (wlast),
      .m_axi_bvalid       (bvalid),
      .m_axi_bready       (),
      .m_axi_bid          (bid),
      .m_axi_bresp        (bresp),
      .ring_write         (ring_write),
      .ring_admit         (ring_admit),
      .ring_drops         (ring_drops),
      .ring_stopped       (ring_stopped),
      .coh_written        (),
      .cov_written        (cov_written),
      .event_error        (event_error),
      .error_channel      (error_channel),
      .error_resp         (),
      .error_addr         ()
  );

  int errors = 0;

  task automatic fail(string message);
    $error("tb_bw_dma_cov: %s (cycle %0d)", message, cycle);
    errors++;
  endtask

  // Beat of a record, numbered by the record's sequence
  function automatic beat_t cov_beat(int seq, int beat);
    beat_t value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] = (32'(seq) * 32'h9E3779B1) ^ (32'(beat) * 32'h85EBCA77) ^ 32'(word);
    end
    value[31:0] = {16'(seq), 16'(beat)};
    return value;
  endfunction

  // Slave: random ready, one response per burst in order, an error on request
  beat_t            memory    [logic [58:0]];
  logic      [63:0] aw_addr_q [$];
  int               aw_len_q  [$];
  int               b_due_q   [$];
  beat_t            w_data_q  [$];
  bit               w_last_q  [$];
  logic      [ 1:0] b_resp_q  [$];
  int               error_burst = -1;
  int               bursts = 0;
  int               ready_percent = 70;

  always @(posedge clk) begin
    awready <= ($urandom_range(99, 0) < ready_percent);
    wready  <= ($urandom_range(99, 0) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst) begin
      aw_addr_q.delete();
      aw_len_q.delete();
      b_due_q.delete();
      b_resp_q.delete();
      w_data_q.delete();
      w_last_q.delete();
      bvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        if (awid != 4'(COV)) fail($sformatf("burst on channel %0d", awid));
        if ((awaddr >> 12) != ((awaddr + 64'((awlen + 1) * 32) - 1) >> 12)) begin
          fail($sformatf("burst at %h crosses 4 KB", awaddr));
        end
        aw_addr_q.push_back(awaddr);
        aw_len_q.push_back(awlen + 1);
      end
      if (wvalid && wready) begin
        w_data_q.push_back(wdata);
        w_last_q.push_back(wlast);
      end

      // Take each burst once its address and all of its data are in, in
      // either order
      while (aw_addr_q.size() != 0 && w_data_q.size() >= aw_len_q[0]) begin
        for (int beat = 0; beat < aw_len_q[0]; beat++) begin
          memory[(aw_addr_q[0]+64'(beat*32))>>5] = w_data_q.pop_front();
          if (w_last_q.pop_front() != (beat == aw_len_q[0] - 1)) fail("wlast wrong");
        end
        bursts++;
        b_due_q.push_back(int'(cycle) + $urandom_range(12, 2));
        b_resp_q.push_back((bursts == error_burst) ? `BW_RESP_SLVERR : `BW_RESP_OKAY);
        if (bursts == error_burst) $display("tb_bw_dma_cov: SLVERR for burst %0d", bursts);
        void'(aw_addr_q.pop_front());
        void'(aw_len_q.pop_front());
      end
      bvalid <= 1'b0;
      if (b_due_q.size() != 0 && b_due_q[0] <= int'(cycle)) begin
        bvalid <= 1'b1;
        bid    <= 4'(COV);
        bresp  <= b_resp_q.pop_front();
        void'(b_due_q.pop_front());
      end
    end
  end

  // Source: every record on consecutive clocks, never held. The valid falls
  // only where a gap follows, because a second nonblocking write to it in the
  // same time step is lost under Verilator's timing.
  int sent = 0;
  int next_seq = 0;

  task automatic send_record(bit another = 0);
    for (int beat = 0; beat < BEATS; beat++) begin
      s_cov_valid <= 1'b1;
      s_cov_first <= (beat == 0);
      s_cov_last  <= (beat == BEATS - 1);
      s_cov_data  <= cov_beat(next_seq, beat);
      @(posedge clk);
    end
    if (!another) begin
      s_cov_valid <= 1'b0;
      s_cov_first <= 1'b0;
      s_cov_last  <= 1'b0;
    end
    next_seq++;
    sent++;
  endtask

  // Host: read every whole record from the read pointer to the write pointer
  int read_records = 0;
  int last_seq = -1;

  task automatic consume();
    logic [31:0] read = cfg_ring_read[COV*32+:32];
    logic [31:0] write = ring_write[COV*32+:32];
    while (read != write) begin
      logic [63:0] addr = BASE + 64'(read[30:0]);
      beat_t first = memory.exists(addr >> 5) ? memory[addr>>5] : 'x;
      int seq = int'(first[31:16]);
      if (seq <= last_seq) fail($sformatf("record %0d after record %0d", seq, last_seq));
      for (int beat = 0; beat < BEATS; beat++) begin
        logic [63:0] at = addr + 64'(beat * 32);
        if (!memory.exists(at >> 5) || memory[at>>5] !== cov_beat(seq, beat)) begin
          fail($sformatf("record %0d beat %0d at %h", seq, beat, at));
        end
      end
      last_seq = seq;
      read_records++;
      read = ({1'b0, read[30:0]} + RECORD_BYTES >= RING_RECORDS * RECORD_BYTES) ?
          {~read[31], 31'd0} : read + RECORD_BYTES;
    end
    cfg_ring_read[COV*32+:32] = read;
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 100) begin
      @(posedge clk);
      quiet = (!awvalid && !wvalid && b_due_q.size() == 0 &&
               (ring_stopped[COV] || ring_write[COV*32+:32] == ring_admit[COV*32+:32])) ?
          quiet + 1 : 0;
    end
  endtask

  task automatic check_balance(string phase);
    int drops = ring_drops[COV*32+:32];
    $display("tb_bw_dma_cov: %s: sent %0d, written %0d, read %0d, dropped %0d", phase, sent,
             cov_written, read_records, drops);
    if (int'(cov_written) + drops != sent) begin
      fail($sformatf("%s: %0d written + %0d dropped != %0d sent", phase, cov_written, drops, sent));
    end
    if (read_records != int'(cov_written)) fail("records read differ from cov_written");
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("tb_bw_dma_cov: PASS");
    end else begin
      $display("tb_bw_dma_cov: FAIL, %0d errors", errors);
    end
    $finish;
  endtask

  initial begin
    cfg_ring_base = '0;
    cfg_ring_size = '0;
    cfg_ring_read = '0;
    cfg_ring_base[COV*64+:64] = BASE;
    cfg_ring_size[COV*32+:32] = RING_RECORDS * RECORD_BYTES;
    void'($urandom(5));
    $display("tb_bw_dma_cov: covariance channel, %0d-beat records, ring of %0d", BEATS,
             RING_RECORDS);
    repeat (4) @(posedge clk);

    // A record whose first beat comes in the first clock after reset
    if ($test$plusargs("after_reset")) begin
      $display("tb_bw_dma_cov: a record from the first clock after reset");
      rst <= 1'b0;
      send_record();
      wait_idle();
      consume();
      check_balance("after reset");
      if (cov_written != 32'd0) fail($sformatf("%0d records written, 0 expected", cov_written));
      if (ring_drops[COV*32+:32] != 32'd1) begin
        fail($sformatf("%0d records dropped, 1 expected", ring_drops[COV*32+:32]));
      end
      finish();
    end

    rst <= 1'b0;
    repeat (4) @(posedge clk);

    // Records with gaps, the host reading now and then
    $display("tb_bw_dma_cov: records with gaps and a slow host");
    for (int index = 0; index < 24; index++) begin
      send_record();
      repeat ($urandom_range(60, 0)) @(posedge clk);
      if ($urandom_range(2, 0) == 0) consume();
    end
    wait_idle();
    consume();
    check_balance("gaps");

    // Back-to-back records into a full ring and FIFO
    $display("tb_bw_dma_cov: back-to-back records");
    ready_percent = 20;
    for (int index = 0; index < 8; index++) send_record(index < 7);
    ready_percent = 70;
    wait_idle();
    consume();
    check_balance("back to back");
    if (ring_drops[COV*32+:32] == 0) fail("no record was dropped");

    // A write error stops the channel and a restart resumes it
    $display("tb_bw_dma_cov: write error and restart");
    error_burst = bursts + 2;
    for (int index = 0; index < 4; index++) begin
      send_record();
      repeat (20) @(posedge clk);
    end
    wait_idle();
    if (!ring_stopped[COV]) fail("channel 4 did not stop");
    if (error_channel != 3'd4) fail($sformatf("error channel %0d", error_channel));
    consume();
    send_record();
    cmd_ring_restart[COV] <= 1'b1;
    @(posedge clk);
    cmd_ring_restart[COV] <= 1'b0;
    repeat (50) @(posedge clk);
    if (ring_stopped[COV]) fail("channel 4 still stopped after the restart");
    for (int index = 0; index < 3; index++) begin
      send_record();
      repeat (80) @(posedge clk);
      consume();
    end
    wait_idle();
    consume();
    check_balance("restart");

    finish();
  end

  // Cycle watchdog
  initial begin
    #2000000;
    $fatal(1, "tb_bw_dma_cov: watchdog");
  end

endmodule
