// Nulling solver corner cases

  import "DPI-C" function void null_edit_estimate(
    int subband,
    int entry,
    int real_part,
    int imag_part
  );
  import "DPI-C" function void null_edit_quiescent(
    int direction,
    int element,
    int subband,
    int word
  );
  import "DPI-C" function void null_resolve();
  import "DPI-C" function int null_expected_clamps(int step);

  // Events that a case waits for, seen at the falling edge inside their clock
  localparam EVENT_HANDOVER = 0;
  localparam EVENT_FIRST_ESTIMATE = 1;
  localparam EVENT_LAST_ESTIMATE = 2;
  localparam EVENT_FIRST_CODEBOOK = 3;
  localparam EVENT_FIRST_WRITE = 4;
  localparam EVENT_FALLBACK = 5;
  localparam EVENT_LAST_WRITE = 6;
  localparam EVENT_DONE = 7;
  localparam EVENT_CLOCK_700 = 8;

  localparam EVENT_LIMIT = 20000;

  int corner_half;
  int corner_bank;
  bit check_first_read = 1'b0;

  function automatic int set_words();
    return 64 * (LANES < 16 ? LANES : 16);
  endfunction

  function automatic int pair_entry(input int row, input int column);
    return 16 * row - row * (row - 1) / 2 + (column - row);
  endfunction

  function automatic string event_name(input int kind);
    case (kind)
      EVENT_HANDOVER: return "the handover";
      EVENT_FIRST_ESTIMATE: return "the first estimate read";
      EVENT_LAST_ESTIMATE: return "the last estimate read";
      EVENT_FIRST_CODEBOOK: return "the first codebook read";
      EVENT_FIRST_WRITE: return "the first set write";
      EVENT_FALLBACK: return "a fallback pulse";
      EVENT_LAST_WRITE: return "the last set write";
      EVENT_CLOCK_700: return "clock 700 after the handover";
      default: return "set_done";
    endcase
  endfunction

  // True in the current clock when the event is on the ports. The counters
  // hold the clocks before this one, because the checks run at the rising edge.
  function automatic bit event_now(input int kind, input int count = 0);
    case (kind)
      EVENT_FIRST_ESTIMATE: return est_rd_valid && estimate_reads == 0;
      EVENT_LAST_ESTIMATE: return est_rd_valid && estimate_reads == 16 + PAIRS - 1;
      EVENT_FIRST_CODEBOOK: return null_cb_valid;
      EVENT_FIRST_WRITE: return set_wr_valid && writes_seen == 0;
      EVENT_FALLBACK: return event_fallback && fallbacks_seen == count;
      EVENT_LAST_WRITE: return set_wr_valid && writes_seen == set_words() - 1;
      EVENT_DONE: return set_done;
      EVENT_CLOCK_700: return cycle - handover_cycle == 700;
      default: return 1'b0;
    endcase
  endfunction

  // Wait at falling edges until the event is on the ports
  task automatic wait_event(input int kind, input int count = 0);
    longint start;
    start = cycle;
    while (!event_now(kind, count)) begin
      if (cycle - start > EVENT_LIMIT) $fatal(1, "tb_bw_null: %s never came", event_name(kind));
      @(negedge clk);
    end
    $display("tb_bw_null: %s at %0d clocks after the handover", event_name(kind), cycle - handover_cycle);
  endtask

  // Load a round into a random half and bank
  task automatic corner_load(input string name, input int case_seed, input int kind, input int loading,
                             input int mask, input int interferers, input int snapshots);
    corner_half = $urandom % 2;
    corner_bank = $urandom % 2;
    $display("tb_bw_null: round %s, kind %0d, L %0d, mask %h, half %0d, host bank %0d", name, kind, loading, mask,
             corner_half, corner_bank);
    load_round(case_seed, kind, loading, mask, interferers, snapshots, 0, corner_half, corner_bank);
  endtask

  // Pulse set_discard in the current clock
  task automatic discard_now();
    set_discard = 1'b1;
    if (round_open) round_abandoned = 1'b1;
    discard_cycle = cycle;
    @(negedge clk);
    set_discard = 1'b0;
    if (status_solving) fail("status_solving high in the clock after the discard");
  endtask

  // After a discard nothing of the round may come, up to past its set_done
  task automatic expect_abandoned();
    repeat (SOLVE_CLOCKS + 1000) @(negedge clk);
    if (done_seen) fail("set_done after a discard");
    if (status_solving) fail("status_solving high after a discard");
    round_open = 1'b0;
  endtask

  // Wait for set_done within a bound, so a round that was not taken fails without ending the run
  task automatic finish_or_fail(input string name);
    while (!done_seen && cycle - handover_cycle < SOLVE_CLOCKS + 3000) @(negedge clk);
    if (!done_seen) begin
      fail($sformatf("round %s: no set_done %0d clocks after the handover", name, SOLVE_CLOCKS + 3000));
      round_open = 1'b0;
      repeat (SOLVE_CLOCKS) @(negedge clk);
    end else begin
      finish_round(name);
    end
  endtask

  // A discard pulse in the clock of a handover. The discard acted in the
  // clock before, so the round handed over in the pulse's clock is the next
  // round and is solved.
  task automatic discard_at_handover();
    corner_load("discard pulse in the clock of the handover", seed, KIND_WELL, 6, 0, 2, 256);
    @(negedge clk);
    set_discard = 1'b1;
    discard_cycle = cycle;
    hand_over(6, 0, corner_half, corner_bank, 1'b1);
    set_discard = 1'b0;

    // Close the round at once if it was not taken, so that one error stands for it
    if (!status_solving) begin
      $display("tb_bw_null: the round handed over in the clock of the discard pulse was not taken");
      round_open = 1'b0;
      repeat (SOLVE_CLOCKS + 1000) @(negedge clk);
    end else begin
      finish_or_fail("discard pulse in the clock of the handover");
    end
  endtask

  // A discard pulse in the clock of a write or fallback pulse of the set
  task automatic discard_at_event(input string name, input int case_seed, input int kind, input int event_kind,
                                  input int count);
    corner_load(name, case_seed, kind, 6, 0, 1, 256);
    hand_over(6, 0, corner_half, corner_bank);
    wait_event(event_kind, count);
    discard_now();
    expect_abandoned();
  endtask

  // A discard while the data of an estimate read is on its way, and the next
  // round in the clock after the pulse. Its trace must hold its own diagonals.
  task automatic discard_in_trace(input int read, input int offset, input int case_seed);
    string name;
    int half;
    int bank;
    name = $sformatf("after a discard %0d clocks after estimate read %0d", offset, read);
    corner_load("abandoned in the trace reads", case_seed, KIND_WELL, 6, 0, 3, 512);
    half = 1 - corner_half;
    bank = 1 - corner_bank;
    hand_over(6, 0, corner_half, corner_bank);
    while (!(est_rd_valid && estimate_reads == read)) begin
      if (cycle - handover_cycle > 200) $fatal(1, "tb_bw_null: estimate read %0d never came", read);
      @(negedge clk);
    end
    repeat (offset) @(negedge clk);
    $display("tb_bw_null: discard in clock %0d, %0d clocks after the handover and %0d after estimate read %0d", cycle,
             cycle - handover_cycle, offset, read);
    discard_now();

    // Fill only the other half and bank, so a late read of the abandoned round still gets its data
    null_case(case_seed + 1, KIND_WELL, 8, 0, 1, 256, 0, LANES);
    fill_one_round(half, bank);
    hand_over(8, 0, half, bank, 1'b1);
    finish_round(name);
  endtask

  // Copy the round into one half and bank, and leave the others as they are
  task automatic fill_one_round(input int half, input int bank);
    for (int subband = 0; subband < SUBBANDS; subband++) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        estimate_memory[half][pair][subband] = {null_estimate_imag(subband, pair), null_estimate_real(subband, pair)};
      end
      round_exponent[5*subband+:5] = null_estimate_exponent(subband);
    end
    for (int word = 0; word < WORDS; word++) begin
      for (int subband = 0; subband < SUBBANDS; subband++) begin
        codebook[bank][word][32*subband+:32] = null_quiescent(word / 16, word % 16, subband);
      end
    end
  endtask

  // Round R1, and R2 handed over in the clock of R1's set_done with no set
  // waiting, as when R1's set is discarded at once (hold). Then R3 in the
  // clock of R2's set_done with R2's set waiting, which must be dropped.
  task automatic handover_at_done();
    longint first_handover;
    longint first_last_write;
    int expect_done;

    corner_load("R1", seed, KIND_WELL, 6, 0, 2, 256);
    hand_over(6, 0, corner_half, corner_bank);
    first_handover = handover_cycle;
    while (writes_seen != set_words() && cycle - handover_cycle < EVENT_LIMIT) @(negedge clk);
    first_last_write = last_write_cycle;

    // Check R1 before R2's stimulus replaces the reference, because every read of R1 is done
    check_round("R1");
    corner_load("R2, handed over in the clock of R1's set_done", seed + 1, KIND_WELL, 8, 'h0010, 1, 256);
    wait_event(EVENT_DONE);
    hand_over(8, 'h0010, corner_half, corner_bank, 1'b1);
    expect_done = int'(first_last_write - first_handover) + 1;
    if (expect_done < SOLVE_CLOCKS) expect_done = SOLVE_CLOCKS;
    if (previous_open) fail("no set_done of R1 in the clock of R2's handover");
    else if (previous_done_cycle - first_handover != expect_done) begin
      fail($sformatf("R1 set_done %0d clocks after its handover, expected %0d", previous_done_cycle - first_handover,
                     expect_done));
    end
    $display("tb_bw_null: round R1: last write %0d clocks after the handover, set_done at %0d",
             first_last_write - first_handover, previous_done_cycle - first_handover);
    rounds_checked++;

    // R3 in the clock of R2's set_done, with R2's set waiting from that clock
    while (writes_seen != set_words() && cycle - handover_cycle < EVENT_LIMIT) @(negedge clk);
    wait_event(EVENT_DONE);
    $display("tb_bw_null: R3 handed over in the clock of R2's set_done, with a set waiting");
    set_waiting = 1'b1;
    round_valid = 1'b1;
    round_half = !corner_half[0];
    round_mask = 0;
    @(negedge clk);
    round_valid = 1'b0;
    finish_or_fail("R2, handed over in the clock of R1's set_done");
    repeat (200) @(negedge clk);
    if (status_solving) fail("R3 taken with a set waiting");
    set_waiting = 1'b0;

    run_round("after the handovers", seed + 2, KIND_WELL, 6, 0, 2, 256, 0);
  endtask

  // A round of N = 1,024 with m = 0 completes eight periods after the one handed over. Take the
  // round_ready that bw_cov would see in that clock, count the round as dropped when it is low,
  // and hand it over all the same, so that the busy solver must ignore it.
  task automatic offer_next_round();
    if (next_round_clocks == 0) return;
    fork
      begin
        while (cycle < handover_cycle + next_round_clocks) @(negedge clk);
        if (round_ready) begin
          fail($sformatf("round_ready high %0d clocks after the handover, so the next round is not dropped",
                         next_round_clocks));
        end else begin
          rounds_dropped++;
          $display("tb_bw_null: next round completes %0d clocks after the handover with the solver busy, dropped",
                   next_round_clocks);
        end
        round_valid = 1'b1;
        round_half = !corner_half[0];
        round_mask = 0;
        @(negedge clk);
        round_valid = 1'b0;
      end
    join_none
  endtask

  // Codebook port taken in a window of every period, at a phase from the handover
  task automatic port_round(input string name, input int case_seed, input int window, input int busy,
                            input int phase);
    corner_load(name, case_seed, KIND_WELL, 6, 0, 2, 256);
    @(negedge clk);
    stall_window = window;
    stall_busy = busy;
    stall_origin = cycle + phase;
    hand_over(6, 0, corner_half, corner_bank, 1'b1);
    offer_next_round();
    finish_round(name);
    stall_window = 0;
  endtask

  // Steady loads of N = 1,024 up to a clock of the solve, then a burst of slips:
  // eight loads back to back, then one load in every 290 clocks, or the steady
  // loads again
  task automatic storm_round(input string name, input int case_seed, input int start, input bit steady_after = 0);
    corner_load(name, case_seed, KIND_WELL, 6, 0, 2, 256);
    @(negedge clk);
    stall_window = 1024;
    stall_busy = 256;
    stall_origin = cycle + 497;
    hand_over(6, 0, corner_half, corner_bank, 1'b1);
    offer_next_round();
    fork
      begin
        repeat (start) @(negedge clk);
        stall_window = 1 << 30;
        stall_busy = 2048;
        stall_origin = cycle;
        repeat (2048) @(negedge clk);
        stall_window = steady_after ? 1024 : 290;
        stall_busy = 256;
        stall_origin = cycle;
      end
    join_none
    finish_round(name);
    stall_window = 0;
  endtask

  // Every fallback reason, a direction with zero weights and one with its
  // only weight on a masked element
  task automatic fallback_round(input string name, input int case_seed, input int loading, input int mask);
    int unmasked[$];
    int level;

    $display("tb_bw_null: round %s, L %0d, mask %h", name, loading, mask);
    corner_half = $urandom % 2;
    corner_bank = $urandom % 2;
    null_case(case_seed, KIND_PAIR, loading, mask, 0, 0, 0, LANES);

    // Subband 0 all zero, subband 1 with a negative trace
    for (int element = 0; element < 16; element++) begin
      null_edit_estimate(0, pair_entry(element, element), 0, 0);
      null_edit_estimate(1, pair_entry(element, element), -1000, 0);
    end
    null_edit_estimate(0, pair_entry(0, 1), 0, 0);
    null_edit_estimate(1, pair_entry(0, 1), 0, 0);

    // Subband 2 with a positive trace and a negative first pivot
    null_edit_estimate(2, pair_entry(0, 0), -1000, 0);

    // Subbands 3 and 4 with pairs above their diagonals, so pivots 7 and 15 go negative
    null_edit_estimate(3, pair_entry(6, 7), 2500, 0);
    null_edit_estimate(4, pair_entry(14, 15), 0, 2500);

    // Subband 5 with a zero trace from diagonals of both signs
    for (int element = 0; element < LANES && element < 16; element++) begin
      if (!mask[element]) unmasked.push_back(element);
    end
    for (int index = 0; index < unmasked.size(); index++) begin
      if (index < unmasked.size() / 2) level = 1000;
      else if (index < 2 * (unmasked.size() / 2)) level = -1000;
      else level = 0;
      null_edit_estimate(5, pair_entry(unmasked[index], unmasked[index]), level, 0);
    end

    // Subband 6: direction 5 has zero weights, direction 9 weights only on element 8
    for (int element = 0; element < 16; element++) begin
      null_edit_quiescent(5, element, 6, 0);
      if (element != 8) null_edit_quiescent(9, element, 6, 0);
    end
    null_resolve();

    // The stimulus must give exactly these fallbacks, or the case tests less than it says
    for (int subband = 0; subband < SUBBANDS; subband++) begin
      if (null_expected_fallback(subband) != (subband <= 5)) begin
        fail($sformatf("stimulus: reference fallback of subband %0d is %0d", subband, null_expected_fallback(subband)));
      end
    end
    for (int element = 0; element < 16; element++) begin
      if (null_expected(5, element, 6) != 0) fail("stimulus: direction 5 of subband 6 is not zero");
      if (element != 8 && null_expected(9, element, 6) != 0) fail("stimulus: direction 9 of subband 6 is not zero");
    end
    fill_memories(corner_half, corner_bank);
    hand_over(loading, mask, corner_half, corner_bank);
    finish_round(name);
  endtask

  // Diagonals of the loading round, by pattern. Pattern 7 keeps the stimulus estimate.
  localparam LOADING_PATTERNS = 7;
  localparam longint LOAD_LIMIT = 8388607;

  function automatic longint loading_diagonal(input int pattern, input int element);
    case (pattern)
      0: return element == 0 ? 16252911 : -524287;
      1: return element == 15 ? 16252911 : -524287;
      2: return element == 7 ? 8126448 : -262143;
      3: begin
        case (element)
          0: return 8192000;
          1: return 8191999;
          2: return -6619135;
          3: return -6619136;
          default: return 0;
        endcase
      end
      4: begin
        case (element)
          0: return 2147483647;
          1, 2: return -1076141823;
          default: return 600000;
        endcase
      end
      5: begin
        case (element)
          0: return 2147483647;
          1: return -1610612735;
          default: return 0;
        endcase
      end
      default: begin
        case (element)
          0: return 3932160;
          1: return 524287;
          2: return -262143;
          3: return -1;
          default: return 0;
        endcase
      end
    endcase
  endfunction

  function automatic longint round_shift(input longint value, input int shift);
    if (shift <= 0) return value <<< -shift;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint limit_24(input longint value);
    if (value > LOAD_LIMIT) return LOAD_LIMIT;
    if (value < -LOAD_LIMIT - 1) return -LOAD_LIMIT - 1;
    return value;
  endfunction

  // Compute the loaded diagonal of a subband before its clamp, as the specification
  // normalizes and loads it
  task automatic loaded_diagonal(input int subband, input int loading, output longint loaded[16]);
    longint trace;
    longint normalized[16];
    longint normalized_trace;
    longint delta;
    int exponent;
    trace = 0;
    for (int element = 0; element < 16; element++) trace += null_estimate_real(subband, pair_entry(element, element));
    exponent = -22;
    for (int position = 0; position < 40; position++) if (trace >>> position != 0) exponent = position - 21;
    normalized_trace = 0;
    for (int element = 0; element < 16; element++) begin
      normalized[element] = limit_24(round_shift(null_estimate_real(subband, pair_entry(element, element)), exponent));
      normalized_trace += normalized[element];
    end
    delta = round_shift(normalized_trace, 4 + loading);
    for (int element = 0; element < 16; element++) loaded[element] = normalized[element] + delta;
  endtask

  // Loaded diagonals at and beyond both limits, and at the largest value that a subband
  // without fallback can reach at L = 0, which is 7 below the upper limit
  task automatic loading_round(input string name, input int case_seed, input int rotation);
    int pattern;
    longint loaded[16];
    longint top;
    longint bottom;
    int above;
    int at_top;
    int below;
    int at_bottom;
    int positive;
    bit want_fallback;

    corner_half = $urandom % 2;
    corner_bank = $urandom % 2;
    $display("tb_bw_null: round %s, L 0, half %0d, host bank %0d", name, corner_half, corner_bank);
    null_case(case_seed, KIND_WELL, 0, 0, 2, 256, 0, LANES);

    // Set the diagonals, with a random imaginary part that the solver ignores
    for (int subband = 0; subband < SUBBANDS; subband++) begin
      pattern = (subband + rotation) % SUBBANDS;
      if (pattern == LOADING_PATTERNS) continue;
      for (int row = 0; row < 16; row++) begin
        for (int column = row; column < 16; column++) begin
          if (row == column) null_edit_estimate(subband, pair_entry(row, column), int'(loading_diagonal(pattern, row)), $urandom);
          else null_edit_estimate(subband, pair_entry(row, column), 0, 0);
        end
      end
    end
    null_resolve();

    // Check that the stimulus reaches what each pattern is for
    for (int subband = 0; subband < SUBBANDS; subband++) begin
      pattern = (subband + rotation) % SUBBANDS;
      loaded_diagonal(subband, 0, loaded);
      top = loaded[0];
      bottom = loaded[0];
      above = 0;
      at_top = 0;
      below = 0;
      at_bottom = 0;
      positive = 0;
      foreach (loaded[element]) begin
        if (loaded[element] > 0) positive++;
        if (loaded[element] > top) top = loaded[element];
        if (loaded[element] < bottom) bottom = loaded[element];
        if (loaded[element] > LOAD_LIMIT) above++;
        if (loaded[element] == LOAD_LIMIT) at_top++;
        if (loaded[element] < -LOAD_LIMIT - 1) below++;
        if (loaded[element] == -LOAD_LIMIT - 1) at_bottom++;
      end
      $display("tb_bw_null: subband %0d, pattern %0d: loaded diagonal %0d to %0d, %0d above and %0d at the upper limit, %0d below and %0d at the lower limit, reference fallback %0d",
               subband, pattern, bottom, top, above, at_top, below, at_bottom, null_expected_fallback(subband));
      want_fallback = pattern >= 3 && pattern <= 5;
      if (pattern != LOADING_PATTERNS && null_expected_fallback(subband) != want_fallback)
        fail($sformatf("stimulus: reference fallback of subband %0d is %0d", subband, null_expected_fallback(subband)));
      case (pattern)
        0, 1: if (top != LOAD_LIMIT - 7 || bottom != 1) fail($sformatf("stimulus: subband %0d loaded to %0d", subband, top));
        2: if (top != LOAD_LIMIT - 15 || bottom != 1) fail($sformatf("stimulus: subband %0d loaded to %0d", subband, top));
        3: if (above != 1 || at_top != 1) fail($sformatf("stimulus: subband %0d misses the upper limit", subband));
        4: if (below != 2 || positive != 14) fail($sformatf("stimulus: subband %0d misses the lower limit", subband));
        5: if (above != 1 || top != LOAD_LIMIT + 131072) fail($sformatf("stimulus: subband %0d loaded to %0d", subband, top));
        6: if (top != 4194304 || bottom != 1) fail($sformatf("stimulus: subband %0d loaded to %0d", subband, top));
        default: ;
      endcase
    end
    $display("tb_bw_null: round %s: reference clamps %0d normalization and loading, %0d factor, %0d forward, %0d backward, %0d subbands clamped",
             name, null_expected_clamps(0), null_expected_clamps(1), null_expected_clamps(2), null_expected_clamps(3),
             null_expected_clamped());

    fill_memories(corner_half, corner_bank);
    hand_over(0, 0, corner_half, corner_bank);
    finish_round(name);
  endtask

  // Diagonals of the trace round by subband, for the largest and smallest traces and carries
  // across the low bits. Subbands 5 to 7 keep the stimulus estimate.
  function automatic longint trace_diagonal(input int subband, input int element);
    case (subband)
      0: return 2147483647;
      1: return -2147483648;
      2: return 262143;
      3: return element % 2 ? -1 : 2147483647;
      default: return 16384;
    endcase
  endfunction

  // Traces at the limits of their 36 bits and across the carries of their low bits
  task automatic trace_round(input string name, input int case_seed);
    longint expected_trace[5] = '{34359738352, -34359738368, 4194288, 17179869168, 262144};
    longint trace;

    corner_half = $urandom % 2;
    corner_bank = $urandom % 2;
    $display("tb_bw_null: round %s, L 4, half %0d, host bank %0d", name, corner_half, corner_bank);
    null_case(case_seed, KIND_WELL, 4, 0, 2, 256, 0, LANES);
    for (int subband = 0; subband < 5; subband++) begin
      for (int row = 0; row < 16; row++) begin
        for (int column = row; column < 16; column++) begin
          if (row == column) null_edit_estimate(subband, pair_entry(row, column), int'(trace_diagonal(subband, row)), $urandom);
          else null_edit_estimate(subband, pair_entry(row, column), 0, 0);
        end
      end
    end
    null_resolve();

    // Check the traces and that only the negative one falls back
    for (int subband = 0; subband < 5; subband++) begin
      trace = 0;
      for (int element = 0; element < 16; element++) trace += null_estimate_real(subband, pair_entry(element, element));
      $display("tb_bw_null: subband %0d: trace %0d, reference fallback %0d", subband, trace,
               null_expected_fallback(subband));
      if (trace != expected_trace[subband]) fail($sformatf("stimulus: trace of subband %0d is %0d", subband, trace));
      if (null_expected_fallback(subband) != (subband == 1))
        fail($sformatf("stimulus: reference fallback of subband %0d is %0d", subband, null_expected_fallback(subband)));
    end

    fill_memories(corner_half, corner_bank);
    hand_over(4, 0, corner_half, corner_bank);
    finish_round(name);
  endtask

  // Reset in the clock of an event of a round, then a round in the first clock after it
  task automatic reset_at(input int event_kind, input int case_seed);
    int kind;
    kind = event_kind == EVENT_FALLBACK ? KIND_ZERO : KIND_WELL;
    corner_load($sformatf("reset in the clock of %s", event_name(event_kind)), case_seed, kind, 6, 0, 2, 256);
    if (event_kind == EVENT_HANDOVER) begin
      @(negedge clk);
      handover_cycle = cycle;
      $display("tb_bw_null: reset in the clock of the handover");
      rst = 1'b1;
      in_reset = 1'b1;
      round_valid = 1'b1;
      round_half = corner_half[0];
      round_mask = 0;
      cfg_load = 6;
      cfg_bank = corner_bank[0];
      @(negedge clk);
      round_valid = 1'b0;
      apply_reset(2, 1'b1);
    end else begin
      hand_over(6, 0, corner_half, corner_bank);
      wait_event(event_kind);
      apply_reset(3, 1'b1);
    end

    corner_load($sformatf("first clock after the reset in the clock of %s", event_name(event_kind)), case_seed + 1,
                KIND_WELL, 8, 'h0004, 1, 256);
    hand_over(8, 'h0004, corner_half, corner_bank, 1'b1);
    finish_round($sformatf("first clock after the reset in the clock of %s", event_name(event_kind)));
  endtask

  // A discard pulse and the next handover in one clock while a solve runs.
  // Round B goes to the other half and bank, so reads of round A that are
  // still on their way get A's data.
  task automatic discard_handover_solving(input string name, input int case_seed, input int after);
    int half;
    int bank;
    corner_load($sformatf("abandoned %0d clocks after its handover", after), case_seed, KIND_WELL, 6, 0, 2, 256);
    half = 1 - corner_half;
    bank = 1 - corner_bank;
    hand_over(6, 0, corner_half, corner_bank);
    repeat (after - 1) @(negedge clk);
    if (!status_solving) fail("no solve running before the discard pulse");

    // Pulse and handover in this clock
    null_case(case_seed + 1, KIND_WELL, 8, 'h0020, 2, 256, 0, LANES);
    fill_one_round(half, bank);
    $display("tb_bw_null: discard pulse and handover in clock %0d, %0d clocks after the handover of the solve",
             cycle, cycle - handover_cycle);
    set_discard = 1'b1;
    round_abandoned = 1'b1;
    discard_cycle = cycle;
    hand_over(8, 'h0020, half, bank, 1'b1);
    set_discard = 1'b0;
    finish_or_fail(name);
  endtask

  // Round A with pivot p of every subband started, a discard pulse some
  // clocks after that start, and round B in the clock after the pulse or in
  // the clock of the pulse. The pivot monitor shows whether the pulse came
  // while the pivot was in flight.
  task automatic discard_in_pivot(input string name, input int case_seed, input int kind, input int loading,
                                  input int pivot, input int offset, input bit same_clock);
    int half;
    int bank;
    int base;
    int age;
    bit in_flight;
    corner_load(name, case_seed, kind, loading, 0, 1, 1);

    // Pivot 7 of every subband negative in round A
    if (kind == KIND_PAIR) begin
      for (int subband = 0; subband < SUBBANDS; subband++) null_edit_estimate(subband, pair_entry(6, 7), 2500, 0);
      null_resolve();
      if (null_expected_fallbacks() != SUBBANDS) fail("stimulus: pivot 7 does not fail in every subband");
      fill_memories(corner_half, corner_bank);
    end
    half = 1 - corner_half;
    bank = 1 - corner_bank;
    base = tb_bw_null_pivot_pkg::start_clocks;
    hand_over(loading, 0, corner_half, corner_bank);

    // Wait for the start of pivot p, then for the pulse's clock
    while (tb_bw_null_pivot_pkg::start_clocks - base < pivot + 1) begin
      if (cycle - handover_cycle > EVENT_LIMIT) $fatal(1, "tb_bw_null: pivot %0d never started", pivot);
      @(negedge clk);
    end
    repeat (offset - 1) @(negedge clk);
    age = int'(cycle - tb_bw_null_pivot_pkg::last_start);
    in_flight = tb_bw_null_pivot_pkg::pending > 0 && age < tb_bw_null_pivot_pkg::latency;
    $display("tb_bw_null: discard pulse %0d clocks after the start of pivot %0d (latency %0d), %0d engines in flight",
             age, pivot, tb_bw_null_pivot_pkg::latency, in_flight ? tb_bw_null_pivot_pkg::pending : 0);
    if (tb_bw_null_pivot_pkg::latency == 0) fail("pivot latency not yet seen");
    if (offset < tb_bw_null_pivot_pkg::latency && !in_flight) fail("pivot not in flight at the discard pulse");
    if (offset >= tb_bw_null_pivot_pkg::latency && in_flight) fail("pivot still in flight at its result clock");

    // Round B from the other half and bank, with no fallback and small pivots
    null_case(case_seed + 1, KIND_WELL, 6, 0, 2, 256, 0, LANES);
    fill_one_round(half, bank);
    set_discard = 1'b1;
    round_abandoned = 1'b1;
    discard_cycle = cycle;
    if (same_clock) begin
      hand_over(6, 0, half, bank, 1'b1);
      set_discard = 1'b0;
    end else begin
      @(negedge clk);
      set_discard = 1'b0;
      hand_over(6, 0, half, bank, 1'b1);
    end
    finish_or_fail($sformatf("after a discard %0d clocks after the start of pivot %0d", offset, pivot));
  endtask

  // Round with the clamps, fallbacks and directions that the stimulus was
  // built to reach, each checked against the reference before it runs
  task automatic clamp_round(input string name, input int case_seed, input int kind, input int loading,
                             input int interferers, input int snapshots, input int factor, input int forward,
                             input int backward, input int nonpositive, input int fallbacks);
    corner_load(name, case_seed, kind, loading, 0, interferers, snapshots);
    if ((null_expected_clamps(0) > 0 && null_expected_clamps(1) > 0) != (factor != 0)) begin
      fail("stimulus: normalization and factor clamps not as intended");
    end
    if ((null_expected_clamps(2) > 0) != (forward != 0)) fail("stimulus: forward clamps not as intended");
    if ((null_expected_clamps(3) > 0) != (backward != 0)) fail("stimulus: backward clamps not as intended");
    if ((null_expected_nonpositive() > 0) != (nonpositive != 0)) fail("stimulus: w^H u not as intended");
    if (null_expected_fallbacks() != fallbacks) fail("stimulus: fallbacks not as intended");
    hand_over(loading, 0, corner_half, corner_bank);
    finish_round(name);
    $display("tb_bw_null: round %s: reference clamps %0d normalization, %0d factor, %0d forward, %0d backward, %0d directions not positive",
             name, null_expected_clamps(0), null_expected_clamps(1), null_expected_clamps(2), null_expected_clamps(3),
             null_expected_nonpositive());
  endtask

  // Cases of this file
  task automatic run_corner_test(output bit found);
    found = 1'b1;
    case (test)
      "discard_handover": begin
        discard_at_handover();
        run_round("after the discard", seed + 1, KIND_WELL, 6, 0, 2, 256, 0);
      end
      "discard_last_write": begin
        discard_at_event("discard in the clock of the last write", seed, KIND_WELL, EVENT_LAST_WRITE, 0);
        run_round("after the discard", seed + 1, KIND_WELL, 6, 0, 2, 256, 0);
      end
      "discard_fallback": begin
        discard_at_event("discard in the clock of the first fallback pulse", seed, KIND_ZERO, EVENT_FALLBACK, 0);
        discard_at_event("discard in the clock of the third fallback pulse", seed + 1, KIND_ZERO, EVENT_FALLBACK, 2);
        run_round("after the discards", seed + 2, KIND_ZERO, 6, 0, 1, 256, 0);
      end
      "handover_done": handover_at_done();
      "discard_trace": begin
        discard_in_trace(7, 1, seed);
        discard_in_trace(7, 3, seed + 10);
        for (int offset = 2; offset <= 5; offset++) discard_in_trace(15, offset, seed + 20 + 10 * offset);
      end
      "port_phase": begin
        // The period loads of N = 1,024 take 256 clocks in every 1,024. A sweep of the phase found the
        // longest solve with the loads starting 497 clocks after the handover.
        int phases[8] = '{0, 128, 256, 384, 497, 640, 768, 896};
        check_solve_target = 1'b1;
        foreach (phases[index]) begin
          port_round($sformatf("port taken 256 of 1,024 clocks from %0d after the handover", phases[index]),
                     seed + index, 1024, 256, phases[index]);
        end
      end
      "port_storm": begin
        // Loads back to back after slips, each round held to the schedule of the specification. Sweeps
        // of the start of the slips in steps of 500 clocks found the longest solves from 1,500 clocks,
        // and from 5,500 clocks when the steady loads follow the eight. Every one of these solves
        // outlasts a round at N = 1,024 with m = 0, so the round that completes meanwhile is dropped.
        check_schedule = 1'b1;
        next_round_clocks = 8192;
        port_round("port taken 512 of 1,024 clocks", seed, 1024, 512, 0);
        port_round("port taken 768 of 1,024 clocks", seed + 1, 1024, 768, 0);
        port_round("port taken 256 of 290 clocks", seed + 2, 290, 256, 0);
        storm_round("slips from the handover", seed + 3, 0);
        storm_round("slips from 1,500 clocks after the handover", seed + 4, 1500);
        storm_round("eight slips from 5,500 clocks after the handover", seed + 5, 5500, 1'b1);
        next_round_clocks = 0;
        $display("tb_bw_null: %0d rounds dropped while the solver was busy", rounds_dropped);
        if (rounds_dropped != 6) fail($sformatf("%0d rounds dropped, expected 6", rounds_dropped));

        // The next round after the storm is taken and solved
        run_round("after the storm", seed + 6, KIND_WELL, 6, 0, 2, 256, 0);
      end
      "accuracy_strong": begin
        // The same three interferers at every L, so that only the loading changes
        for (int loading = 10; loading <= 15; loading++) begin
          run_round($sformatf("accuracy, three interferers, L=%0d", loading), seed, KIND_WELL, loading, 0, 3, 512, 0);
        end
      end
      "accuracy_rank2": begin
        for (int loading = 10; loading <= 15; loading++) begin
          run_round($sformatf("accuracy, rank 2 without noise, L=%0d", loading), seed, KIND_ILL, loading, 0, 2, 8, 0);
        end
      end
      "reset_early": begin
        reset_at(EVENT_HANDOVER, seed);
        reset_at(EVENT_FIRST_ESTIMATE, seed + 2);
        reset_at(EVENT_LAST_ESTIMATE, seed + 4);
        reset_at(EVENT_FIRST_CODEBOOK, seed + 6);
        reset_at(EVENT_CLOCK_700, seed + 8);

        // A discard pulse in the first clock after a reset, and a round in the clock after it
        apply_reset(3);
        discard_now();
        corner_load("after a discard pulse in the first clock after reset", seed + 10, KIND_WELL, 6, 0, 2, 256);
        hand_over(6, 0, corner_half, corner_bank, 1'b1);
        finish_round("after a discard pulse in the first clock after reset");
      end
      "reset_late": begin
        reset_at(EVENT_FIRST_WRITE, seed);
        reset_at(EVENT_FALLBACK, seed + 2);
        reset_at(EVENT_LAST_WRITE, seed + 4);
        reset_at(EVENT_DONE, seed + 6);
      end
      "fallback_reasons": begin
        fallback_round("every fallback reason, L=0", seed, 0, 0);
        fallback_round("every fallback reason, L=15, lane 8 masked", seed + 1, 15, 'h0100);
      end
      "singular": begin
        run_round("rank 1 without noise, L=0", seed, KIND_ILL, 0, 0, 1, 1, 0);
        run_round("rank 2 from two bins, L=0", seed + 1, KIND_ILL, 0, 0, 2, 2, 0);
        run_round("three subbands zero, L=0", seed + 2, KIND_ZERO, 0, 0, 1, 256, 0);
      end
      "busy_long": begin
        corner_load("set bank busy for 1,200 clocks from the first write", seed, KIND_WELL, 6, 0, 2, 256);
        hand_over(6, 0, corner_half, corner_bank);
        wait_event(EVENT_FIRST_WRITE);
        set_bank_busy[expect_set_bank] = 1'b1;
        repeat (1200) @(negedge clk);
        set_bank_busy = 2'b00;
        finish_round("set bank busy for 1,200 clocks from the first write");

        // The applied set is released during the solve, and the set stays in the bank chosen at the handover
        set_applied_valid = 1'b1;
        set_applied_bank = 1'b1;
        set_bank_busy = 2'b10;
        corner_load("applied set released during the solve", seed + 1, KIND_WELL, 6, 0, 2, 256);
        hand_over(6, 0, corner_half, corner_bank);
        repeat (3000) @(negedge clk);
        set_applied_valid = 1'b0;
        set_bank_busy = 2'b00;
        finish_round("applied set released during the solve");
      end
      "first_read": begin
        check_first_read = 1'b1;
        run_round("first read, no lane masked", seed, KIND_WELL, 6, 0, 2, 256, 0);
        run_round("first read, element 0 masked", seed + 1, KIND_WELL, 6, 'h0001, 2, 256, 0);
        run_round("first read, elements 0 to 2 masked", seed + 2, KIND_WELL, 6, 'h0007, 2, 256, 0);
        run_round("first read, elements 0 to 7 and 12 masked", seed + 3, KIND_WELL, 6, 'h10ff, 2, 256, 0);
      end
      "discard_handover_solving": begin
        // During the estimate reads, the factorization, the substitutions and the writes
        int points[4] = '{40, 700, 3000, 6300};
        foreach (points[index]) begin
          discard_handover_solving($sformatf("handed over with a discard pulse %0d clocks into a solve", points[index]),
                                   seed + 2 * index, points[index]);
        end
      end
      "discard_pivot": begin
        int latency;
        run_round("pivot latency", seed, KIND_WELL, 6, 0, 2, 256, 0);
        latency = tb_bw_null_pivot_pkg::latency;

        // A failing pivot 7 abandoned in flight, then the next round after the pulse or with it
        discard_in_pivot("pivot 7 fails", seed + 10, KIND_PAIR, 4, 7, 1, 1'b0);
        discard_in_pivot("pivot 7 fails", seed + 12, KIND_PAIR, 4, 7, latency / 2, 1'b0);
        discard_in_pivot("pivot 7 fails", seed + 14, KIND_PAIR, 4, 7, latency - 1, 1'b0);
        discard_in_pivot("pivot 7 fails", seed + 16, KIND_PAIR, 4, 7, latency, 1'b0);
        discard_in_pivot("pivot 7 fails", seed + 18, KIND_PAIR, 4, 7, latency - 1, 1'b1);

        // Large pivot exponents of a rank-1 estimate at L = 15, abandoned in flight
        discard_in_pivot("rank 1, L=15", seed + 20, KIND_ILL, 15, 1, latency - 1, 1'b0);
        discard_in_pivot("rank 1, L=15", seed + 22, KIND_ILL, 15, 15, latency - 1, 1'b0);
        discard_in_pivot("rank 1, L=15", seed + 24, KIND_ILL, 15, 15, latency / 2, 1'b1);
      end
      "clamps": begin
        // Powers of the second difference along the array, with sine-pattern weights
        clamp_round("banded, order 2, L=12", seed, KIND_BANDED, 12, 2, 0, 0, 0, 1, 0, 0);
        clamp_round("banded, order 3, L=15", seed, KIND_BANDED, 15, 3, 0, 0, 1, 1, 0, 0);
        clamp_round("banded, order 4, L=15", seed, KIND_BANDED, 15, 4, 0, 0, 1, 1, 1, 0);
        clamp_round("banded, order 4, L=12", seed, KIND_BANDED, 12, 4, 0, 0, 0, 1, 1, 0);

        // A random round that clamps in the back substitution
        clamp_round("random, L=15", 15, KIND_RANDOM, 15, 2, 256, 0, 0, 1, 0, 0);

        // Normalization and factor clamps, which only an indefinite estimate reaches, in subbands that
        // fall back and so count none
        clamp_round("indefinite, L=15", seed, KIND_INDEFINITE, 15, 0, 0, 1, 0, 0, 0, SUBBANDS);
      end
      "loading": begin
        // The same patterns on other subbands, so each pattern reaches a different engine
        if (LANES != 16) fail("the loading case needs the 16-element build");
        loading_round("loaded diagonals at the limits", seed, 0);
        loading_round("loaded diagonals at the limits, subbands rotated", seed + 1, 4);
        trace_round("traces at their limits", seed + 2);
      end
      "schedule": begin
        // The codebook port free, taken one clock in four, at random in a quarter of the clocks and
        // in bursts, and lane masks that skip steps
        check_schedule = 1'b1;
        stall_percent = 0;
        run_round("schedule, port free", seed, KIND_WELL, 6, 0, 2, 256, 0);
        stall_percent = 25;
        run_round("schedule, port taken at random", seed + 1, KIND_WELL, 6, 'h0001, 2, 256, 0);
        stall_percent = 0;
        stall_period = 4;
        run_round("schedule, port taken one clock in four", seed + 2, KIND_WELL, 6, 'h10ff, 2, 256, 0);
        stall_period = 0;
        stall_burst = 256;
        run_round("schedule, port taken 256 clocks in every 1,024", seed + 3, KIND_WELL, 6, 'h8421, 2, 256, 0);
        stall_burst = 0;
        stall_percent = 25;
      end
      "masks_low", "masks_high": begin
        for (int pattern = test == "masks_low" ? 0 : 8; pattern < (test == "masks_low" ? 8 : 16); pattern++) begin
          run_round($sformatf("lane mask %b", pattern[3:0]), seed * 100 + pattern, KIND_WELL, (5 * pattern) % 16,
                    pattern, 1 + pattern % 3, 256, 0);
        end
      end
      default: found = 1'b0;
    endcase
  endtask

  // Order of the reads and writes of a round, from the handover on
  longint order_handover = -1;
  int next_diagonal;
  int next_pair;
  int next_word;
  int next_write;
  bit [15:0] diagonals_read;
  bit codebook_requested;

  // Next codebook word of the round, or WORDS when none is left
  function automatic int next_unmasked(input int word);
    while (word < WORDS && masked_element(word % 16)) word++;
    return word;
  endfunction

  always @(posedge clk) begin
    if (!in_reset && round_open && !round_abandoned && !(cycle == discard_cycle && cycle == handover_cycle)) begin
      if (order_handover != handover_cycle) begin
        order_handover = handover_cycle;
        next_diagonal = 0;
        next_pair = 0;
        next_word = next_unmasked(0);
        next_write = 0;
        diagonals_read = 0;
        codebook_requested = 1'b0;
      end

      // The first codebook read is requested two clocks after the handover, one
      // clock later for each masked element below the lowest active one
      if (null_cb_valid && !codebook_requested) begin
        codebook_requested = 1'b1;
        $display("tb_bw_null: first codebook read requested %0d clocks after the handover, expected %0d",
                 cycle - handover_cycle, 2 + next_unmasked(0));
        if (check_first_read && cycle - handover_cycle != 2 + next_unmasked(0)) begin
          fail($sformatf("first codebook read requested %0d clocks after the handover, expected %0d",
                         cycle - handover_cycle, 2 + next_unmasked(0)));
        end
      end

      // The 16 diagonal pairs first, then every pair in pair order
      if (est_rd_valid && est_rd_pair < PAIRS) begin
        if (next_diagonal < 16) begin
          int element;
          element = -1;
          for (int index = 0; index < 16; index++) if (pair_entry(index, index) == est_rd_pair) element = index;
          if (element < 0 || diagonals_read[element]) begin
            fail($sformatf("estimate read %0d is pair %0d, expected a diagonal pair not yet read", next_diagonal,
                           est_rd_pair));
          end else begin
            diagonals_read[element] = 1'b1;
          end
          next_diagonal++;
        end else begin
          if (est_rd_pair != next_pair) begin
            fail($sformatf("estimate read of pair %0d, expected pair %0d", est_rd_pair, next_pair));
          end
          next_pair++;
        end
      end

      // Codebook words in direction and element order, without the masked ones
      if (null_cb_valid && null_cb_ready) begin
        if (null_cb_addr != next_word) begin
          fail($sformatf("codebook read of word %0d, expected word %0d", null_cb_addr, next_word));
        end
        next_word = next_unmasked(int'(null_cb_addr) + 1);
      end

      // Set writes in direction and element order over the elements of the build
      if (set_wr_valid && cycle != discard_cycle) begin
        if (set_wr_addr != next_write) begin
          fail($sformatf("set write of word %0d, expected word %0d", set_wr_addr, next_write));
        end
        next_write = int'(set_wr_addr) + 1;
        while (next_write % 16 >= LANES) next_write++;
      end
    end
  end
