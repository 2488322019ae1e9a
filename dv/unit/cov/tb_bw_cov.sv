// Covariance estimation testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_cov;

  parameter LANES = 4;
  parameter LOG2N_MAX = 10;

  localparam int DEPTH = `BW_TABLE_DEPTH;
  localparam int CFG_W = `BW_CFG_W;
  localparam int ELEMENTS = 16;
  localparam int PAIRS = `BW_COV_PAIRS;
  localparam int SUBBANDS = 8;
  localparam int DELAY = `BW_COV_DONE_DELAY;
  localparam int BODY = PAIRS / 4;
  localparam int EMPTY = 0;
  localparam int OPEN = 1;
  localparam int COMPLETE = 2;

  typedef struct {
    longint       due;
    logic [255:0] header;
    logic [255:0] body[BODY];
  } record_t;

  typedef struct {
    longint           due;
    int               half;
    logic [LANES-1:0] mask;
    int               exponent[SUBBANDS];
    longint           value_re[SUBBANDS][PAIRS];
    longint           value_im[SUBBANDS][PAIRS];
  } round_t;

  typedef struct {
    int          state;
    int          count;
    int          m;
    bit          mode;
    int unsigned first_period;
    longint      first_ts;
    longint      sum_re[PAIRS];
    longint      sum_im[PAIRS];
  } block_t;

  // Clock and ports
  logic                   clk = 1'b0;
  logic                   rst;
  logic [            3:0] cfg_log2n;
  logic [DEPTH*CFG_W-1:0] table_cfg;
  logic [DEPTH*LANES-1:0] table_mask;
  logic [   DEPTH*64-1:0] table_timestamp;
  logic [   DEPTH*32-1:0] table_period;
  logic [      DEPTH-1:0] table_element_fault;
  logic [      DEPTH-1:0] table_cov_abort;
  logic                   s_valid;
  logic                   s_sop;
  logic [            2:0] s_tag;
  logic [           11:0] s_index;
  logic [   LANES*32-1:0] s_data;
  logic                   m_cov_valid;
  logic                   m_cov_first;
  logic                   m_cov_last;
  logic [          255:0] m_cov_data;
  logic                   round_valid;
  logic                   round_half;
  logic [      LANES-1:0] round_mask;
  logic [           39:0] round_exponent;
  logic                   round_ready;
  logic                   est_rd_valid;
  logic                   est_rd_half;
  logic [            7:0] est_rd_pair;
  logic [          511:0] est_rd_data;
  logic                   event_started;
  logic                   event_completed;
  logic                   event_trained;
  logic                   event_round_dropped;
  logic [            3:0] event_aborted;
  logic [            3:0] status_open;
  logic [            3:0] status_complete;

  always #1 clk = ~clk;

  bw_cov #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .cfg_log2n          (cfg_log2n),
      .table_cfg          (table_cfg),
      .table_mask         (table_mask),
      .table_timestamp    (table_timestamp),
      .table_period       (table_period),
      .table_element_fault(table_element_fault),
      .table_cov_abort    (table_cov_abort),
      .s_valid            (s_valid),
      .s_sop              (s_sop),
      .s_tag              (s_tag),
      .s_index            (s_index),
      .s_data             (s_data),
      .m_cov_valid        (m_cov_valid),
      .m_cov_first        (m_cov_first),
      .m_cov_last         (m_cov_last),
      .m_cov_data         (m_cov_data),
      .round_valid        (round_valid),
      .round_half         (round_half),
      .round_mask         (round_mask),
      .round_exponent     (round_exponent),
      .round_ready        (round_ready),
      .est_rd_valid       (est_rd_valid),
      .est_rd_half        (est_rd_half),
      .est_rd_pair        (est_rd_pair),
      .est_rd_data        (est_rd_data),
      .event_started      (event_started),
      .event_completed    (event_completed),
      .event_trained      (event_trained),
      .event_round_dropped(event_round_dropped),
      .event_aborted      (event_aborted),
      .status_open        (status_open),
      .status_complete    (status_complete)
  );

  string       test;
  int          seed;
  longint      cycle;
  int          errors;
  int          log2n;
  int          bin_count;

  // Reference model state
  block_t      blocks         [SUBBANDS];
  int          order;
  int          build_half;
  record_t     records        [       $];
  round_t      rounds         [       $];
  int unsigned model_started;
  int unsigned model_blocks;
  int unsigned model_aborted;
  int unsigned model_trained;
  longint      blocks_due     [       $];
  longint      round_value_re [SUBBANDS] [PAIRS];
  longint      round_value_im [SUBBANDS] [PAIRS];
  int          round_exponents[SUBBANDS];
  int unsigned seen_started;
  int unsigned seen_blocks;
  int unsigned seen_aborted;
  int unsigned seen_trained;

  // Test settings
  int          frames;
  int          m_min;
  int          m_max;
  int          fault_percent;
  int          abort_percent;
  int          cut_percent;
  int          gap_max;
  int          quiet_mode;
  int          mask_changes;
  int          take_percent;
  int          late_percent;
  int          solve_late;
  int          reset_frames   [       $];
  bit          full_scale;
  bit          corner_bins;

  // Corners that the full-scale bins reached
  bit          combination_seen[PAIRS][16];
  int          corner_lane_i  [ELEMENTS];
  int          corner_lane_q  [ELEMENTS];
  longint      largest_diagonal;
  longint      smallest_real;
  longint      largest_imag;
  longint      smallest_imag;

  task automatic fail(string what);
    errors++;
    if (errors <= 50) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  function automatic int row_of(int pair);
    int base = 0;
    for (int row = 0; row < ELEMENTS; row++) begin
      if (pair < base + ELEMENTS - row) return row;
      base += ELEMENTS - row;
    end
    return -1;
  endfunction

  function automatic int column_of(int pair);
    int base = 0;
    for (int row = 0; row < ELEMENTS; row++) begin
      if (pair < base + ELEMENTS - row) return row + pair - base;
      base += ELEMENTS - row;
    end
    return -1;
  endfunction

  function automatic int bit_reverse(int value, int width);
    int result = 0;
    for (int b = 0; b < width; b++) if (value & (1 << b)) result |= 1 << (width - 1 - b);
    return result;
  endfunction

  function automatic int bit_length(longint value);
    int length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  // Pick a value at a bit boundary: +-2^b, +-(2^b - 1), within 16 bits
  function automatic int edge_value();
    int power = 1 << $urandom_range(0, 15);
    case ($urandom_range(0, 3))
      0: return (power == 32768) ? 32767 : power;
      1: return power - 1;
      2: return -power;
      default: return 1 - power;
    endcase
  endfunction

  function automatic int full_scale_value();
    return $urandom_range(0, 1) ? 32767 : -32768;
  endfunction

  // Draw each lane's full-scale value for the period, used by subband 7
  task automatic draw_corner_lanes();
    for (int lane = 0; lane < ELEMENTS; lane++) begin
      corner_lane_i[lane] = full_scale_value();
      corner_lane_q[lane] = full_scale_value();
    end
  endtask

  // Bin of one lane in the corner case, chosen by the bin's subband
  task automatic corner_value(int band, int lane, output int value_i, output int value_q);
    bit odd = lane[0];
    case (band)
      0: begin
        value_i = -32768;
        value_q = -32768;
      end
      1: begin
        value_i = odd ? 32767 : -32768;
        value_q = odd ? 32767 : -32768;
      end
      2: begin
        value_i = -32768;
        value_q = odd ? 32767 : -32768;
      end
      3: begin
        value_i = odd ? 32767 : -32768;
        value_q = -32768;
      end
      6: begin
        value_i = edge_value();
        value_q = edge_value();
      end
      7: begin
        value_i = corner_lane_i[lane];
        value_q = corner_lane_q[lane];
      end
      default: begin
        value_i = full_scale_value();
        value_q = full_scale_value();
      end
    endcase
  endtask

  function automatic bit at_full_scale(int value);
    return value == -32768 || value == 32767;
  endfunction

  // Record the sign combination of every pair whose lanes are both at full scale
  task automatic note_combinations(int lane_i[ELEMENTS], int lane_q[ELEMENTS]);
    for (int pair = 0; pair < PAIRS; pair++) begin
      int i = row_of(pair);
      int j = column_of(pair);
      if (at_full_scale(lane_i[i]) && at_full_scale(lane_q[i]) && at_full_scale(lane_i[j]) &&
          at_full_scale(lane_q[j]))
        combination_seen[pair][{lane_i[i] < 0, lane_q[i] < 0, lane_i[j] < 0, lane_q[j] < 0}] = 1;
    end
  endtask

  // Normalization of a completed block, from the specification
  task automatic normalize(int band, output int exponent, output longint value_re[PAIRS],
                           output longint value_im[PAIRS]);
    longint largest = 0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (row_of(pair) == column_of(pair) && blocks[band].sum_re[pair] > largest)
        largest = blocks[band].sum_re[pair];
    end
    exponent = (largest < (64'sd1 << 30)) ? 0 : bit_length(largest) - 30;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (exponent == 0) begin
        value_re[pair] = blocks[band].sum_re[pair];
        value_im[pair] = blocks[band].sum_im[pair];
      end else begin
        value_re[pair] = (blocks[band].sum_re[pair] + (64'sd1 << (exponent - 1))) >>> exponent;
        value_im[pair] = (blocks[band].sum_im[pair] + (64'sd1 << (exponent - 1))) >>> exponent;
      end
      if (value_re[pair] > (64'sd1 << 30) || value_re[pair] < -(64'sd1 << 30) ||
          value_im[pair] > (64'sd1 << 30) || value_im[pair] < -(64'sd1 << 30))
        fail($sformatf("reference value of pair %0d outside 2^30", pair));
    end
  endtask

  // Period table as driven
  logic [CFG_W-1:0] entry_cfg[DEPTH];

  task automatic write_entry(int tag, bit estimate, bit mode, bit quiet, int m,
                             logic [LANES-1:0] mask, int unsigned period, longint timestamp,
                             bit fault, bit abort);
    logic [CFG_W-1:0] cfg;
    for (int w = 0; w < CFG_W; w += 32) cfg[w+:32] = $urandom;
    cfg[`BW_CFG_COV_EST] = estimate;
    cfg[`BW_CFG_COV_MODE] = mode;
    cfg[`BW_CFG_COV_QUIET] = quiet;
    cfg[`BW_CFG_COV_M] = 3'(m);
    table_cfg[tag*CFG_W+:CFG_W] = cfg;
    table_mask[tag*LANES+:LANES] = mask;
    table_period[tag*32+:32] = period;
    table_timestamp[tag*64+:64] = timestamp;
    table_element_fault[tag] = fault;
    table_cov_abort[tag] = abort;
  endtask

  task automatic tick();
    @(posedge clk);
    #0.1;
    cycle++;
  endtask

  task automatic idle_inputs();
    s_valid = 1'b0;
    s_sop   = 1'b0;
    s_tag   = 3'd0;
    s_index = 12'd0;
    s_data  = {LANES * 32{1'b0}};
  endtask

  task automatic model_reset();
    for (int band = 0; band < SUBBANDS; band++) blocks[band].state = EMPTY;
    order = 0;
    build_half = 0;
    records.delete();
    rounds.delete();
    blocks_due.delete();
    model_started = 0;
    model_blocks  = 0;
    model_aborted = 0;
    model_trained = 0;
    seen_started  = 0;
    seen_blocks   = 0;
    seen_aborted  = 0;
    seen_trained  = 0;
  endtask

  // One period on the stream, with the reference updated as the
  // specification says
  task automatic run_frame(int frame, int tag, bit estimate, bit mode, bit quiet, int m,
                           logic [LANES-1:0] mask, bit fault, bit abort, int cut_at, int amplitude);
    bit training;
    int band;
    longint frame_re[PAIRS];
    longint frame_im[PAIRS];
    int unsigned period = frame + 1;
    longint timestamp = {$urandom, $urandom};
    int lane_i[ELEMENTS];
    int lane_q[ELEMENTS];
    bit full = (cut_at < 0);

    write_entry(tag, estimate, mode, quiet, m, mask, period, timestamp, fault, abort);
    if (corner_bins) draw_corner_lanes();

    // Start of the period
    if (abort) begin
      for (int b = 0; b < SUBBANDS; b++) begin
        if (blocks[b].state == OPEN) model_aborted++;
        blocks[b].state = EMPTY;
      end
      order = 0;
    end
    training = estimate && (!mode || quiet);
    band = order;
    if (training) order = (order + 1) % SUBBANDS;
    for (int pair = 0; pair < PAIRS; pair++) begin
      frame_re[pair] = 0;
      frame_im[pair] = 0;
    end

    // Bins in bit-reversed order
    for (int position = 0; position < bin_count; position++) begin
      int k = bit_reverse(position, log2n);
      if (!full && position == cut_at) break;
      s_valid = 1'b1;
      s_sop   = (position == 0);
      s_tag   = 3'(tag);
      s_index = 12'(k);
      for (int e = 0; e < ELEMENTS; e++) begin
        lane_i[e] = 0;
        lane_q[e] = 0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int value_i = $urandom_range(0, 2 * amplitude) - amplitude;
        int value_q = $urandom_range(0, 2 * amplitude) - amplitude;
        if (full_scale && $urandom_range(0, 3) == 0) begin
          value_i = -32768;
          value_q = -32768;
        end
        if (corner_bins) corner_value(k >> (log2n - 3), lane, value_i, value_q);
        if (value_i > 32767) value_i = 32767;
        if (value_q > 32767) value_q = 32767;
        if (value_i < -32768) value_i = -32768;
        if (value_q < -32768) value_q = -32768;
        s_data[lane*32+:32] = {16'(value_q), 16'(value_i)};
        if (!mask[lane]) begin
          lane_i[lane] = value_i;
          lane_q[lane] = value_q;
        end
      end
      if (training && (k >> (log2n - 3)) == band) begin
        if (corner_bins) note_combinations(lane_i, lane_q);
        for (int pair = 0; pair < PAIRS; pair++) begin
          int i = row_of(pair);
          int j = column_of(pair);
          frame_re[pair] += longint'(lane_i[i]) * lane_i[j] + longint'(lane_q[i]) * lane_q[j];
          frame_im[pair] += longint'(lane_q[i]) * lane_i[j] - longint'(lane_i[i]) * lane_q[j];
        end
      end
      tick();
    end

    // End of the period, in the clock of its last bin
    if (full) judge(band, training, fault, m, mode, mask, period, timestamp, frame_re, frame_im);
  endtask

  task automatic judge(int band, bit training, bit fault, int m, bit mode, logic [LANES-1:0] mask,
                       int unsigned period, longint timestamp, longint frame_re[PAIRS],
                       longint frame_im[PAIRS]);
    longint end_clock = cycle - 1;
    record_t record;
    int exponent;
    longint value_re[PAIRS];
    longint value_im[PAIRS];
    bit round_end;

    if (!training || fault || blocks[band].state == COMPLETE) return;
    if (blocks[band].state == EMPTY) begin
      blocks[band].state = OPEN;
      blocks[band].count = 0;
      blocks[band].m = m;
      blocks[band].mode = mode;
      blocks[band].first_period = period;
      blocks[band].first_ts = timestamp;
      for (int pair = 0; pair < PAIRS; pair++) begin
        blocks[band].sum_re[pair] = 0;
        blocks[band].sum_im[pair] = 0;
      end
      model_started++;
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      blocks[band].sum_re[pair] += frame_re[pair];
      blocks[band].sum_im[pair] += frame_im[pair];
    end
    blocks[band].count++;
    model_trained++;
    if (blocks[band].count != (1 << blocks[band].m)) return;

    // The block completes, and its record leaves a fixed delay later
    blocks[band].state = COMPLETE;
    model_blocks++;
    blocks_due.push_back(end_clock + DELAY);
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (row_of(pair) == column_of(pair) && blocks[band].sum_re[pair] > largest_diagonal)
        largest_diagonal = blocks[band].sum_re[pair];
      if (blocks[band].sum_re[pair] < smallest_real) smallest_real = blocks[band].sum_re[pair];
      if (blocks[band].sum_im[pair] > largest_imag) largest_imag = blocks[band].sum_im[pair];
      if (blocks[band].sum_im[pair] < smallest_imag) smallest_imag = blocks[band].sum_im[pair];
    end
    normalize(band, exponent, value_re, value_im);
    record.due = end_clock + DELAY;
    record.header = '0;
    record.header[`BW_REC_TYPE] = `BW_REC_TYPE_COV;
    record.header[`BW_COV_SUBBAND] = 3'(band);
    record.header[`BW_COV_M] = 3'(blocks[band].m);
    record.header[`BW_COV_MODE] = blocks[band].mode;
    record.header[`BW_COV_EXPONENT] = 5'(exponent);
    record.header[`BW_COV_LOG2N] = 4'(log2n);
    record.header[`BW_COV_FIRST_PERIOD] = blocks[band].first_period;
    record.header[`BW_COV_LAST_PERIOD] = period;
    record.header[`BW_COV_MASK] = 16'(mask);
    record.header[`BW_COV_FIRST_TS] = blocks[band].first_ts;
    record.header[`BW_COV_LAST_TS] = timestamp;
    for (int beat = 0; beat < BODY; beat++) begin
      for (int slot = 0; slot < 4; slot++) begin
        record.body[beat][64*slot+:32] = 32'(value_re[4*beat+slot]);
        record.body[beat][64*slot+32+:32] = 32'(value_im[4*beat+slot]);
      end
    end
    records.push_back(record);
    for (int pair = 0; pair < PAIRS; pair++) begin
      round_value_re[band][pair] = value_re[pair];
      round_value_im[band][pair] = value_im[pair];
    end
    round_exponents[band] = exponent;

    // The eighth block ends the round
    round_end = 1;
    for (int b = 0; b < SUBBANDS; b++) if (blocks[b].state != COMPLETE) round_end = 0;
    if (!round_end) return;
    begin
      round_t round;
      round.due = end_clock + DELAY;
      round.mask = mask;
      round.exponent = round_exponents;
      round.value_re = round_value_re;
      round.value_im = round_value_im;
      rounds.push_back(round);
    end
    for (int b = 0; b < SUBBANDS; b++) blocks[b].state = EMPTY;
  endtask

  // Record port: every record leaves on consecutive clocks from its
  // completion and matches the reference
  int             beat_count;
  logic   [255:0] beats              [BODY+1];
  int             records_seen;
  longint         record_first_clock;

  // Solver: read every pair of the rounds that it takes
  bit             solving;
  round_t         solve_round;
  int             read_pair;
  int             reads_done;
  int             expect_pair        [     $];
  longint         expect_clock       [     $];
  int             rounds_seen;
  int             rounds_taken;
  int             rounds_dropped;
  int             drops_seen;
  bit             ready_gate;
  longint         solve_from;

  task automatic monitor();
    // Counter events
    if (event_started) seen_started++;
    if (event_trained) seen_trained++;
    seen_aborted += event_aborted;
    if (event_completed) begin
      seen_blocks++;
      if (blocks_due.size() == 0) begin
        fail("block completed with none expected");
      end else begin
        longint due = blocks_due.pop_front();
        if (cycle != due) fail($sformatf("block completed at %0d, expected %0d", cycle, due));
      end
    end

    // Records
    if (beat_count > 0 && !m_cov_valid) fail("gap inside a record");
    if (m_cov_valid) begin
      if (beat_count == 0) begin
        record_first_clock = cycle;
        if (!m_cov_first) fail("record does not start with its first beat");
      end else if (m_cov_first) begin
        fail("first flag inside a record");
      end
      beats[beat_count] = m_cov_data;
      if (m_cov_last != (beat_count == BODY)) fail($sformatf("last flag on beat %0d", beat_count));
      beat_count++;
      if (m_cov_last || beat_count == BODY + 1) begin
        if (records.size() == 0) begin
          fail("record with none expected");
        end else begin
          record_t expected = records.pop_front();
          if (record_first_clock != expected.due)
            fail($sformatf("record header at %0d, expected %0d", record_first_clock, expected.due));
          if (beats[0] !== expected.header)
            fail($sformatf("header %h, expected %h", beats[0], expected.header));
          for (int beat = 0; beat < BODY; beat++) begin
            if (beats[beat+1] !== expected.body[beat])
              fail($sformatf(
                   "record subband %0d beat %0d: %h, expected %h",
                   expected.header[6:4],
                   beat,
                   beats[beat+1],
                   expected.body[beat]
                   ));
          end
          records_seen++;
        end
        beat_count = 0;
      end
    end

    // A round is handed over at its completion if the solver is ready, and
    // dropped otherwise. Only a handover moves the build half.
    if (event_round_dropped) drops_seen++;
    if (rounds.size() != 0 && rounds[0].due == cycle) begin
      round_t expected = rounds.pop_front();
      if (round_ready) begin
        if (!round_valid) fail("round not handed over to a ready solver");
        if (event_round_dropped) fail("round dropped with the solver ready");
        expected.half = build_half;
        build_half = 1 - build_half;
      end else begin
        if (round_valid) fail("round handed over to a solver that is not ready");
        if (!event_round_dropped) fail("round not dropped with the solver not ready");
        rounds_dropped++;
      end
      if (round_valid) begin
        rounds_seen++;
        if (round_half !== expected.half[0]) fail("round half");
        if (round_mask !== expected.mask) fail("round mask");
        for (int band = 0; band < SUBBANDS; band++) begin
          if (round_exponent[5*band+:5] !== 5'(expected.exponent[band]))
            fail($sformatf(
                 "round exponent of subband %0d: %0d, expected %0d",
                 band,
                 round_exponent[5*band+:5],
                 expected.exponent[band]
                 ));
        end
        solving = 1;
        solve_round = expected;
        read_pair = 0;
        rounds_taken++;

        // A late solver still reads while the next block is written, and a
        // very late one while the next round completes
        solve_from = cycle + (($urandom_range(1, 100) > late_percent) ?
                              0 : (solve_late > 0) ? solve_late : $urandom_range(600, 700));
      end
      ready_gate = $urandom_range(1, 100) <= take_percent;
    end else if (round_valid) begin
      fail("round handed over with none expected");
    end else if (event_round_dropped) begin
      fail("round dropped with none expected");
    end

    // Pairs of every subband return two clocks after their read
    if (expect_clock.size() > 0 && expect_clock[0] == cycle) begin
      int pair = expect_pair.pop_front();
      void'(expect_clock.pop_front());
      for (int band = 0; band < SUBBANDS; band++) begin
        if (est_rd_data[64*band+:64] !== {32'(solve_round.value_im[band][pair]),
                                          32'(solve_round.value_re[band][pair])})
          fail($sformatf(
               "solver read of subband %0d pair %0d: %h", band, pair, est_rd_data[64*band+:64]));
      end
      reads_done++;
    end
    est_rd_valid = 1'b0;
    if (solving && cycle >= solve_from) begin
      if (read_pair == PAIRS) begin
        solving = 0;
      end else if ($urandom_range(0, 3) != 0) begin
        est_rd_valid = 1'b1;
        est_rd_half  = 1'(solve_round.half);
        est_rd_pair  = 8'(read_pair);
        expect_pair.push_back(read_pair);
        expect_clock.push_back(cycle + 2);
        read_pair++;
      end
    end
  endtask

  // The solver is ready while it reads nothing and its gate is open. Like
  // the registered port of bw_null, the level is set just after the edge,
  // before the round outputs are checked.
  always @(posedge clk) begin
    #0.1;
    round_ready = ready_gate && !solving;
    #0.1;
    if (!rst) monitor();
  end

  task automatic apply_reset();
    rst = 1'b1;
    idle_inputs();
    repeat (4) tick();
    rst = 1'b0;
    model_reset();
    beat_count = 0;
    solving = 0;
    est_rd_valid = 1'b0;
    ready_gate = 1'b1;
    round_ready = 1'b1;
    expect_clock.delete();
    expect_pair.delete();
  endtask

  task automatic check_counts(string when);
    if (seen_started != model_started)
      fail($sformatf("%s: %0d blocks started, expected %0d", when, seen_started, model_started));
    if (seen_blocks != model_blocks)
      fail($sformatf("%s: %0d blocks completed, expected %0d", when, seen_blocks, model_blocks));
    if (seen_aborted != model_aborted)
      fail($sformatf("%s: %0d blocks aborted, expected %0d", when, seen_aborted, model_aborted));
    if (seen_trained != model_trained)
      fail($sformatf("%s: %0d periods trained, expected %0d", when, seen_trained, model_trained));
    if (seen_started != seen_blocks + seen_aborted + status_open)
      fail($sformatf(
           "%s: started %0d differs from completed %0d + aborted %0d + open %0d",
           when,
           seen_started,
           seen_blocks,
           seen_aborted,
           status_open
           ));
  endtask

  // Check every sign combination on every pair of built lanes, and the extreme
  // block sums that only the corner values give
  task automatic check_corners();
    longint scale = longint'(bin_count / SUBBANDS) << m_max;
    int missing = 0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (row_of(pair) != column_of(pair) && column_of(pair) < LANES) begin
        for (int combination = 0; combination < 16; combination++)
          if (!combination_seen[pair][combination]) missing++;
      end
    end
    if (missing != 0) fail($sformatf("stimulus: %0d sign combinations of lane pairs not reached", missing));
    if (largest_diagonal != 64'sd2147483648 * scale)
      fail($sformatf("stimulus: largest diagonal sum %0d", largest_diagonal));
    if (smallest_real != -64'sd2147418112 * scale)
      fail($sformatf("stimulus: smallest real sum %0d", smallest_real));
    if (largest_imag != 64'sd2147450880 * scale)
      fail($sformatf("stimulus: largest imaginary sum %0d", largest_imag));
    if (smallest_imag != -64'sd2147450880 * scale)
      fail($sformatf("stimulus: smallest imaginary sum %0d", smallest_imag));
  endtask

  // Settings of each case
  task automatic configure();
    frames = 40;
    m_min = 0;
    m_max = 1;
    fault_percent = 0;
    abort_percent = 0;
    cut_percent = 0;
    gap_max = 0;
    quiet_mode = 0;
    mask_changes = 0;
    take_percent = 100;
    late_percent = 50;
    solve_late = 0;
    full_scale = 0;
    corner_bins = 0;
    case (test)
      "basic": begin
      end
      "masked": begin
        mask_changes = 3;
        frames = 56;
      end
      "faults": begin
        fault_percent = 25;
        cut_percent = 10;
        gap_max = 40;
        m_max = 0;
        frames = 64;
      end
      "quiet": begin
        quiet_mode = 1;
        frames = 64;
      end
      "aborts": begin
        abort_percent = 4;
        m_max = 1;
        frames = 140;
      end
      "records": begin
        take_percent = 50;
        late_percent = 100;
        full_scale = 1;
        m_max = 0;
        frames = 48;
      end
      "drops": begin
        late_percent = 100;
        solve_late = 9800;
        m_max = 0;
        frames = 48;
      end
      "long": begin
        m_min = 7;
        m_max = 7;
        full_scale = 1;
        frames = 1030;
      end
      "corners": begin
        m_min = 7;
        m_max = 7;
        corner_bins = 1;
        frames = 1024;
      end
      "reset": begin
        reset_frames.push_back(13);
        reset_frames.push_back(30);
        frames = 48;
      end
      "random": begin
        fault_percent = 10;
        abort_percent = 2;
        cut_percent = 5;
        gap_max = 20;
        quiet_mode = 1;
        mask_changes = 2;
        take_percent = 80;
        full_scale = 1;
        m_max = 1;
        frames = 160;
      end
      default: begin
        $display("FAIL: unknown test %s", test);
        $fatal(1);
      end
    endcase
  endtask

  initial begin
    logic [LANES-1:0] mask;
    logic [LANES-1:0] previous_mask;
    bit previous_estimate;
    bit previous_mode;
    bit after_cut;
    bit after_gap;
    int m;
    bit estimate;
    int amplitude;

    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();
    if (!$value$plusargs("log2n=%d", log2n)) log2n = 10;
    bin_count = 1 << log2n;
    cfg_log2n = 4'(log2n);
    table_cfg = '0;
    table_mask = '0;
    table_timestamp = '0;
    table_period = '0;
    table_element_fault = '0;
    table_cov_abort = '0;
    est_rd_valid = 1'b0;
    est_rd_half = 1'b0;
    ready_gate = 1'b1;
    round_ready = 1'b1;
    est_rd_pair = 8'd0;
    cycle = 0;
    largest_diagonal = 0;
    smallest_real = 64'h7fffffffffffffff;
    largest_imag = 64'h8000000000000000;
    smallest_imag = 64'h7fffffffffffffff;
    $display("test %s, seed %0d, %0d lanes, N = %0d", test, seed, LANES, bin_count);
    apply_reset();

    mask = '0;
    previous_mask = '0;
    previous_estimate = 0;
    previous_mode = 0;
    after_cut = 0;
    after_gap = 0;
    m = $urandom_range(m_min, m_max);
    for (int frame = 0; frame < frames; frame++) begin
      bit quiet;
      bit mode;
      bit fault;
      bit abort;
      int cut_at;

      if (reset_frames.size() > 0 && reset_frames[0] == frame) begin
        void'(reset_frames.pop_front());
        $display("cycle %0d: reset in mid-traffic", cycle);
        apply_reset();
        previous_mask = '0;
        previous_estimate = 0;
        previous_mode = 0;
      end

      // Settings, with the aborts that the framer would set
      if (mask_changes > 0 && $urandom_range(0, frames / (mask_changes + 1)) == 0) begin
        mask = LANES'($urandom);
        if (&mask) mask[0] = 1'b0;
        mask_changes--;
      end
      if ($urandom_range(0, 15) == 0) m = $urandom_range(m_min, m_max);
      estimate = (test == "random") ? ($urandom_range(0, 63) != 0) : 1'b1;
      mode = quiet_mode && (frame >= frames / 3);
      quiet = $urandom_range(0, 1);
      fault = ($urandom_range(1, 100) <= fault_percent);
      cut_at = ($urandom_range(1, 100) <= cut_percent) ? $urandom_range(1, bin_count - 1) : -1;
      abort = (frame == 0) || (mask != previous_mask) || (estimate != previous_estimate) ||
              (mode != previous_mode) || ($urandom_range(1, 100) <= abort_percent);

      // A cut period is invalid, and the framer opens the period after a cut
      // or a gap with a slip or a lock, which aborts and, for a slip, is
      // invalid too
      if (cut_at >= 0) fault = 1;
      if (after_cut || after_gap) abort = 1;
      if (after_cut) fault = 1;
      after_cut = (cut_at >= 0);
      after_gap = 0;
      previous_mask = mask;
      previous_estimate = estimate;
      previous_mode = mode;
      case ($urandom_range(
          0, 2
      ))
        0: amplitude = 100;
        1: amplitude = 4000;
        default: amplitude = 30000;
      endcase

      run_frame(frame, frame % DEPTH, estimate, mode, quiet, m, mask, fault, abort, cut_at,
                amplitude);

      // Three periods of one bin each, as slips in a row would leave them,
      // overflow the bin queue, and a gap lets it drain
      if (test == "faults" && frame == 20) begin
        $display("cycle %0d: three periods of one bin", cycle);
        for (int burst = 1; burst <= 3; burst++) begin
          frame++;
          run_frame(frame, frame % DEPTH, 1'b1, 1'b0, 1'b0, m, mask, 1'b1, 1'b1, 1, amplitude);
        end
        idle_inputs();
        repeat (24) tick();
        after_cut = 1;
      end
      if (gap_max > 0 && $urandom_range(0, 7) == 0) begin
        idle_inputs();
        repeat ($urandom_range(1, gap_max)) tick();
        after_gap = 1;
      end
      if (frame % 8 == 7) begin
        $display("cycle %0d: %0d periods, %0d blocks, %0d records, %0d rounds", cycle, frame + 1,
                 model_blocks, records_seen, rounds_seen);
      end
    end

    // Let the last completions and records leave
    idle_inputs();
    repeat (DELAY + 2 * 1200) tick();
    check_counts("end");
    if (records.size() != 0) fail($sformatf("%0d records never sent", records.size()));
    if (rounds.size() != 0) fail($sformatf("%0d rounds never handed over", rounds.size()));
    if (drops_seen != rounds_dropped)
      fail($sformatf("%0d rounds dropped, expected %0d", drops_seen, rounds_dropped));
    $display(
        "%0d records, %0d rounds handed over (%0d read back by the solver, %0d reads), %0d dropped",
        records_seen, rounds_seen, rounds_taken, reads_done, rounds_dropped);
    if (model_blocks == 0) fail("no block completed, so the case checked nothing");
    if (solve_late > 0 && (rounds_dropped == 0 || rounds_taken < 2))
      fail("no round was dropped beside a solve, so the case checked nothing");
    $display("block sums: largest diagonal %0d, real from %0d, imaginary %0d to %0d", largest_diagonal,
             smallest_real, smallest_imag, largest_imag);
    if (corner_bins) check_corners();
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Port trace, off unless +port_trace=<file> is given
  int trace_file = 0;

  initial begin
    string trace_name;
    if ($value$plusargs("port_trace=%s", trace_name)) begin
      trace_file = $fopen(trace_name, "w");
      if (trace_file == 0) begin
        $display("FAIL: cannot open port trace %s", trace_name);
        $fatal(1);
      end
      $display("port trace in %s", trace_name);
      $fdisplay(trace_file, {"# cycle rst m_cov_valid m_cov_first m_cov_last m_cov_data round_valid ",
                             "round_half round_mask round_exponent est_rd_data event_started event_completed ",
                             "event_trained event_round_dropped event_aborted status_open status_complete"});
    end
  end

  // Sample every output at the edge that ends its clock
  always @(posedge clk) begin
    if (trace_file != 0) begin
      $fdisplay(trace_file, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", cycle, rst, m_cov_valid,
                m_cov_first, m_cov_last, m_cov_data, round_valid, round_half, round_mask, round_exponent,
                est_rd_data, event_started, event_completed, event_trained, event_round_dropped,
                event_aborted, status_open, status_complete);
    end
  end

  // Cycle watchdog, longer for a case of more than 3,000,000 clocks
  initial begin
    longint limit;
    limit = 3000000;
    wait (bin_count != 0);
    if (longint'(frames) * (bin_count + 64) > limit) limit = longint'(frames) * (bin_count + 64);
    #(2 * limit);
    $display("FAIL: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
