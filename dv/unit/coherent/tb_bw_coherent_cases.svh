// Coherent averaging test cases

  localparam real TURN = 4294967296.0;

  function automatic bit [31:0] turns(real value);
    real wrapped = value - $floor(value);
    return 32'(longint'(wrapped * TURN));
  endfunction

  // Run until the record port shows a last beat that is held
  task automatic wait_held_last();
    int guard = 0;
    while (!(in_record && m_coh_valid === 1'b1 && m_coh_last === 1'b1) && guard < 20000) begin
      tick();
      guard++;
    end
    if (guard >= 20000) fail("no last beat held");
  endtask

  // K = 1 and K = 16, multi-step sweeps, enable clear and invalid periods
  task automatic case_blocks();
    $display("scenario: K = 1, four-step sweep, N = 4,096");
    default_settings();
    settings.seed  = 32'h0123_4567;
    settings.steps = 4;
    commit();
    generator = GEN_RANDOM;
    amplitude = 32767;
    run_periods(8, GAP_4096);
    check_invariants("K = 1");
    expect_true(records_done == 8 * SLOTS && count_skipped == 0, "one record per observation");

    $display("scenario: K = 16, mixed sweep, N = 1,024");
    settings.k_field = 4;
    settings.seed = 32'hfedc_ba98;
    for (int i = 0; i < STEPS; i++) begin
      for (int s = 0; s < TABLE_SLOTS; s++) begin
        settings.sweep_hi[i][s] = (i + s) % 4;
        settings.sweep_enable[i][s] = !(i == 2 && s == 1);
      end
    end
    commit();
    amplitude = 20000;
    run_periods(64, 0);
    check_invariants("K = 16");
    expect_true(records_by_k[4] == 4 * SLOTS - 1, "every direction with 16 observations written");

    $display("scenario: enable clear and invalid periods inside a block");
    settings.k_field = 2;
    settings.steps   = 1;
    set_step(0, 1);
    commit();
    run_periods(1);
    settings.enable = 0;
    run_periods(1);
    settings.enable = 1;
    run_window(open_period(1));
    run_periods(1);
    run_window(open_period(1), BINS, 300);
    run_periods(2);
    check_invariants("enable clear");
    expect_true(last_header[95:64] - last_header[63:32] == 6, "block spans the idle periods");
  endtask

  // K = 256 with values that saturate once turned onto an axis (C1)
  task automatic case_saturation();
    $display("scenario: K = 256, full-scale values turned onto an axis");
    default_settings();
    settings.enable = 0;
    settings.seed   = 32'h2000_0000;
    commit();
    run_window(open_period(), BINS, 16);
    settings.enable = 1;
    settings.seed = 0;
    settings.k_field = 15;
    commit();
    generator = GEN_FULL_SCALE;
    amplitude = 3000;
    for (int p = 0; p < 256; p++) begin
      run_window(open_period());
      if (p % 64 == 63) $display("  %0d windows", p + 1);
    end
    check_invariants("K = 256");
    expect_true(records_by_k[8] == SLOTS, "blocks of 256 with k = 8 from a K_LOG2 of 15");
    expect_true(last_header[31:21] == 768, "768 saturated bins in the header");
    expect_true(model.accumulator_i[SLOTS-1][0] == 10861056, "accumulator holds 256 x 42,426");
  endtask

  // Every tracker mode, mode changes, lock and loss of lock
  task automatic case_modes();
    set_lock(546, 4);
    new_channel(12000.0);
    generator = GEN_CHANNEL;
    noise = 100;
    channel_step = 0.01;

    $display("scenario: mode off");
    default_settings();
    settings.mode = MODE_OFF;
    settings.k_field = 2;
    settings.seed = turns(0.01);
    commit();
    run_periods(6);
    expect_true(model.theta == 0 && model.contributions > 0, "phase held at zero, errors formed");

    $display("scenario: fixed mode at the channel's offset");
    settings.mode = MODE_FIXED;
    commit();
    run_periods(8);

    $display("scenario: tracking mode from a seed off by 0.001 turn");
    settings.mode = MODE_TRACK;
    settings.seed = turns(0.011);
    settings.kp   = 2;
    settings.ki   = 4;
    commit();
    run_periods(40);
    expect_true(model.lock.locked, "tracker locked");
    expect_true(model.errors_applied > 20, "errors applied");

    $display("scenario: frequency jump, loss of lock");
    channel_step = 0.21;
    run_periods(12);
    expect_true(unlock_expected >= 1, "loss of lock raised event_unlock");

    $display("scenario: mode 3 taken as off");
    settings.mode = 3;
    commit();
    run_periods(8);

    $display("scenario: tracking again, shifts of 0 and 31");
    channel_step  = 0.02;
    settings.mode = MODE_TRACK;
    settings.kp   = 0;
    settings.ki   = 0;
    settings.seed = 32'hf000_0000;
    commit();
    run_periods(6, 200);
    settings.kp = 31;
    settings.ki = 31;
    commit();
    run_periods(6);

    $display("scenario: lock settings at their limits");
    settings.kp   = 1;
    settings.ki   = 2;
    settings.seed = turns(0.02);
    commit();
    set_lock(65535, 0);
    run_periods(4);
    expect_true(model.lock.locked, "locked by every error with a count of 0");
    set_lock(0, 1);
    run_periods(3);
    expect_true(!model.lock.locked, "unlocked by every error with a threshold of 0");

    $display("scenario: fixed mode right after tracking, with an error in flight");
    set_lock(65535, 1);
    run_periods(3);
    expect_true(model.lock.locked && pending.size() == 1 && pending[0].tracking,
                "locked, with the last window's error in flight");
    settings.mode = MODE_FIXED;
    commit();
    run_window(open_period(), BINS, GAP_4096);
    expect_true(!model.lock.locked && tracker_locked === 1'b0,
                "the error in flight ignored by the lock");
    run_periods(3, GAP_4096);
    check_invariants("modes");
  endtask

  // Tracking at K = 1 and after every block end (C5)
  task automatic case_track_k1();
    int unsigned earlier;
    set_lock(546, 4);
    new_channel(12000.0);
    generator = GEN_CHANNEL;
    noise = 100;
    channel_step = 0.003;

    $display("scenario: tracking at K = 1, N = 4,096");
    default_settings();
    settings.mode = MODE_TRACK;
    settings.k_field = 0;
    settings.seed = turns(0.0025);
    settings.kp = 2;
    settings.ki = 4;
    commit();
    run_periods(24, GAP_4096);
    expect_true(model.errors_applied >= 20, "errors applied at K = 1");
    expect_true(model.lock.locked, "tracker locked at K = 1");

    $display("scenario: tracking at K = 4, one-step schedule");
    earlier = model.contributions;
    settings.k_field = 2;
    commit();
    run_periods(12, GAP_4096);
    expect_true(model.contributions - earlier == 11,
                "every window after the commit's has an error");

    $display("scenario: k changed without a break, so the stored sum has the previous k");
    earlier = model.contributions;
    settings.k_field = 1;
    run_periods(6, GAP_4096);
    expect_true(model.contributions - earlier == 6, "the first block of the new k compares");
    check_invariants("K = 1 tracking");
  endtask

  // A commit of k while blocks wait for their records (C2)
  task automatic case_commit_k();
    $display("scenario: blocks of k = 2 end, records held");
    default_settings();
    settings.k_field = 2;
    settings.steps = 2;
    settings.seed = 32'h0bad_cafe;
    commit();
    generator = GEN_RANDOM;
    amplitude = 20000;
    run_periods(7);
    ready_percent = 0;

    $display("scenario: commit of k = 6 while they wait");
    settings.k_field = 6;
    commit();
    run_periods(6);
    expect_true(model.aborted == SLOTS && model.skipped == 3 * SLOTS,
                "accumulating blocks aborted, ready ones skipped");
    ready_percent = 50;
    for (int p = 0; p < 130; p++) begin
      run_window(open_period());
      if (p % 32 == 31) $display("  %0d windows", p + 1);
    end
    check_invariants("commit of k");
    expect_true(records_by_k[2] == SLOTS, "waiting blocks written with k = 2");
    expect_true(records_by_k[6] >= SLOTS, "new blocks written with k = 6");
  endtask

  // Aborts, invalid periods and cut windows
  task automatic case_aborts();
    int unsigned earlier;
    default_settings();
    settings.k_field = 3;
    set_step(0, 2);
    settings.seed = 32'h1357_9bdf;
    generator = GEN_RANDOM;
    amplitude = 30000;

    $display("scenario: abort by a break inside a block");
    commit();
    run_periods(3);
    commit();
    run_periods(8);
    check_invariants("break");
    expect_true(model.aborted == SLOTS && records_done == SLOTS, "blocks aborted, then written");

    $display("scenario: abort by a lane mask change inside a block");
    run_periods(3);
    lane_mask[0] = !lane_mask[0];
    run_periods(1);
    lane_mask[0] = !lane_mask[0];
    run_periods(8);
    check_invariants("mask change");
    expect_true(model.aborted == 3 * SLOTS, "each mask change aborted");

    $display("scenario: invalid periods inside a block");
    run_periods(2);
    run_window(open_period(1));
    run_periods(2);
    run_window(open_period(1), BINS, 100);
    run_periods(4);
    check_invariants("invalid periods");
    expect_true(last_header[95:64] - last_header[63:32] == 9, "block spans two invalid periods");

    $display("scenario: cut windows, each followed by a break");
    earlier = model.aborted;
    run_periods(3);
    run_window(open_period(1), 37);
    run_window(open_period(0, 1), BINS);
    run_periods(2);
    run_window(open_period(1), 1);
    run_window(open_period(0, 1), BINS);
    run_periods(1);
    run_window(open_period(1), 600, 50);
    run_window(open_period(0, 1), BINS);
    run_periods(2);
    for (int p = 0; p < 5; p++) run_window(open_period(1, 1), 1);
    run_window(open_period(0, 1), BINS);
    run_periods(1);
    check_invariants("cut windows");
    expect_true(model.aborted - earlier == 4 * SLOTS, "each break after a cut window aborted");

    $display("scenario: break and mask change meet a block end");
    settings.k_field = 1;
    settings.steps   = 2;
    set_step(0, 0);
    set_step(1, 1);
    commit();
    run_periods(3);
    earlier = model.aborted;
    commit();
    lane_mask[LANES-1] = !lane_mask[LANES-1];
    run_periods(4);
    check_invariants("break at a block end");
    expect_true(model.aborted - earlier == SLOTS, "only accumulating blocks aborted");

    $display("scenario: break with no accumulating direction clears the references");
    settings.k_field = 0;
    settings.steps = 1;
    settings.mode = MODE_TRACK;
    commit();
    run_periods(2, GAP_4096);
    earlier = model.contributions;
    commit();
    run_periods(1, GAP_4096);
    expect_true(model.contributions == earlier, "no error after the break");
    run_periods(2, GAP_4096);
    check_invariants("break without blocks");

    $display("scenario: one-bin windows of slip periods in tracking mode, errors in flight");
    settings.k_field = 1;
    commit();
    run_periods(3);
    for (int p = 0; p < 5; p++) run_window(open_period(1, 1), 1);
    run_window(open_period(0, 1), BINS);
    run_periods(3);
    check_invariants("one-bin windows");
  endtask

  // Skips under backpressure, round-robin order, handover against a window start
  task automatic case_skips();
    int          d;
    int unsigned earlier;
    int unsigned period;
    default_settings();
    settings.steps = 4;
    settings.seed = 32'h0246_8ace;
    generator = GEN_RANDOM;
    amplitude = 32767;

    $display("scenario: long backpressure, observations of ready directions skipped");
    commit();
    ready_percent = 0;
    run_periods(8);
    expect_true(model.skipped == 4 * SLOTS, "every observation of a ready direction skipped");
    ready_percent = 100;
    check_invariants("skips");
    expect_true(records_done == 4 * SLOTS, "every waiting block written");

    $display("scenario: wrap of the round-robin order");
    settings.steps = 2;
    set_step(0, 3);
    set_step(1, 0);
    commit();
    ready_percent = 20;
    run_periods(6);
    ready_percent = 100;
    check_invariants("round robin");

    $display("scenario: last beat accepted in the clock of a window start");
    settings.steps = 1;
    set_step(0, 1);
    commit();
    run_periods(1);
    hold_last = 1;
    wait_held_last();
    d = record_direction;
    hold_last = 0;
    ready_force = 1;
    earlier = model.skipped;
    run_window(open_period());
    expect_true(model.skipped - earlier == SLOTS, "direction still ready at that window start");
    wait_records();

    $display("scenario: last beat accepted in the clock ahead of a window start");
    run_periods(1);
    hold_last = 1;
    wait_held_last();
    d = record_direction;
    hold_last = 0;
    ready_force = 1;
    tick();
    period = next_period;
    run_window(open_period());
    expect_true(model.state[d] == READY && model.first_period[d] == period,
                "direction empty in the next clock");
    check_invariants("handover edges");
  endtask

  // Reset in mid-block, mid-window, mid-record and with an error pending
  task automatic case_reset();
    default_settings();
    settings.k_field = 3;
    settings.mode = MODE_TRACK;
    settings.seed = 32'h0100_0000;
    commit();
    new_channel(10000.0);
    generator = GEN_CHANNEL;
    channel_step = 0.004;

    $display("scenario: reset in mid-block, window start in the first clock after it");
    run_periods(3);
    reset_dut(3);
    run_periods(9);
    check_invariants("reset in mid-block");
    expect_true(records_done == SLOTS, "blocks after reset written");

    $display("scenario: reset in mid-window, bins go on after it");
    run_periods(2);
    run_window_reset(open_period(), 500, 2);
    idle(40);
    run_periods(8);
    check_invariants("reset in mid-window");

    $display("scenario: reset over a window start");
    run_periods(1);
    run_window_reset(open_period(), 0, 3);
    run_periods(8);
    check_invariants("reset over a window start");

    $display("scenario: reset in mid-record");
    settings.k_field = 0;
    commit();
    ready_percent = 30;
    run_periods(1);
    for (int guard = 0; guard < 5000 && !(in_record && beat_index >= 40); guard++) tick();
    expect_true(in_record && beat_index >= 40, "reset lands in a record");
    reset_dut(1);
    run_periods(2, 100);
    ready_percent = 100;
    check_invariants("reset in mid-record");

    $display("scenario: round-robin order from direction 0 after reset");
    settings.k_field = 0;
    settings.mode = MODE_FIXED;
    set_step(0, 0);
    for (int s = 0; s < TABLE_SLOTS; s++) settings.sweep_enable[0][s] = (s == 2);
    commit();
    run_periods(1, 200);
    wait_records();
    reset_dut(2);
    for (int s = 0; s < TABLE_SLOTS; s++) settings.sweep_enable[0][s] = (s == 1 || s == 3);
    run_periods(1, 200);
    wait_records();
    expect_true(
        record_order[record_order.size()-2] == 1 && record_order[record_order.size()-1] == 3,
        "direction 1 sent ahead of direction 3");
    set_step(0, 0);
    settings.mode = MODE_TRACK;

    $display("scenario: reset while an error is pending");
    settings.k_field = 1;
    commit();
    run_periods(3);
    idle(20);
    reset_dut(2);
    idle(300);
    run_periods(4, 500);
    check_invariants("reset with an error pending");
  endtask

  // Random settings, windows, backpressure and resets on a fixed seed
  task automatic random_settings(bit reference = 0);
    settings.enable = ($urandom_range(0, 9) != 0);
    settings.k_field = ($urandom_range(0, 5) == 0) ? $urandom_range(0, 15) : $urandom_range(0, 2);
    settings.mode = $urandom_range(0, 3);
    settings.kp = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 31) : $urandom_range(1, 4);
    settings.ki = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 31) : $urandom_range(2, 6);
    settings.seed = ($urandom_range(0, 1) == 0) ? $urandom : turns(channel_step + 0.001);
    settings.gate = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 3000) : 0;
    settings.locked_enable = ($urandom_range(0, 2) == 0);
    settings.locked_kp = $urandom_range(1, 8);
    settings.locked_ki = $urandom_range(2, 10);
    settings.steps = $urandom_range(1, 4);
    for (int i = 0; i < STEPS; i++) begin
      for (int s = 0; s < TABLE_SLOTS; s++) begin
        settings.sweep_enable[i][s] = ($urandom_range(0, 4) != 0);
        settings.sweep_hi[i][s] = $urandom_range(0, 3);
      end
    end
    if (reference) begin
      settings.ref_enable = ($urandom_range(0, 3) != 0);
      settings.ref_shift = $urandom_range(0, 7);
      if ($urandom_range(0, 1) == 0) settings.gate = $urandom_range(200, 1500);
    end
  endtask

  task automatic case_random();
    random_episodes(0);
  endtask

  task automatic random_episodes(bit reference);
    int episodes = 40;
    void'($value$plusargs("episodes=%d", episodes));
    new_channel(9000.0);
    noise = 300;
    channel_step = 0.005;
    random_settings(reference);
    commit();
    for (int e = 0; e < episodes; e++) begin
      int periods = $urandom_range(1, 8);
      int gap_kind = $urandom_range(0, 3);
      $display("scenario: random episode %0d, %0d periods, K_LOG2 %0d, mode %0d, %0d steps", e,
               periods, settings.k_field, settings.mode, settings.steps);
      generator = ($urandom_range(0, 1) == 0) ? GEN_RANDOM : GEN_CHANNEL;
      amplitude = ($urandom_range(0, 1) == 0) ? 32767 : $urandom_range(1, 3000);
      ready_percent = $urandom_range(0, 3) == 0 ? $urandom_range(0, 10) : $urandom_range(40, 100);
      for (int p = 0; p < periods; p++) begin
        int gap;
        int event_kind = $urandom_range(0, 99);
        case (gap_kind)
          0: gap = 0;
          1: gap = GAP_4096;
          2: gap = 2048 - BINS;
          default: gap = $urandom_range(0, 300);
        endcase
        if (event_kind < 4) begin
          random_settings(reference);
          commit();
        end else if (event_kind < 7) begin
          lane_mask = 16'($urandom) & ((17'd1 << LANES) - 1);
        end else if (event_kind < 10) begin
          set_lock($urandom_range(0, 3000), $urandom_range(0, 6));
        end else if (event_kind < 13) begin
          settings.k_field = $urandom_range(0, 3);
          settings.mode = $urandom_range(0, 3);
          settings.seed = $urandom;
        end else if (reference && event_kind < 16) begin
          settings.ref_enable = !settings.ref_enable;
          settings.ref_shift = $urandom_range(0, 7);
          settings.gate = $urandom_range(0, 1500);
        end
        if (event_kind >= 94) begin
          run_window(open_period(1), $urandom_range(1, BINS - 1), $urandom_range(0, 40));
          run_window(open_period(0, 1), BINS, gap);
        end else if (event_kind >= 90) begin
          run_window(open_period(1), BINS, gap);
        end else if (event_kind == 84) begin
          run_window_reset(open_period(), $urandom_range(0, BINS - 10), $urandom_range(1, 3));
          idle($urandom_range(0, 3));
        end else begin
          run_window(open_period(), BINS, gap);
        end
      end
      if ($urandom_range(0, 9) == 0) check_invariants($sformatf("episode %0d", e));
    end
  endtask

  // Throughput at N = 4,096 with a one-step schedule and K = 4
  task automatic case_throughput();
    $display("scenario: N = 4,096, one-step schedule, K = 4, 32 periods");
    default_settings();
    settings.k_field = 2;
    settings.seed = 32'h0001_0000;
    commit();
    generator = GEN_RANDOM;
    amplitude = 32767;
    run_periods(32, GAP_4096);
    check_invariants("throughput");
    expect_true(count_skipped == 0, "no observation skipped");
    expect_true(records_done == 8 * SLOTS, "every block written");
  endtask

  // Phase detector gate: zero, only the path bins, and no bin at all
  task automatic case_gate();
    longint unsigned compared;
    longint unsigned passed;
    int unsigned     contributed;
    int unsigned     applied;
    set_lock(546, 4);
    new_channel(12000.0);
    generator = GEN_CHANNEL;
    noise = 100;
    channel_step = 0.004;

    $display("scenario: threshold 0, every bin passes");
    default_settings();
    settings.mode = MODE_TRACK;
    settings.k_field = 2;
    settings.seed = turns(0.0045);
    commit();
    run_periods(12);
    expect_true(model.gate_compared > 0 && model.gate_passed == model.gate_compared,
                "every reference bin passed");

    $display("scenario: threshold between the noise and the paths");
    settings.gate = 300;
    commit();
    compared = model.gate_compared;
    passed = model.gate_passed;
    contributed = model.contributions;
    run_periods(24, GAP_4096);
    $display("  %0d of %0d bins passed", model.gate_passed - passed, model.gate_compared - compared);
    expect_true(model.gate_passed - passed <= 4 * (model.gate_compared - compared) / BINS &&
                model.gate_passed - passed >= 3 * (model.gate_compared - compared) / BINS,
                "only the four path bins of each slot passed");
    expect_true(model.contributions - contributed == 23, "every window after the commit's has an error");
    expect_true(model.lock.locked, "tracker locked on the path bins");

    $display("scenario: threshold above every reference, the tracker coasts");
    settings.gate = 65535;
    commit();
    passed = model.gate_passed;
    contributed = model.contributions;
    applied = model.errors_applied;
    run_periods(6);
    expect_true(model.gate_passed == passed && model.contributions == contributed,
                "no bin passed and no window has an error");
    expect_true(model.errors_applied - applied <= 2, "only the errors in flight applied");

    $display("scenario: threshold back to 0 without a break, windows back to back");
    settings.gate = 0;
    run_periods(4);
    expect_true(model.contributions > contributed, "errors formed again");
    check_invariants("gate");
  endtask

  // CORDIC of small and zero sums
  task automatic case_cordic_small();
    int unsigned small_before;
    set_lock(546, 4);
    generator = GEN_RANDOM;

    $display("scenario: windows of a few units, sums below 2^21");
    default_settings();
    settings.mode = MODE_TRACK;
    settings.k_field = 1;
    settings.seed = 32'h0100_0000;
    commit();
    small_before = model.small_sums;
    for (int p = 0; p < 24; p++) begin
      amplitude = 1 << (p % 6);
      run_window(open_period(), BINS, (p % 3 == 0) ? GAP_4096 : 0);
    end
    expect_true(model.small_sums - small_before >= 8, "errors formed from sums below 2^21");

    $display("scenario: zero windows, zero sums");
    amplitude = 0;
    run_periods(4);
    expect_true(model.window_has_error && model.window_sum_i == 0 && model.window_sum_q == 0,
                "an error formed from a zero sum");
    check_invariants("small sums");
  endtask

  // Wrap a phase in turns to -0.5 .. 0.5
  function automatic real wrap_turns(real value);
    return value - $floor(value + 0.5);
  endfunction

  // Lock from a zero seed on one weak path per slot, and the residual phase
  // error of the tracker against the channel after lock
  task automatic weak_lock(string label, real step, int gap, int periods, int kp, int ki,
                           int locked_kp, int locked_ki, int ref_shift, output int lock_at,
                           output real residual);
    real offsets[$];
    real mean_cos = 0.0;
    real mean_sin = 0.0;
    real center;
    real squares = 0.0;
    int  deviation = 200;
    bit  trace_lock = $test$plusargs("trace_lock");

    int  threshold = 4551;
    int  count = 12;
    void'($value$plusargs("lock_threshold=%d", threshold));
    void'($value$plusargs("lock_count=%d", count));

    // Path 10 dB above the mean noise power 2 x 200^2 of a window bin
    set_lock(threshold, count);
    gaussian = 1;
    generator = GEN_CHANNEL;
    noise = deviation;
    new_channel($sqrt(10.0 * 2.0) * deviation, 1);
    channel_step = step;
    default_settings();
    settings.mode = MODE_TRACK;
    settings.k_field = 3;
    settings.seed = 0;
    settings.kp = kp;
    settings.ki = ki;
    settings.gate = int'(0.6 * $sqrt(2.0) * deviation);
    settings.locked_enable = 1;
    settings.locked_kp = locked_kp;
    settings.locked_ki = locked_ki;
    settings.ref_enable = (ref_shift >= 0);
    settings.ref_shift = (ref_shift >= 0) ? ref_shift : 0;

    // Start unlocked from a window out of tracking mode
    settings.mode = MODE_OFF;
    commit();
    run_periods(1, gap);
    settings.mode = MODE_TRACK;
    commit();
    lock_at = -1;
    for (int p = 1; p <= periods; p++) begin
      real truth = channel_phase;
      run_window(open_period(), BINS, gap);
      if (lock_at < 0 && model.lock.locked) lock_at = p;
      if (lock_at >= 0) offsets.push_back(wrap_turns(truth - real'(model.theta) / TURN));
      if (trace_lock)
        $display("    period %0d: offset %.1f degrees, error %0d, locked %b", p,
                 360.0 * wrap_turns(truth - real'(model.theta) / TURN),
                 model.window_has_error ? model.window_error : 0, model.lock.locked);
    end

    // Residual about the circular mean
    foreach (offsets[i]) begin
      mean_cos += $cos(2.0 * 3.14159265358979 * offsets[i]);
      mean_sin += $sin(2.0 * 3.14159265358979 * offsets[i]);
    end
    center = $atan2(mean_sin, mean_cos) / (2.0 * 3.14159265358979);
    foreach (offsets[i]) squares += wrap_turns(offsets[i] - center) ** 2;
    residual = (offsets.size() > 0) ? 360.0 * $sqrt(squares / offsets.size()) : 360.0;
    $display("  %s: locked at period %0d, residual %.2f degrees rms over %0d periods", label,
             lock_at, residual, offsets.size());
    gaussian = 0;
  endtask

  // Locked loop shifts, on a strong path and on weak ones
  task automatic case_locked_shifts();
    set_lock(546, 4);
    new_channel(12000.0);
    generator = GEN_CHANNEL;
    noise = 100;
    channel_step = 0.01;

    $display("scenario: locked pair enabled, strong paths, lock and loss of lock");
    default_settings();
    settings.mode = MODE_TRACK;
    settings.k_field = 2;
    settings.seed = turns(0.011);
    settings.kp = 2;
    settings.ki = 4;
    settings.locked_enable = 1;
    settings.locked_kp = 6;
    settings.locked_ki = 9;
    commit();
    run_periods(30);
    expect_true(model.lock.locked, "tracker locked");
    channel_step = 0.21;
    run_periods(12);
    expect_true(unlock_expected >= 1, "loss of lock raised event_unlock");
    channel_step = 0.012;
    run_periods(12, 300);
    expect_true(model.errors_narrow > 0 && model.errors_narrow < model.errors_applied,
                "errors applied with both pairs");
    check_invariants("locked pair, strong paths");
  endtask

  // Lock targets on one path per slot 10 dB above the window's noise, each
  // offset on every named seed
  task automatic case_weak_lock();
    int  lock_at;
    real residual;
    int  kp = 2;
    int  ki = 4;
    int  locked_kp = 4;
    int  locked_ki = 6;
    int  ref_shift = 3;
    int  first_seed = 1;
    int  seeds = 5;
    string offsets[3] = '{"2 kHz at N = 1,024", "+5 kHz at N = 4,096", "-5 kHz at N = 4,096"};
    real steps[3] = '{0.004818823421373963, 0.04818823537789285, -0.04818823537789285};
    int gaps[3] = '{0, GAP_4096, GAP_4096};
    void'($value$plusargs("kp=%d", kp));
    void'($value$plusargs("ki=%d", ki));
    void'($value$plusargs("locked_kp=%d", locked_kp));
    void'($value$plusargs("locked_ki=%d", locked_ki));
    void'($value$plusargs("ref_shift=%d", ref_shift));
    void'($value$plusargs("first_seed=%d", first_seed));
    void'($value$plusargs("seeds=%d", seeds));

    $display("scenario: zero seed, COH_LOOP %0d/%0d, COH_LOOP_LOCKED %0d/%0d, REF_SHIFT %0d", kp, ki,
             locked_kp, locked_ki, ref_shift);
    for (int offset = 0; offset < 3; offset++) begin
      for (int channel_seed = first_seed; channel_seed < first_seed + seeds; channel_seed++) begin
        string label = $sformatf("%s, seed %0d", offsets[offset], channel_seed);

        // Draw the channel and the noise from the named seed
        void'($urandom(channel_seed));
        weak_lock(label, steps[offset], gaps[offset], 44, kp, ki, locked_kp, locked_ki, ref_shift,
                  lock_at, residual);
        expect_true(lock_at > 0 && lock_at <= 32, $sformatf("locked within 32 periods, %s", label));
        expect_true(residual < 3.0, $sformatf("residual below 3 degrees rms, %s", label));
      end
    end
    check_invariants("weak paths");
  endtask

  // Long-term reference: entries taken on the path bins, kept, freed, held
  // while the reference is off and cleared by a break
  task automatic case_reference();
    int unsigned     taken;
    int unsigned     freed;
    int unsigned     contributed;
    longint unsigned compared;
    set_lock(546, 4);
    new_channel(12000.0);
    generator = GEN_CHANNEL;
    noise = 100;
    channel_step = 0.004;

    $display("scenario: threshold between the noise and the paths, N = 4,096");
    default_settings();
    settings.mode = MODE_TRACK;
    settings.k_field = 2;
    settings.seed = turns(0.0045);
    settings.gate = 300;
    settings.ref_enable = 1;
    settings.ref_shift = 3;
    commit();
    taken = model.ref_taken;
    contributed = model.contributions;
    run_periods(24, GAP_4096);
    $display("  %0d entries taken, %0d freed, %0d bins compared", model.ref_taken - taken,
             model.ref_freed, model.ref_compared);
    expect_true(model.ref_taken - taken >= 3 * SLOTS && model.ref_taken - taken <= 4 * SLOTS,
                "the path bins of each slot took entries");
    expect_true(model.ref_freed == 0, "no path entry freed");
    expect_true(model.contributions - contributed == 22,
                "every window from the third after the break has an error");
    expect_true(model.lock.locked, "tracker locked on the entries");

    $display("scenario: threshold 0 without a break, no entry free for the other bins");
    settings.gate = 0;
    taken = model.ref_taken;
    run_periods(3, GAP_4096);
    expect_true(model.ref_taken == taken && model.ref_freed == 0, "the path entries stay");

    $display("scenario: a break clears the entries, then the first four bins take them");
    lane_mask = lane_mask ^ 16'h1;
    taken = model.ref_taken;
    run_periods(3);
    expect_true(model.ref_taken - taken == 4 * SLOTS, "four entries taken per slot");
    for (int s = 0; s < SLOTS; s++) begin
      for (int e = 0; e < 4; e++) begin
        expect_true(model.ref_valid[s][e] && model.ref_bin[s][e] == e,
                    $sformatf("slot %0d entry %0d holds bin %0d", s, e, e));
      end
    end

    $display("scenario: threshold above every entry, each freed at its next update");
    settings.gate = 20000;
    freed = model.ref_freed;
    contributed = model.contributions;
    run_periods(4, 700);
    expect_true(model.ref_freed - freed == 4 * SLOTS, "every entry freed");
    expect_true(model.contributions - contributed == 1, "only the window of the frees has an error");

    $display("scenario: reference off and on again without a break");
    settings.gate = 300;
    run_periods(4);
    settings.ref_enable = 0;
    taken = model.ref_taken;
    freed = model.ref_freed;
    run_periods(5, GAP_4096);
    expect_true(model.ref_taken == taken && model.ref_freed == freed,
                "the entries stay while the reference is off");
    settings.ref_enable = 1;
    compared = model.ref_compared;
    run_periods(1);
    expect_true(model.ref_compared > compared, "the kept entries compared at once");

    $display("scenario: K = 1, a four-step sweep and REF_SHIFT 0 and 7");
    settings.k_field = 0;
    settings.steps = 4;
    settings.ref_shift = 0;
    commit();
    run_periods(12);
    settings.ref_shift = 7;
    run_periods(12, 300);
    check_invariants("reference");

    $display("scenario: random episodes with the reference");
    random_episodes(1);
  endtask

  // A window start out of tracking mode in the clock in which the last
  // tracking error becomes final
  task automatic case_unlock_at_start();
    int tag;
    set_lock(65535, 1);
    new_channel(12000.0);
    generator = GEN_CHANNEL;
    noise = 100;
    channel_step = 0.01;

    $display("scenario: lock in tracking mode");
    default_settings();
    settings.mode = MODE_TRACK;
    settings.k_field = 2;
    settings.seed = turns(0.01);
    settings.kp = 2;
    settings.ki = 4;
    commit();
    run_periods(8, GAP_4096);
    expect_true(model.lock.locked, "tracker locked");

    $display("scenario: fixed mode from the clock in which a losing error becomes final");
    set_lock(0, 1);
    run_window(open_period(), BINS, 0);
    expect_true(pending.size() == 1 && pending[0].tracking, "the last error in flight");
    settings.mode = MODE_FIXED;
    commit();
    tag = open_period();
    while (!(dut.u_tracker.u_cordic.busy_reg === 1'b1 && dut.u_tracker.u_cordic.step_reg === 6'd41))
      tick();
    start_with_final = 1;
    for (int j = 0; j < BINS; j++) begin
      tick(1, j == 0, tag, j, j == BINS - 1);
      if (j == 0 && dut.u_tracker.cordic_done !== 1'b1)
        fail("bench: the error did not become final in the clock of the window start");
    end
    start_with_final = 0;
    idle(GAP_4096);
    wait_tracker();
    idle(TRACKER_LIMIT + 2);
    expect_true(!model.lock.locked && tracker_locked === 1'b0, "unlocked by the window start");
    expect_true(unlock_expected == 0, "no loss of lock expected");
    check_invariants("unlock at start");
  endtask

  // Header of a block that ends at a window start in whose clock a locking
  // error becomes final. The header shows the lock state that chose the loop
  // shifts of that window start, which is before the error.
  task automatic case_header_lock();
    int tag;
    int unlocked_headers;
    set_lock(65535, 1);
    new_channel(12000.0);
    generator = GEN_CHANNEL;
    noise = 100;
    channel_step = 0.01;

    $display("scenario: unlock in fixed mode");
    default_settings();
    settings.seed = turns(0.01);
    commit();
    run_periods(1, GAP_4096);
    wait_tracker();
    expect_true(!model.lock.locked, "tracker unlocked");

    $display("scenario: tracking, blocks of one observation, the error of the second window in flight");
    settings.mode = MODE_TRACK;
    settings.kp = 2;
    settings.ki = 4;
    settings.steps = 4;
    set_step(0, 0);
    set_step(1, 0);
    set_step(2, 1);
    set_step(3, 1);
    commit();
    run_window(open_period(), BINS, GAP_4096);
    run_window(open_period(), BINS, 0);
    expect_true(pending.size() == 1 && pending[0].tracking, "the second window's error in flight");

    $display("scenario: block end at the window start of the clock in which the error becomes final");
    tag = open_period();
    while (!(dut.u_tracker.u_cordic.busy_reg === 1'b1 && dut.u_tracker.u_cordic.step_reg === 6'd41))
      tick();
    for (int j = 0; j < BINS; j++) begin
      tick(1, j == 0, tag, j, j == BINS - 1);
      if (j == 0 && dut.u_tracker.cordic_done !== 1'b1)
        fail("bench: the error did not become final in the clock of the window start");
    end
    for (int s = 0; s < SLOTS; s++) header_of[16+s] = 'x;
    idle(GAP_4096);
    wait_records();
    wait_tracker();
    idle(TRACKER_LIMIT + 2);
    expect_true(model.lock.locked && tracker_locked === 1'b1, "locked by the error");
    unlocked_headers = 0;
    for (int s = 0; s < SLOTS; s++) unlocked_headers += (header_of[16+s][20] === 1'b0);
    expect_true(unlocked_headers == SLOTS, $sformatf(
                "every header of the last blocks shows the lock state before the error (%0d of %0d)",
                unlocked_headers, SLOTS));
    check_invariants("header lock");
  endtask

  task automatic run_case(string name);
    case (name)
      "blocks": case_blocks();
      "saturation": case_saturation();
      "modes": case_modes();
      "track_k1": case_track_k1();
      "commit_k": case_commit_k();
      "aborts": case_aborts();
      "skips": case_skips();
      "reset": case_reset();
      "random": case_random();
      "throughput": case_throughput();
      "gate": case_gate();
      "cordic_small": case_cordic_small();
      "locked_shifts": case_locked_shifts();
      "weak_lock": case_weak_lock();
      "reference": case_reference();
      "unlock_at_start": case_unlock_at_start();
      "header_lock": case_header_lock();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
