// Record writer testbench

`timescale 1ns / 1ps
`include "bw_defs.vh"

module tb_bw_dma;

  parameter SLOTS = 4;

  // Channel 4 stays closed unless a case opens it
  localparam CH_ALL = `BW_DMA_CHANNELS;
  localparam CH = CH_ALL;
  localparam COH = 3;
  localparam COV = 4;
  localparam COV_BEATS = `BW_COV_RECORD_BEATS;
  localparam COV_BYTES = COV_BEATS * 32;
  localparam COV_FIFO = 2 * COV_BEATS;
  localparam FIRST_CHANNELS = 3;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam REC_BYTES = 4128;
  localparam SNAP_SHORT = 18;
  localparam BODY = `BW_BODY_BEATS;
  localparam WIN = `BW_WIN_BINS;

  typedef logic [255:0] beat_t;

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst;
  always #1 clk = ~clk;

  longint cycle = 0;
  longint watchdog_limit = 400000;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "tb_bw_dma: watchdog after %0d cycles", cycle);
    end
  end

  // Design under test
  logic  [  CH_ALL*64-1:0] cfg_ring_base;
  logic  [  CH_ALL*32-1:0] cfg_ring_size;
  logic  [  CH_ALL*32-1:0] cfg_ring_read;
  logic  [     CH_ALL-1:0] cmd_ring_restart;
  logic  [DEPTH*CFG_W-1:0] table_cfg;
  logic  [   DEPTH*64-1:0] table_timestamp;
  logic  [   DEPTH*32-1:0] table_period;
  logic  [      DEPTH-1:0] table_invalid;
  logic  [      DEPTH-1:0] table_paused;
  logic                    s_path_valid;
  beat_t                   s_path_data;
  logic                    s_drain_valid;
  logic                    s_drain_ready;
  logic                    s_drain_first;
  logic                    s_drain_last;
  beat_t                   s_drain_data;
  logic                    s_coh_valid;
  logic                    s_coh_ready;
  logic                    s_coh_first;
  logic                    s_coh_last;
  beat_t                   s_coh_data;
  logic  [           31:0] coh_written;
  logic                    s_cov_valid;
  logic                    s_cov_first;
  logic                    s_cov_last;
  beat_t                   s_cov_data;
  logic  [           31:0] cov_written;
  logic                    s_win_valid;
  logic                    s_win_sop;
  logic  [            2:0] s_win_tag;
  logic  [            9:0] s_win_index;
  logic  [   SLOTS*32-1:0] s_win_data;
  logic                    s_win_done_valid;
  logic  [            2:0] s_win_done_tag;
  logic                    s_win_done_complete;
  logic                    release_valid;
  logic  [            2:0] release_tag;
  logic                    awvalid;
  logic                    awready;
  logic  [            3:0] awid;
  logic  [           63:0] awaddr;
  logic  [            7:0] awlen;
  logic  [            2:0] awsize;
  logic  [            1:0] awburst;
  logic  [            3:0] awcache;
  logic  [            2:0] awprot;
  logic                    wvalid;
  logic                    wready;
  beat_t                   wdata;
  logic  [           31:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic  [            3:0] bid;
  logic  [            1:0] bresp;
  logic  [  CH_ALL*32-1:0] ring_write;
  logic  [  CH_ALL*32-1:0] ring_admit;
  logic  [  CH_ALL*32-1:0] ring_drops;
  logic  [     CH_ALL-1:0] ring_stopped;
  logic                    event_error;
  logic  [            2:0] error_channel;
  logic  [            1:0] error_resp;
  logic  [           63:0] error_addr;

  bw_dma #(
      .SLOTS(SLOTS)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .cfg_ring_base      (cfg_ring_base),
      .cfg_ring_size      (cfg_ring_size),
      .cfg_ring_read      (cfg_ring_read),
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

  // Channels in use, four unless channel 4 is open
  int channel_count = CH - 1;

  // Record sizes and ring geometry
  function automatic int record_bytes(int channel);
    if (channel == COV) return COV_BYTES;
    return (channel == 0) ? 32 : REC_BYTES;
  endfunction

  function automatic logic [63:0] base_of(int channel);
    return cfg_ring_base[channel*64+:64];
  endfunction

  function automatic int size_of(int channel);
    return cfg_ring_size[channel*32+:32];
  endfunction

  // Pointer step of the ring protocol
  function automatic logic [31:0] ptr_next(int channel, logic [31:0] ptr);
    int r = record_bytes(channel);
    if (ptr[30:0] + r >= size_of(channel)) begin
      return {~ptr[31], 31'd0};
    end
    return {ptr[31], ptr[30:0] + 31'(r)};
  endfunction

  // Bytes from one pointer to a later one
  function automatic int ring_distance(int channel, logic [31:0] from, logic [31:0] to);
    if (from[31] == to[31]) return int'(to[30:0]) - int'(from[30:0]);
    return size_of(channel) - int'(from[30:0]) + int'(to[30:0]);
  endfunction

  // Payload of source records, identified by word 7
  function automatic beat_t source_beat(int channel, int seq, int index);
    beat_t beat;
    for (int word = 0; word < 7; word++) begin
      beat[word*32+:32] = (32'(seq) * 32'h9E3779B1) ^ (32'(index) * 32'h85EBCA77) ^
          (32'(word) * 32'hC2B2AE3D) ^ (32'(channel) << 28);
    end
    beat[224+:32] = {4'(channel), 20'(seq), 8'(index)};
    return beat;
  endfunction

  // Window bin of a slot in a period
  function automatic logic [31:0] window_bin(int period, int slot, int bin);
    return (32'(period) * 32'h27D4EB2F) ^ (32'(slot) * 32'h165667B1) ^ (32'(bin) * 32'h61C88647);
  endfunction

  // Snapshot periods as the model sees them
  typedef struct {
    int          period;
    int          tag;
    logic [19:0] snap;
    logic [47:0] sweep;
    logic [11:0] w0;
    logic [63:0] timestamp;
    bit          invalid;
    bit          paused;
    int          bin_count;
    bit          cut_with_bin;
    longint      first_clock;
    longint      cut_clock;
  } window_t;

  typedef struct {
    int    period;
    int    entry;
    int    slot;
    int    window;
    beat_t beats[BODY+1];
  } snap_record_t;

  window_t      windows       [ $];
  snap_record_t snap_expected [ $];
  int           path_expected [ $];
  int           drain_expected[ $];
  int           coh_expected  [ $];

  int           sent          [CH];
  int           written       [CH];
  int           skipped       [CH];
  int           errors = 0;

  // Host memory, 32-byte words
  beat_t        memory        [longint];

  task automatic fail(string message);
    errors++;
    $error("tb_bw_dma: %s (cycle %0d)", message, cycle);
    if (errors >= 10) $fatal(1, "tb_bw_dma: FAIL, too many errors");
  endtask

  // ---------------------------------------------------------------------
  // AXI4 write slave with random latency, backpressure and errors
  // ---------------------------------------------------------------------

  typedef struct {
    int          id;
    logic [63:0] addr;
    int          beats;
  } aw_t;

  typedef struct {
    int          resp;
    longint      due;
    logic [63:0] addr;
  } b_t;

  int            aw_ready_percent = 100;
  int            w_ready_percent = 100;
  int            b_latency_min = 1;
  int            b_latency_max = 4;
  bit            aw_hold = 0;
  int            aw_gap = 0;
  int            aw_gap_count = 0;
  aw_t           aw_queue               [ $];
  beat_t         w_queue                [ $];
  bit            w_last_queue           [ $];
  b_t            b_queue                [CH] [$];
  int            bursts_seen            [CH];
  int            inject_burst           [CH];
  int            inject_resp            [CH];
  logic   [63:0] inject_addr;
  logic   [63:0] inject_address         [CH];
  longint        cov_sent_beats = 0;

  // Write pointer 4 as the channel 4 model has taken it, which the host
  // reads up to, so that the two agree in the clock of a move
  logic   [31:0] cov_seen_write = '0;
  int            aw_order               [ $];
  int            aw_full_mask           [ $];
  int            channel_outstanding    [CH];
  int            max_outstanding = 0;
  int            outstanding = 0;

  task automatic slave_reset();
    aw_queue.delete();
    w_queue.delete();
    w_last_queue.delete();
    for (int c = 0; c < CH; c++) begin
      b_queue[c].delete();
      bursts_seen[c]  = 0;
      inject_burst[c] = -1;
    end
    outstanding = 0;
    for (int c = 0; c < CH; c++) channel_outstanding[c] = 0;
  endtask

  // Unread region of a ring, from the host's read pointer to the write pointer
  function automatic bit in_unread(int channel, logic [63:0] addr);
    logic [31:0] read = cfg_ring_read[channel*32+:32];
    logic [31:0] write = ring_write[channel*32+:32];
    longint offset = longint'(addr) - longint'(base_of(channel));
    if (offset < 0 || offset >= size_of(channel)) return 0;
    if (read == write) return 0;
    if (read[31] == write[31]) return (offset >= read[30:0]) && (offset < write[30:0]);
    return (offset >= read[30:0]) || (offset < write[30:0]);
  endfunction

  task automatic accept_burst();
    aw_t aw = aw_queue.pop_front();
    int  resp = `BW_RESP_OKAY;
    b_t  entry;
    bursts_seen[aw.id]++;
    if (inject_burst[aw.id] == bursts_seen[aw.id]) begin
      resp = inject_resp[aw.id];
      inject_addr = aw.addr;
      inject_address[aw.id] = aw.addr;
      $display("tb_bw_dma: response %0d for burst %0d of channel %0d at %h", resp,
               bursts_seen[aw.id], aw.id, aw.addr);
    end
    for (int beat = 0; beat < aw.beats; beat++) begin
      beat_t data = w_queue.pop_front();
      bit    last = w_last_queue.pop_front();
      logic [63:0] addr = aw.addr + 64'(beat * 32);
      if (last != (beat == aw.beats - 1)) fail($sformatf("wlast wrong on beat %0d", beat));
      if (in_unread(aw.id, addr)) fail($sformatf("write to unread record at %h", addr));
      if (resp == `BW_RESP_OKAY) memory[addr>>5] = data;
    end
    if (aw.id == COV) cov_sent_beats += aw.beats;
    entry.resp = resp;
    entry.due  = cycle + $urandom_range(b_latency_max, b_latency_min);
    entry.addr = aw.addr;
    b_queue[aw.id].push_back(entry);
  endtask

  always @(posedge clk) begin
    if (rst) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      slave_reset();
    end else begin
      // Address channel
      if (awvalid && awready) begin
        automatic aw_t aw;
        automatic int  channel = awid;
        aw.id    = awid;
        aw.addr  = awaddr;
        aw.beats = awlen + 1;
        if (awid >= channel_count) fail($sformatf("awid %0d", awid));
        if (awlen > 15) fail($sformatf("burst of %0d beats", awlen + 1));
        if (awsize != 3'd5 || awburst != 2'b01) fail("awsize or awburst");
        if (awcache != 4'b0010 || awprot != 3'b010) fail("awcache or awprot");
        if (awaddr[4:0] != 0) fail("unaligned address");
        if ((awaddr >> 12) != ((awaddr + 64'((awlen + 1) * 32) - 1) >> 12)) begin
          fail($sformatf("burst at %h crosses 4 KB", awaddr));
        end
        if (channel < CH && (awaddr < base_of(
                channel
            ) || awaddr + (awlen + 1) * 32 > base_of(
                channel
            ) + size_of(
                channel
            ))) begin
          fail($sformatf("burst at %h outside ring %0d", awaddr, channel));
        end
        aw_queue.push_back(aw);
        aw_order.push_back(channel);

        // Channels near their limit of 8 bursts waiting for responses. The
        // design counts a response a clock after its handshake, so 6 here
        // can be 8 at the grant.
        begin
          automatic int mask = 0;
          for (int c = 0; c < CH; c++) if (channel_outstanding[c] >= 6) mask |= 1 << c;
          aw_full_mask.push_back(mask);
        end
        channel_outstanding[channel]++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      if (wvalid && wready) begin
        if (wstrb != '1) fail("wstrb not all ones");
        w_queue.push_back(wdata);
        w_last_queue.push_back(wlast);
      end
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        accept_burst();
      end

      // Response channel, in order per ID and in any order across IDs
      begin
        automatic bit presenting = bvalid;
        if (bvalid && bready) begin
          void'(b_queue[bid].pop_front());
          outstanding--;
          channel_outstanding[bid]--;
          presenting = 0;
        end
        if (!presenting) begin
          automatic int choice = -1;
          automatic int start = $urandom_range(channel_count - 1, 0);
          for (int step = 0; step < channel_count; step++) begin
            automatic int c = (start + step) % channel_count;
            if (choice < 0 && b_queue[c].size() > 0 && b_queue[c][0].due <= cycle) choice = c;
          end
          bvalid <= (choice >= 0);
          if (choice >= 0) begin
            bid   <= 4'(choice);
            bresp <= 2'(b_queue[choice][0].resp);
          end
        end
      end

      if (awvalid && awready) begin
        aw_gap_count <= aw_gap;
        awready      <= (aw_gap == 0) && !aw_hold && ($urandom_range(99, 0) < aw_ready_percent);
      end else begin
        if (aw_gap_count > 0) aw_gap_count <= aw_gap_count - 1;
        awready <= !aw_hold && (aw_gap_count <= 1) && ($urandom_range(99, 0) < aw_ready_percent);
      end
      wready <= ($urandom_range(99, 0) < w_ready_percent);
    end
  end

  // Nothing moves on the bus during reset
  always @(posedge clk) begin
    if (rst && (awvalid || wvalid)) fail("valid during reset");
  end

  // ---------------------------------------------------------------------
  // Host: consume and check records
  // ---------------------------------------------------------------------

  bit host_enable[CH];
  int host_period = 16;

  function automatic beat_t zero_beat();
    return '0;
  endfunction

  task automatic check_path(beat_t beat);
    int seq = beat[232+:20];
    while (path_expected.size() > 0 && path_expected[0] != seq) begin
      void'(path_expected.pop_front());
      skipped[0]++;
    end
    if (path_expected.size() == 0) begin
      fail($sformatf("path record %0d out of order or unknown", seq));
      return;
    end
    void'(path_expected.pop_front());
    if (beat !== source_beat(0, seq, 0)) fail($sformatf("path record %0d content", seq));
  endtask

  task automatic check_drain(logic [63:0] addr);
    beat_t first = memory.exists(addr >> 5) ? memory[addr>>5] : 'x;
    int    seq = first[232+:20];
    while (drain_expected.size() > 0 && drain_expected[0] != seq) begin
      void'(drain_expected.pop_front());
      skipped[1]++;
    end
    if (drain_expected.size() == 0) begin
      fail($sformatf("drain record %0d out of order or unknown", seq));
      return;
    end
    void'(drain_expected.pop_front());
    for (int beat = 0; beat <= BODY; beat++) begin
      logic [63:0] beat_addr = addr + 64'(beat * 32);
      if (!memory.exists(
              beat_addr >> 5
          ) || memory[beat_addr>>5] !== source_beat(
              1, seq, beat
          )) begin
        fail($sformatf("drain record %0d beat %0d", seq, beat));
        break;
      end
    end
  endtask

  task automatic check_coh(logic [63:0] addr);
    beat_t first = memory.exists(addr >> 5) ? memory[addr>>5] : 'x;
    int    seq = first[232+:20];
    while (coh_expected.size() > 0 && coh_expected[0] != seq) begin
      void'(coh_expected.pop_front());
      skipped[COH]++;
    end
    if (coh_expected.size() == 0) begin
      fail($sformatf("coherent record %0d out of order or unknown", seq));
      return;
    end
    void'(coh_expected.pop_front());
    for (int beat = 0; beat <= BODY; beat++) begin
      logic [63:0] beat_addr = addr + 64'(beat * 32);
      if (!memory.exists(
              beat_addr >> 5
          ) || memory[beat_addr>>5] !== source_beat(
              COH, seq, beat
          )) begin
        fail($sformatf("coherent record %0d beat %0d", seq, beat));
        break;
      end
    end
  endtask

  task automatic check_snap(logic [63:0] addr);
    beat_t header = memory.exists(addr >> 5) ? memory[addr>>5] : 'x;
    int    period = header[`BW_SNAP_PERIOD];
    int    slot = header[`BW_REC_SLOT];
    while (snap_expected.size() > 0 &&
           !(snap_expected[0].period == period && snap_expected[0].slot == slot)) begin
      void'(snap_expected.pop_front());
      skipped[2]++;
    end
    if (snap_expected.size() == 0) begin
      fail($sformatf("snapshot of period %0d slot %0d out of order or unknown", period, slot));
      return;
    end
    for (int beat = 0; beat <= BODY; beat++) begin
      logic [63:0] beat_addr = addr + 64'(beat * 32);
      if (!memory.exists(
              beat_addr >> 5
          ) || memory[beat_addr>>5] !== snap_expected[0].beats[beat]) begin
        fail($sformatf(
             "snapshot of period %0d slot %0d beat %0d: %h, expected %h",
             period,
             slot,
             beat,
             memory[beat_addr>>5],
             snap_expected[0].beats[beat]
             ));
        break;
      end
    end
    void'(snap_expected.pop_front());
  endtask

  // Read every complete record, clear it and move the read pointer
  task automatic host_consume(int channel);
    logic [31:0] read = cfg_ring_read[channel*32+:32];
    logic [31:0] write = (channel == COV) ? cov_seen_write : ring_write[channel*32+:32];
    int guard = 0;
    while (read != write && guard < 100000) begin
      logic [63:0] addr = base_of(channel) + 64'(read[30:0]);
      guard++;
      case (channel)
        0: check_path(memory.exists(addr >> 5) ? memory[addr>>5] : 'x);
        1: check_drain(addr);
        COH: check_coh(addr);
        COV: check_cov(addr, read);
        default: check_snap(addr);
      endcase
      for (int beat = 0; beat < record_bytes(channel) / 32; beat++) begin
        memory.delete((addr >> 5) + beat);
      end
      written[channel]++;
      read = ptr_next(channel, read);
    end
    cfg_ring_read[channel*32+:32] = read;
  endtask

  always @(posedge clk) begin
    if (!rst && (cycle % host_period) == 0) begin
      for (int channel = 0; channel < channel_count; channel++) begin
        if (host_enable[channel]) host_consume(channel);
      end
    end
  end

  // Pointers must only move by the protocol's rules
  logic [CH_ALL*32-1:0] last_write;
  always @(posedge clk) begin
    if (rst) begin
      last_write <= '0;
    end else begin
      for (int channel = 1; channel < channel_count; channel++) begin
        automatic logic [31:0] previous = last_write[channel*32+:32];
        automatic logic [31:0] current = ring_write[channel*32+:32];
        if (current != previous && current != ptr_next(channel, previous)) begin
          fail($sformatf("write pointer %0d jumped from %h to %h", channel, previous, current));
        end
      end
      last_write <= ring_write;
    end
  end

  // ---------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------

  int path_seq = 0;
  int drain_seq = 0;

  // Each source writes a valid at most once in a clock. A second nonblocking
  // write to it in the same time step is lost under Verilator's timing, so a
  // valid falls only where a gap or the end of the stream follows.
  task automatic send_path(int count, int gap_max);
    int gap;
    for (int index = 0; index < count; index++) begin
      s_path_valid <= 1'b1;
      s_path_data  <= source_beat(0, path_seq, 0);
      path_expected.push_back(path_seq);
      path_seq++;
      sent[0]++;
      @(posedge clk);
      gap = $urandom_range(gap_max, 0);
      if (gap > 0 || index == count - 1) s_path_valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
  endtask

  task automatic send_drain(int count, int gap_percent);
    for (int index = 0; index < count; index++) begin
      drain_expected.push_back(drain_seq);
      sent[1]++;
      for (int beat = 0; beat <= BODY; beat++) begin
        while ($urandom_range(
            99, 0
        ) < gap_percent) begin
          s_drain_valid <= 1'b0;
          @(posedge clk);
        end
        s_drain_valid <= 1'b1;
        s_drain_first <= (beat == 0);
        s_drain_last  <= (beat == BODY);
        s_drain_data  <= source_beat(1, drain_seq, beat);
        @(posedge clk);
        while (!s_drain_ready) @(posedge clk);
      end
      drain_seq++;
    end
    s_drain_valid <= 1'b0;
  endtask

  int coh_seq = 0;
  int coh_waits = 0;

  task automatic send_coh(int count, int gap_percent);
    for (int index = 0; index < count; index++) begin
      coh_expected.push_back(coh_seq);
      sent[COH]++;
      for (int beat = 0; beat <= BODY; beat++) begin
        while ($urandom_range(
            99, 0
        ) < gap_percent) begin
          s_coh_valid <= 1'b0;
          @(posedge clk);
        end
        s_coh_valid <= 1'b1;
        s_coh_first <= (beat == 0);
        s_coh_last  <= (beat == BODY);
        s_coh_data  <= source_beat(COH, coh_seq, beat);
        @(posedge clk);
        while (!s_coh_ready) begin
          coh_waits++;
          @(posedge clk);
        end
      end
      coh_seq++;
    end
    s_coh_valid <= 1'b0;
  endtask

  // Reference of the coherent channel's counts, from the ports alone. The
  // values of each clock are checked against those of the clock before: a
  // first beat that did not move the admit pointer is one drop, and the open
  // records between the write and admit pointers are lost at a stop, or at
  // the end of a restart unless a stop counted them.
  logic   [31:0] coh_last_write;
  logic   [31:0] coh_last_admit;
  logic   [31:0] coh_last_drops;
  logic   [31:0] coh_last_written;
  bit            coh_last_first;
  bit            coh_last_stopped;
  bit            coh_last_stop_rise;
  bit            coh_counted;
  bit            coh_monitor_live = 0;
  int            coh_stop_open = -1;
  longint        coh_stop_issued = 0;
  int            coh_restart_lost = 0;
  longint        coh_issued_beats = 0;

  always @(posedge clk) begin
    automatic logic [31:0] write = ring_write[COH*32+:32];
    automatic logic [31:0] admit = ring_admit[COH*32+:32];
    automatic logic [31:0] drops = ring_drops[COH*32+:32];
    automatic bit stopped = ring_stopped[COH];
    if (rst) begin
      coh_monitor_live <= 0;
      coh_counted      <= 0;
      coh_issued_beats <= 0;
    end else begin
      if (coh_monitor_live) begin
        automatic bit admitted = (admit == ptr_next(COH, coh_last_admit));
        automatic bit restart_end = (admit == coh_last_write) && (coh_last_admit != coh_last_write);
        automatic int open = ring_distance(COH, coh_last_write, coh_last_admit) / REC_BYTES;
        automatic int lost = 0;
        automatic logic [31:0] expected;
        if (coh_last_stop_rise || (restart_end && !coh_counted)) lost = open;
        expected = coh_last_drops + 32'(coh_last_first && !admitted) + 32'(lost);
        if (drops !== expected) begin
          fail($sformatf(
               "coherent drops %0d, expected %0d (lost %0d, stop %0b, restart end %0b)",
               drops,
               expected,
               lost,
               coh_last_stop_rise,
               restart_end
               ));
        end
        if (restart_end && !coh_counted) coh_restart_lost <= coh_restart_lost + lost;
        if (coh_written !== coh_last_written + 32'(write != coh_last_write)) begin
          fail($sformatf(
               "coh_written %0d after %0d with the write pointer at %h, was %h",
               coh_written,
               coh_last_written,
               write,
               coh_last_write
               ));
        end
        if (coh_last_stop_rise) begin
          coh_counted <= 1;
        end else if (coh_last_stopped && !stopped) begin
          coh_counted <= 0;
        end
      end
      if (stopped && !coh_last_stopped) begin
        coh_stop_open   <= ring_distance(COH, write, admit) / REC_BYTES;
        coh_stop_issued <= coh_issued_beats - longint'(coh_written) * (BODY + 1);
        $display(
            "tb_bw_dma: channel 3 stopped with %0d open records, %0d beats issued past the write pointer",
            ring_distance(COH, write, admit) / REC_BYTES,
            coh_issued_beats - longint'(coh_written) * (BODY + 1));
      end
      if (awvalid && awready && (awid == COH)) coh_issued_beats <= coh_issued_beats + awlen + 1;
      coh_monitor_live <= 1;
    end
    coh_last_write     <= write;
    coh_last_admit     <= admit;
    coh_last_drops     <= drops;
    coh_last_written   <= coh_written;
    coh_last_first     <= !rst && s_coh_valid && s_coh_ready && s_coh_first;
    coh_last_stop_rise <= !rst && stopped && !coh_last_stopped;
    coh_last_stopped   <= stopped;
  end

  // Covariance records. A source never waits, so every record goes out on
  // 35 consecutive clocks, and the valid falls only where a gap follows.
  int cov_seq = 0;

  task automatic send_cov(int count, int gap_max);
    int gap;
    for (int index = 0; index < count; index++) begin
      for (int beat = 0; beat < COV_BEATS; beat++) begin
        s_cov_valid <= 1'b1;
        s_cov_first <= (beat == 0);
        s_cov_last  <= (beat == COV_BEATS - 1);
        s_cov_data  <= source_beat(COV, cov_seq, beat);
        @(posedge clk);
      end
      cov_seq++;
      sent[COV]++;
      gap = $urandom_range(gap_max, 0);
      if (gap > 0 || index == count - 1) begin
        s_cov_valid <= 1'b0;
        s_cov_first <= 1'b0;
        s_cov_last  <= 1'b0;
      end
      repeat (gap) @(posedge clk);
    end
  endtask

  // Model of channel 4, from the ports alone. Each decision is compared with
  // the admission rule where the ports settle it, and taken from the admit
  // pointer where they leave it open: the read pointer is registered, the
  // FIFO is seen only through the write data, and a restart of a channel
  // with no open record ends unseen.
  typedef struct {
    int          seq;
    logic [31:0] at;
  } cov_record_t;

  typedef enum {
    COV_RUNNING,
    COV_RESTARTING,
    COV_UNSURE
  } cov_state_t;

  // Beats that may leave the FIFO ahead of their write handshake. A record
  // is only required to be refused for its FIFO when more beats are held
  // than this allows, so two whole records behind a stalled bus.
  localparam COV_AHEAD = COV_BEATS - 1;

  // Clocks from the last response of a restart to its end, at most: the
  // FIFO empties at one beat per clock, then admit takes write
  localparam COV_FLUSH = COV_FIFO + 8;

  cov_record_t        cov_open                [$];
  cov_record_t        cov_done                [$];
  cov_state_t         cov_state = COV_RUNNING;
  int                 cov_unsure_clocks = 0;
  bit                 cov_unsure_wait = 0;
  longint             cov_admitted_beats = 0;
  longint             cov_sent_before = 0;
  int                 cov_error_clocks = 0;
  int                 cov_decided             [3];
  int                 cov_lost = 0;

  logic        [31:0] cov_last_write;
  logic        [31:0] cov_last_admit;
  logic        [31:0] cov_last_drops;
  logic        [31:0] cov_last_written;
  logic        [31:0] cov_read_before         [2];
  bit                 cov_last_first;
  int                 cov_last_seq;
  int                 cov_last_rule;
  bit                 cov_last_stopped;
  bit                 cov_last_stop_rise;
  bit                 cov_last_reset = 1;
  bit                 cov_counted = 0;
  bit                 cov_live = 0;

  // Ring room of channel 4 against one read pointer
  function automatic bit cov_room(logic [31:0] read, logic [31:0] admit);
    logic [31:0] size = size_of(COV) & ~32'h1F;
    if (size[31] || size < COV_BYTES) return 0;
    return int'(size) - ring_distance(COV, read, admit) >= COV_BYTES;
  endfunction

  // Rule for a first beat in this clock: 0 drop, 1 admit, 2 either. The
  // write data that the slave has not matched to an address may be any
  // channel's, so it counts as gone for the least held and stays for the most.
  function automatic int cov_rule(logic [31:0] admit, logic [31:0] read, bit ending);
    longint held_most = cov_admitted_beats - cov_sent_before;
    longint held_least = cov_admitted_beats - cov_sent_beats - w_queue.size() -
        longint'(wvalid && wready) - COV_AHEAD;
    bit room_least = cov_room(cov_read_before[1], admit);
    bit room_most = cov_room(read, admit);
    if (cov_last_reset || ending || ring_stopped[COV] || (cov_state == COV_RESTARTING)) return 0;
    if (!room_most || (held_least > COV_FIFO - COV_BEATS)) return 0;
    if ((cov_state == COV_RUNNING) && (cov_error_clocks == 0) && room_least &&
        (held_most <= COV_FIFO - COV_BEATS)) begin
      return 1;
    end
    return 2;
  endfunction

  always @(posedge clk) begin
    automatic logic [31:0] write = ring_write[COV*32+:32];
    automatic logic [31:0] admit = ring_admit[COV*32+:32];
    automatic logic [31:0] drops = ring_drops[COV*32+:32];
    automatic logic [31:0] read = cfg_ring_read[COV*32+:32];
    automatic bit stopped = ring_stopped[COV];
    automatic bit first = s_cov_valid && s_cov_first;
    automatic bit ending = 0;
    automatic int rule = 0;
    if (rst) begin
      cov_live <= 0;
      cov_counted <= 0;
      cov_open.delete();
      cov_done.delete();
      cov_state = COV_RUNNING;
      cov_error_clocks = 0;
      cov_admitted_beats = 0;
      cov_sent_beats = 0;
      cov_lost = 0;
      cov_decided = '{0, 0, 0};
    end else begin
      if (cov_live) begin
        automatic bit admitted = (admit == ptr_next(COV, cov_last_admit));
        automatic int open = ring_distance(COV, cov_last_write, cov_last_admit) / COV_BYTES;
        automatic int lost = 0;
        automatic logic [31:0] expected;
        ending = ((admit == cov_last_write) && (cov_last_admit != cov_last_write)) ||
            (cov_last_stopped && !stopped);

        // Check the decision of the clock before
        if (cov_last_first) begin
          if (cov_last_rule == 0 && admitted) begin
            fail($sformatf("covariance record %0d admitted against the rule", cov_last_seq));
          end
          if (cov_last_rule == 1 && !admitted) begin
            fail($sformatf("covariance record %0d dropped with room for it", cov_last_seq));
          end
          cov_decided[cov_last_rule]++;
        end

        // Move records past the write pointer
        if (write != cov_last_write) begin
          if (cov_open.size() == 0) begin
            fail("write pointer 4 moved with no open record");
          end else begin
            if (cov_open[0].at != cov_last_write) begin
              fail($sformatf(
                   "covariance record %0d admitted at %h, written at %h",
                   cov_open[0].seq,
                   cov_open[0].at,
                   cov_last_write
                   ));
            end
            cov_done.push_back(cov_open.pop_front());
          end
        end

        // Count the open records lost at a stop, or at the end of a restart
        // that no stop has counted
        if (cov_last_stop_rise || (ending && !cov_counted)) begin
          lost = open;
          if (lost != cov_open.size()) begin
            fail($sformatf(
                 "%0d open covariance records lost, the model holds %0d", lost, cov_open.size()));
          end
          cov_open.delete();
        end else if (ending && cov_open.size() != 0) begin
          fail($sformatf("%0d covariance records left open after a counted stop", cov_open.size()));
          cov_open.delete();
        end
        cov_lost += lost;
        expected = cov_last_drops + 32'(cov_last_first && !admitted) + 32'(lost);
        if (drops !== expected) begin
          fail($sformatf(
               "covariance drops %0d, expected %0d (lost %0d, stop %0b, restart end %0b)",
               drops,
               expected,
               lost,
               cov_last_stop_rise,
               ending
               ));
        end
        if (cov_written !== cov_last_written + 32'(write != cov_last_write)) begin
          fail($sformatf(
               "cov_written %0d after %0d with the write pointer at %h, was %h",
               cov_written,
               cov_last_written,
               write,
               cov_last_write
               ));
        end
        if (cov_last_first && admitted) begin
          cov_open.push_back('{cov_last_seq, cov_last_admit});
          cov_admitted_beats += COV_BEATS;
        end
        if (cov_last_stop_rise) begin
          cov_counted <= 1;
        end else if (cov_last_stopped && !stopped) begin
          cov_counted <= 0;
        end

        // A restart ends with the FIFO empty
        if (ending) begin
          cov_state = COV_RUNNING;
          cov_admitted_beats = 0;
          cov_sent_beats = 0;
          cov_sent_before = 0;
        end
      end

      // An error response stops the channel two clocks later
      if (cov_error_clocks > 0) cov_error_clocks--;
      if (bvalid && bready && (bid == COV) && bresp[1]) cov_error_clocks = 3;

      // Decide the rule of this clock's first beat, in which a restart pulse
      // still admits
      rule = cov_rule(admit, read, ending);

      // Follow a restart from the clock after its pulse until its last
      // response, then allow for the FIFO to empty. A pulse in the clock in
      // which a restart ends has no effect.
      if (cov_state == COV_RESTARTING && channel_outstanding[COV] == 0 && b_queue[COV].size() == 0 &&
          !(awvalid && awid == COV)) begin
        cov_state = COV_UNSURE;
        cov_unsure_wait = 0;
        cov_unsure_clocks = COV_FLUSH;
      end else if (cov_state == COV_UNSURE) begin
        if (cov_unsure_wait) begin
          if (channel_outstanding[COV] == 0 && !(awvalid && awid == COV)) cov_unsure_wait = 0;
        end else if (cov_unsure_clocks > 0) begin
          cov_unsure_clocks--;
        end else begin
          cov_state = COV_RUNNING;
        end
      end
      if (cmd_ring_restart[COV] && !ending) begin
        if (cov_state == COV_RUNNING) begin
          cov_state = COV_RESTARTING;
        end else if (cov_state == COV_UNSURE) begin
          cov_unsure_wait   = 1;
          cov_unsure_clocks = COV_FLUSH;
        end
      end

      cov_live <= 1;
    end

    cov_last_rule = rule;
    cov_last_seq = first ? int'(s_cov_data[232+:20]) : -1;
    cov_last_first = !rst && first;
    cov_last_write = write;
    cov_seen_write = rst ? '0 : write;
    cov_last_admit = admit;
    cov_last_drops = drops;
    cov_last_written = cov_written;
    cov_last_stop_rise = !rst && stopped && !cov_last_stopped;
    cov_last_stopped = stopped;
    cov_last_reset = rst;
    cov_read_before[1] = cov_read_before[0];
    cov_read_before[0] = read;
    cov_sent_before = cov_sent_beats;
  end

  // Check a covariance record against the next one that the write pointer passed
  task automatic check_cov(logic [63:0] addr, logic [31:0] read);
    cov_record_t record;
    if (cov_done.size() == 0) begin
      fail($sformatf("covariance record at %h read before the model wrote it", addr));
      return;
    end
    record = cov_done.pop_front();
    if (record.at != read) begin
      fail($sformatf("covariance record %0d at %h, admitted at %h", record.seq, read, record.at));
    end
    for (int beat = 0; beat < COV_BEATS; beat++) begin
      logic [63:0] beat_addr = addr + 64'(beat * 32);
      if (!memory.exists(
              beat_addr >> 5
          ) || memory[beat_addr>>5] !== source_beat(
              COV, record.seq, beat
          )) begin
        fail($sformatf("covariance record %0d beat %0d", record.seq, beat));
        break;
      end
    end
  endtask

  int period_number = 1;
  bit window_follows = 0;

  // Clock after the bin or event that ends the latest window. No snapshot
  // burst may start up to and including it.
  longint snap_window_end = 0;
  bit check_snap_hold = 0;

  always @(posedge clk) begin
    if (!rst && check_snap_hold && awvalid && (awid == 4'd2) &&
        (cycle <= snap_window_end + 1)) begin
      fail($sformatf("snapshot burst at %h before its window ended", awaddr));
    end
  end

  // Expected snapshot records of a window, built from the record layout
  task automatic expect_window(window_t window);
    if (window.invalid) return;
    for (int entry = 0; entry < `BW_SNAP_MAX; entry++) begin
      logic [4:0] selection = window.snap[entry*5+:5];
      snap_record_t record;
      int slot = selection[3:0];
      if (!selection[4] || slot >= SLOTS) continue;

      // Skip entries that a cut overtakes before their decision
      if (window.bin_count < WIN && window.first_clock + entry + 2 >= window.cut_clock) continue;
      record.period = window.period;
      record.entry = entry;
      record.slot = slot;
      record.beats[0] = '0;
      record.beats[0][`BW_REC_TYPE] = `BW_REC_TYPE_SNAP;
      record.beats[0][`BW_REC_SLOT] = 4'(slot);
      record.beats[0][`BW_REC_DIR] = {window.sweep[slot*3+:2], 4'(slot)};
      record.beats[0][`BW_SNAP_PAUSED] = window.paused;
      record.beats[0][SNAP_SHORT] = (window.bin_count < WIN) || window.cut_with_bin;
      record.beats[0][`BW_SNAP_PERIOD] = 32'(window.period);
      record.beats[0][`BW_SNAP_TIMESTAMP] = window.timestamp;
      record.beats[0][`BW_SNAP_WIN_START] = window.w0;
      for (int beat = 0; beat < BODY; beat++) begin
        // A cut window keeps the beats written by the clock after the cut
        bit kept = ((window.bin_count == WIN) && !window.cut_with_bin) || ((window.bin_count > 15) &&
            (window.first_clock + 8 * beat + 17 <= window.cut_clock + 1));
        record.beats[beat+1] = '0;
        if (kept) begin
          for (int bin = 0; bin < 8; bin++) begin
            record.beats[beat+1][bin*32+:32] = window_bin(window.period, slot, 8 * beat + bin);
          end
        end
      end
      snap_expected.push_back(record);
      sent[2]++;
    end
  endtask

  // Send one window of a period, cut after the given number of bins
  // Modes: 0 done one clock after the last bin, 1 done after the gap, 2 the next
  // window follows at once and cuts this one, 3 done with the last bin
  task automatic send_window(logic [19:0] snap, int bin_total, bit invalid, bit paused, int gap,
                             int mode);
    window_t window;
    int tag = period_number % DEPTH;
    window.period       = period_number;
    window.tag          = tag;
    window.snap         = snap;
    window.sweep        = {$urandom, $urandom};
    window.w0           = 12'($urandom);
    window.timestamp    = {$urandom, $urandom};
    window.invalid      = invalid;
    window.paused       = paused;
    window.bin_count    = bin_total;
    window.cut_with_bin = (mode == 3);
    period_number++;

    table_cfg[tag*CFG_W+:CFG_W] = '0;
    table_cfg[tag*CFG_W+`BW_CFG_SNAP_LSB+:20] = snap;
    table_cfg[tag*CFG_W+`BW_CFG_SWEEP_LSB+:48] = window.sweep;
    table_cfg[tag*CFG_W+191+:12] = window.w0;
    table_period[tag*32+:32] = 32'(window.period);
    table_timestamp[tag*64+:64] = window.timestamp;
    table_invalid[tag] = invalid;
    table_paused[tag] = paused;

    window.first_clock = cycle;
    snap_window_end = 64'h1000_0000_0000_0000;
    for (int bin = 0; bin < bin_total; bin++) begin
      s_win_valid <= 1'b1;
      s_win_sop   <= (bin == 0);
      s_win_tag   <= 3'(tag);
      s_win_index <= 10'(bin);
      for (int slot = 0; slot < SLOTS; slot++) begin
        s_win_data[slot*32+:32] <= window_bin(window.period, slot, bin);
      end
      if (mode == 3 && bin == bin_total - 1) begin
        window.cut_clock = cycle;
        snap_window_end  = cycle + 1;
        s_win_done_valid    <= 1'b1;
        s_win_done_tag      <= 3'(tag);
        s_win_done_complete <= 1'b0;
      end
      @(posedge clk);
    end
    if (mode == 1 || mode == 3 || gap > 0 || !window_follows) begin
      s_win_valid <= 1'b0;
      s_win_sop   <= 1'b0;
    end

    // A cut window ends on its done event or on the next first bin
    if (mode == 3) begin
      s_win_done_valid <= 1'b0;
      expect_window(window);
      repeat (gap) @(posedge clk);
    end else if (mode == 1) begin
      repeat (gap) @(posedge clk);
      window.cut_clock = cycle;
      snap_window_end  = cycle + 1;
      s_win_done_valid    <= 1'b1;
      s_win_done_tag      <= 3'(tag);
      s_win_done_complete <= 1'b0;
      @(posedge clk);
      s_win_done_valid <= 1'b0;
      expect_window(window);
    end else begin
      window.cut_clock = (mode == 2) ? cycle : cycle + 1;
      snap_window_end  = (bin_total == WIN) ? window.cut_clock - 1 : window.cut_clock + 1;
      expect_window(window);
      fork
        begin
          @(posedge clk);
          s_win_done_valid    <= 1'b1;
          s_win_done_tag      <= 3'(tag);
          s_win_done_complete <= (bin_total == WIN);
          @(posedge clk);
          s_win_done_valid <= 1'b0;
        end
      join_none
      repeat (gap) @(posedge clk);
    end
  endtask

  // Releases must match done events one for one
  int done_count = 0;
  int release_count = 0;
  always @(posedge clk) begin
    if (!rst) begin
      if (s_win_done_valid) done_count <= done_count + 1;
      if (release_valid) release_count <= release_count + 1;
    end
  end

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------

  task automatic setup_rings(int path_records, int drain_records, int snap_records,
                             logic [63:0] path_base, logic [63:0] drain_base,
                             logic [63:0] snap_base, int coh_records = 4,
                             logic [63:0] coh_base = 64'h0000_0004_0000_0FC0, int cov_records = 0,
                             logic [63:0] cov_base = '0);
    cfg_ring_base = {cov_base, coh_base, snap_base, drain_base, path_base};
    cfg_ring_size = {
      32'(cov_records * COV_BYTES),
      32'(coh_records * REC_BYTES),
      32'(snap_records * REC_BYTES),
      32'(drain_records * REC_BYTES),
      32'(path_records * 32)
    };
    cfg_ring_read = '0;
  endtask

  task automatic apply_reset(bit cov_at_release = 0);
    rst <= 1'b1;
    s_path_valid <= 1'b0;
    s_drain_valid <= 1'b0;
    s_drain_first <= 1'b0;
    s_drain_last <= 1'b0;
    s_coh_valid <= 1'b0;
    s_coh_first <= 1'b0;
    s_coh_last <= 1'b0;
    s_cov_valid <= 1'b0;
    s_cov_first <= 1'b0;
    s_cov_last <= 1'b0;
    s_win_valid <= 1'b0;
    s_win_sop <= 1'b0;
    s_win_done_valid <= 1'b0;
    cmd_ring_restart <= '0;

    // Clear the read pointers once the host has stopped, so that they are 0
    // in the first clock after reset
    @(posedge clk);
    cfg_ring_read = '0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    if (cov_at_release) begin
      $display("tb_bw_dma: a covariance record from the first clock after reset");
      fork
        send_cov(1, 0);
      join_none
    end
    @(posedge clk);
    memory.delete();
    path_expected.delete();
    drain_expected.delete();
    snap_expected.delete();
    coh_expected.delete();
    coh_restart_lost = 0;
    coh_stop_open = -1;
    done_count = 0;
    release_count = 0;
    for (int channel = 0; channel < CH; channel++) begin
      sent[channel] = 0;
      written[channel] = 0;
      skipped[channel] = 0;
    end
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 200) begin
      automatic bit settled;
      @(posedge clk);
      settled = !awvalid && !wvalid && (outstanding == 0);
      for (int channel = 0; channel < CH; channel++) begin
        if (!ring_stopped[channel] && ring_write[channel*32+:32] != ring_admit[channel*32+:32])
          settled = 0;
      end
      quiet = settled ? quiet + 1 : 0;
    end
    for (int channel = 0; channel < channel_count; channel++) begin
      if (host_enable[channel]) host_consume(channel);
    end
  endtask

  // Every record was written or counted as a drop
  task automatic check_counts(string name, bit exact);
    for (int channel = 0; channel < channel_count; channel++) begin
      int drops = ring_drops[channel*32+:32];
      $display("tb_bw_dma: %s channel %0d: sent %0d, written %0d, dropped %0d", name, channel,
               sent[channel], written[channel], drops);
      if (exact && written[channel] + drops != sent[channel]) begin
        fail($sformatf(
             "%s channel %0d: %0d written + %0d dropped != %0d sent",
             name,
             channel,
             written[channel],
             drops,
             sent[channel]
             ));
      end
      if (written[channel] + drops > sent[channel]) begin
        fail($sformatf("%s channel %0d: more records than sent", name, channel));
      end
    end
  endtask

  function automatic logic [19:0] random_selection();
    logic [19:0] selection;
    int top = (SLOTS < 16) ? SLOTS : SLOTS - 1;
    for (int entry = 0; entry < `BW_SNAP_MAX; entry++) begin
      selection[entry*5+:5] = {($urandom_range(3, 0) != 0), 4'($urandom_range(top, 0))};
    end
    return selection;
  endfunction

  function automatic logic [19:0] all_entries();
    return {5'h13, 5'h12, 5'h11, 5'h10};
  endfunction

  task automatic send_windows(int count, int gap_max, bit allow_invalid);
    for (int index = 0; index < count; index++) begin
      window_follows = index < count - 1;
      send_window(random_selection(), WIN, allow_invalid && ($urandom_range(4, 0) == 0),
                  $urandom_range(1, 0), $urandom_range(gap_max, 0), 0);
    end
  endtask

  // Random traffic on every channel
  task automatic test_random(int rounds);
    $display("tb_bw_dma: random traffic, %0d rounds", rounds);
    aw_ready_percent = 70;
    w_ready_percent  = 75;
    b_latency_min    = 2;
    b_latency_max    = 40;
    fork
      send_path(rounds * 60, 6);
      send_drain(rounds, 10);
      send_windows(rounds, 40, 1);
    join
    wait_idle();
    check_counts("random", 1);
  endtask

  // Host stops reading: records are dropped whole, then flow again
  task automatic test_full_ring();
    $display("tb_bw_dma: full ring");
    host_enable = '{0, 0, 0, 1, 1};
    fork
      send_path(40, 1);
      send_drain(4, 0);
      repeat (2) send_window(all_entries(), WIN, 0, 0, 10, 0);
    join
    wait_idle();
    for (int channel = 0; channel < FIRST_CHANNELS; channel++) begin
      if (ring_drops[channel*32+:32] == 0) fail($sformatf("no drops on full ring %0d", channel));
      if (ring_write[channel*32+:32] != {1'b1, 31'd0}) begin
        fail($sformatf("ring %0d not exactly full: %h", channel, ring_write[channel*32+:32]));
      end
    end
    host_enable = '{1, 1, 1, 1, 1};
    wait_idle();
    fork
      send_path(20, 2);
      send_drain(2, 0);
      send_windows(2, 200, 0);
    join
    wait_idle();
    check_counts("full ring", 1);
  endtask

  // Path records are granted ahead of drain and snapshot bursts
  task automatic test_priority();
    int first_drain;
    int first_snap;
    int last_path;
    int last_drain;
    $display("tb_bw_dma: priority order");
    aw_hold = 1;
    fork
      send_drain(1, 0);
      send_window(all_entries(), WIN, 0, 0, 0, 0);
    join
    send_path(60, 0);
    repeat (50) @(posedge clk);
    aw_order.delete();
    aw_hold = 0;
    wait_idle();
    aw_gap = 0;
    // The burst held previous the release is left out
    first_drain = -1;
    first_snap = -1;
    last_path = -1;
    last_drain = -1;
    for (int index = 1; index < aw_order.size(); index++) begin
      if (aw_order[index] == 0) last_path = index;
      if (aw_order[index] == 1) last_drain = index;
      if (aw_order[index] == 1 && first_drain < 0) first_drain = index;
      if (aw_order[index] == 2 && first_snap < 0) first_snap = index;
    end
    $display("tb_bw_dma: burst order %p", aw_order);
    $display("tb_bw_dma: %0d bursts, path up to %0d, drain %0d to %0d, snapshots from %0d",
             aw_order.size(), last_path, first_drain, last_drain, first_snap);
    if (first_drain < 0 || first_snap < 0) fail("priority test had no drain or snapshot burst");
    if (last_path > first_drain || last_path > first_snap) begin
      fail("drain or snapshot burst granted while path records were waiting");
    end
    if (last_drain > first_snap) fail("snapshot burst granted while a drain record was waiting");
    check_counts("priority", 1);
  endtask

  // Pointer wrap on small rings, with a 4 KB crossing
  task automatic test_wrap();
    $display("tb_bw_dma: pointer wrap");
    host_period = 4;
    fork
      send_path(200, 3);
      send_drain(7, 5);
      send_windows(6, 300, 0);
    join
    wait_idle();
    for (int channel = 0; channel < FIRST_CHANNELS; channel++) begin
      if (written[channel] * record_bytes(channel) <= size_of(channel)) begin
        fail($sformatf("ring %0d never wrapped", channel));
      end
    end
    check_counts("wrap", 1);
    host_period = 16;
  endtask

  // SLVERR in the middle of a drain, then a restart
  task automatic test_drain_error();
    logic [63:0] failing;
    int drops_before;
    $display("tb_bw_dma: error during a drain");
    inject_burst[1] = 12;
    inject_resp[1]  = `BW_RESP_SLVERR;
    b_latency_max   = 20;
    fork
      send_drain(6, 0);
      send_path(100, 10);
      begin
        while (!event_error) @(posedge clk);
        if (error_channel != 2'd1 || error_resp != `BW_RESP_SLVERR) fail("error report fields");
        failing = error_addr;
        $display("tb_bw_dma: drain stopped at %h", failing);
      end
    join
    wait_idle();
    if (!ring_stopped[1]) fail("drain channel not stopped");
    if (ring_stopped[0] || ring_stopped[2]) fail("other channel stopped");
    if (failing != inject_addr)
      fail($sformatf("error address %h, failing burst at %h", failing, inject_addr));
    if (ring_drops[32+:32] < 4) fail("drain records after the stop not counted");
    if (ring_drops[0+:32] + written[0] != sent[0]) fail("path channel affected by the drain error");
    drops_before = ring_drops[32+:32];

    // Restart and drain again
    cmd_ring_restart <= 4'b0010;
    @(posedge clk);
    cmd_ring_restart <= 4'b0000;
    repeat (20) @(posedge clk);
    if (ring_stopped[1]) fail("restart did not clear the stop");
    if (ring_admit[32+:32] != ring_write[32+:32]) fail("restart left admit ahead of write");
    drain_expected.delete();
    send_drain(3, 0);
    wait_idle();
    if (ring_drops[32+:32] != drops_before) fail("drain records dropped after restart");
    check_counts("drain error", 0);
  endtask

  // DECERR on a path burst stops only the path channel
  task automatic test_path_error();
    $display("tb_bw_dma: error on a path burst");
    inject_burst[0]  = 5;
    inject_resp[0]   = `BW_RESP_DECERR;
    aw_ready_percent = 50;
    fork
      send_path(300, 3);
      send_drain(2, 0);
      send_windows(2, 30, 0);
      begin
        while (!event_error) @(posedge clk);
        if (error_channel != 2'd0 || error_resp != `BW_RESP_DECERR) fail("error report fields");
        if (error_addr != inject_addr) fail("error address");
      end
    join
    wait_idle();
    if (!ring_stopped[0] || ring_stopped[1] || ring_stopped[2]) fail("wrong channels stopped");
    if (ring_drops[0+:32] == 0) fail("path records after the stop not counted");
    check_counts("path error", 0);
    if (written[1] + ring_drops[32+:32] != sent[1] || written[2] + ring_drops[64+:32] != sent[2]) begin
      fail("other channels affected by the path error");
    end
    cmd_ring_restart <= 4'b0001;
    @(posedge clk);
    cmd_ring_restart <= 4'b0000;
    repeat (30) @(posedge clk);
    if (ring_stopped[0]) fail("restart did not clear the stop");
    send_path(40, 2);
    wait_idle();
    check_counts("path restart", 0);
  endtask

  // A stopped path channel keeps its records and must not hold off the
  // other channels, checked with a slave that is always ready
  task automatic test_stopped_path();
    $display("tb_bw_dma: stopped path channel with records left in its FIFO");
    // Slow responses fill the outstanding bursts, so that records wait in
    // the path FIFO when the error arrives
    inject_burst[0] = 1;
    inject_resp[0]  = `BW_RESP_SLVERR;
    b_latency_min   = 200;
    b_latency_max   = 300;
    fork
      send_path(200, 1);
      begin
        while (!ring_stopped[0]) @(posedge clk);
        b_latency_min = 1;
        b_latency_max = 8;
        $display("tb_bw_dma: path channel stopped with %0d beats in its FIFO",
                 dut.g_channel[0].u_plan.avail);
        if (dut.g_channel[0].u_plan.avail == 0) fail("no path record left waiting");
        fork
          send_drain(3, 0);
          send_windows(2, 10, 0);
        join
      end
    join
    wait_idle();
    if (!ring_stopped[0] || ring_stopped[1] || ring_stopped[2]) fail("wrong channels stopped");
    if (written[1] != sent[1] || written[2] != sent[2]) begin
      fail("drain or snapshot records lost behind the stopped path channel");
    end
    check_counts("stopped path", 0);
  endtask

  // A restart with bursts in flight waits for their responses
  task automatic test_restart_in_flight();
    $display("tb_bw_dma: restart with bursts in flight");
    b_latency_min = 200;
    b_latency_max = 300;
    fork
      send_windows(2, 0, 0);
      begin
        // Snapshot bursts start once the first window has ended
        repeat (1200) @(posedge clk);
        cmd_ring_restart <= 4'b0100;
        @(posedge clk);
        cmd_ring_restart <= 4'b0000;
        if (outstanding == 0) fail("no burst in flight at the restart");
      end
    join
    b_latency_min = 1;
    b_latency_max = 8;
    wait_idle();
    if (ring_admit[64+:32] != ring_write[64+:32]) fail("restart left admit ahead of write");
    snap_expected.delete();
    send_windows(2, 100, 0);
    wait_idle();
    check_counts("restart in flight", 0);
  endtask

  // Restart the snapshot channel in one clock of a window of entry 0 alone,
  // and give the clocks from the pulse to the end of the restart beyond one
  // for each beat that the entry's FIFO holds by then. Nothing of the window
  // may reach memory or the drop count.
  task automatic restart_window(string name, int pulse_clock, int bin_total, int mode, int held,
                                output int lag);
    int     written_before = written[2];
    int     drops_before = ring_drops[64+:32];
    longint pulse = 0;
    longint finish = 0;
    $display("tb_bw_dma: restart in clock %0d of a window, %s", pulse_clock, name);
    fork
      send_window({15'd0, 5'h10}, bin_total, 0, 0, 5, mode);
      begin
        repeat (pulse_clock) @(posedge clk);
        cmd_ring_restart <= 4'b0100;
        pulse = cycle;
        @(posedge clk);
        cmd_ring_restart <= 4'b0000;
        while (ring_admit[64+:32] != ring_write[64+:32]) @(posedge clk);
        finish = cycle;
      end
    join
    wait_idle();
    lag = int'(finish - pulse) - held;
    $display("tb_bw_dma: %s: restart ended %0d clocks after its pulse, %0d beats held", name,
             finish - pulse, held);

    // Take the abandoned record out of the expected ones
    if (written[2] != written_before) fail($sformatf("%s: an abandoned snapshot was written", name));
    if (ring_drops[64+:32] != drops_before) fail($sformatf("%s: a restart counted drops", name));
    if (ring_admit[64+:32] != ring_write[64+:32]) fail($sformatf("%s: admit left ahead of write", name));
    sent[2]--;
    snap_expected.delete();
  endtask

  // Restart pulses in the clocks in which the header, a body beat or a pad
  // beat of a snapshot would enter its FIFO. The restart takes one clock
  // more per beat held, so it ends as late after a pulse in such a clock as
  // after one between beats, which also holds the beats written before it.
  task automatic test_restart_beat();
    int reference;
    int lag;
    $display("tb_bw_dma: restarts in the clock of a snapshot beat");
    restart_window("between beats", 20, WIN, 0, 2, reference);
    restart_window("header", 16, WIN, 0, 0, lag);
    restart_window("first body beat", 17, WIN, 0, 1, lag);
    if (lag != reference) begin
      fail($sformatf("restart in the clock of body beat 0 ended %0d clocks late", lag - reference));
    end
    restart_window("body beat 40", 8 * 40 + 17, WIN, 0, 41, lag);
    if (lag != reference) begin
      fail($sformatf("restart in the clock of body beat 40 ended %0d clocks late", lag - reference));
    end
    restart_window("padding", 320, 300, 1, 0, lag);

    // Check that the channel writes whole snapshots again
    send_window(all_entries(), WIN, 0, 0, 50, 0);
    send_window(all_entries(), 300, 0, 0, 5, 1);
    wait_idle();
    check_counts("restart in the clock of a beat", 1);
  endtask

  // Cut windows keep their records whole
  task automatic test_cut_window();
    $display("tb_bw_dma: cut windows");
    send_window(all_entries(), 300, 0, 0, 5, 1);
    repeat (300) @(posedge clk);
    window_follows = 1;
    send_window(all_entries(), 100, 0, 1, 0, 2);
    window_follows = 0;
    send_window(all_entries(), 600, 0, 0, 0, 0);
    repeat (400) @(posedge clk);
    send_window(all_entries(), 13, 0, 0, 3, 1);
    repeat (300) @(posedge clk);
    send_window(all_entries(), 40, 0, 1, 0, 0);
    repeat (300) @(posedge clk);

    // Cut the window with bin 1, before any entry is decided
    begin
      int drops_before = ring_drops[64+:32];
      int sent_before = sent[2];
      $display("tb_bw_dma: window cut with bin 1");
      send_window(all_entries(), 2, 0, 0, 5, 3);
      repeat (300) @(posedge clk);
      if (sent[2] != sent_before) fail("records expected of a window cut before its decisions");
      if (ring_drops[64+:32] != drops_before) fail("a window cut before its decisions counted drops");
    end

    send_window(all_entries(), WIN, 0, 0, 50, 0);
    wait_idle();
    check_counts("cut window", 1);
  endtask

  // Short windows around the beat boundaries, each alone so that its bursts
  // can be timed against its end
  task automatic test_short_window();
    int lengths[7] = '{WIN, 10, 16, 23, 24, 517, WIN - 1};
    $display("tb_bw_dma: short windows");
    check_snap_hold = 1;
    foreach (lengths[index]) begin
      $display("tb_bw_dma: window of %0d bins", lengths[index]);
      send_window(all_entries(), lengths[index], 0, index % 2, 5, 0);
      wait_idle();
    end
    send_window(all_entries(), 40, 0, 0, 7, 1);
    wait_idle();
    check_snap_hold = 0;
    check_counts("short window", 1);
  endtask

  // Done events that come with a bin of their own window, on the last bin of
  // a beat, on the header bin and elsewhere
  task automatic test_done_with_bin();
    int lengths[10] = '{8, 15, 16, 24, 40, 13, 100, 520, WIN - 8, WIN};
    $display("tb_bw_dma: done events with a bin of their own window");
    check_snap_hold = 1;
    foreach (lengths[index]) begin
      $display("tb_bw_dma: done with bin %0d", lengths[index] - 1);
      send_window(all_entries(), lengths[index], 0, index % 2, 5, 3);
      wait_idle();
    end
    check_snap_hold = 0;
    window_follows  = 1;
    send_window(all_entries(), 200, 0, 0, 0, 3);
    window_follows = 0;
    send_window(all_entries(), WIN, 0, 1, 20, 0);
    wait_idle();
    check_counts("done with bin", 1);
  endtask

  // Reset in the middle of traffic, then traffic again
  task automatic test_reset_mid_traffic();
    $display("tb_bw_dma: reset in mid-traffic");
    aw_ready_percent = 60;
    fork
      begin
        fork
          send_path(400, 4);
          send_drain(3, 5);
          send_windows(3, 20, 0);
        join_none
        repeat (1500) @(posedge clk);
        disable fork;
      end
    join
    apply_reset();
    if (ring_write != '0 || ring_admit != '0 || ring_drops != '0) fail("pointers after reset");
    fork
      send_path(50, 3);
      send_drain(2, 5);
      send_windows(2, 50, 0);
    join
    wait_idle();
    check_counts("after reset", 1);
  endtask

  // Rings set up by the host only after reset, with the writer idle on empty rings
  task automatic test_late_rings();
    $display("tb_bw_dma: rings set up after reset");
    repeat (300) @(posedge clk);
    setup_rings(64, 4, 8, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                64'h0000_0003_0000_0040);
    repeat (5) @(posedge clk);
    fork
      send_path(100, 2);
      send_drain(2, 5);
      send_windows(2, 100, 0);
    join
    wait_idle();
    check_counts("late rings", 1);
    for (int channel = 0; channel < FIRST_CHANNELS; channel++) begin
      if (written[channel] == 0) fail($sformatf("nothing written on ring %0d", channel));
    end
  endtask

  // The path FIFO fills behind a stalled bus and drops what follows, then
  // takes and gives a record in every clock
  task automatic test_path_fifo();
    int drops;
    $display("tb_bw_dma: path FIFO full");
    aw_hold = 1;
    send_path(150, 0);
    repeat (20) @(posedge clk);
    drops = ring_drops[31:0];
    $display("tb_bw_dma: %0d path records dropped at the full FIFO", drops);
    if (drops == 0) fail("no path record dropped at a full FIFO");
    aw_hold = 0;
    repeat (20) @(posedge clk);
    send_path(100, 0);
    wait_idle();
    check_counts("path FIFO", 1);
  endtask

  // A snapshot FIFO fills to its last word. With the address channel held,
  // the first burst of entry 0, 4 beats up to the first 4 KB boundary of the
  // ring, still leaves as write data, and the room it frees admits a fourth
  // record behind three waiting ones.
  task automatic test_snap_fifo();
    logic [19:0] entry_zero = 20'h00010;
    $display("tb_bw_dma: snapshot FIFO full");
    aw_hold = 1;
    repeat (4) send_window(entry_zero, WIN, 0, 0, 10, 0);
    repeat (200) @(posedge clk);
    $display("tb_bw_dma: %0d write beats taken with the address channel held", w_queue.size());
    aw_hold = 0;
    wait_idle();
    check_counts("snapshot FIFO", 1);
    if (written[2] != 4) fail("four snapshot records were not written");
  endtask

  // Coherent records alone, under backpressure, around a small ring
  task automatic test_coh();
    $display("tb_bw_dma: coherent records");
    aw_ready_percent = 70;
    w_ready_percent  = 75;
    b_latency_min    = 2;
    b_latency_max    = 30;
    host_period      = 4;
    send_coh(12, 10);
    wait_idle();
    check_counts("coherent", 1);
    if (written[COH] != 12 || ring_drops[COH*32+:32] != 0) fail("coherent records lost");
    if (coh_written != 32'(written[COH])) begin
      fail($sformatf("coh_written %0d, %0d records read", coh_written, written[COH]));
    end
    if (written[COH] * REC_BYTES <= size_of(COH)) fail("coherent ring never wrapped");
    host_period = 16;
  endtask

  // A full coherent ring admits exactly the records that fit, and the beats
  // of the dropped ones are taken at one beat per clock
  task automatic test_coh_full_ring();
    int waits;
    $display("tb_bw_dma: full coherent ring");
    host_enable = '{1, 1, 1, 0, 1};
    send_coh(3, 0);
    waits = coh_waits;
    send_coh(5, 0);
    if (coh_waits != waits) fail($sformatf("%0d waits on dropped records", coh_waits - waits));
    wait_idle();
    if (ring_write[COH*32+:32] != {1'b1, 31'd0}) begin
      fail($sformatf("coherent ring not exactly full: %h", ring_write[COH*32+:32]));
    end
    if (ring_drops[COH*32+:32] != 5)
      fail($sformatf("%0d drops, expected 5", ring_drops[COH*32+:32]));
    if (coh_written != 3) fail($sformatf("coh_written %0d, expected 3", coh_written));
    host_enable = '{1, 1, 1, 1, 1};
    wait_idle();
    send_coh(2, 0);
    wait_idle();
    check_counts("full coherent ring", 1);
    if (coh_written != 5) fail($sformatf("coh_written %0d, expected 5", coh_written));
  endtask

  // SLVERR on channel 3 with records issued and in the FIFO. Every one of
  // them, and every record that follows, ends up counted as a drop.
  task automatic test_coh_error();
    logic [63:0] failing;
    int drops_before;
    $display("tb_bw_dma: error on a coherent burst");
    inject_burst[COH] = 3;
    inject_resp[COH]  = `BW_RESP_SLVERR;
    b_latency_min     = 150;
    b_latency_max     = 250;
    fork
      send_coh(7, 0);
      send_path(100, 8);
      begin
        while (!event_error) @(posedge clk);
        if (error_channel != 2'd3 || error_resp != `BW_RESP_SLVERR) fail("error report fields");
        failing = error_addr;
      end
    join
    b_latency_min = 1;
    b_latency_max = 8;
    wait_idle();
    if (!ring_stopped[COH]) fail("coherent channel not stopped");
    if (ring_stopped[0] || ring_stopped[1] || ring_stopped[2]) fail("other channel stopped");
    if (failing != inject_addr)
      fail($sformatf("error address %h, failing burst at %h", failing, inject_addr));
    if (coh_stop_open < 3) fail($sformatf("only %0d open records at the stop", coh_stop_open));
    if (coh_stop_issued == 0 || coh_stop_issued >= coh_stop_open * (BODY + 1)) begin
      fail("the stop did not find records both issued and still in the FIFO");
    end
    check_counts("coherent error", 1);
    drops_before = ring_drops[COH*32+:32];

    // Restart, which empties the FIFO at one beat per clock and counts
    // nothing more, and write again
    cmd_ring_restart <= 4'b1000;
    @(posedge clk);
    cmd_ring_restart <= 4'b0000;
    repeat (300) @(posedge clk);
    if (ring_stopped[COH]) fail("restart did not clear the stop");
    if (ring_admit[COH*32+:32] != ring_write[COH*32+:32]) fail("restart left admit ahead of write");
    if (ring_drops[COH*32+:32] != drops_before) fail("restart of a stopped channel counted drops");
    send_coh(3, 0);
    wait_idle();
    if (ring_drops[COH*32+:32] != drops_before) fail("coherent records dropped after restart");
    check_counts("coherent error and restart", 1);
  endtask

  // A restart of a running channel 3 with bursts in flight and records in
  // its FIFO counts the records that it loses
  task automatic test_coh_restart();
    $display("tb_bw_dma: restart of a running coherent channel");
    b_latency_min = 150;
    b_latency_max = 250;
    fork
      send_coh(6, 0);
      begin
        while (coh_issued_beats < 40) @(posedge clk);
        cmd_ring_restart <= 4'b1000;
        @(posedge clk);
        cmd_ring_restart <= 4'b0000;
        if (outstanding == 0) fail("no burst in flight at the restart");
      end
    join
    b_latency_min = 1;
    b_latency_max = 8;
    wait_idle();
    $display("tb_bw_dma: the restart lost %0d records", coh_restart_lost);
    if (coh_restart_lost == 0) fail("the restart lost no open record");
    if (ring_stopped[COH]) fail("channel 3 stopped");
    check_counts("coherent restart", 1);
    send_coh(2, 0);
    wait_idle();
    check_counts("coherent after restart", 1);
  endtask

  // Burst order against the other channels, with channel 4 when it is open
  task automatic test_coh_priority();
    int first[CH];
    int last [CH];
    int rank [CH] = '{0, 2, 4, 3, 1};
    $display("tb_bw_dma: coherent priority order");
    aw_hold = 1;
    fork
      send_drain(1, 0);
      send_coh(1, 0);
      send_window(all_entries(), WIN, 0, 0, 0, 0);
      if (channel_count == CH) send_cov(1, 0);
    join
    send_path(60, 0);
    repeat (50) @(posedge clk);
    aw_order.delete();
    aw_full_mask.delete();
    aw_hold = 0;
    wait_idle();
    for (int channel = 0; channel < CH; channel++) begin
      first[channel] = -1;
      last[channel]  = -1;
    end

    // The burst held before the release is left out. A burst may pass a
    // channel of higher priority only while that one has its 8 bursts out.
    for (int index = 1; index < aw_order.size(); index++) begin
      if (first[aw_order[index]] < 0) first[aw_order[index]] = index;
      last[aw_order[index]] = index;
    end
    $display("tb_bw_dma: burst order %p", aw_order);
    for (int channel = 1; channel < channel_count; channel++) begin
      if (first[channel] < 0) fail($sformatf("no burst of channel %0d", channel));
    end
    for (int index = 1; index < aw_order.size(); index++) begin
      automatic int lower = aw_order[index];
      for (int higher = 0; higher < channel_count; higher++) begin
        if (rank[higher] < rank[lower] && last[higher] > index &&
            !aw_full_mask[index][higher]) begin
          fail($sformatf("burst %0d of channel %0d passed waiting channel %0d", index, lower, higher
               ));
        end
      end
    end
    check_counts("coherent priority", 1);
  endtask

  // Random traffic on all four channels
  task automatic test_coh_random(int rounds);
    $display("tb_bw_dma: random traffic on four channels, %0d rounds", rounds);
    aw_ready_percent = 70;
    w_ready_percent  = 75;
    b_latency_min    = 2;
    b_latency_max    = 40;
    fork
      send_path(rounds * 60, 6);
      send_drain(rounds, 10);
      send_coh(rounds, 10);
      send_windows(rounds, 40, 1);
    join
    wait_idle();
    check_counts("four channels", 1);
    if (coh_written != 32'(written[COH])) fail("coh_written differs from the records read");
  endtask

  // Written and dropped records of channels 3 and 4 add up exactly, also
  // across stops and restarts, which lose uncounted records on the others
  task automatic check_counted(string name);
    check_counts(name, 0);
    foreach (sent[channel]) begin
      if ((channel == COH || channel == COV) && channel < channel_count &&
          written[channel] + int'(ring_drops[channel*32+:32]) != sent[channel]) begin
        fail($sformatf(
             "%s channel %0d: %0d written + %0d dropped != %0d sent",
             name,
             channel,
             written[channel],
             ring_drops[channel*32+:32],
             sent[channel]
             ));
      end
    end
  endtask

  // The channel 4 model has nothing left over once the host has read every record
  task automatic check_cov_model(string name);
    $display(
        "tb_bw_dma: %s channel 4: rule settled %0d drops and %0d admissions, left %0d to the unit, %0d lost",
        name, cov_decided[0], cov_decided[1], cov_decided[2], cov_lost);
    if (cov_done.size() != 0)
      fail($sformatf("%0d covariance records written but not read", cov_done.size()));
    if (!ring_stopped[COV] && cov_open.size() != 0) begin
      fail($sformatf("%0d covariance records still open", cov_open.size()));
    end
    if (cov_written != 32'(written[COV])) begin
      fail($sformatf("cov_written %0d, %0d covariance records read", cov_written, written[COV]));
    end
  endtask

  // Restart one channel with a one-clock pulse
  task automatic pulse_restart(int channel);
    $display("tb_bw_dma: restart of channel %0d%s", channel,
             ring_stopped[channel] ? ", stopped" : "");
    cmd_ring_restart <= CH'(1 << channel);
    @(posedge clk);
    cmd_ring_restart <= '0;
  endtask

  function automatic bit error_waiting(int channel);
    if (inject_burst[channel] > bursts_seen[channel]) return 1;
    for (int index = 0; index < b_queue[channel].size(); index++) begin
      if (b_queue[channel][index].resp != `BW_RESP_OKAY) return 1;
    end
    return 0;
  endfunction

  // Every error report names the channel, response and address of its burst
  bit check_error_report = 0;
  int errors_reported = 0;

  always @(posedge clk) begin
    if (!rst && check_error_report && event_error) begin
      automatic int channel = error_channel;
      errors_reported++;
      if (channel >= channel_count || error_resp != 2'(inject_resp[channel]) ||
          error_addr != inject_address[channel]) begin
        fail($sformatf(
             "error report of channel %0d, response %0d at %h", channel, error_resp, error_addr));
      end
    end
  end

  // Errors and restarts on random channels. An error is armed on one of the
  // next bursts of a channel, and a stopped channel is restarted later.
  task automatic random_faults(int count, int spacing);
    int restarts = 0;
    int injected = 0;
    for (int index = 0; index < count; index++) begin
      int channel = $urandom_range(channel_count - 1, 0);
      int kind = $urandom_range(2, 0);
      repeat ($urandom_range(spacing, spacing / 4)) @(posedge clk);
      for (int stopped = 0; stopped < channel_count; stopped++) begin
        if (ring_stopped[stopped] && $urandom_range(1, 0)) begin
          pulse_restart(stopped);
          restarts++;
        end
      end
      if (kind == 0) begin
        pulse_restart(channel);
        restarts++;
      end else if (!ring_stopped[channel] && !error_waiting(channel)) begin
        inject_burst[channel] = bursts_seen[channel] + $urandom_range(4, 1);
        inject_resp[channel]  = (kind == 1) ? `BW_RESP_SLVERR : `BW_RESP_DECERR;
        injected++;
      end
    end
    $display("tb_bw_dma: %0d errors armed, %0d restarts", injected, restarts);
  endtask

  // Restart the stopped channels once the sources are done
  task automatic restart_all_stopped();
    for (int channel = 0; channel < channel_count; channel++) begin
      if (ring_stopped[channel]) pulse_restart(channel);
    end
  endtask

  // Random traffic on all five channels with errors and restarts
  task automatic test_cov_random(int rounds);
    $display("tb_bw_dma: random traffic on five channels with errors and restarts, %0d rounds",
             rounds);
    aw_ready_percent   = 70;
    w_ready_percent    = 75;
    b_latency_min      = 2;
    b_latency_max      = 40;
    check_error_report = 1;
    fork
      send_path(rounds * 60, 6);
      send_drain(rounds, 10);
      send_coh(rounds, 10);
      send_cov(rounds * 5, 120);
      send_windows(rounds, 40, 1);
      random_faults(rounds * 3, 300);
    join
    wait_idle();
    restart_all_stopped();
    wait_idle();
    $display("tb_bw_dma: %0d errors reported", errors_reported);
    check_counted("five channels");
    check_cov_model("five channels");
  endtask

  // Two records fill the FIFO behind a stalled bus and the third is
  // dropped, then a ring with no room drops records until the host reads
  task automatic test_cov_fifo();
    int drops;
    $display("tb_bw_dma: covariance FIFO and ring full");
    aw_hold = 1;
    w_ready_percent = 0;
    send_cov(3, 0);
    repeat (10) @(posedge clk);
    drops = ring_drops[COV*32+:32];
    $display("tb_bw_dma: %0d of 3 records dropped behind the stalled bus", drops);
    if (drops != 1) fail($sformatf("%0d covariance records dropped, 1 expected", drops));
    aw_hold = 0;
    w_ready_percent = 100;
    wait_idle();
    if (cov_written != 2) fail($sformatf("cov_written %0d, 2 expected", cov_written));

    // Ring of three records that the host does not read
    host_enable[COV] = 0;
    send_cov(5, 60);
    wait_idle();
    $display("tb_bw_dma: ring of 3 without reads, %0d dropped in all", ring_drops[COV*32+:32]);
    if (ring_drops[COV*32+:32] != 3)
      fail($sformatf("%0d drops, 3 expected", ring_drops[COV*32+:32]));
    host_enable[COV] = 1;
    wait_idle();
    send_cov(4, 40);
    wait_idle();
    check_counts("covariance FIFO", 1);
    check_cov_model("covariance FIFO");
    if (cov_decided[0] != 3) fail("the rule did not settle every drop of the case");
  endtask

  // Reset in mid-traffic on five channels. A covariance record that starts
  // in the first clock after reset is dropped and counted, and the traffic
  // that follows is written whole.
  task automatic test_cov_reset();
    $display("tb_bw_dma: reset in mid-traffic on five channels");
    aw_ready_percent = 60;
    fork
      begin
        fork
          send_path(400, 4);
          send_drain(3, 5);
          send_coh(3, 5);
          send_cov(20, 20);
          send_windows(3, 20, 0);
        join_none
        repeat (1500) @(posedge clk);
        disable fork;
      end
    join
    apply_reset(1);
    if (ring_write != '0 || ring_admit != '0 || cov_written != '0) fail("pointers after reset");
    wait_idle();
    if (ring_drops != {32'd1, 128'd0}) begin
      fail($sformatf("drops after reset %h, one covariance record expected", ring_drops));
    end
    fork
      send_path(50, 3);
      send_drain(2, 5);
      send_coh(2, 5);
      send_cov(6, 50);
      send_windows(2, 50, 0);
    join
    wait_idle();
    check_counts("after reset", 1);
    check_cov_model("after reset");
  endtask

  // ---------------------------------------------------------------------

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_bw_dma: test %s, seed %0d, %0d slots", test, seed, SLOTS);

    // Open channel 4 for its own cases
    if (test.len() > 4 && test.substr(0, 3) == "cov_") channel_count = CH;

    table_cfg = '0;
    table_timestamp = '0;
    table_period = '0;
    table_invalid = '0;
    table_paused = '0;
    s_path_data = '0;
    s_drain_data = '0;
    s_coh_data = '0;
    s_cov_data = '0;
    s_win_data = '0;
    s_win_tag = '0;
    s_win_index = '0;
    s_win_done_tag = '0;
    s_win_done_complete = 1'b0;
    bid = '0;
    bresp = '0;
    host_enable = '{1, 1, 1, 1, 1};
    for (int c = 0; c < CH; c++) inject_burst[c] = -1;

    case (test)
      "full_ring":
      setup_rings(16, 2, 3, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0000);
      "wrap":
      setup_rings(12, 2, 2, 64'h0000_0001_0000_0F80, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0020);
      "path_fifo":
      setup_rings(256, 4, 8, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0040);
      "snap_fifo":
      setup_rings(64, 4, 8, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0F80);
      "coh_full_ring":
      setup_rings(64, 4, 8, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0040, 3, 64'h0000_0004_0000_0FE0);
      "coh_error", "coh_restart":
      setup_rings(64, 4, 8, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0040, 8, 64'h0000_0004_0000_0FC0);
      "cov_random", "cov_priority":
      setup_rings(64, 4, 8, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0040, 4, 64'h0000_0004_0000_0FC0, 4, 64'h0000_0005_0000_0F00);
      "cov_fifo", "cov_reset":
      setup_rings(64, 4, 8, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0040, 4, 64'h0000_0004_0000_0FC0, 3, 64'h0000_0005_0000_0FA0);
      "late_rings": begin
        cfg_ring_base = '0;
        cfg_ring_size = '0;
        cfg_ring_read = '0;
      end
      default:
      setup_rings(64, 4, 8, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0FE0,
                  64'h0000_0003_0000_0040);
    endcase
    apply_reset();

    case (test)
      "random":        test_random(6);
      "full_ring":     test_full_ring();
      "priority":      test_priority();
      "wrap":          test_wrap();
      "drain_error":   test_drain_error();
      "path_error":    test_path_error();
      "stopped_path":  test_stopped_path();
      "restart":       test_restart_in_flight();
      "restart_beat":  test_restart_beat();
      "cut":           test_cut_window();
      "short":         test_short_window();
      "done_with_bin": test_done_with_bin();
      "reset":         test_reset_mid_traffic();
      "late_rings":    test_late_rings();
      "path_fifo":     test_path_fifo();
      "snap_fifo":     test_snap_fifo();
      "coh":           test_coh();
      "coh_full_ring": test_coh_full_ring();
      "coh_error":     test_coh_error();
      "coh_restart":   test_coh_restart();
      "coh_priority":  test_coh_priority();
      "coh_random":    test_coh_random(6);
      "cov_random":    test_cov_random(6);
      "cov_fifo":      test_cov_fifo();
      "cov_reset":     test_cov_reset();
      "cov_priority":  test_coh_priority();
      default:         fail($sformatf("unknown test %s", test));
    endcase

    if (release_count != done_count) begin
      fail($sformatf("%0d releases for %0d done events", release_count, done_count));
    end
    if (coh_written != 32'(written[COH])) begin
      fail($sformatf("coh_written %0d, %0d coherent records read", coh_written, written[COH]));
    end
    $display("tb_bw_dma: at most %0d bursts outstanding", max_outstanding);
    if (errors == 0) begin
      $display("tb_bw_dma: PASS (%s)", test);
    end else begin
      $display("tb_bw_dma: FAIL (%s), %0d errors", test, errors);
    end
    $finish;
  end

endmodule
