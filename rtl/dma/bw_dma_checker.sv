// Record writer checker

module bw_dma_checker #(
    parameter BODY_BEATS     = 128,
    parameter PATH_DEPTH     = 128,
    parameter DRAIN_DEPTH    = 256,
    parameter SNAP_DEPTH     = 512,
    parameter COH_DEPTH      = 256,
    parameter PROGRESS_LIMIT = 32,
    parameter COV_BEATS      = 35
) (
    input logic         clk,
    input logic         rst,
    input logic [319:0] cfg_ring_base,
    input logic [159:0] cfg_ring_size,
    input logic [159:0] cfg_ring_read,
    input logic [  4:0] admit,
    input logic [  4:0] drop,
    input logic [  4:0] flush,
    input logic [  4:0] running,
    input logic [  4:0] stopped,
    input logic [  4:0] grant,
    input logic [ 24:0] cand_len,
    input logic [ 14:0] cand_source,
    input logic         order_valid,
    input logic [  1:0] order_entry,
    input logic         s_path_valid,
    input logic [  7:0] fifo_push,
    input logic [  7:0] fifo_ready,
    input logic         s_drain_valid,
    input logic         s_drain_ready,
    input logic         s_drain_first,
    input logic         s_drain_last,
    input logic [255:0] s_drain_data,
    input logic         s_coh_valid,
    input logic         s_coh_ready,
    input logic         s_coh_first,
    input logic         s_coh_last,
    input logic [255:0] s_coh_data,
    input logic         s_cov_valid,
    input logic         s_cov_first,
    input logic         s_cov_last,
    input logic         cov_ready,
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
    input logic [159:0] ring_write,
    input logic [159:0] ring_admit,
    input logic [159:0] ring_drops,
    input logic [ 63:0] open_written,
    input logic [ 63:0] open_count,
    input logic [  1:0] open_counted,
    input logic         event_error,
    input logic [  2:0] error_channel,
    input logic [159:0] ring_size_reg,
    input logic [  4:0] ring_usable,
    input logic [127:0] fifo_count,
    input logic [  3:0] record_final,
    input logic [  3:0] snap_admitted,
    input logic         snap_hold_valid,
    input logic [  3:0] snap_hold_mask,
    input logic         snap_pad_active,
    input logic [  3:0] snap_pad_mask,
    input logic [ 43:0] snap_reserved,
    input logic [  4:0] order_count,
    input logic [  5:0] stream_state,
    input logic [  1:0] snap_entry,
    input logic         snap_abandon,
    input logic         snap_in_window,
    input logic         snap_header_done,
    input logic [  7:0] snap_written,
    input logic         snap_hold_current,
    input logic [  2:0] snap_hold_age,
    input logic         snap_capture,
    input logic         snap_pad_header,
    input logic [  7:0] snap_pad_left,
    input logic         snap_new_window,
    input logic         snap_window_bin,
    input logic         snap_cut,
    input logic [  2:0] snap_step,
    input logic         s_win_valid,
    input logic         s_win_sop,
    input logic         snap_in_valid,
    input logic         snap_in_sop,
    input logic [  9:0] snap_in_index,
    input logic [  2:0] snap_in_tag,
    input logic [  2:0] snap_cur_tag,
    input logic [  2:0] s_win_tag,
    input logic [159:0] ring_admit_offset,
    input logic [159:0] ring_admit_plus,
    input logic [  1:0] open_read_wrap,
    input logic [  1:0] open_read_ahead,
    input logic [159:0] ring_write_offset,
    input logic [127:0] ring_write_plus,
    input logic [ 79:0] source_avail,
    input logic [ 39:0] source_taken,
    input logic [  9:0] plan_state,
    input logic [159:0] plan_issue_offset,
    input logic [ 44:0] plan_left,
    input logic [ 24:0] plan_len,
    input logic [294:0] plan_addr,
    input logic         aw_valid_reg,
    input logic [  3:0] aw_len_reg,
    input logic [  2:0] aw_id_reg,
    input logic [  9:0] mode,
    input logic [ 19:0] outstanding,
    input logic [ 19:0] data_pending,
    input logic [ 14:0] track_head,
    input logic [ 14:0] track_tail,
    input logic [511:0] track_path,
    input logic [199:0] track_records,
    input logic [ 55:0] wq_entries,
    input logic [  2:0] wq_head,
    input logic [  2:0] wq_tail,
    input logic [  3:0] wq_count,
    input logic [  3:0] w_loaded,
    input logic         w_valid_reg,
    input logic         w_last_reg,
    input logic         b_valid_reg,
    input logic [  2:0] b_id_reg,
    input logic         b_id_high_reg,
    input logic [  1:0] b_resp_reg
);

  localparam CHANNELS = 5;
  localparam COH = 3;
  localparam COV = 4;
  localparam OPEN = 2;
  localparam logic [31:0] BLOCK_BEATS = BODY_BEATS + 1;
  localparam QUEUE = 16;

  // Shadow state of each channel since reset or its last restart
  logic [32:0] unissued        [CHANNELS];
  logic [32:0] unanswered      [CHANNELS];
  logic [32:0] uncommitted     [CHANNELS];
  logic        failed          [CHANNELS];
  logic [ 7:0] okay_place      [CHANNELS];
  logic [30:0] issue_record    [CHANNELS];
  logic [ 7:0] issue_beat      [CHANNELS];
  logic [31:0] last_write      [CHANNELS];
  logic [31:0] last_admit      [CHANNELS];
  logic [ 4:0] b_len           [CHANNELS] [QUEUE];
  logic [ 3:0] b_head          [CHANNELS];
  logic [ 3:0] b_tail          [CHANNELS];
  logic [ 4:0] w_len           [   QUEUE];
  logic [ 3:0] w_head;
  logic [ 3:0] w_tail;
  logic [ 4:0] w_beat;
  logic [ 7:0] burst_ok;
  logic [ 4:0] address_ok;
  logic [ 4:0] write_ok;
  logic [ 4:0] admit_ok;
  logic [ 4:0] commit_ok;
  logic [ 4:0] issue_ok;
  logic [ 4:0] answer_ok;
  logic [ 4:0] grant_ok;
  logic        wlast_ok;
  logic [ 4:0] admit_prev;
  logic [ 4:0] flush_prev;
  logic [ 4:0] drop_prev;
  logic [ 4:0] stopped_prev;
  logic [ 4:0] error_prev;
  logic [ 4:0] error_seen;
  logic        path_prev;
  logic [31:0] last_drops      [CHANNELS];
  logic [ 4:0] drops_ok;
  logic [31:0] last_size       [CHANNELS];
  logic [31:0] last_read       [CHANNELS];
  logic [31:0] lost_prev       [    OPEN];
  logic [ 1:0] counted;
  logic [31:0] last_written    [    OPEN];
  logic [ 1:0] open_ok;
  logic [ 1:0] written_ok;
  logic [ 1:0] lost_ok;
  logic        stop_event_ok;
  logic [ 1:0] open_count_ok;
  logic [31:0] open_records    [    OPEN];
  logic        path_decided_ok;
  logic        cov_decided_ok;
  logic        cov_room_ok;
  logic        cov_bound_ok;
  logic [ 4:0] stop_ok;

  // The FIFOs take their first beat a clock after reset ends
  logic        reset_ended;
  always_ff @(posedge clk) begin
    reset_ended <= rst;
  end

  // Input states of the stream sources, and the beats of the record that
  // each of them is receiving (drain, coherent, covariance)
  localparam [1:0] STREAM_PASS = 2'd1;
  logic [8:0] position[3];

  // Progress of each channel while the slave is ready
  localparam SOURCES = 8;
  localparam COH_SOURCE = SOURCES - 2;
  localparam COV_SOURCE = SOURCES - 1;
  logic [15:0] waiting     [ SOURCES];
  logic [ 7:0] stall       [CHANNELS];
  logic [ 4:0] has_record;
  logic [ 4:0] has_beats;
  logic [ 4:0] excused;
  logic [ 4:0] progress_ok;
  logic [ 3:0] in_flight;
  localparam logic [7:0] STALL_LIMIT = PROGRESS_LIMIT;

  // Channel of each FIFO, and the arbitration rank of each channel
  function automatic int owner(int source);
    if (source < 2) return source;
    if (source == COH_SOURCE) return COH;
    if (source == COV_SOURCE) return COV;
    return 2;
  endfunction

  // The covariance FIFO is built a power of two deep, and its admission
  // rule keeps it to two records
  localparam logic [31:0] COV_RECORD = COV_BEATS;
  localparam logic [31:0] COV_BYTES = COV_RECORD * 32;
  localparam logic [15:0] COV_LIMIT = 16'(2 * COV_RECORD);
  localparam logic [15:0] COV_BUILT = 16'(1 << $clog2(2 * COV_BEATS));

  function automatic logic [15:0] fifo_depth(int source);
    if (source == 0) return 16'(PATH_DEPTH);
    if (source == 1) return 16'(DRAIN_DEPTH);
    if (source == COH_SOURCE) return 16'(COH_DEPTH);
    if (source == COV_SOURCE) return COV_LIMIT;
    return 16'(SNAP_DEPTH);
  endfunction

  function automatic logic [15:0] fifo_built(int source);
    if (source == COV_SOURCE) return COV_BUILT;
    return fifo_depth(source);
  endfunction

  function automatic int rank(int channel);
    case (channel)
      0: return 0;
      COV: return 1;
      1: return 2;
      COH: return 3;
      default: return 4;
    endcase
  endfunction

  function automatic logic [31:0] record_beats(int channel);
    if (channel == 0) return 32'd1;
    if (channel == COV) return COV_RECORD;
    return BLOCK_BEATS;
  endfunction

  // Channel of each open-record count: 0 for channel 3, 1 for channel 4
  function automatic int open_channel(int index);
    return COH + index;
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

      // Records are written over only when all their beats had OKAY. The
      // counts are kept as differences, which stay small, so that they
      // never wrap and an unbounded proof can hold them.
      commit_ok[channel] = !uncommitted[channel][32];

      // Beats are issued only for admitted records, and answered only once
      // issued
      issue_ok[channel] = !unissued[channel][32];
      answer_ok[channel] = !unanswered[channel][32];

      // A granted burst carries at least one beat
      grant_ok[channel] = !grant[channel] || (cand_len[channel*5+:5] != 5'd0);

      // Bursts follow the admitted records in ring order
      expected = cfg_ring_base[channel*64+:64] + {33'd0, issue_record[channel]} +
          {51'd0, issue_beat[channel], 5'd0};
      address_ok[channel] = !(m_axi_awvalid && (m_axi_awid == channel[3:0])) ||
          ((m_axi_awaddr == {expected[63:5], 5'd0}) &&
           ({1'b0, issue_beat[channel]} + 9'(m_axi_awlen) + 9'd1 <= record_beats(channel) [8:0] ||
          channel == 0));
    end

    // Burst shape
    burst_ok = 8'hFF;
    if (m_axi_awvalid) begin
      burst_ok[0] = (m_axi_awlen <= 8'd15);
      burst_ok[1] = (m_axi_awsize == 3'd5) && (m_axi_awburst == 2'b01);
      burst_ok[2] = ({1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen[6:0]} <= 8'd127);
      burst_ok[3] = (m_axi_awaddr[4:0] == 5'd0) && (m_axi_awid <= 4'd4);
    end

    wlast_ok = !m_axi_wvalid || ((w_head != w_tail) && (m_axi_wlast == (w_beat == w_len[w_head])));

    // Each drop adds exactly one to the count, and channels 3 and 4 also add
    // the open records that a stop or the end of a restart loses
    for (int channel = 0; channel < CHANNELS; channel++) begin
      drops_ok[channel] = (ring_drops[channel*32+:32] == last_drops[channel] +
                           32'(drop_prev[channel]) +
                           ((channel >= COH) ? lost_prev[channel-COH] : 32'd0));
    end

    for (int index = 0; index < OPEN; index++) begin
      int          channel;
      logic [31:0] now_write;
      logic [31:0] open;
      logic        moved;
      channel = open_channel(index);
      now_write = ring_write[channel*32+:32];
      open = open_count[index*32+:32];
      moved = (now_write != last_write[channel]);

      // The open records are those from the write to the admit pointer, and
      // every record that the write pointer passes is counted as written
      open_ok[index] = (64'(open) * 64'(record_beats(channel) * 32) ==
                        64'(distance(channel, now_write, ring_admit[channel*32+:32])));

      // The unit counts the open records as the checker does, and until a
      // failure they hold every beat not yet committed
      open_count_ok[index] = (open + 32'(moved) == open_records[index]) &&
          (failed[channel] ||
           (64'(open_records[index]) * 64'(record_beats(channel)) ==
          64'(unissued[channel]) + 64'(unanswered[channel]) + 64'(uncommitted[channel])));
      written_ok[index] = (open_written[index*32+:32] == last_written[index] + 32'(moved));

      // The unit knows whether a stop has counted the open records
      lost_ok[index] = (open_counted[index] == counted[index]) &&
          (!counted[index] || stopped[channel]);
    end

    // A channel stops in the clock of its error event
    stop_event_ok = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      stop_event_ok = stop_event_ok && ((stopped[channel] && !stopped_prev[channel]) ==
                                        (event_error && (int'(error_channel) == channel)));
    end

    // Every path record is admitted or dropped in the clock after it arrives
    path_decided_ok = (path_prev == (admit[0] || drop[0]));

    // A covariance record is decided at its first beat. It is admitted
    // exactly when the channel runs, the FIFO holds at most one record and
    // the ring has room by the read pointer and size of the clock before.
    begin
      logic        decided;
      logic [31:0] size;
      logic [31:0] admit_ptr;
      logic [31:0] read;
      logic [31:0] used;
      logic        room;
      size = {1'b0, last_size[COV][30:5], 5'd0};
      admit_ptr = ring_admit[COV*32+:32];
      read = last_read[COV];
      used = (admit_ptr[31] == read[31]) ? {1'b0, admit_ptr[30:0]} - {1'b0, read[30:0]} :
          size - {1'b0, read[30:0]} + {1'b0, admit_ptr[30:0]};
      room = !last_size[COV][31] && (last_size[COV][30:0] >= COV_BYTES[30:0]) &&
          (size >= used) && (size - used >= COV_BYTES);
      decided = s_cov_valid && s_cov_first && (stream_state[5:4] == 2'd0);
      cov_decided_ok = ((admit[COV] || drop[COV]) == decided) &&
          (!admit[COV] || (running[COV] && (fifo_count[COV_SOURCE*16+:16] <= 16'(COV_RECORD))));
      cov_room_ok = (admit[COV] == (decided && running[COV] && room && !reset_ended &&
                                    (fifo_count[COV_SOURCE*16+:16] <= 16'(COV_RECORD))));
    end

    // The covariance FIFO holds at most two records, counting the beats
    // still to come of the record being received
    begin
      logic [15:0] count;
      logic [ 8:0] place;
      count = fifo_count[COV_SOURCE*16+:16];
      place = position[2];
      cov_bound_ok = (place < 9'(COV_RECORD)) && ((place == 9'd0) == (stream_state[5:4] == 2'd0)) &&
          (reset_ended ? ((fifo_ready[COV_SOURCE] == 1'b0) && (count == 16'd0)) :
           (fifo_ready[COV_SOURCE] == (count != COV_BUILT)));
      if (stream_state[5:4] == STREAM_PASS) begin
        cov_bound_ok = cov_bound_ok && (count + 16'(COV_RECORD) - 16'(place) <= COV_LIMIT);
      end else begin
        cov_bound_ok = cov_bound_ok && (count <= COV_LIMIT);
      end
    end

    // A channel stops only in the second clock after an error of its own
    for (int channel = 0; channel < CHANNELS; channel++) begin
      stop_ok[channel] = !(stopped[channel] && !stopped_prev[channel]) || error_seen[channel];
    end

    // A whole record, or for path records one beat, waits for its bursts
    has_beats[0] = (waiting[0] != 16'd0);
    has_beats[1] = (waiting[1] != 16'd0);
    has_beats[2] = 1'b0;
    has_beats[COH] = (waiting[COH_SOURCE] != 16'd0);
    has_beats[COV] = (waiting[COV_SOURCE] != 16'd0);
    has_record[0] = has_beats[0];
    has_record[1] = (waiting[1] >= 16'(BLOCK_BEATS));
    has_record[2] = order_valid && record_final[order_entry] &&
        (waiting[2+order_entry] >= 16'(BLOCK_BEATS));
    has_record[COH] = (waiting[COH_SOURCE] >= 16'(BLOCK_BEATS));
    has_record[COV] = (waiting[COV_SOURCE] >= 16'(COV_RECORD));

    // Waits that the bound excuses: a slave that is not ready, a running
    // higher channel with beats of its own, or a channel with six or more
    // bursts still waiting for their responses
    for (int channel = 0; channel < CHANNELS; channel++) begin
      in_flight = b_tail[channel] - b_head[channel];
      excused[channel] = !m_axi_awready || !m_axi_wready || (in_flight >= 4'd6);
      for (int higher = 0; higher < CHANNELS; higher++) begin
        if (rank(higher) < rank(channel)) begin
          excused[channel] = excused[channel] || (running[higher] && has_beats[higher]);
        end
      end
      progress_ok[channel] = (stall[channel] <= STALL_LIMIT);
    end
  end

  // Invariants that hold in every reachable state. The proof needs them to
  // close its induction, and simulation checks them too.
  localparam [1:0] PLAN_START = 2'd0;
  localparam [1:0] PLAN_PLAN = 2'd1;
  localparam [1:0] PLAN_READY = 2'd2;

  logic [4:0] ring_ok;
  logic [4:0] plan_ok;
  logic [4:0] position_ok;
  logic [4:0] outstanding_ok;
  logic       write_queue_ok;
  logic       path_track_ok;
  logic [4:0] response_ok;

  always_comb begin
    ring_ok        = '0;
    plan_ok        = '0;
    position_ok    = '0;
    outstanding_ok = '0;
    write_queue_ok = 1'b0;
    path_track_ok  = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [31:0] record_size;
      logic [31:0] size;
      logic [31:0] admit_offset;
      logic [31:0] write_offset;
      logic [ 1:0] state;
      logic [31:0] offset;
      logic [ 8:0] left;
      logic [ 4:0] len;
      logic [58:0] addr;
      logic        busy;
      logic [63:0] start;
      logic        pending;
      logic [ 8:0] pending_beats;
      logic [31:0] next_record;
      logic [ 8:0] next_beat;
      logic [31:0] sum;
      logic [ 3:0] queued;

      // Clear the temporaries, which not every branch sets
      start = '0;
      sum = '0;
      next_record = '0;
      next_beat = '0;

      // Ring pointers step by whole records inside the ring
      record_size = record_beats(channel) << 5;
      size = ring_size_reg[channel*32+:32];
      admit_offset = ring_admit_offset[channel*32+:32];
      write_offset = ring_write_offset[channel*32+:32];
      ring_ok[channel] = (size == {1'b0, last_size[channel][30:5], 5'd0}) &&
          (ring_usable[channel] == ((last_size[channel][30:0] >= record_size[30:0]) &&
                                    !last_size[channel][31])) &&
          (ring_admit_plus[channel*32+:32] == admit_offset + record_size) &&
          ((admit_offset == 32'd0) || (admit_offset < size)) &&
          ((write_offset == 32'd0) || (write_offset < size)) &&
          (admit_offset[4:0] == 5'd0) && (write_offset[4:0] == 5'd0);
      if (channel != 0) begin
        ring_ok[channel] = ring_ok[channel] &&
            (ring_write_plus[(channel-1)*32+:32] == write_offset + record_size);
      end

      // The planner holds a burst of one to 16 beats that ends within its
      // record, the ring and the 4 KB page
      state = plan_state[channel*2+:2];
      offset = plan_issue_offset[channel*32+:32];
      left = plan_left[channel*9+:9];
      len = plan_len[channel*5+:5];
      addr = plan_addr[channel*59+:59];
      busy = (state == PLAN_PLAN) || (state == PLAN_READY);
      plan_ok[channel] = (state != 2'd3) && (offset[4:0] == 5'd0) &&
          ((offset == 32'd0) || (offset < ring_size(channel)));
      if (busy) begin
        plan_ok[channel] = plan_ok[channel] && (left != 9'd0);
        if (channel == 0) begin
          plan_ok[channel] = plan_ok[channel] && (left <= 9'd16) &&
              (offset + {18'd0, left, 5'd0} <= ring_size(channel));
          start = cfg_ring_base[channel*64+:64] + {32'd0, offset};
        end else begin
          plan_ok[channel] = plan_ok[channel] && ({23'd0, left} <= record_beats(channel));
          start = cfg_ring_base[channel*64+:64] + {32'd0, offset} +
              {50'd0, 9'(record_beats(channel)) - left, 5'd0};
        end
        plan_ok[channel] = plan_ok[channel] && (addr == start[63:5]);
      end
      if (state == PLAN_READY) begin
        plan_ok[channel] = plan_ok[channel] && (len != 5'd0) && (len <= 5'd16) &&
            ({4'd0, len} <= left) && ({1'b0, addr[6:0]} + {3'd0, len} <= 8'd128);
      end

      // A ring too small for a record has taken nothing since reset, so it
      // can open later with every count at zero
      if (ring_size(channel) < record_size) begin
        plan_ok[channel] = plan_ok[channel] && (state == PLAN_START) && (offset == 32'd0) &&
            (outstanding[channel*4+:4] == 4'd0) && (data_pending[channel*4+:4] == 4'd0) &&
            (issue_record[channel] == 31'd0) &&
            (issue_beat[channel] == 8'd0) && (unissued[channel] == 33'd0) &&
            (ring_admit[channel*32+:32] == ring_write[channel*32+:32]);
        for (int source = 0; source < SOURCES; source++) begin
          if (owner(source) == channel) begin
            plan_ok[channel] = plan_ok[channel] && (source_avail[source*10+:10] == 10'd0) &&
                (source_taken[source*5+:5] == 5'd0) && (waiting[source] == 16'd0) &&
                (fifo_count[source*16+:16] == 16'd0);
          end
        end
        if (channel == 1) begin
          plan_ok[channel] = plan_ok[channel] && (stream_state[1:0] != STREAM_PASS);
        end
        if (channel == COH) begin
          plan_ok[channel] = plan_ok[channel] && (stream_state[3:2] != STREAM_PASS);
        end
        if (channel == COV) begin
          plan_ok[channel] = plan_ok[channel] && (stream_state[5:4] != STREAM_PASS);
        end
        if (channel == 2) begin
          plan_ok[channel] = plan_ok[channel] && (snap_admitted == 4'd0) &&
              (!snap_hold_valid || (snap_hold_mask == 4'd0)) &&
              (!snap_pad_active || (snap_pad_mask == 4'd0)) && (snap_reserved == 44'd0) &&
              (order_count == 5'd0);
        end
      end

      // The planner continues where the last issued burst ends
      pending = aw_valid_reg && (aw_id_reg == channel[2:0]);
      pending_beats = pending ? {5'd0, aw_len_reg} + 9'd1 : 9'd0;
      if (channel == 0) begin
        sum = {1'b0, issue_record[channel]} + {18'd0, pending_beats, 5'd0};
        next_record = (sum >= ring_size(channel)) ? 32'd0 : sum;
        position_ok[channel] = (issue_beat[channel] == 8'd0) && (offset == next_record) &&
            (issue_record[channel][4:0] == 5'd0);
      end else begin
        next_beat   = {1'b0, issue_beat[channel]} + pending_beats;
        next_record = {1'b0, issue_record[channel]};
        if (next_beat == 9'(record_beats(channel))) begin
          next_record = step(channel, next_record) & 32'h7FFF_FFFF;
          next_beat   = 9'd0;
        end
        position_ok[channel] = ({1'b0, issue_beat[channel]} < 9'(record_beats(channel))) &&
            ({1'b0, issue_beat[channel]} + pending_beats <= 9'(record_beats(channel))) &&
            (offset == next_record) &&
            (busy ? (9'(record_beats(channel)) - left == next_beat) : (next_beat == 9'd0));
      end

      position_ok[channel] = position_ok[channel] && ((issue_record[channel] == 31'd0) ||
          ({1'b0, issue_record[channel]} < ring_size(channel)));

      // Bursts in flight agree between the master, its tracker and the bus
      queued = b_tail[channel] - b_head[channel];
      outstanding_ok[channel] = (outstanding[channel*4+:4] <= 4'd8) && (queued <= 4'd8) &&
          ({1'b0, outstanding[channel*4+:4]} == {1'b0, queued} + 5'(pending) +
           5'(b_valid_reg && !b_id_high_reg && (b_id_reg == channel[2:0]))) &&
          (track_tail[channel*3+:3] - track_head[channel*3+:3] == outstanding[channel*4+2-:3]);

      // A flushing or resuming channel has nothing in flight
      if (mode[channel*2+1]) begin
        outstanding_ok[channel] = outstanding_ok[channel] &&
            (outstanding[channel*4+:4] == 4'd0) && (data_pending[channel*4+:4] == 4'd0);
      end
    end

    // The data queue of the master matches the granted bursts
    begin
      logic       last_out;
      logic [3:0] head_last;
      logic [3:0] pending_data[CHANNELS];
      pending_data = '{default: '0};
      last_out = w_valid_reg && w_last_reg;
      head_last = wq_entries[wq_head*7+:4];
      write_queue_ok = (wq_count <= 4'd8) && (wq_tail - wq_head == wq_count[2:0]) &&
          (w_tail - w_head == wq_count + 4'(last_out));
      for (int entry = 0; entry < 8; entry++) begin
        logic [2:0] slot;
        logic [3:0] mirror;
        logic [2:0] source;
        slot   = wq_head + 3'(unsigned'(entry));
        mirror = w_head + 4'(last_out) + 4'(unsigned'(entry));
        source = wq_entries[slot*7+4+:3];
        if (unsigned'(entry) < 32'(wq_count)) begin
          write_queue_ok = write_queue_ok && (w_len[mirror] == {1'b0, wq_entries[slot*7+:4]});
          pending_data[owner(int'(source))] = pending_data[owner(int'(source))] + 4'd1;
        end
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        write_queue_ok = write_queue_ok && (data_pending[channel*4+:4] == pending_data[channel]);
      end
      if (last_out) begin
        write_queue_ok = write_queue_ok && (w_beat == w_len[w_head]) && (w_loaded == 4'd0);
      end else if (w_valid_reg) begin
        write_queue_ok = write_queue_ok && (wq_count != 4'd0) && (w_loaded != 4'd0) &&
            (w_beat + 5'd1 == {1'b0, w_loaded}) && (w_loaded <= head_last);
      end else begin
        write_queue_ok = write_queue_ok && (w_beat == {1'b0, w_loaded}) &&
            ((wq_count == 4'd0) ? (w_loaded == 4'd0) : (w_loaded <= head_last));
      end
    end

    // Path bursts in flight follow one another from the write pointer and
    // stop at the ring end, and the planner continues after the last one
    begin
      logic [58:0] base_beat;
      logic [58:0] size_beats;
      logic [58:0] write_beat;
      logic [58:0] expect_beat;
      logic [ 3:0] count;
      base_beat = cfg_ring_base[63:5];
      size_beats = {33'd0, ring_size(0) [30:5]};
      write_beat = {33'd0, ring_write_offset[30:5]};
      expect_beat = write_beat;
      count = outstanding[3:0];
      path_track_ok = 1'b1;
      for (int entry = 0; entry < 8; entry++) begin
        logic [ 2:0] slot;
        logic [63:0] track;
        logic [58:0] offset;
        logic [ 4:0] records;
        slot = track_head[2:0] + 3'(unsigned'(entry));
        track = track_path[int'(slot)*64+:64];
        offset = track[63:5] - base_beat;
        records = track[4:0];
        if (unsigned'(entry) < 32'(count)) begin
          path_track_ok = path_track_ok && (records != 5'd0) && (records <= 5'd16) &&
              (offset + {54'd0, records} <= size_beats) &&
              ((entry == 0) ? (stopped[0] || (offset == write_beat)) : (offset == expect_beat));
          expect_beat = (offset + {54'd0, records} == size_beats) ? 59'd0 :
              offset + {54'd0, records};
        end
      end
      if (count != 4'd0) begin
        path_track_ok = path_track_ok && ({32'd0, plan_issue_offset[31:0]} == {expect_beat, 5'd0});
      end else begin
        path_track_ok = path_track_ok &&
            (stopped[0] || (plan_issue_offset[31:0] == ring_write_offset[31:0]));
      end
    end
  end

  // Responses follow the records of the tracker, and the beats with OKAY
  // that are not yet committed are those of the record being answered and
  // of the commits on their way to the write pointer
  always_comb begin
    response_ok = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [ 7:0] beats;
      logic [ 3:0] queued;
      logic        answering;
      logic [ 7:0] place;
      logic [ 4:0] head_records;
      logic [ 4:0] head_len;
      logic        commit_pending;
      logic        moved;
      logic [32:0] expected;
      logic [32:0] waiting_beats;
      logic [ 2:0] tail_slot;
      logic [ 4:0] tail_records;

      // Clear the temporaries, which not every branch sets
      head_records         = '0;
      head_len             = '0;
      commit_pending       = 1'b0;
      moved                = 1'b0;
      expected             = '0;
      tail_slot            = '0;
      tail_records         = '0;

      beats                = record_beats(channel) [7:0];
      queued               = b_tail[channel] - b_head[channel];
      answering            = b_valid_reg && !b_id_high_reg && (b_id_reg == channel[2:0]);
      place                = (channel == 0) ? 8'd0 : issue_beat[channel];
      response_ok[channel] = 1'b1;
      waiting_beats        = '0;
      for (int entry = 7; entry >= 0; entry--) begin
        logic [4:0] len;
        logic [2:0] slot;
        logic [4:0] records;
        len = b_len[channel][b_head[channel]+4'(unsigned'(entry))];
        slot = track_head[channel*3+:3] + 3'(answering) + 3'(unsigned'(entry));
        records = track_records[(channel*8+int'(slot))*5+:5];
        if (unsigned'(entry) < 32'(queued)) begin
          waiting_beats = waiting_beats + 33'(len);
          response_ok[channel] = response_ok[channel] && (len != 5'd0) && (len <= 5'd16);
          if (channel == 0) begin
            response_ok[channel] = response_ok[channel] && (records == len);
          end else begin
            response_ok[channel] = response_ok[channel] && ({3'd0, len} <= beats) &&
                ((place == 8'd0) || (place >= {3'd0, len})) &&
                (records == {4'd0, place == 8'd0});
            place = (place >= {3'd0, len}) ? place - {3'd0, len} : place + beats - {3'd0, len};
          end
        end
      end
      // The burst waiting on the address channel is the newest in the tracker
      if (aw_valid_reg && (aw_id_reg == channel[2:0])) begin
        tail_slot = track_tail[channel*3+:3] - 3'd1;
        tail_records = track_records[(channel*8+int'(tail_slot))*5+:5];
        if (channel == 0) begin
          response_ok[channel] = response_ok[channel] &&
              (tail_records == {1'b0, aw_len_reg} + 5'd1);
        end else begin
          response_ok[channel] = response_ok[channel] &&
              (tail_records == {4'd0, issue_beat[channel] + {4'd0, aw_len_reg} + 8'd1 == beats});
        end
      end

      head_records = track_records[(channel*8+int'(track_head[channel*3+:3]))*5+:5];
      head_len = b_len[channel][b_head[channel]-4'd1];
      if (answering) begin
        if (channel == 0) begin
          response_ok[channel] = response_ok[channel] && (head_records == head_len);
        end else begin
          response_ok[channel] = response_ok[channel] && (head_records == {4'd0, place == 8'd0});
        end
      end
      if (!failed[channel]) begin
        response_ok[channel] = response_ok[channel] && (okay_place[channel] == place);
      end
      commit_pending = answering && !b_resp_reg[1] && !stopped[channel] && (head_records != 5'd0);
      moved = (ring_write[channel*32+:32] != last_write[channel]);
      if (channel == 0) begin
        expected = (commit_pending ? 33'(head_records) : 33'd0) +
            (moved ? 33'(distance(channel, last_write[channel], ring_write[channel*32+:32]) >> 5) :
             33'd0);
      end else begin
        expected = 33'(okay_place[channel]) + (commit_pending ? 33'(beats) : 33'd0) +
            (moved ? 33'(beats) : 33'd0);
      end
      response_ok[channel] = response_ok[channel] && (uncommitted[channel] == expected) &&
          (unanswered[channel] == waiting_beats) && (queued <= 4'd8) &&
          (!failed[channel] || stopped[channel] || (answering && b_resp_reg[1])) &&
          (!stopped[channel] || failed[channel]);
    end
  end

  // Beats not yet granted agree between the unit and the checker, and each
  // FIFO holds them and the beats of granted bursts not yet sent, except
  // while a restart empties it. A waiting channel then moves a planner stage
  // or sends a beat of the full write queue in every clock that counts, so
  // its stall and the clocks still needed stay within the bound.
  localparam [1:0] MODE_FLUSH = 2'd2;

  logic       source_ok;
  logic [4:0] rank_ok;

  always_comb begin
    source_ok = 1'b1;
    for (int source = 0; source < SOURCES; source++) begin
      logic [15:0] queued_beats;
      queued_beats = '0;
      for (int entry = 0; entry < 8; entry++) begin
        logic [2:0] slot;
        slot = wq_head + 3'(unsigned'(entry));
        if ((unsigned'(entry) < 32'(wq_count)) && (int'(wq_entries[slot*7+4+:3]) == source)) begin
          queued_beats = queued_beats + 16'(wq_entries[slot*7+:4]) + 16'd1 -
              ((entry == 0) ? 16'(w_loaded) : 16'd0);
        end
      end
      source_ok = source_ok && (source_taken[source*5+:5] <= 5'd16) &&
          ((plan_state[owner(source)*2+:2] != PLAN_READY) || (source_taken[source*5+:5] == 5'd0));
      source_ok = source_ok &&
          (16'(source_avail[source*10+:10]) - 16'(source_taken[source*5+:5]) == waiting[source]) &&
          (fifo_count[source*16+:16] <= fifo_depth(source)) &&
          (waiting[source] <= fifo_depth(source)) &&
          (16'(source_avail[source*10+:10]) >= 16'(source_taken[source*5+:5])) &&
          (reset_ended ? ((fifo_ready[source] == 1'b0) && (fifo_count[source*16+:16] == 16'd0)) :
           (fifo_ready[source] == (fifo_count[source*16+:16] != fifo_built(source))));
      if (mode[owner(source)*2+:2] != MODE_FLUSH) begin
        source_ok = source_ok && (fifo_count[source*16+:16] == waiting[source] + queued_beats);
      end else begin
        source_ok = source_ok && (fifo_count[source*16+:16] <= waiting[source]) &&
            (waiting[source] <= fifo_depth(source));
      end
    end

    // A restart abandons every snapshot still being built
    if (mode[5:4] != 2'd0) begin
      source_ok = source_ok && (snap_admitted == 4'd0) &&
          (!snap_hold_valid || (snap_hold_mask == 4'd0)) &&
          (!snap_pad_active || (snap_pad_mask == 4'd0));
    end

    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [1:0] state;
      logic [7:0] stage;
      logic [7:0] drain;
      state = plan_state[channel*2+:2];
      stage = (state == PLAN_START) ? 8'd2 : ((state == PLAN_PLAN) ? 8'd1 : 8'd0);
      drain = (wq_count == 4'd8) ? 8'(wq_entries[wq_head*7+:4]) + 8'd1 - 8'(w_loaded) : 8'd0;
      rank_ok[channel] = (16'(stall[channel]) + 16'(stage) + 16'(drain) <= 16'(STALL_LIMIT));
      for (int source = 0; source < SOURCES; source++) begin
        if ((owner(source) == channel) && (state == PLAN_READY)) begin
          rank_ok[channel] = rank_ok[channel] && (source_taken[source*5+:5] == 5'd0);
        end
      end
    end
  end

  // Writes that the snapshot builder still owes its admitted records: the
  // header and body beats of the window being received, a last beat of an
  // earlier window in the hold register, and the padding of a cut window.
  // The checker counts them from the admissions and the FIFO writes, and
  // follows the window's bins and whether it was cut.
  localparam logic [11:0] WINDOW_BINS = 12'(BODY_BEATS * 8);
  localparam logic [11:0] HEADER_BINS = 12'd16;
  localparam logic [7:0] BODY_COUNT = 8'(BODY_BEATS);
  localparam logic [15:0] SNAP_ROOM = 16'(SNAP_DEPTH);

  logic        window_cut;
  logic [11:0] window_bins;
  logic [11:0] port_next;
  logic [ 2:0] port_tag;
  logic [15:0] unwritten    [4];
  logic        snap_ok;
  logic        issue_ok_all;

  always_comb begin
    logic        hold_now;
    logic [11:0] groups;
    snap_ok = (!snap_in_window || !window_cut) &&
        (!window_cut || (snap_header_done && !snap_in_window)) &&
        (snap_written <= BODY_COUNT) && (window_bins <= WINDOW_BINS) &&
        (!snap_in_window || (window_bins < WINDOW_BINS)) &&
        (window_cut || (snap_header_done == (window_bins >= HEADER_BINS)));
    hold_now = snap_hold_valid && snap_hold_current && (snap_hold_mask != 4'd0);

    // Bins arrive in order, so the input register holds the next bin of the
    // window at the port
    if (snap_in_valid && snap_in_sop) begin
      snap_ok = snap_ok && (snap_in_index == 10'd0) && (port_next == 12'd1) &&
          (snap_in_tag == port_tag);
    end else if (snap_in_window) begin
      snap_ok = snap_ok && (window_bins + 12'(snap_in_valid) == port_next) &&
          (!snap_in_valid || (snap_in_index == window_bins[9:0])) &&
          (!snap_in_valid || (snap_in_tag == snap_cur_tag)) && (snap_cur_tag == port_tag);
    end
    snap_ok = snap_ok && (port_next <= WINDOW_BINS);
    groups  = window_bins >> 3;

    // Beats of the window being received, captured, held or written. The
    // entries are decided in the first clocks of a window, before any beat
    // is captured.
    // A cut window holds no beat of its own
    snap_ok = snap_ok && !(window_cut && snap_hold_valid && snap_hold_current);
    if (!window_cut) begin
      snap_ok = snap_ok && (12'(snap_written) + 12'(snap_hold_valid && snap_hold_current) +
                            12'(snap_capture) <= groups);
    end
    snap_ok = snap_ok && (snap_step <= 3'd4) && (port_next != 12'd0) &&
        (!snap_in_window || (window_bins != 12'd0));
    if (snap_step != 3'd4) begin
      snap_ok = snap_ok && snap_in_window && (window_bins <= 12'(snap_step) + 12'd1) &&
          ((snap_admitted >> snap_step) == 4'd0);
    end
    if (!window_cut && (snap_admitted != 4'd0)) begin
      snap_ok = snap_ok && (12'(snap_written) + 12'(hold_now) + 12'(snap_capture) == groups) &&
          (snap_in_window || (window_bins == WINDOW_BINS));
    end
    if (snap_capture) begin
      snap_ok = snap_ok && !window_cut && (window_bins[2:0] == 3'd0) && (window_bins >= 12'd8);
    end
    if (hold_now) begin
      snap_ok = snap_ok && !window_cut && (snap_hold_mask == snap_admitted) &&
          (window_bins >= 12'(snap_written) * 12'd8 + 12'd8) &&
          (12'(snap_hold_age) + 12'd1 >=
           ((window_bins - 12'(snap_written) * 12'd8 - 12'd8 > 12'd8) ?
            12'd8 : window_bins - 12'(snap_written) * 12'd8 - 12'd8));
      if (snap_capture) begin
        snap_ok = snap_ok && (snap_hold_age == 3'd7) && snap_header_done;
      end
    end
    if (snap_hold_valid && !snap_hold_current && (snap_hold_mask != 4'd0)) begin
      snap_ok = snap_ok && (window_bins <= 12'(snap_hold_age) + 12'd1);
    end
    if (snap_pad_active) begin
      snap_ok = snap_ok && (snap_pad_left != 8'd0) && (snap_pad_mask != 4'd0) &&
          (snap_pad_left <= BODY_COUNT) && !hold_now &&
          (window_cut || (snap_admitted == 4'd0));
    end

    for (int entry = 0; entry < 4; entry++) begin
      logic [15:0] owed;
      owed = 16'(snap_hold_valid && !snap_hold_current && snap_hold_mask[entry]);
      if (snap_admitted[entry] && !window_cut) begin
        owed = owed + 16'(!snap_header_done) + 16'(BODY_COUNT) - 16'(snap_written);
      end
      if (snap_pad_active && snap_pad_mask[entry]) begin
        owed = owed + 16'(snap_pad_header) + 16'(snap_pad_left);
      end
      snap_ok = snap_ok && (unwritten[entry] == owed) &&
          (16'(snap_reserved[entry*11+:11]) >= fifo_count[(2+entry)*16+:16] + owed) &&
          (16'(snap_reserved[entry*11+:11]) <= SNAP_ROOM);
    end
  end

  // Beats of admitted records not yet issued: those waiting in a FIFO, those
  // on the address channel, those that a source still sends, and those that
  // a stream source will no longer send because its channel stopped or
  // restarts in the middle of a record
  always_comb begin
    issue_ok_all = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [32:0] expected;
      logic [32:0] spare;
      expected = (m_axi_awvalid && (32'(m_axi_awid) == unsigned'(channel))) ? 33'(m_axi_awlen) + 33'd1 : 33'd0;
      for (int source = 0; source < SOURCES; source++) begin
        if (owner(source) == channel) expected = expected + 33'(waiting[source]);
      end
      if (channel == 2) begin
        for (int entry = 0; entry < 4; entry++) expected = expected + 33'(unwritten[entry]);
      end
      spare = unissued[channel] - expected;
      issue_ok_all = issue_ok_all && (unissued[channel] >= expected) &&
          ((mode[channel*2+:2] != 2'd3) || (unissued[channel] == 33'd0));
      if (channel == 0) begin
        issue_ok_all = issue_ok_all && (spare == 33'd0);
      end else if (channel == 2) begin
        // Only a restart abandons snapshot writes, and it ends by emptying
        issue_ok_all = issue_ok_all && (spare <= 33'(SNAP_ROOM) * 33'd4) &&
            ((spare == 33'd0) || (mode[5:4] != 2'd0));
      end else begin
        int         stream;
        logic [1:0] state;
        logic [8:0] place;
        logic [8:0] beats;
        stream = (channel == 1) ? 0 : ((channel == COH) ? 1 : 2);
        state  = stream_state[stream*2+:2];
        place  = position[stream];
        beats  = 9'(record_beats(channel));
        if (state == STREAM_PASS) begin
          issue_ok_all = issue_ok_all && (place != 9'd0) && (place < beats) &&
              (spare == 33'(beats) - 33'(place));
        end else begin
          issue_ok_all = issue_ok_all && (spare < 33'(beats)) &&
              ((spare == 33'd0) || !running[channel]);
        end
        issue_ok_all = issue_ok_all && (place < beats) && ((place == 9'd0) == (state == 2'd0));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      window_cut  <= 1'b0;
      window_bins <= '0;
      port_next   <= WINDOW_BINS;
      port_tag    <= '0;
      unwritten   <= '{default: '0};
      position    <= '{default: '0};
    end else begin
      if (s_win_valid) begin
        port_next <= s_win_sop ? 12'd1 : port_next + 12'd1;
      end
      if (s_win_valid && s_win_sop) begin
        port_tag <= s_win_tag;
      end
      if (snap_new_window) begin
        window_cut  <= 1'b0;
        window_bins <= 12'd1;
      end else begin
        if (snap_cut) window_cut <= 1'b1;
        if (snap_window_bin) window_bins <= window_bins + 12'd1;
      end
      for (int entry = 0; entry < 4; entry++) begin
        if (flush[2] || snap_abandon) begin
          unwritten[entry] <= '0;
        end else begin
          unwritten[entry] <= unwritten[entry] +
              ((admit[2] && (32'(snap_entry) == unsigned'(entry))) ? 16'(BLOCK_BEATS) : 16'd0) -
              16'(fifo_push[2+entry]);
        end
      end

      // Beats of the record that each stream source is sending
      if (s_drain_valid && s_drain_ready) begin
        position[0] <= s_drain_last ? 9'd0 : position[0] + 9'd1;
      end
      if (s_coh_valid && s_coh_ready) begin
        position[1] <= s_coh_last ? 9'd0 : position[1] + 9'd1;
      end

      // The covariance source moves on whether or not its beat was taken
      if (s_cov_valid) begin
        position[2] <= s_cov_last ? 9'd0 : position[2] + 9'd1;
      end
    end
  end

  // The unit registers the ring sizes in reset too
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      last_size[channel] <= cfg_ring_size[channel*32+:32];
    end
  end

  // The host's read pointers of channels 3 and 4 never pass the write
  // pointer, start at it after reset, and the host shrinks a ring below a
  // record only while it is empty. The ring's room flags follow the read
  // pointer of the clock before. Without these an arbitrary state can admit
  // into a full ring.
  logic [1:0] read_ok;

  // Bytes from one pointer to a later one, on the two laps that the wrap bit
  // tells apart
  function automatic logic [33:0] lap_distance(logic [31:0] early, logic [31:0] late,
                                               logic [31:0] size);
    logic [33:0] from;
    logic [33:0] to;
    from = {3'b000, early[30:0]} + (early[31] ? {2'b00, size} : 34'd0);
    to   = {3'b000, late[30:0]} + (late[31] ? {2'b00, size} : 34'd0);
    return (to >= from) ? to - from : to + {1'b0, size, 1'b0} - from;
  endfunction

  function automatic logic on_record(int channel, logic [31:0] pointer);
    return ({1'b0, pointer[30:0]} % (record_beats(channel) * 32)) == 32'd0;
  endfunction

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      last_read[channel] <= cfg_ring_read[channel*32+:32];
    end
  end

  always_comb begin
    for (int index = 0; index < OPEN; index++) begin
      int          channel;
      logic [31:0] record_bytes;
      logic [31:0] read;
      logic [31:0] previous;
      logic [31:0] write;
      logic [31:0] admit_ptr;
      logic [31:0] size;
      logic [33:0] ahead;
      channel = open_channel(index);
      record_bytes = record_beats(channel) * 32;
      read = cfg_ring_read[channel*32+:32];
      previous = last_read[channel];
      write = ring_write[channel*32+:32];
      admit_ptr = ring_admit[channel*32+:32];
      size = ring_size_reg[channel*32+:32];
      ahead = lap_distance(read, write, size) + lap_distance(write, admit_ptr, size);
      read_ok[index] = on_record(channel, ring_admit_offset[channel*32+:32]) &&
          on_record(channel, ring_write_offset[channel*32+:32]);
      if (!reset_ended) begin
        read_ok[index] = read_ok[index] && (open_read_wrap[index] == previous[31]) &&
            (open_read_ahead[index] ==
             ({1'b0, previous[30:0]} >= ring_admit_plus[channel*32+:32]));
      end
      if (ring_usable[channel]) begin
        read_ok[index] = read_ok[index] && on_record(channel, read) &&
            ({1'b0, read[30:0]} < size) && (ahead <= {2'b00, size});
        if ((cfg_ring_size[channel*32+:31] < record_bytes[30:0]) || cfg_ring_size[channel*32+31])
        begin
          read_ok[index] = read_ok[index] && (read == write) && (write == admit_ptr);
        end
        if (reset_ended) begin
          read_ok[index] = read_ok[index] && (read == write);
        end else begin
          read_ok[index] = read_ok[index] && on_record(channel, previous) &&
              ({1'b0, previous[30:0]} < size) &&
              (lap_distance(previous, read, size) + ahead <= {2'b00, size});
        end
      end else begin
        read_ok[index] = read_ok[index] && (read == write) && (reset_ended || (previous == read));
      end
    end
  end

  // Track the shadow state
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        unissued[channel]     <= '0;
        unanswered[channel]   <= '0;
        uncommitted[channel]  <= '0;
        failed[channel]       <= 1'b0;
        okay_place[channel]   <= '0;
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
      lost_prev <= '{default: '0};
      counted <= '0;
      last_written <= '{default: '0};
      open_records <= '{default: '0};
      for (int channel = 0; channel < CHANNELS; channel++) begin
        last_drops[channel] <= '0;
        stall[channel] <= '0;
      end
      for (int source = 0; source < SOURCES; source++) begin
        waiting[source] <= '0;
      end
    end else begin
      admit_prev <= admit;
      flush_prev <= flush;
      drop_prev <= drop;
      stopped_prev <= stopped;
      path_prev <= s_path_valid;
      error_seen <= error_prev;

      for (int index = 0; index < OPEN; index++) begin
        int channel;
        channel = open_channel(index);
        last_written[index] <= open_written[index*32+:32];

        // Open records lost at a stop, or at the end of a restart that no
        // stop has counted
        if ((stopped[channel] && !stopped_prev[channel]) || (flush[channel] && !counted[index]))
        begin
          lost_prev[index] <= open_count[index*32+:32];
        end else begin
          lost_prev[index] <= '0;
        end

        // Records admitted and not yet passed by the write pointer
        if (flush[channel]) begin
          open_records[index] <= '0;
        end else begin
          open_records[index] <= open_records[index] + 32'(admit[channel]) -
              32'(ring_write[channel*32+:32] != last_write[channel]);
        end

        if (flush[channel]) begin
          counted[index] <= 1'b0;
        end else if (stopped[channel] && !stopped_prev[channel]) begin
          counted[index] <= 1'b1;
        end
      end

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
        channel = owner(source);
        if (flush[channel]) begin
          waiting[source] <= '0;
        end else begin
          waiting[source] <= waiting[source] + 16'(fifo_push[source]) -
              ((grant[channel] && (cand_source[channel*3+:3] == source[2:0])) ?
               16'(cand_len[channel*5+:5]) : 16'd0);
        end
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [31:0] now_write;
        now_write = ring_write[channel*32+:32];
        last_write[channel] <= now_write;
        last_admit[channel] <= ring_admit[channel*32+:32];

        if (flush[channel]) begin
          unissued[channel]     <= '0;
          unanswered[channel]   <= '0;
          uncommitted[channel]  <= '0;
          failed[channel]       <= 1'b0;
          okay_place[channel]   <= '0;
          issue_record[channel] <= now_write[30:0];
          issue_beat[channel]   <= '0;
        end else begin
          logic [32:0] admitted_beats;
          logic [32:0] issued_beats;
          logic [32:0] okay_beats;
          logic [32:0] answered_beats;
          logic [32:0] committed_beats;
          admitted_beats = admit[channel] ? 33'(record_beats(channel)) : 33'd0;
          issued_beats = '0;
          okay_beats = '0;
          answered_beats = '0;
          committed_beats = '0;
          if (now_write != last_write[channel]) begin
            committed_beats = (channel == 0) ? 33'(distance(channel, last_write[channel], now_write)
                                                   >> 5) : 33'(record_beats(channel));
          end

          // Advance the expected issue position
          if (m_axi_awvalid && m_axi_awready && (m_axi_awid == channel[3:0])) begin
            issued_beats = 33'(m_axi_awlen) + 33'd1;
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
            answered_beats = 33'(b_len[channel][b_head[channel]]);
            if (m_axi_bresp >= 2'b10) begin
              failed[channel] <= 1'b1;
            end else if (!failed[channel]) begin
              logic [7:0] next_place;
              okay_beats = 33'(b_len[channel][b_head[channel]]);
              next_place = okay_place[channel] + 8'(b_len[channel][b_head[channel]]);
              okay_place[channel] <= (next_place >= 8'(record_beats(channel))) ? 8'd0 : next_place;
            end
          end

          unissued[channel]    <= unissued[channel] + admitted_beats - issued_beats;
          unanswered[channel]  <= unanswered[channel] + issued_beats - answered_beats;
          uncommitted[channel] <= uncommitted[channel] + okay_beats - committed_beats;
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

  issue_accounted :
  assert property (@(posedge clk) rst || issue_ok_all);

  snapshot_writes_accounted :
  assert property (@(posedge clk) rst || snap_ok);

  answer_within_issued :
  assert property (@(posedge clk) rst || (&answer_ok));

  grant_not_empty :
  assert property (@(posedge clk) rst || (&grant_ok));

  commit_after_okay :
  assert property (@(posedge clk) rst || (&commit_ok));

  // Drops are counted one by one, and lost open records with them
  drop_count_exact :
  assert property (@(posedge clk) rst || (&drops_ok[2:0]));

  coh_drop_count_exact :
  assert property (@(posedge clk) rst || drops_ok[COH]);

  cov_drop_count_exact :
  assert property (@(posedge clk) rst || drops_ok[COV]);

  coh_open_matches_pointers :
  assert property (@(posedge clk) rst || open_ok[0]);

  cov_open_matches_pointers :
  assert property (@(posedge clk) rst || open_ok[1]);

  coh_written_counts_records :
  assert property (@(posedge clk) rst || written_ok[0]);

  cov_written_counts_records :
  assert property (@(posedge clk) rst || written_ok[1]);

  coh_lost_consistent :
  assert property (@(posedge clk) rst || lost_ok[0]);

  cov_lost_consistent :
  assert property (@(posedge clk) rst || lost_ok[1]);

  stop_at_error_event :
  assert property (@(posedge clk) rst || stop_event_ok);

  coh_open_counted :
  assert property (@(posedge clk) rst || open_count_ok[0]);

  cov_open_counted :
  assert property (@(posedge clk) rst || open_count_ok[1]);

  coh_read_behind_write :
  assert property (@(posedge clk) rst || read_ok[0]);

  cov_read_behind_write :
  assert property (@(posedge clk) rst || read_ok[1]);

  // Covariance records enter the FIFO whole, which holds at most two
  cov_record_decided :
  assert property (@(posedge clk) rst || cov_decided_ok);

  cov_admit_by_room :
  assert property (@(posedge clk) rst || cov_room_ok);

  cov_fifo_two_records :
  assert property (@(posedge clk) rst || cov_bound_ok);

  path_record_decided :
  assert property (@(posedge clk) rst || path_decided_ok);

  // Errors stop their own channel alone
  stop_only_on_own_error :
  assert property (@(posedge clk) rst || (&stop_ok));

  // A stopped or restarting channel issues no burst
  grant_only_running :
  assert property (@(posedge clk) rst || ((grant & ~running) == 5'd0));

  // A waiting record gets a burst within the bound while the slave is ready
  path_progress :
  assert property (@(posedge clk) rst || progress_ok[0]);

  drain_progress :
  assert property (@(posedge clk) rst || progress_ok[1]);

  snap_progress :
  assert property (@(posedge clk) rst || progress_ok[2]);

  coh_progress :
  assert property (@(posedge clk) rst || progress_ok[COH]);

  cov_progress :
  assert property (@(posedge clk) rst || progress_ok[COV]);

  sources_consistent :
  assert property (@(posedge clk) rst || source_ok);

  progress_ranked :
  assert property (@(posedge clk) rst || (&rank_ok));

  // Invariants
  ring_pointers_in_ring :
  assert property (@(posedge clk) rst || (&ring_ok));

  planner_burst_in_bounds :
  assert property (@(posedge clk) rst || (&plan_ok));

  planner_follows_issue :
  assert property (@(posedge clk) rst || (&position_ok));

  outstanding_consistent :
  assert property (@(posedge clk) rst || (&outstanding_ok));

  write_queue_consistent :
  assert property (@(posedge clk) rst || write_queue_ok);

  path_bursts_contiguous :
  assert property (@(posedge clk) rst || path_track_ok);

  responses_follow_records :
  assert property (@(posedge clk) rst || (&response_ok));

  // Every covariance beat is taken, because its source never waits
  cov_never_held :
  assert property (@(posedge clk) rst || !(s_cov_valid && !cov_ready));

  // A done event with a bin of its own window cuts before that bin's beat
  logic cut_with_bin;
  always_ff @(posedge clk) cut_with_bin <= !rst && snap_cut && snap_window_bin;

  cut_captures_no_beat :
  assert property (@(posedge clk) rst || !(cut_with_bin && snap_capture));

  // FIFO writes land in reserved room
  fifo_write_has_room :
  assert property (@(posedge clk) rst || ((fifo_push & ~fifo_ready) == 8'd0));

  // A restart pulse abandons the snapshots being built in its own clock
  abandon_writes_nothing :
  assert property (@(posedge clk) rst || !(snap_abandon && (fifo_push[5:2] != 4'd0)));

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

  // Every bin of a window carries its first bin's tag
  window_keeps_tag :
  assert property (@(posedge clk) rst || !(s_win_valid && !s_win_sop && (s_win_tag != port_tag)));

  // The covariance source sends whole records of its own length
  cov_source_records :
  assert property (@(posedge clk) rst || !s_cov_valid ||
                   ((s_cov_first == (position[2] == 9'd0)) &&
                    (s_cov_last == (position[2] == 9'(COV_RECORD - 1)))));

  coh_source_holds :
  assert property (@(posedge clk) disable iff (rst)
                   s_coh_valid && !s_coh_ready |=> s_coh_valid &&
                   $stable(
      {s_coh_first, s_coh_last, s_coh_data}
  ));

`endif

  // Coverage
  covers_wrap :
  cover property (@(posedge clk) disable iff (rst)
                  ring_write[31] || ring_write[63] || ring_write[95] || ring_write[127] ||
                  ring_write[159]);

  covers_error :
  cover property (@(posedge clk) disable iff (rst) m_axi_bvalid && m_axi_bresp[1]);

  covers_restart :
  cover property (@(posedge clk) disable iff (rst) |flush);

  covers_drop :
  cover property (@(posedge clk) disable iff (rst) |drop);

  covers_cut_with_bin :
  cover property (@(posedge clk) disable iff (rst)
                  snap_cut && snap_window_bin && (snap_admitted != 4'd0));

endmodule

bind bw_dma bw_dma_checker #(
    .BODY_BEATS (BODY_BEATS),
    .PATH_DEPTH (PATH_DEPTH),
    .DRAIN_DEPTH(DRAIN_DEPTH),
    .SNAP_DEPTH (SNAP_DEPTH),
    .COH_DEPTH  (COH_DEPTH),
    .COV_BEATS  (COV_BEATS)
) u_dma_checker (
    .clk(clk),
    .rst(rst),
    .cfg_ring_base(cfg_ring_base),
    .cfg_ring_size(cfg_ring_size),
    .cfg_ring_read(cfg_ring_read),
    .admit(admit),
    .drop(drop),
    .flush(flush),
    .running(running),
    .stopped(stopped),
    .grant(grant),
    .cand_len(cand_len),
    .cand_source(cand_source),
    .order_valid(order_valid),
    .order_entry(order_entry),
    .s_path_valid(s_path_valid),
    .fifo_push(fifo_push),
    .fifo_ready(fifo_ready),
    .s_drain_valid(s_drain_valid),
    .s_drain_ready(s_drain_ready),
    .s_drain_first(s_drain_first),
    .s_drain_last(s_drain_last),
    .s_drain_data(s_drain_data),
    .s_coh_valid(s_coh_valid),
    .s_coh_ready(s_coh_ready),
    .s_coh_first(s_coh_first),
    .s_coh_last(s_coh_last),
    .s_coh_data(s_coh_data),
    .s_cov_valid(s_cov_valid),
    .s_cov_first(s_cov_first),
    .s_cov_last(s_cov_last),
    .cov_ready(cov_ready),
    .s_win_done_valid(s_win_done_valid),
    .release_valid(release_valid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .ring_write(ring_write),
    .ring_admit(ring_admit),
    .ring_drops(ring_drops),
    .open_written({cov_written, coh_written}),
    .open_count({32'(cov_open), 32'(coh_open_reg)}),
    .open_counted({cov_counted, coh_counted_reg}),
    .event_error(event_error),
    .error_channel(error_channel),
    .ring_size_reg({
      g_channel[4].u_ring.size_reg,
      g_channel[3].u_ring.size_reg,
      g_channel[2].u_ring.size_reg,
      g_channel[1].u_ring.size_reg,
      g_channel[0].u_ring.size_reg
    }),
    .ring_usable({
      g_channel[4].u_ring.usable_reg,
      g_channel[3].u_ring.usable_reg,
      g_channel[2].u_ring.usable_reg,
      g_channel[1].u_ring.usable_reg,
      g_channel[0].u_ring.usable_reg
    }),
    .fifo_count({
      16'(cov_count),
      16'(coh_count),
      16'(g_snap_fifo[3].count),
      16'(g_snap_fifo[2].count),
      16'(g_snap_fifo[1].count),
      16'(g_snap_fifo[0].count),
      16'(drain_count),
      16'(path_count)
    }),
    .record_final(snap_final),
    .snap_admitted(u_snap.admitted_reg),
    .snap_hold_valid(u_snap.hold_valid_reg),
    .snap_hold_mask(u_snap.hold_mask_reg),
    .snap_pad_active(u_snap.pad_active_reg),
    .snap_pad_mask(u_snap.pad_mask_reg),
    .snap_reserved({
      u_snap.reserved_reg[3], u_snap.reserved_reg[2], u_snap.reserved_reg[1], u_snap.reserved_reg[0]
    }),
    .order_count(order_count),
    .stream_state({u_cov.state_reg, u_coh.state_reg, u_drain.state_reg}),
    .snap_entry(snap_entry),
    .snap_abandon(cmd_ring_restart[2]),
    .snap_in_window(u_snap.in_window_reg),
    .snap_header_done(u_snap.header_done_reg),
    .snap_written(u_snap.written_reg),
    .snap_hold_current(u_snap.hold_current_reg),
    .snap_hold_age(u_snap.hold_age_reg),
    .snap_capture(u_snap.capture_reg),
    .snap_pad_header(u_snap.pad_header_reg),
    .snap_pad_left(u_snap.pad_left_reg),
    .snap_new_window(u_snap.new_window),
    .snap_window_bin(u_snap.window_bin),
    .snap_cut(u_snap.cut),
    .snap_step(u_snap.step_reg),
    .s_win_valid(s_win_valid),
    .s_win_sop(s_win_sop),
    .snap_in_valid(u_snap.in_valid_reg),
    .snap_in_sop(u_snap.in_sop_reg),
    .snap_in_index(u_snap.in_index_reg),
    .snap_in_tag(u_snap.in_tag_reg),
    .snap_cur_tag(u_snap.cur_tag_reg),
    .s_win_tag(s_win_tag),
    .ring_admit_offset({
      g_channel[4].u_ring.admit_offset_reg,
      g_channel[3].u_ring.admit_offset_reg,
      g_channel[2].u_ring.admit_offset_reg,
      g_channel[1].u_ring.admit_offset_reg,
      g_channel[0].u_ring.admit_offset_reg
    }),
    .open_read_wrap({g_channel[4].u_ring.read_wrap_reg, g_channel[3].u_ring.read_wrap_reg}),
    .open_read_ahead({g_channel[4].u_ring.read_ahead_reg, g_channel[3].u_ring.read_ahead_reg}),
    .ring_admit_plus({
      g_channel[4].u_ring.admit_plus_reg,
      g_channel[3].u_ring.admit_plus_reg,
      g_channel[2].u_ring.admit_plus_reg,
      g_channel[1].u_ring.admit_plus_reg,
      g_channel[0].u_ring.admit_plus_reg
    }),
    .ring_write_offset({
      g_channel[4].u_ring.write_offset_reg,
      g_channel[3].u_ring.write_offset_reg,
      g_channel[2].u_ring.write_offset_reg,
      g_channel[1].u_ring.write_offset_reg,
      g_channel[0].u_ring.write_offset_reg
    }),
    .ring_write_plus({
      g_channel[4].u_ring.g_block.write_plus_reg,
      g_channel[3].u_ring.g_block.write_plus_reg,
      g_channel[2].u_ring.g_block.write_plus_reg,
      g_channel[1].u_ring.g_block.write_plus_reg
    }),
    .source_avail({
      avail_reg[7],
      avail_reg[6],
      avail_reg[5],
      avail_reg[4],
      avail_reg[3],
      avail_reg[2],
      avail_reg[1],
      avail_reg[0]
    }),
    .source_taken({
      taken_reg[7],
      taken_reg[6],
      taken_reg[5],
      taken_reg[4],
      taken_reg[3],
      taken_reg[2],
      taken_reg[1],
      taken_reg[0]
    }),
    .plan_state({
      g_channel[4].u_plan.state_reg,
      g_channel[3].u_plan.state_reg,
      g_channel[2].u_plan.state_reg,
      g_channel[1].u_plan.state_reg,
      g_channel[0].u_plan.state_reg
    }),
    .plan_issue_offset({
      g_channel[4].u_plan.issue_offset_reg,
      g_channel[3].u_plan.issue_offset_reg,
      g_channel[2].u_plan.issue_offset_reg,
      g_channel[1].u_plan.issue_offset_reg,
      g_channel[0].u_plan.issue_offset_reg
    }),
    .plan_left({
      g_channel[4].u_plan.left_reg,
      g_channel[3].u_plan.left_reg,
      g_channel[2].u_plan.left_reg,
      g_channel[1].u_plan.left_reg,
      g_channel[0].u_plan.left_reg
    }),
    .plan_len({
      g_channel[4].u_plan.len_reg,
      g_channel[3].u_plan.len_reg,
      g_channel[2].u_plan.len_reg,
      g_channel[1].u_plan.len_reg,
      g_channel[0].u_plan.len_reg
    }),
    .plan_addr({
      g_channel[4].u_plan.addr_reg,
      g_channel[3].u_plan.addr_reg,
      g_channel[2].u_plan.addr_reg,
      g_channel[1].u_plan.addr_reg,
      g_channel[0].u_plan.addr_reg
    }),
    .aw_valid_reg(u_axi.awvalid_reg),
    .aw_len_reg(u_axi.awlen_reg),
    .aw_id_reg(u_axi.awid_reg),
    .mode({
      u_axi.mode_reg[4], u_axi.mode_reg[3], u_axi.mode_reg[2], u_axi.mode_reg[1], u_axi.mode_reg[0]
    }),
    .outstanding({
      u_axi.outstanding_reg[4],
      u_axi.outstanding_reg[3],
      u_axi.outstanding_reg[2],
      u_axi.outstanding_reg[1],
      u_axi.outstanding_reg[0]
    }),
    .data_pending({
      u_axi.data_pending_reg[4],
      u_axi.data_pending_reg[3],
      u_axi.data_pending_reg[2],
      u_axi.data_pending_reg[1],
      u_axi.data_pending_reg[0]
    }),
    .track_head({
      u_axi.track_head_reg[4],
      u_axi.track_head_reg[3],
      u_axi.track_head_reg[2],
      u_axi.track_head_reg[1],
      u_axi.track_head_reg[0]
    }),
    .track_tail({
      u_axi.track_tail_reg[4],
      u_axi.track_tail_reg[3],
      u_axi.track_tail_reg[2],
      u_axi.track_tail_reg[1],
      u_axi.track_tail_reg[0]
    }),
    .track_path({
      u_axi.track_mem[0][7],
      u_axi.track_mem[0][6],
      u_axi.track_mem[0][5],
      u_axi.track_mem[0][4],
      u_axi.track_mem[0][3],
      u_axi.track_mem[0][2],
      u_axi.track_mem[0][1],
      u_axi.track_mem[0][0]
    }),
    .track_records({
      u_axi.track_mem[4][7][4:0],
      u_axi.track_mem[4][6][4:0],
      u_axi.track_mem[4][5][4:0],
      u_axi.track_mem[4][4][4:0],
      u_axi.track_mem[4][3][4:0],
      u_axi.track_mem[4][2][4:0],
      u_axi.track_mem[4][1][4:0],
      u_axi.track_mem[4][0][4:0],
      u_axi.track_mem[3][7][4:0],
      u_axi.track_mem[3][6][4:0],
      u_axi.track_mem[3][5][4:0],
      u_axi.track_mem[3][4][4:0],
      u_axi.track_mem[3][3][4:0],
      u_axi.track_mem[3][2][4:0],
      u_axi.track_mem[3][1][4:0],
      u_axi.track_mem[3][0][4:0],
      u_axi.track_mem[2][7][4:0],
      u_axi.track_mem[2][6][4:0],
      u_axi.track_mem[2][5][4:0],
      u_axi.track_mem[2][4][4:0],
      u_axi.track_mem[2][3][4:0],
      u_axi.track_mem[2][2][4:0],
      u_axi.track_mem[2][1][4:0],
      u_axi.track_mem[2][0][4:0],
      u_axi.track_mem[1][7][4:0],
      u_axi.track_mem[1][6][4:0],
      u_axi.track_mem[1][5][4:0],
      u_axi.track_mem[1][4][4:0],
      u_axi.track_mem[1][3][4:0],
      u_axi.track_mem[1][2][4:0],
      u_axi.track_mem[1][1][4:0],
      u_axi.track_mem[1][0][4:0],
      u_axi.track_mem[0][7][4:0],
      u_axi.track_mem[0][6][4:0],
      u_axi.track_mem[0][5][4:0],
      u_axi.track_mem[0][4][4:0],
      u_axi.track_mem[0][3][4:0],
      u_axi.track_mem[0][2][4:0],
      u_axi.track_mem[0][1][4:0],
      u_axi.track_mem[0][0][4:0]
    }),
    .wq_entries({
      u_axi.wq_mem[7],
      u_axi.wq_mem[6],
      u_axi.wq_mem[5],
      u_axi.wq_mem[4],
      u_axi.wq_mem[3],
      u_axi.wq_mem[2],
      u_axi.wq_mem[1],
      u_axi.wq_mem[0]
    }),
    .wq_head(u_axi.wq_head_reg),
    .wq_tail(u_axi.wq_tail_reg),
    .wq_count(u_axi.wq_count_reg),
    .w_loaded(u_axi.beat_reg),
    .w_valid_reg(u_axi.wvalid_reg),
    .w_last_reg(u_axi.wlast_reg),
    .b_valid_reg(u_axi.b_valid_reg),
    .b_id_reg(u_axi.b_id_reg),
    .b_id_high_reg(u_axi.b_id_high_reg),
    .b_resp_reg(u_axi.b_resp_reg)
);
