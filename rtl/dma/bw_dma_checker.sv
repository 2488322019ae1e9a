// Record writer checker

module bw_dma_checker #(
    parameter BODY_BEATS     = 128,
    parameter PROGRESS_LIMIT = 32
) (
    input logic         clk,
    input logic         rst,
    input logic [191:0] cfg_ring_base,
    input logic [ 95:0] cfg_ring_size,
    input logic [  2:0] admit,
    input logic [  2:0] drop,
    input logic [  2:0] flush,
    input logic [  2:0] running,
    input logic [  2:0] stopped,
    input logic [  2:0] grant,
    input logic [ 14:0] cand_len,
    input logic [  8:0] cand_source,
    input logic         order_valid,
    input logic [  1:0] order_entry,
    input logic         s_path_valid,
    input logic [  5:0] fifo_push,
    input logic [  5:0] fifo_ready,
    input logic         s_drain_valid,
    input logic         s_drain_ready,
    input logic         s_drain_first,
    input logic         s_drain_last,
    input logic [255:0] s_drain_data,
    input logic         s_win_done_valid,
    input logic         release_valid,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic [ 95:0] ring_write,
    input logic [ 95:0] ring_admit,
    input logic [ 95:0] ring_drops
);

  localparam CHANNELS = 3;
  localparam logic [31:0] BLOCK_BEATS = BODY_BEATS + 1;
  localparam QUEUE = 16;

  // Shadow state of each channel since reset or its last restart
  logic [31:0] admitted    [CHANNELS];
  logic [31:0] issued      [CHANNELS];
  logic [31:0] okay        [CHANNELS];
  logic [31:0] committed   [CHANNELS];
  logic        failed      [CHANNELS];
  logic [30:0] issue_record[CHANNELS];
  logic [ 7:0] issue_beat  [CHANNELS];
  logic [31:0] last_write  [CHANNELS];
  logic [31:0] last_admit  [CHANNELS];
  logic [ 4:0] b_len       [CHANNELS] [QUEUE];
  logic [ 3:0] b_head      [CHANNELS];
  logic [ 3:0] b_tail      [CHANNELS];
  logic [ 4:0] w_len       [   QUEUE];
  logic [ 3:0] w_head;
  logic [ 3:0] w_tail;
  logic [ 4:0] w_beat;
  logic [ 7:0] burst_ok;
  logic [ 2:0] address_ok;
  logic [ 2:0] write_ok;
  logic [ 2:0] admit_ok;
  logic [ 2:0] commit_ok;
  logic [ 2:0] issue_ok;
  logic [ 2:0] grant_ok;
  logic        wlast_ok;
  logic [ 2:0] admit_prev;
  logic [ 2:0] flush_prev;
  logic [ 2:0] drop_prev;
  logic [ 2:0] stopped_prev;
  logic [ 2:0] error_prev;
  logic [ 2:0] error_seen;
  logic        path_prev;
  logic [31:0] last_drops  [CHANNELS];
  logic [ 2:0] drops_ok;
  logic        path_decided_ok;
  logic [ 2:0] stop_ok;

  // Progress of each channel while the slave is ready
  localparam SOURCES = 6;
  logic [15:0] pushed      [ SOURCES];
  logic [15:0] granted     [ SOURCES];
  logic [15:0] waiting     [ SOURCES];
  logic [ 7:0] stall       [CHANNELS];
  logic [ 2:0] has_record;
  logic [ 2:0] has_beats;
  logic [ 2:0] excused;
  logic [ 2:0] progress_ok;
  logic [ 3:0] in_flight;
  localparam logic [7:0] STALL_LIMIT = PROGRESS_LIMIT;

  function automatic logic [31:0] record_beats(int channel);
    return (channel == 0) ? 32'd1 : BLOCK_BEATS;
  endfunction

  function automatic logic [31:0] ring_size(int channel);
    return {1'b0, cfg_ring_size[channel*32+5+:26], 5'd0};
  endfunction

  // Pointer step of the ring protocol
  function automatic logic [31:0] step(int channel, logic [31:0] pointer);
    logic [31:0] sum;
    sum = {1'b0, pointer[30:0]} + (record_beats(channel) << 5);
    if (sum >= ring_size(channel)) return {~pointer[31], 31'd0};
    return {pointer[31], sum[30:0]};
  endfunction

  // Bytes from one pointer to a later one
  function automatic logic [31:0] distance(int channel, logic [31:0] from, logic [31:0] to);
    if (from[31] == to[31]) return {1'b0, to[30:0]} - {1'b0, from[30:0]};
    return ring_size(channel) - {1'b0, from[30:0]} + {1'b0, to[30:0]};
  endfunction

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [31:0] now_write;
      logic [31:0] now_admit;
      logic [31:0] moved;
      logic [63:0] expected;
      now_write = ring_write[channel*32+:32];
      now_admit = ring_admit[channel*32+:32];
      moved = distance(channel, last_write[channel], now_write);

      // The write pointer moves by whole records, at most one burst of them
      if (channel == 0) begin
        write_ok[channel] = (now_write == last_write[channel]) ||
            ((moved[4:0] == 5'd0) && (moved >= 32'd32) && (moved <= 32'd512));
      end else begin
        write_ok[channel] = (now_write == last_write[channel]) ||
            (now_write == step(channel, last_write[channel]));
      end

      // The admit pointer moves one record per admission, or back to the
      // write pointer at a restart
      admit_ok[channel] =
          (flush_prev[channel] ?
           1'b1 : (admit_prev[channel] ? (now_admit == step(channel, last_admit[channel])) :
                   (now_admit == last_admit[channel]))) && !(admit[channel] && drop[channel]);

      // Records are written over only when all their beats had OKAY
      commit_ok[channel] = (committed[channel] * record_beats(channel)) <= okay[channel];

      // Beats are issued only for admitted records
      issue_ok[channel] = (okay[channel] <= issued[channel]) &&
          (issued[channel] <= admitted[channel] * record_beats(channel));

      // A granted burst carries at least one beat
      grant_ok[channel] = !grant[channel] || (cand_len[channel*5+:5] != 5'd0);

      // Bursts follow the admitted records in ring order
      expected = cfg_ring_base[channel*64+:64] + {33'd0, issue_record[channel]} +
          {51'd0, issue_beat[channel], 5'd0};
      address_ok[channel] = !(m_axi_awvalid && (m_axi_awid == channel[3:0])) ||
          ((m_axi_awaddr == {expected[63:5], 5'd0}) &&
           ({1'b0, issue_beat[channel]} + 9'(m_axi_awlen) + 9'd1 <= record_beats(channel)[8:0] ||
          channel == 0));
    end

    // Burst shape
    burst_ok = 8'hFF;
    if (m_axi_awvalid) begin
      burst_ok[0] = (m_axi_awlen <= 8'd15);
      burst_ok[1] = (m_axi_awsize == 3'd5) && (m_axi_awburst == 2'b01);
      burst_ok[2] = ({1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen[6:0]} <= 8'd127);
      burst_ok[3] = (m_axi_awaddr[4:0] == 5'd0) && (m_axi_awid <= 4'd2);
    end

    wlast_ok = !m_axi_wvalid || ((w_head != w_tail) && (m_axi_wlast == (w_beat == w_len[w_head])));

    // Each drop adds exactly one to the count
    for (int channel = 0; channel < CHANNELS; channel++) begin
      drops_ok[channel] = (ring_drops[channel*32+:32] == last_drops[channel] + 32'(drop_prev[channel]));
    end

    // Every path record is admitted or dropped in the clock after it arrives
    path_decided_ok = (path_prev == (admit[0] || drop[0]));

    // A channel stops only in the second clock after an error of its own
    for (int channel = 0; channel < CHANNELS; channel++) begin
      stop_ok[channel] = !(stopped[channel] && !stopped_prev[channel]) || error_seen[channel];
    end

    // A whole record, or for path records one beat, waits for its bursts
    for (int source = 0; source < SOURCES; source++) begin
      waiting[source] = pushed[source] - granted[source];
    end
    has_beats[0] = (waiting[0] != 16'd0);
    has_beats[1] = (waiting[1] != 16'd0);
    has_beats[2] = 1'b0;
    has_record[0] = has_beats[0];
    has_record[1] = (waiting[1] >= 16'(BLOCK_BEATS));
    has_record[2] = order_valid && (waiting[2+order_entry] >= 16'(BLOCK_BEATS));

    // Waits that the bound excuses: a slave that is not ready, a running
    // higher channel with beats of its own, or a channel with six or more
    // bursts still waiting for their responses
    for (int channel = 0; channel < CHANNELS; channel++) begin
      in_flight = b_tail[channel] - b_head[channel];
      excused[channel] = !m_axi_awready || !m_axi_wready || (in_flight >= 4'd6);
      for (int higher = 0; higher < channel; higher++) begin
        excused[channel] = excused[channel] || (running[higher] && has_beats[higher]);
      end
      progress_ok[channel] = (stall[channel] <= STALL_LIMIT);
    end
  end

  // Track the shadow state
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        admitted[channel]     <= '0;
        issued[channel]       <= '0;
        okay[channel]         <= '0;
        committed[channel]    <= '0;
        failed[channel]       <= 1'b0;
        issue_record[channel] <= '0;
        issue_beat[channel]   <= '0;
        last_write[channel]   <= '0;
        last_admit[channel]   <= '0;
        b_head[channel]       <= '0;
        b_tail[channel]       <= '0;
      end
      w_head <= '0;
      w_tail <= '0;
      w_beat <= '0;
      admit_prev <= '0;
      flush_prev <= '0;
      drop_prev <= '0;
      stopped_prev <= '0;
      error_prev <= '0;
      error_seen <= '0;
      path_prev <= 1'b0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        last_drops[channel] <= '0;
        stall[channel] <= '0;
      end
      for (int source = 0; source < SOURCES; source++) begin
        pushed[source]  <= '0;
        granted[source] <= '0;
      end
    end else begin
      admit_prev <= admit;
      flush_prev <= flush;
      drop_prev <= drop;
      stopped_prev <= stopped;
      path_prev <= s_path_valid;
      error_seen <= error_prev;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        last_drops[channel] <= ring_drops[channel*32+:32];
        error_prev[channel] <= m_axi_bvalid && m_axi_bready && (m_axi_bid == channel[3:0]) &&
            m_axi_bresp[1];

        // Count the clocks that a waiting record goes without a burst
        if (!running[channel] || !has_record[channel] || excused[channel] || grant[channel]) begin
          stall[channel] <= '0;
        end else if (stall[channel] != 8'hFF) begin
          stall[channel] <= stall[channel] + 8'd1;
        end
      end

      // Beats pushed into each FIFO and beats given to bursts
      for (int source = 0; source < SOURCES; source++) begin
        int channel;
        channel = (source < 2) ? source : 2;
        if (flush[channel]) begin
          pushed[source]  <= '0;
          granted[source] <= '0;
        end else begin
          pushed[source] <= pushed[source] + 16'(fifo_push[source]);
          if (grant[channel] && (cand_source[channel*3+:3] == source[2:0])) begin
            granted[source] <= granted[source] + 16'(cand_len[channel*5+:5]);
          end
        end
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [31:0] now_write;
        now_write = ring_write[channel*32+:32];
        last_write[channel] <= now_write;
        last_admit[channel] <= ring_admit[channel*32+:32];

        if (flush[channel]) begin
          admitted[channel]     <= '0;
          issued[channel]       <= '0;
          okay[channel]         <= '0;
          committed[channel]    <= '0;
          failed[channel]       <= 1'b0;
          issue_record[channel] <= now_write[30:0];
          issue_beat[channel]   <= '0;
        end else begin
          if (admit[channel]) admitted[channel] <= admitted[channel] + 1;
          if (now_write != last_write[channel]) begin
            committed[channel] <= committed[channel] +
                ((channel == 0) ? (distance(channel, last_write[channel], now_write) >> 5) : 1);
          end

          // Advance the expected issue position
          if (m_axi_awvalid && m_axi_awready && (m_axi_awid == channel[3:0])) begin
            issued[channel] <= issued[channel] + 32'(m_axi_awlen) + 1;
            b_len[channel][b_tail[channel]] <= 5'(m_axi_awlen) + 5'd1;
            b_tail[channel] <= b_tail[channel] + 1;
            if (channel == 0) begin
              logic [31:0] sum;
              sum = {1'b0, issue_record[channel]} + {22'd0, m_axi_awlen[4:0] + 5'd1, 5'd0};
              issue_record[channel] <= (sum >= ring_size(channel)) ? 31'd0 : sum[30:0];
            end else if (9'(issue_beat[channel]) + 9'(m_axi_awlen) + 9'd1 == 9'(record_beats(
                    channel
                ))) begin
              logic [31:0] next_record;
              next_record = step(channel, {1'b0, issue_record[channel]});
              issue_record[channel] <= next_record[30:0];
              issue_beat[channel]   <= '0;
            end else begin
              issue_beat[channel] <= issue_beat[channel] + m_axi_awlen + 8'd1;
            end
          end

          // Count OKAY beats in response order, up to the first failure
          if (m_axi_bvalid && m_axi_bready && (m_axi_bid == channel[3:0])) begin
            b_head[channel] <= b_head[channel] + 1;
            if (m_axi_bresp >= 2'b10) begin
              failed[channel] <= 1'b1;
            end else if (!failed[channel]) begin
              okay[channel] <= okay[channel] + 32'(b_len[channel][b_head[channel]]);
            end
          end
        end
      end

      // Write data of granted bursts, in grant order
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (grant[channel]) begin
          w_len[w_tail] <= cand_len[channel*5+:5] - 5'd1;
          w_tail <= w_tail + 1;
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_head <= w_head + 1;
          w_beat <= '0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end

  // Reset keeps the bus quiet
  reset_quiet :
  assert property (@(posedge clk) !rst || (!m_axi_awvalid && !m_axi_wvalid));

  // Sequence properties run in simulation only, because the proof flow takes
  // properties of one expression
`ifndef FORMAL
  // Handshakes hold until taken
  aw_holds :
  assert property (@(posedge clk) disable iff (rst)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));

  w_holds :
  assert property (@(posedge clk) disable iff (rst)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wlast
  ));

`endif

  // Burst rules
  burst_at_most_16 :
  assert property (@(posedge clk) rst || burst_ok[0]);

  burst_incr_32_bytes :
  assert property (@(posedge clk) rst || burst_ok[1]);

  burst_within_4k :
  assert property (@(posedge clk) rst || burst_ok[2]);

  burst_aligned_known_id :
  assert property (@(posedge clk) rst || burst_ok[3]);

  wlast_ends_burst :
  assert property (@(posedge clk) rst || wlast_ok);

  // Record atomicity
  write_pointer_by_records :
  assert property (@(posedge clk) rst || (&write_ok));

  admit_pointer_by_records :
  assert property (@(posedge clk) rst || (&admit_ok));

  bursts_follow_admitted_records :
  assert property (@(posedge clk) rst || (&address_ok));

  issue_within_admitted :
  assert property (@(posedge clk) rst || (&issue_ok));

  grant_not_empty :
  assert property (@(posedge clk) rst || (&grant_ok));

  commit_after_okay :
  assert property (@(posedge clk) rst || (&commit_ok));

  // Drops are counted one by one
  drop_count_exact :
  assert property (@(posedge clk) rst || (&drops_ok));

  path_record_decided :
  assert property (@(posedge clk) rst || path_decided_ok);

  // Errors stop their own channel alone
  stop_only_on_own_error :
  assert property (@(posedge clk) rst || (&stop_ok));

  // A stopped or restarting channel issues no burst
  grant_only_running :
  assert property (@(posedge clk) rst || ((grant & ~running) == 3'd0));

  // A waiting record gets a burst within the bound while the slave is ready
  path_progress :
  assert property (@(posedge clk) rst || progress_ok[0]);

  drain_progress :
  assert property (@(posedge clk) rst || progress_ok[1]);

  snap_progress :
  assert property (@(posedge clk) rst || progress_ok[2]);

  // FIFO writes land in reserved room
  fifo_write_has_room :
  assert property (@(posedge clk) rst || ((fifo_push & ~fifo_ready) == 6'd0));

`ifndef FORMAL
  // Every done event gets one release in the next clock
  release_follows_done :
  assert property (@(posedge clk) disable iff (rst) s_win_done_valid |=> release_valid);

  release_only_after_done :
  assert property (@(posedge clk) disable iff (rst) !s_win_done_valid |=> !release_valid);

  // The drain source holds its beat while it waits
  drain_source_holds :
  assert property (@(posedge clk) disable iff (rst)
                   s_drain_valid && !s_drain_ready |=> s_drain_valid &&
                   $stable(
      {s_drain_first, s_drain_last, s_drain_data}
  ));

`endif

  // Coverage
  covers_wrap :
  cover property (@(posedge clk) disable iff (rst) ring_write[31] || ring_write[63] || ring_write[95]);

  covers_error :
  cover property (@(posedge clk) disable iff (rst) m_axi_bvalid && m_axi_bresp[1]);

  covers_restart :
  cover property (@(posedge clk) disable iff (rst) |flush);

  covers_drop :
  cover property (@(posedge clk) disable iff (rst) |drop);

endmodule

bind bw_dma bw_dma_checker #(
    .BODY_BEATS(BODY_BEATS)
) u_dma_checker (
    .clk             (clk),
    .rst             (rst),
    .cfg_ring_base   (cfg_ring_base),
    .cfg_ring_size   (cfg_ring_size),
    .admit           (admit),
    .drop            (drop),
    .flush           (flush),
    .running         (running),
    .stopped         (stopped),
    .grant           (grant),
    .cand_len        (cand_len),
    .cand_source     (cand_source),
    .order_valid     (order_valid),
    .order_entry     (order_entry),
    .s_path_valid    (s_path_valid),
    .fifo_push       (fifo_push),
    .fifo_ready      (fifo_ready),
    .s_drain_valid   (s_drain_valid),
    .s_drain_ready   (s_drain_ready),
    .s_drain_first   (s_drain_first),
    .s_drain_last    (s_drain_last),
    .s_drain_data    (s_drain_data),
    .s_win_done_valid(s_win_done_valid),
    .release_valid   (release_valid),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_bid       (m_axi_bid),
    .m_axi_bresp     (m_axi_bresp),
    .ring_write      (ring_write),
    .ring_admit      (ring_admit),
    .ring_drops      (ring_drops)
);
