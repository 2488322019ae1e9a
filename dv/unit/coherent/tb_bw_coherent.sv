// Coherent averaging testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_coherent;

  import bw_coherent_model_pkg::*;

  parameter LANES = 4;
  parameter SLOTS = 4;

  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam int RECORD_BEATS = BODY_BEATS + 1;
  localparam int START_LIMIT = 16;
  localparam int ERROR_LIMIT = 160;
  localparam int TRACKER_LIMIT = 8;
  localparam int ADD_MARGIN = 32;
  localparam int GAP_4096 = 4096 - BINS;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam int STEPS = 4;

  localparam int GEN_RANDOM = 0;
  localparam int GEN_FULL_SCALE = 1;
  localparam int GEN_CHANNEL = 2;

  typedef struct {
    bit        enable;
    int        k_field;
    int        mode;
    int        kp;
    int        ki;
    bit [31:0] seed;
    int        gate;
    bit        locked_enable;
    int        locked_kp;
    int        locked_ki;
    bit        ref_enable;
    int        ref_shift;
    int        steps;
    bit        sweep_enable[STEPS][TABLE_SLOTS];
    int        sweep_hi[STEPS][TABLE_SLOTS];
  } settings_t;

  typedef struct {
    longint last_bin;
    int     error;
    bit     tracking;
  } pending_error_t;

  // Expected outputs after one window start
  typedef struct {
    longint      clock;
    bit [31:0]   phase;
    bit [31:0]   frequency;
    int unsigned blocks;
    int unsigned observed;
    int unsigned skipped;
    int unsigned aborted;
    bit          locked_before;
  } start_t;

  // Clock and ports
  logic                   clk = 1'b0;
  logic                   rst;
  logic [DEPTH*CFG_W-1:0] table_cfg;
  logic [DEPTH*LANES-1:0] table_mask;
  logic [   DEPTH*64-1:0] table_timestamp;
  logic [   DEPTH*32-1:0] table_period;
  logic [      DEPTH-1:0] table_invalid;
  logic [      DEPTH-1:0] table_break;
  logic                   s_valid;
  logic                   s_sop;
  logic [            2:0] s_tag;
  logic [            9:0] s_index;
  logic [   SLOTS*32-1:0] s_data;
  logic [           15:0] cfg_lock_threshold;
  logic [            7:0] cfg_lock_count;
  logic                   m_coh_valid;
  logic                   m_coh_ready;
  logic                   m_coh_first;
  logic                   m_coh_last;
  logic [          255:0] m_coh_data;
  logic [           31:0] tracker_phase;
  logic [           31:0] tracker_frequency;
  logic [           15:0] tracker_error;
  logic                   tracker_locked;
  logic                   event_unlock;
  logic [           31:0] count_blocks;
  logic [           31:0] count_observed;
  logic [           31:0] count_skipped;
  logic [           31:0] count_aborted;

  always #1 clk = ~clk;

  bw_coherent #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .table_cfg         (table_cfg),
      .table_mask        (table_mask),
      .table_timestamp   (table_timestamp),
      .table_period      (table_period),
      .table_invalid     (table_invalid),
      .table_break       (table_break),
      .s_valid           (s_valid),
      .s_sop             (s_sop),
      .s_tag             (s_tag),
      .s_index           (s_index),
      .s_data            (s_data),
      .cfg_lock_threshold(cfg_lock_threshold),
      .cfg_lock_count    (cfg_lock_count),
      .m_coh_valid       (m_coh_valid),
      .m_coh_ready       (m_coh_ready),
      .m_coh_first       (m_coh_first),
      .m_coh_last        (m_coh_last),
      .m_coh_data        (m_coh_data),
      .tracker_phase     (tracker_phase),
      .tracker_frequency (tracker_frequency),
      .tracker_error     (tracker_error),
      .tracker_locked    (tracker_locked),
      .event_unlock      (event_unlock),
      .count_blocks      (count_blocks),
      .count_observed    (count_observed),
      .count_skipped     (count_skipped),
      .count_aborted     (count_aborted)
  );

  coherent_model              model;
  string                      test;
  int                         seed;
  longint                     cycle;
  longint                     watchdog_limit;
  int                         errors;
  bit                         trace;
  longint                     show_from;
  longint                     show_to;

  // Period table as driven
  entry_t                     entries           [      DEPTH];
  logic           [CFG_W-1:0] cfg_base          [      DEPTH];
  longint                     scramble_at       [      DEPTH];
  settings_t                  settings;
  int                         step;
  bit                         commit_pending;
  bit             [     15:0] lane_mask;
  int                         next_tag;
  int unsigned                next_period;

  // Window data
  int                         win_i             [          ]  [BINS];
  int                         win_q             [          ]  [BINS];
  int                         generator;
  int                         amplitude;
  real                        channel_phase;
  real                        channel_step;
  int                         channel_bin       [          ]  [   4];
  real                        channel_gain_i    [          ]  [   4];
  real                        channel_gain_q    [          ]  [   4];
  int                         noise;
  int                         channel_paths = 4;
  bit                         gaussian = 0;

  // Driven inputs of the next clock
  bit                         request_valid;
  bit                         request_sop;
  bit                         request_last;
  int                         request_tag;
  int                         request_index;
  event                       clock_done;
  bit                         reset_request;
  int                         ready_percent;
  bit                         hold_last;
  int                         ready_force;
  int                         lock_threshold;
  int                         lock_count;
  bit                         start_with_final;

  // Window and tracker expectations
  start_t                     starts            [          $];
  pending_error_t             pending           [          $];
  int                         expected_error;
  int unsigned                unlock_expected;
  int unsigned                unlock_seen;
  int                         window_added      [          $];
  int                         window_done       [          $];
  longint                     last_bin          [ DIRECTIONS];
  bit             [      1:0] locked_ok         [ DIRECTIONS];
  bit                         late_reported     [ DIRECTIONS];
  longint                     busy_from         [TABLE_SLOTS];
  longint                     busy_until        [TABLE_SLOTS];
  int unsigned                observations;
  int unsigned                windows;

  // Record port state
  bit                         in_record;
  int                         record_direction;
  int                         beat_index;
  beat_t                      expected_beats    [          $];
  int                         last_sent;
  longint                     record_start;
  longint                     last_handover;
  int unsigned                records_done;
  int unsigned                records_total;
  int                         record_mismatches;
  bit                         hold_check;
  logic           [    255:0] held_data;
  logic                       held_first;
  logic                       held_last;
  bit                         rate_counted      [          4];
  bit                         rate_moved        [          4];
  int unsigned                record_order      [          $];
  logic           [    255:0] last_header;
  logic           [    255:0] header_of         [ DIRECTIONS];
  int unsigned                records_by_k      [         16];

  task automatic fail(string what);
    errors++;
    if (errors <= 400) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      fail($sformatf("expected: %s", what));
      $display("  FAILED: %s", what);
    end else begin
      $display("  ok: %s", what);
    end
  endtask

  // Period table

  function automatic logic [CFG_W-1:0] entry_cfg(int tag);
    logic [CFG_W-1:0] cfg = cfg_base[tag];
    entry_t entry = entries[tag];
    cfg[`BW_CFG_COH_EN] = entry.enable;
    cfg[`BW_CFG_COH_K] = 4'(entry.k_field);
    cfg[`BW_CFG_COH_MODE] = 2'(entry.mode);
    cfg[`BW_CFG_COH_KP] = 5'(entry.kp);
    cfg[`BW_CFG_COH_KI] = 5'(entry.ki);
    cfg[`BW_CFG_COH_SEED] = entry.seed;
    cfg[`BW_CFG_COH_GATE] = 16'(entry.gate);
    cfg[`BW_CFG_COH_LOCKED_EN] = entry.locked_enable;
    cfg[`BW_CFG_COH_LOCKED_KP] = 5'(entry.locked_kp);
    cfg[`BW_CFG_COH_LOCKED_KI] = 5'(entry.locked_ki);
    cfg[`BW_CFG_COH_REF_EN] = entry.ref_enable;
    cfg[`BW_CFG_COH_REF_SHIFT] = 3'(entry.ref_shift);
    for (int s = 0; s < TABLE_SLOTS; s++) begin
      cfg[`BW_CFG_SWEEP_LSB+3*s+`BW_SWEEP_EN] = entry.slot_enable[s];
      cfg[`BW_CFG_SWEEP_LSB+3*s+:2] = 2'(entry.slot_hi[s]);
    end
    return cfg;
  endfunction

  task automatic apply_table();
    for (int tag = 0; tag < DEPTH; tag++) begin
      table_cfg[tag*CFG_W+:CFG_W] = entry_cfg(tag);
      table_mask[tag*LANES+:LANES] = entries[tag].mask[LANES-1:0];
      table_timestamp[tag*64+:64] = entries[tag].timestamp;
      table_period[tag*32+:32] = entries[tag].period;
      table_invalid[tag] = entries[tag].invalid;
      table_break[tag] = entries[tag].brk;
    end
  endtask

  // Fill an entry with noise, as after its period is released
  task automatic scramble(int tag);
    for (int w = 0; w < CFG_W; w += 32) cfg_base[tag][w+:32] = $urandom;
    entries[tag].enable = $urandom;
    entries[tag].k_field = $urandom_range(0, 15);
    entries[tag].mode = $urandom_range(0, 3);
    entries[tag].kp = $urandom_range(0, 31);
    entries[tag].ki = $urandom_range(0, 31);
    entries[tag].seed = $urandom;
    entries[tag].gate = $urandom_range(0, 65535);
    entries[tag].locked_enable = $urandom;
    entries[tag].locked_kp = $urandom_range(0, 31);
    entries[tag].locked_ki = $urandom_range(0, 31);
    entries[tag].ref_enable = cfg_base[tag][`BW_CFG_COH_REF_EN];
    entries[tag].ref_shift = cfg_base[tag][`BW_CFG_COH_REF_SHIFT];
    for (int s = 0; s < TABLE_SLOTS; s++) begin
      entries[tag].slot_enable[s] = $urandom;
      entries[tag].slot_hi[s] = $urandom_range(0, 3);
    end
    entries[tag].invalid = $urandom;
    entries[tag].brk = $urandom;
    entries[tag].mask = 16'($urandom) & ((17'd1 << LANES) - 1);
    entries[tag].period = $urandom;
    entries[tag].timestamp = {$urandom, $urandom};
    scramble_at[tag] = NEVER;
  endtask

  // Open the next period with the settings in force
  function automatic int open_period(bit invalid = 0, bit extra_break = 0);
    int tag = next_tag;
    next_tag = (next_tag + 1) % DEPTH;
    if (commit_pending) step = 0;
    entries[tag].enable = settings.enable;
    entries[tag].k_field = settings.k_field;
    entries[tag].mode = settings.mode;
    entries[tag].kp = settings.kp;
    entries[tag].ki = settings.ki;
    entries[tag].seed = settings.seed;
    entries[tag].gate = settings.gate;
    entries[tag].locked_enable = settings.locked_enable;
    entries[tag].locked_kp = settings.locked_kp;
    entries[tag].locked_ki = settings.locked_ki;
    entries[tag].ref_enable = settings.ref_enable;
    entries[tag].ref_shift = settings.ref_shift;
    for (int s = 0; s < TABLE_SLOTS; s++) begin
      entries[tag].slot_enable[s] = settings.sweep_enable[step][s];
      entries[tag].slot_hi[s] = settings.sweep_hi[step][s];
    end
    entries[tag].invalid = invalid;
    entries[tag].brk = commit_pending || extra_break;
    entries[tag].mask = lane_mask;
    entries[tag].period = next_period++;
    entries[tag].timestamp = {$urandom, $urandom};
    for (int w = 0; w < CFG_W; w += 32) cfg_base[tag][w+:32] = $urandom;
    scramble_at[tag] = NEVER;
    commit_pending = 0;
    step = (step + 1) % settings.steps;
    return tag;
  endfunction

  function automatic void commit();
    commit_pending = 1;
  endfunction

  // One sweep step for every slot
  function automatic void set_step(int index, int hi, bit enable = 1);
    for (int s = 0; s < TABLE_SLOTS; s++) begin
      settings.sweep_enable[index][s] = enable;
      settings.sweep_hi[index][s] = hi;
    end
  endfunction

  function automatic void default_settings();
    settings.enable = 1;
    settings.k_field = 0;
    settings.mode = MODE_FIXED;
    settings.kp = 2;
    settings.ki = 3;
    settings.seed = 0;
    settings.gate = 0;
    settings.locked_enable = 0;
    settings.locked_kp = 2;
    settings.locked_ki = 3;
    settings.ref_enable = 0;
    settings.ref_shift = 0;
    settings.steps = 1;
    for (int i = 0; i < STEPS; i++) set_step(i, i);
  endfunction

  // Window data

  function automatic int clip16(real value);
    int rounded = int'(value);
    return (rounded > 32767) ? 32767 : (rounded < -32768) ? -32768 : rounded;
  endfunction

  function automatic int random_value(int limit);
    return $urandom_range(0, 2 * limit) - limit;
  endfunction

  // Normal value of the given standard deviation, by the Box-Muller method
  function automatic int normal_value(int deviation);
    real uniform_1 = ($urandom_range(1, 1000000) - 0.5) / 1000000.0;
    real uniform_2 = $urandom_range(0, 999999) / 1000000.0;
    real value = $sqrt(-2.0 * $ln(uniform_1)) * $cos(2.0 * 3.14159265358979 * uniform_2);
    return clip16(deviation * value);
  endfunction

  // A few paths per slot at random bins
  task automatic new_channel(real gain, int paths = 4);
    channel_paths = paths;
    channel_phase = 0.0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < 4; p++) begin
        real angle = 2.0 * 3.14159265358979 * $urandom_range(0, 999) / 1000.0;
        real scale = gain / (p + 1);
        channel_bin[s][p] = $urandom_range(0, BINS - 1);
        channel_gain_i[s][p] = scale * $cos(angle);
        channel_gain_q[s][p] = scale * $sin(angle);
      end
    end
  endtask

  task automatic fill_window();
    real c = $cos(2.0 * 3.14159265358979 * channel_phase);
    real sn = $sin(2.0 * 3.14159265358979 * channel_phase);
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < BINS; j++) begin
        case (generator)
          GEN_FULL_SCALE: begin
            case (j % 4)
              0: begin
                win_i[s][j] = 30000;
                win_q[s][j] = 30000;
              end
              1: begin
                win_i[s][j] = -30000;
                win_q[s][j] = -30000;
              end
              2: begin
                win_i[s][j] = 32767;
                win_q[s][j] = -32768;
              end
              default: begin
                win_i[s][j] = random_value(amplitude);
                win_q[s][j] = random_value(amplitude);
              end
            endcase
          end
          GEN_CHANNEL: begin
            win_i[s][j] = gaussian ? normal_value(noise) : random_value(noise);
            win_q[s][j] = gaussian ? normal_value(noise) : random_value(noise);
          end
          default: begin
            win_i[s][j] = random_value(amplitude);
            win_q[s][j] = random_value(amplitude);
          end
        endcase
      end
      if (generator == GEN_CHANNEL) begin
        for (int p = 0; p < channel_paths; p++) begin
          int  j = channel_bin[s][p];
          real gi = channel_gain_i[s][p];
          real gq = channel_gain_q[s][p];
          win_i[s][j] = clip16(win_i[s][j] + gi * c - gq * sn);
          win_q[s][j] = clip16(win_q[s][j] + gi * sn + gq * c);
        end
      end
    end
    channel_phase = channel_phase + channel_step;
    channel_phase = channel_phase - $floor(channel_phase);
  endtask

  // Clock

  function automatic bit choose_ready();
    if (ready_force >= 0) begin
      bit forced = ready_force[0];
      ready_force = -1;
      return forced;
    end
    if (hold_last && m_coh_valid === 1'b1 && m_coh_last === 1'b1) return 0;
    return $urandom_range(1, 100) <= ready_percent;
  endfunction

  // Ask for one clock and wait until it has been driven and checked
  task automatic tick(bit valid = 0, bit sop = 0, int tag = 0, int index = 0, bit last = 0);
    request_valid = valid;
    request_sop   = valid && sop;
    request_tag   = tag;
    request_index = index;
    request_last  = valid && last;
    @(clock_done);
  endtask

  // Drive the inputs of this clock
  task automatic drive_clock();
    for (int t = 0; t < DEPTH; t++) if (scramble_at[t] <= cycle) scramble(t);
    if (trace && reset_request && rst !== 1'b1) $display("  reset at %0d", cycle);
    rst = reset_request;
    if (reset_request) reset_state();
    if (request_sop) fill_window();
    s_valid = request_valid;
    s_sop   = request_sop;
    s_tag   = request_valid ? 3'(request_tag) : 3'($urandom);
    s_index = request_valid ? 10'(request_index) : 10'($urandom);
    for (int s = 0; s < SLOTS; s++) begin
      s_data[32*s+:32] = request_valid ? {16'(win_q[s][request_index]), 16'(win_i[s][request_index])} :
          $urandom;
    end
    m_coh_ready = choose_ready();
    cfg_lock_threshold = 16'(lock_threshold);
    cfg_lock_count = 8'(lock_count);
    apply_table();
    if (!reset_request && request_sop) begin_window(request_tag);
  endtask

  // Every clock: drive at the falling edge, check before the rising one
  always @(negedge clk) begin
    drive_clock();
    #0.5;
    if (rst) begin
      if (m_coh_valid !== 1'b0) fail("m_coh_valid is not low in reset");
    end else begin
      check_clock();
    end
    if (request_last) end_window(cycle);
    request_valid = 0;
    request_sop   = 0;
    request_last  = 0;
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("FAIL: watchdog at cycle %0d, %0d errors", cycle, errors);
      $fatal(1);
    end
    ->clock_done;
  end

  task automatic idle(int clocks);
    for (int c = 0; c < clocks; c++) tick();
  endtask

  // Reset state of the model and of every expectation
  task automatic reset_state();
    start_t initial_start;
    model.reset();
    initial_start = '{-NEVER, 0, 0, 0, 0, 0, 0, 0};
    starts.delete();
    starts.push_back(initial_start);
    pending.delete();
    expected_error = 0;
    unlock_expected = 0;
    unlock_seen = 0;
    window_added.delete();
    window_done.delete();
    for (int d = 0; d < DIRECTIONS; d++) begin
      last_bin[d] = NEVER;
      late_reported[d] = 0;
    end
    for (int s = 0; s < TABLE_SLOTS; s++) begin
      busy_from[s]  = NEVER;
      busy_until[s] = -NEVER;
    end
    observations = 0;
    in_record = 0;
    hold_check = 0;
    last_sent = DIRECTIONS - 1;
    record_start = -NEVER;
    last_handover = -NEVER;
    records_done = 0;
    for (int i = 0; i < 4; i++) begin
      rate_counted[i] = 0;
      rate_moved[i]   = 0;
    end
  endtask

  // Window start

  // An error whose order against the next window start is open: its window
  // ended before the previous clock and it is not final yet
  function automatic bit tracking_pending();
    foreach (pending[i]) if (pending[i].tracking && pending[i].last_bin != cycle - 1) return 1;
    return 0;
  endfunction

  function automatic longint magnitude(longint value_i, longint value_q);
    longint absolute_i = (value_i < 0) ? -value_i : value_i;
    longint absolute_q = (value_q < 0) ? -value_q : value_q;
    return (absolute_i > absolute_q) ? absolute_i : absolute_q;
  endfunction

  // Lock state once every pending error is final
  function automatic bit locked_after_pending();
    lock_t state = model.lock;
    foreach (pending[i]) begin
      state = model.lock_after(state, pending[i].error, pending[i].tracking, lock_threshold,
                               lock_count);
    end
    return state.locked;
  endfunction

  task automatic begin_window(int tag);
    entry_t entry = entries[tag];
    int     mode = (entry.mode == 3) ? MODE_OFF : entry.mode;
    bit     locked_before = model.lock.locked;
    start_t start;

    // Errors still in flight at a window start out of tracking mode are ignored by the lock
    if (mode != MODE_TRACK) begin
      foreach (pending[i]) begin
        if (pending[i].tracking && pending[i].last_bin != cycle - 1 && !start_with_final)
          fail("bench: a window start out of tracking mode too close to a tracking error");
        pending[i].tracking = 0;
      end
    end
    if (entry.enable && !entry.invalid) begin
      for (int s = 0; s < SLOTS; s++) observations += entry.slot_enable[s];
    end

    model.window_start(entry, win_i, win_q);
    windows++;
    start = '{
        cycle,
        model.theta,
        model.frequency,
        model.blocks,
        model.observed,
        model.skipped,
        model.aborted,
        locked_before
    };
    starts.push_back(start);

    // Lock state that the header of a block ending here may show
    foreach (model.completed_directions[i]) begin
      int d = model.completed_directions[i];
      last_bin[d] = NEVER;
      late_reported[d] = 0;
      locked_ok[d] = 2'b01 << model.last_locked[d];
      if (mode == MODE_TRACK) locked_ok[d] |= 2'b01 << locked_after_pending();
    end

    // Banks that this window adds to
    foreach (model.added_directions[i]) begin
      int s = model.added_directions[i] % TABLE_SLOTS;
      if (busy_until[s] < cycle) busy_from[s] = cycle;
      busy_until[s] = NEVER;
    end
    if (trace)
      $display(
          "  window %0d at %0d: tag %0d mode %0d theta %h f %h added %0d error %0d %0d locked %b",
          windows,
          cycle,
          tag,
          mode,
          model.theta,
          model.frequency,
          model.added_directions.size(),
          model.window_has_error,
          model.window_error,
          model.lock.locked
      );
    window_added = model.added_directions;
    window_done  = model.completed_directions;

    // Check the model's CORDIC against the arctangent for every sum but zero
    if (model.window_has_error && magnitude(model.window_sum_i, model.window_sum_q) > 0) begin
      real angle = $atan2(real'(model.window_sum_q), real'(model.window_sum_i));
      int  ideal = int'(angle * 32768.0 / 3.14159265358979);
      int  difference = (model.window_error - ideal) & 16'hffff;
      if (difference > 32768) difference = 65536 - difference;
      if (difference > 16)
        fail($sformatf(
             "model error %0d, arctangent %0d of (%0d, %0d)",
             model.window_error,
             ideal,
             model.window_sum_i,
             model.window_sum_q
             ));
    end
    if (model.window_has_error) pending.push_back('{NEVER, model.window_error, mode == MODE_TRACK});
  endtask

  // Last bin of a window
  task automatic end_window(longint last);
    foreach (window_done[i]) last_bin[window_done[i]] = last;
    foreach (window_added[i]) busy_until[window_added[i]%TABLE_SLOTS] = last + ADD_MARGIN;
    foreach (pending[i]) if (pending[i].last_bin == NEVER) pending[i].last_bin = last;
    window_added.delete();
    window_done.delete();
  endtask

  // Stream one window, cut after length bins, then idle for gap clocks
  task automatic run_window(int tag, int length = BINS, int gap = 0);
    int mode = (entries[tag].mode == 3) ? MODE_OFF : entries[tag].mode;
    while ((mode != MODE_TRACK || entries[tag].locked_enable) && tracking_pending()) tick();
    for (int j = 0; j < length; j++) tick(1, j == 0, tag, j, j == length - 1);
    scramble_at[tag] = cycle + 1;
    idle(gap);
  endtask

  // A window with reset raised at bin reset_at for the given clocks
  task automatic run_window_reset(int tag, int reset_at, int clocks);
    int mode = (entries[tag].mode == 3) ? MODE_OFF : entries[tag].mode;
    while ((mode != MODE_TRACK || entries[tag].locked_enable) && tracking_pending()) tick();
    for (int j = 0; j < BINS; j++) begin
      if (j == reset_at) reset_request = 1;
      if (j == reset_at + clocks) reset_request = 0;
      tick(1, j == 0, tag, j, j == BINS - 1);
    end
    reset_request = 0;
    scramble_at[tag] = cycle + 1;
  endtask

  // Periods of the settings in force, each with a window
  task automatic run_periods(int count, int gap = 0);
    for (int p = 0; p < count; p++) run_window(open_period(), BINS, gap);
  endtask

  task automatic reset_dut(int clocks);
    reset_request = 1;
    idle(clocks);
    reset_request = 0;
  endtask

  // Checks of one clock

  task automatic check_clock();
    finalize_errors();
    check_tracker();
    check_lock();
    check_records();
    check_start_bound();
  endtask

  task automatic finalize_errors();
    while (pending.size() > 0 && pending[0].last_bin != NEVER &&
           cycle >= pending[0].last_bin + ERROR_LIMIT) begin
      if (model.finalize_error(pending[0].error, pending[0].tracking, lock_threshold, lock_count))
        unlock_expected++;
      expected_error = pending[0].error;
      void'(pending.pop_front());
    end
  endtask

  // Tracker and counters, which may show any window start of the last 8 clocks
  task automatic check_tracker();
    int     oldest = 0;
    bit     phase_ok = 0;
    bit     counters_ok = 1;
    start_t latest;
    for (int i = 0; i < starts.size(); i++)
      if (starts[i].clock <= cycle - TRACKER_LIMIT) oldest = i;
    for (int i = 0; i < oldest; i++) void'(starts.pop_front());
    latest = starts[starts.size()-1];
    foreach (starts[i]) begin
      if (tracker_phase === starts[i].phase && tracker_frequency === starts[i].frequency)
        phase_ok = 1;
    end
    if (!phase_ok)
      fail($sformatf(
           "tracker phase %h frequency %h, expected %h %h",
           tracker_phase,
           tracker_frequency,
           latest.phase,
           latest.frequency
           ));
    if (!$isunknown({count_blocks, count_observed, count_skipped, count_aborted})) begin
      counters_ok = count_blocks >= starts[0].blocks && count_blocks <= latest.blocks &&
          count_observed >= starts[0].observed && count_observed <= latest.observed &&
          count_skipped >= starts[0].skipped && count_skipped <= latest.skipped &&
          count_aborted >= starts[0].aborted && count_aborted <= latest.aborted;
    end else begin
      counters_ok = 0;
    end
    if (!counters_ok)
      fail($sformatf(
           "counters blocks %0d observed %0d skipped %0d aborted %0d, expected %0d %0d %0d %0d",
           count_blocks,
           count_observed,
           count_skipped,
           count_aborted,
           latest.blocks,
           latest.observed,
           latest.skipped,
           latest.aborted
           ));
  endtask

  // Error, lock state and loss-of-lock events
  task automatic check_lock();
    bit due = pending.size() > 0 && pending[0].last_bin != NEVER && cycle > pending[0].last_bin;
    bit locked_ok_now;
    lock_t after;
    int unsigned allowed = unlock_expected;
    if (due) begin
      after = model.lock_after(model.lock, pending[0].error, pending[0].tracking, lock_threshold,
                               lock_count);
      if (model.lock.locked && !after.locked) allowed++;
    end
    if (!(tracker_error === 16'(expected_error) || (due && tracker_error === 16'(pending[0].error))))
      fail($sformatf(
           "tracker_error %0d, expected %0d%s",
           $signed(
               tracker_error
           ),
           16'(expected_error),
           due ? $sformatf(
               " or %0d", pending[0].error
           ) : ""
           ));
    locked_ok_now = (tracker_locked === model.lock.locked) || (due && tracker_locked === after.locked);
    foreach (starts[i]) begin
      if (i > 0 && tracker_locked === starts[i].locked_before) locked_ok_now = 1;
    end
    if (!locked_ok_now)
      fail($sformatf("tracker_locked %b, expected %b", tracker_locked, model.lock.locked));
    if (event_unlock === 1'b1) unlock_seen++;
    else if (event_unlock !== 1'b0) fail("event_unlock unknown");
    if (unlock_seen > allowed) begin
      fail($sformatf(
           "event_unlock without a loss of lock (%0d seen, %0d expected)",
           unlock_seen,
           unlock_expected
           ));
      unlock_seen = allowed;
    end
    if (unlock_seen < unlock_expected) begin
      fail($sformatf("event_unlock missing (%0d seen, %0d expected)", unlock_seen, unlock_expected
           ));
      unlock_seen = unlock_expected;
    end
  endtask

  task automatic start_record();
    int     d = m_coh_data[13:8];
    longint decision = record_start;
    bit     acceptable;
    if (m_coh_first !== 1'b1) fail("record does not begin with a first beat");
    acceptable = model.state[d] == READY && last_bin[d] != NEVER && last_bin[d] < cycle;
    if (!acceptable) begin
      fail($sformatf("record of direction %0d, which has no finished block", d));
      for (int i = 1; i <= DIRECTIONS && !acceptable; i++) begin
        int other = (last_sent + i) % DIRECTIONS;
        if (model.state[other] == READY && last_bin[other] != NEVER && last_bin[other] < cycle) begin
          d = other;
          acceptable = 1;
        end
      end
    end
    if (!acceptable) begin
      record_direction = -1;
      in_record = 1;
      beat_index = 0;
      return;
    end

    // Round-robin order after the direction sent last
    if (decision < last_bin[d] + 1) decision = last_bin[d] + 1;
    for (int i = 1; i < DIRECTIONS; i++) begin
      int other = (last_sent + i) % DIRECTIONS;
      if (other == d) break;
      if (model.state[other] == READY && last_bin[other] != NEVER &&
          (last_bin[other] <= last_bin[d] || last_bin[other] + START_LIMIT <= decision)) begin
        fail($sformatf(
             "record of direction %0d sent before direction %0d, after direction %0d",
             d,
             other,
             last_sent
             ));
        break;
      end
    end

    // Start bound
    begin
      longint from = (last_handover > last_bin[d]) ? last_handover : last_bin[d];
      if (cycle > from + START_LIMIT)
        fail($sformatf("record of direction %0d started %0d clocks after its block", d, cycle - from
             ));
    end

    model.record(d, expected_beats);

    // Accept either lock state when an error was pending at the block's last window start
    if (m_coh_data[20] === 1'b0 || m_coh_data[20] === 1'b1) begin
      if (locked_ok[d][m_coh_data[20]]) expected_beats[0].data[20] = m_coh_data[20];
    end
    record_direction = d;
    in_record = 1;
    beat_index = 0;
    record_start = cycle;
    record_mismatches = 0;
    record_order.push_back(d);
    last_header = m_coh_data;
    header_of[d] = m_coh_data;
    records_by_k[m_coh_data[19:16]]++;
  endtask

  task automatic compare_beat();
    beat_t want = expected_beats[beat_index];
    if (m_coh_data === want.data && m_coh_first === want.first && m_coh_last === want.last) return;
    record_mismatches++;
    if (beat_index == 0) begin
      fail($sformatf(
           "header of direction %0d\n  got  %h\n  want %h", record_direction, m_coh_data, want.data
           ));
      $display("  got  mode %0d k %0d locked %b saturated %0d periods %0d %0d frequency %h",
               m_coh_data[15:14], m_coh_data[19:16], m_coh_data[20], m_coh_data[31:21],
               m_coh_data[63:32], m_coh_data[95:64], m_coh_data[255:224]);
      $display("  want mode %0d k %0d locked %b saturated %0d periods %0d %0d frequency %h",
               want.data[15:14], want.data[19:16], want.data[20], want.data[31:21],
               want.data[63:32], want.data[95:64], want.data[255:224]);
    end else if (record_mismatches <= 3) begin
      fail($sformatf(
           "beat %0d of direction %0d\n  got  %b %b %h\n  want %b %b %h",
           beat_index,
           record_direction,
           m_coh_first,
           m_coh_last,
           m_coh_data,
           want.first,
           want.last,
           want.data
           ));
    end
  endtask

  task automatic end_record();
    if (record_mismatches > 3)
      fail($sformatf("%0d beats of direction %0d differ", record_mismatches, record_direction));
    if (record_direction >= 0) begin
      model.handover(record_direction);
      last_bin[record_direction] = NEVER;
      last_sent = record_direction;
    end
    records_done++;
    records_total++;
    last_handover = cycle;
    in_record = 0;
  endtask

  task automatic check_records();
    bit valid = (m_coh_valid === 1'b1);
    bit counted;
    bit moved;
    if (m_coh_valid !== 1'b0 && m_coh_valid !== 1'b1) fail("m_coh_valid unknown");
    if (cycle >= show_from && cycle <= show_to)
      $display(
          "  clock %0d: valid %b ready %b first %b last %b beat %0d of direction %0d",
          cycle,
          m_coh_valid,
          m_coh_ready,
          m_coh_first,
          m_coh_last,
          beat_index,
          record_direction
      );

    // A waiting beat stays unchanged
    if (hold_check && (!valid || m_coh_data !== held_data || m_coh_first !== held_first ||
                       m_coh_last !== held_last))
      fail("beat changed while m_coh_ready was low");
    hold_check = 0;

    counted = in_record && m_coh_ready;
    moved = 0;
    if (valid) begin
      if (!in_record) begin
        start_record();
        counted = m_coh_ready;
      end
      if (record_direction >= 0) compare_beat();
      if (m_coh_ready) begin
        moved = 1;
        beat_index++;
        if (record_direction < 0 ? m_coh_last === 1'b1 : beat_index == RECORD_BEATS) end_record();
      end else begin
        hold_check = 1;
        held_data  = m_coh_data;
        held_first = m_coh_first;
        held_last  = m_coh_last;
      end
    end else if (in_record && m_coh_ready && record_direction >= 0) begin
      int s = record_direction % TABLE_SLOTS;
      if (!(busy_from[s] <= cycle && cycle <= busy_until[s]))
        fail(
            $sformatf(
            "record of direction %0d idle with m_coh_ready high and its bank free", record_direction
            ));
    end

    // At least three beats in four clocks with m_coh_ready high
    for (int i = 0; i < 3; i++) begin
      rate_counted[i] = rate_counted[i+1];
      rate_moved[i]   = rate_moved[i+1];
    end
    rate_counted[3] = counted;
    rate_moved[3]   = moved;
    if (rate_counted[0] && rate_counted[1] && rate_counted[2] && rate_counted[3] &&
        rate_moved[0] + rate_moved[1] + rate_moved[2] + rate_moved[3] < 3) begin
      fail("record moved fewer than three beats in four clocks");
      for (int i = 0; i < 4; i++) rate_counted[i] = 0;
    end
  endtask

  // A finished block's record starts within 16 clocks when the engine is free
  task automatic check_start_bound();
    if (in_record) return;
    for (int d = 0; d < DIRECTIONS; d++) begin
      longint from;
      if (model.state[d] != READY || last_bin[d] == NEVER || late_reported[d]) continue;
      from = (last_handover > last_bin[d]) ? last_handover : last_bin[d];
      if (cycle > from + START_LIMIT) begin
        fail($sformatf(
             "record of direction %0d not started %0d clocks after its block", d, cycle - from));
        late_reported[d] = 1;
      end
    end
  endtask

  // Scenario helpers

  task automatic wait_records(int limit = 200000);
    int guard = 0;
    int saved = ready_percent;
    if (ready_percent < 50) ready_percent = 50;
    while ((model.open_ready() > 0 || in_record) && guard < limit) begin
      tick();
      guard++;
    end
    ready_percent = saved;
    if (model.open_ready() > 0 || in_record) fail("records still waiting");
  endtask

  task automatic wait_tracker();
    while (pending.size() > 0) tick();
  endtask

  // Counting invariants once no window is added and no record is in progress
  task automatic check_invariants(string label);
    wait_records();
    wait_tracker();
    idle(TRACKER_LIMIT + 2);
    $display("  %s: %0d blocks, %0d observed, %0d skipped, %0d aborted, %0d records, %0d open",
             label, count_blocks, count_observed, count_skipped, count_aborted, records_done,
             model.open_blocks());
    if (count_observed + count_skipped !== observations)
      fail($sformatf(
           "observed %0d + skipped %0d != %0d observations",
           count_observed,
           count_skipped,
           observations
           ));
    if (count_blocks !== records_done + count_aborted + model.open_blocks())
      fail($sformatf(
           "blocks %0d != records %0d + aborted %0d + open %0d",
           count_blocks,
           records_done,
           count_aborted,
           model.open_blocks()
           ));
  endtask

  task automatic set_lock(int threshold, int count);
    wait_tracker();
    lock_threshold = threshold;
    lock_count = count;
  endtask

  `include "tb_bw_coherent_cases.svh"

  initial begin
    rst = 1'b1;
    s_valid = 1'b0;
    s_sop = 1'b0;
    m_coh_ready = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("show_from=%d", show_from)) show_from = -1;
    if (!$value$plusargs("show_to=%d", show_to)) show_to = -1;
    void'($urandom(seed));
    model = new(SLOTS);
    win_i = new[SLOTS];
    win_q = new[SLOTS];
    channel_bin = new[SLOTS];
    channel_gain_i = new[SLOTS];
    channel_gain_q = new[SLOTS];
    cycle = 0;
    errors = 0;
    windows = 0;
    records_total = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 3000000;
    next_tag = 0;
    next_period = 32'hffff_fff0;
    step = 0;
    commit_pending = 1;
    lane_mask = (17'd1 << LANES) - 1;
    generator = GEN_RANDOM;
    amplitude = 32767;
    noise = 200;
    channel_step = 0.0;
    ready_percent = 100;
    hold_last = 0;
    ready_force = -1;
    lock_threshold = 546;
    lock_count = 8;
    default_settings();
    for (int t = 0; t < DEPTH; t++) scramble(t);
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < BINS; j++) begin
        win_i[i][j] = 0;
        win_q[i][j] = 0;
      end
    end
    record_order.delete();
    $display("tb_bw_coherent: test %s, %0d slots, %0d lanes, seed %0d", test, SLOTS, LANES, seed);

    reset_request = 1;
    reset_state();
    idle(4);
    reset_request = 0;
    idle(2);

    run_case(test);

    check_invariants("end");
    $display("tb_bw_coherent: %0d windows, %0d records, %0d clocks", windows, records_total, cycle);
    $display(
        "tb_bw_coherent: %0d errors of sums below 2^21, %0d of %0d reference bins passed the gate",
        model.small_sums, model.gate_passed, model.gate_compared);
    $display(
        "tb_bw_coherent: %0d bins compared with reference entries, %0d entries taken, %0d freed",
        model.ref_compared, model.ref_taken, model.ref_freed);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
