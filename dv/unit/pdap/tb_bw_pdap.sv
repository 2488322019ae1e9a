// PDAP testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_pdap;

  import bw_pdap_model_pkg::*;

  parameter SLOTS = 4;
  parameter SEED = 1;
  parameter BUDGET = 0;

  localparam DEPTH = 8;
  localparam CFG_W = `BW_CFG_W;
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam int DRAIN_START_LIMIT = 10;
  localparam int EMPTY_DRAIN_LIMIT = 10;

  logic                   clk = 1'b0;
  logic                   rst;
  logic [           15:0] cfg_epoch_len;
  logic                   cmd_epoch_end;
  logic [DEPTH*CFG_W-1:0] table_cfg;
  logic [   DEPTH*64-1:0] table_timestamp;
  logic [   DEPTH*32-1:0] table_period;
  logic [      DEPTH-1:0] table_invalid;
  logic                   s_valid;
  logic                   s_sop;
  logic [            2:0] s_tag;
  logic [            9:0] s_index;
  logic [   SLOTS*32-1:0] s_data;
  logic                   s_done_valid;
  logic [            2:0] s_done_tag;
  logic                   s_done_complete;
  logic                   class_valid;
  logic [            2:0] class_tag;
  logic                   class_paused;
  logic                   release_valid;
  logic [            2:0] release_tag;
  logic                   m_drain_valid;
  logic                   m_drain_ready;
  logic                   m_drain_first;
  logic                   m_drain_last;
  logic [          255:0] m_drain_data;
  logic [           31:0] epoch_count;
  logic                   draining;
  logic [           31:0] saturation_count;
  logic                   event_drained;

  always #1 clk = ~clk;

  bw_pdap #(
      .SLOTS(SLOTS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .cfg_epoch_len   (cfg_epoch_len),
      .cmd_epoch_end   (cmd_epoch_end),
      .table_cfg       (table_cfg),
      .table_timestamp (table_timestamp),
      .table_period    (table_period),
      .table_invalid   (table_invalid),
      .s_valid         (s_valid),
      .s_sop           (s_sop),
      .s_tag           (s_tag),
      .s_index         (s_index),
      .s_data          (s_data),
      .s_done_valid    (s_done_valid),
      .s_done_tag      (s_done_tag),
      .s_done_complete (s_done_complete),
      .class_valid     (class_valid),
      .class_tag       (class_tag),
      .class_paused    (class_paused),
      .release_valid   (release_valid),
      .release_tag     (release_tag),
      .m_drain_valid   (m_drain_valid),
      .m_drain_ready   (m_drain_ready),
      .m_drain_first   (m_drain_first),
      .m_drain_last    (m_drain_last),
      .m_drain_data    (m_drain_data),
      .epoch_count     (epoch_count),
      .draining        (draining),
      .saturation_count(saturation_count),
      .event_drained   (event_drained)
  );

  // Period table contents
  bit              invalid              [DEPTH];
  bit              slot_enable          [DEPTH] [SLOTS];
  int              slot_hi              [DEPTH] [SLOTS];
  int unsigned     period_number        [DEPTH];
  longint unsigned stamp                [DEPTH];

  pdap_model       model;
  int unsigned     window               [    ]  [ BINS];
  int              next_tag;
  int unsigned     next_period;
  longint          cycle;
  int              errors;
  int              beats_seen;
  int              ready_percent;

  // Expectations for the next clock
  bit              expect_class;
  int              expect_class_tag;
  bit              expect_class_paused;
  bit              expect_release;
  int              expect_release_tag;
  bit              expect_draining_rise;
  longint          fall_at;
  bit              empty_drain_pending;
  int unsigned     epochs_done;
  bit              accepted_now;
  longint          decision_cycle;
  longint          window_end_cycle;
  longint          first_beat_cycle;
  longint          last_beat_cycle;
  int              idle_in_drain;
  bit              drain_open;
  int              paused_count;
  int              valid_count_seen;
  bit              done_complete;
  int              carried_done_tag;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  task automatic apply_table();
    for (int d = 0; d < DEPTH; d++) begin
      logic [CFG_W-1:0] cfg = '1;
      for (int s = 0; s < 16; s++) begin
        cfg[`BW_CFG_SWEEP_LSB+3*s+`BW_SWEEP_EN] = (s < SLOTS) ? slot_enable[d][s] : 1'b1;
        cfg[`BW_CFG_SWEEP_LSB+3*s+:2] = (s < SLOTS) ? 2'(slot_hi[d][s]) : 2'd3;
      end
      table_cfg[d*CFG_W+:CFG_W] = cfg;
      table_timestamp[d*64+:64] = stamp[d];
      table_period[d*32+:32] = period_number[d];
      table_invalid[d] = invalid[d];
    end
  endtask

  // Check the outputs of this clock
  task automatic check_outputs();
    if (class_valid !== expect_class) fail("class_valid");
    if (expect_class && (class_tag !== 3'(expect_class_tag) || class_paused !== expect_class_paused))
      fail($sformatf(
           "class of tag %0d: paused %b, expected %b",
           expect_class_tag,
           class_paused,
           expect_class_paused
           ));
    if (release_valid !== expect_release) fail("release_valid");
    if (expect_release && release_tag !== 3'(expect_release_tag)) fail("release_tag");
    if (expect_draining_rise && draining !== 1'b1) fail("draining did not rise");

    // The end of a drain: draining falls and the event pulses two clocks after the last beat
    if (fall_at >= 0 && cycle == fall_at - 1 && (draining !== 1'b1 || event_drained !== 1'b0))
      fail("drain ended early");
    if (fall_at >= 0 && cycle == fall_at) begin
      if (draining !== 1'b0 || event_drained !== 1'b1) fail("drain did not complete on time");
      epochs_done++;
      drain_open = 0;
      fall_at = -1;
    end else if (event_drained === 1'b1) begin
      if (empty_drain_pending) begin
        longint from = (decision_cycle > window_end_cycle) ? decision_cycle : window_end_cycle;
        $display("  empty drain completes %0d clocks after the epoch end", cycle - from);
        if (cycle - from > EMPTY_DRAIN_LIMIT)
          fail($sformatf("empty drain took %0d clocks", cycle - from));
        epochs_done++;
        empty_drain_pending = 0;
      end else begin
        fail("unexpected event_drained");
      end
    end
    if (epoch_count !== epochs_done)
      fail($sformatf("epoch_count %0d, expected %0d", epoch_count, epochs_done));
    if (m_drain_valid !== 1'b0 && m_drain_valid !== 1'b1) fail("m_drain_valid unknown");
  endtask

  // Drain beats in order against the model, when the driven ready takes them
  task automatic check_drain();
    if (m_drain_valid === 1'b1) begin
      if (!drain_open) begin
        longint from = (decision_cycle > window_end_cycle) ? decision_cycle : window_end_cycle;
        drain_open = 1;
        first_beat_cycle = cycle;
        $display("  drain starts %0d clocks after the epoch's last window", cycle - from);
        if (cycle - from > DRAIN_START_LIMIT)
          fail($sformatf("drain started %0d clocks after the epoch's last window", cycle - from));
      end
      if (m_drain_ready) begin
        if (model.drain.size() == 0) begin
          fail("unexpected drain beat");
        end else begin
          beat_t want = model.drain.pop_front();
          if (m_drain_data !== want.data || m_drain_first !== want.first || m_drain_last !== want.last)
            fail($sformatf(
                 "drain beat %0d\n  got  %b %b %h\n  want %b %b %h",
                 beats_seen,
                 m_drain_first,
                 m_drain_last,
                 m_drain_data,
                 want.first,
                 want.last,
                 want.data
                 ));
          if (model.drain.size() == 0) fall_at = cycle + 2;
        end
        beats_seen++;
        last_beat_cycle = cycle;
      end
    end else if (drain_open && model.drain.size() > 0) begin
      idle_in_drain++;
    end
  endtask

  // One clock: check, then drive
  task automatic tick(bit valid = 0, bit sop = 0, int tag = 0, int index = 0, bit done = 0,
                      int done_tag = 0, bit command = 0);
    @(negedge clk);
    if (!rst) check_outputs();

    expect_class = 0;
    expect_release = 0;
    expect_draining_rise = 0;

    s_valid = valid;
    s_sop = valid && sop;
    s_tag = 3'(tag);
    s_index = 10'(index);
    for (int s = 0; s < SLOTS; s++) s_data[s*32+:32] = valid ? window[s][index] : 32'd0;
    // A carried done event goes with this clock's first bin
    if (carried_done_tag >= 0) begin
      done = 1;
      done_tag = carried_done_tag;
      carried_done_tag = -1;
    end
    s_done_valid = done;
    s_done_tag = 3'(done_tag);
    s_done_complete = done ? done_complete : 1'b1;
    if (done) done_complete = 1'b1;
    cmd_epoch_end = command;
    m_drain_ready = ($urandom_range(1, 100) <= ready_percent);
    apply_table();
    if (!rst) check_drain();

    if (!rst) begin
      // First window bin: class, and the model adds or pauses the period
      if (valid && sop) begin
        bit paused = !invalid[tag] && draining;
        expect_class = 1;
        expect_class_tag = tag;
        expect_class_paused = paused;
        if (paused) paused_count++;
        if (!invalid[tag] && !draining) begin
          bit slot_on[] = new[SLOTS];
          int hi[] = new[SLOTS];
          for (int s = 0; s < SLOTS; s++) begin
            slot_on[s] = slot_enable[tag][s];
            hi[s] = slot_hi[tag][s];
          end
          valid_count_seen++;
          model.add_window(window, slot_on, hi, period_number[tag], stamp[tag]);
          if (model.count_period(cfg_epoch_len)) decide_epoch_end();
        end
      end
      if (command && !draining && !expect_draining_rise) decide_epoch_end();
      if (done) begin
        expect_release = 1;
        expect_release_tag = done_tag;
      end
    end

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  endtask

  task automatic decide_epoch_end();
    int queued = model.drain.size();
    model.end_epoch();
    expect_draining_rise = 1;
    decision_cycle = cycle;
    if (model.drain.size() == queued) empty_drain_pending = 1;
    $display("  epoch %0d ends at cycle %0d, %0d beats to drain", model.epoch - 1, cycle,
             model.drain.size() - queued);
  endtask

  task automatic idle(int clocks);
    for (int c = 0; c < clocks; c++) tick();
  endtask

  // New period on the next tag
  function automatic int new_period(bit is_invalid = 0);
    int tag = next_tag;
    next_tag = (next_tag + 1) % DEPTH;
    invalid[tag] = is_invalid;
    period_number[tag] = next_period++;
    stamp[tag] = {$urandom(), $urandom()};
    for (int s = 0; s < SLOTS; s++) begin
      slot_enable[tag][s] = 1;
      slot_hi[tag][s] = $urandom_range(0, 3);
    end
    return tag;
  endfunction

  function automatic void fill_window(int unsigned low, int unsigned high);
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < BINS; j++) window[s][j] = $urandom_range(high, low);
    end
  endfunction

  // Stream one window of the given length in bins, with its done event and a
  // gap after it. With carry_done the done event waits for the next clock,
  // which can be the first bin of the next window.
  task automatic run_window(int tag, int gap = 0, int command_at = -1, int length = BINS, bit carry_done = 0);
    for (int j = 0; j < length; j++) begin
      tick(1, j == 0, tag, j, 0, 0, j == command_at);
    end
    window_end_cycle = cycle - 1;
    done_complete = (length == BINS);
    if (carry_done) begin
      carried_done_tag = tag;
    end else begin
      tick(0, 0, 0, 0, 1, tag, command_at == length);
      for (int c = 1; c < gap; c++) tick();
    end
  endtask

  task automatic wait_drain();
    int guard = 0;
    while ((draining === 1'b1 || model.drain.size() > 0) && guard < 40000) begin
      tick();
      guard++;
    end
    idle(4);
    if (model.drain.size() != 0) fail($sformatf("%0d drain beats missing", model.drain.size()));
  endtask

  task automatic check_saturations();
    idle(8);
    if (saturation_count !== 32'(model.saturations))
      fail($sformatf("saturation_count %0d, expected %0d", saturation_count, model.saturations));
    else $display("  ok: %0d saturated additions", saturation_count);
  endtask

  task automatic reset_pulse(int clocks);
    rst = 1'b1;
    for (int c = 0; c < clocks; c++) tick();
    rst = 1'b0;
    model.reset();
    epochs_done = 0;
    drain_open = 0;
    fall_at = -1;
    empty_drain_pending = 0;
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) fail(what);
    else $display("  ok: %s", what);
  endtask

  initial begin
    int tag;
    int paused_before;
    void'($urandom(SEED));
    model = new(SLOTS);
    window = new[SLOTS];
    cycle = 0;
    errors = 0;
    beats_seen = 0;
    next_tag = 0;
    next_period = 1000;
    epochs_done = 0;
    fall_at = -1;
    empty_drain_pending = 0;
    drain_open = 0;
    decision_cycle = 0;
    window_end_cycle = 0;
    paused_count = 0;
    valid_count_seen = 0;
    done_complete = 1;
    carried_done_tag = -1;
    ready_percent = 100;
    for (int d = 0; d < DEPTH; d++) void'(new_period());
    cfg_epoch_len = 16'd0;
    rst = 1'b1;
    $display("tb_bw_pdap: %0d slots, seed %0d", SLOTS, SEED);
    idle(4);
    rst = 1'b0;
    idle(2);

    if (BUDGET) begin
      // Every direction filled, drained at N = 4,096 spacing within two periods
      $display("scenario: drain budget at N = 4,096");
      cfg_epoch_len = 16'd4;
      for (int p = 0; p < 8; p++) begin
        fill_window(0, 32'h00ff_ffff);
        tag = new_period();
        for (int s = 0; s < SLOTS; s++) slot_hi[tag][s] = p % 4;
        if (p == 4) paused_before = paused_count;
        run_window(tag, 4096 - BINS);
      end
      expect_true(paused_count - paused_before == 2, "two periods paused by a full drain");
      expect_true(idle_in_drain == 0, "no idle clock inside the drain");
      $display("  drain of %0d beats took %0d clocks", 64 * 129,
               last_beat_cycle - first_beat_cycle + 1);
      expect_true(last_beat_cycle - first_beat_cycle + 1 <= 64 * 129 + DRAIN_START_LIMIT,
                  "drain at one beat per clock");
    end else begin
      // Accumulation over several valid periods, one invalid among them
      $display("scenario: accumulation, epoch by count");
      cfg_epoch_len = 16'd3;
      for (int p = 0; p < 4; p++) begin
        fill_window(0, 32'h0fff_ffff);
        tag = new_period(p == 1);
        for (int s = 0; s < SLOTS; s++) slot_hi[tag][s] = (p == 2) ? 1 : 0;
        slot_enable[tag][SLOTS-1] = (p != 0);
        run_window(tag, 20);
      end
      wait_drain();
      check_saturations();

      // Windows of one direction back to back, then saturation
      $display("scenario: back-to-back windows, saturation");
      cfg_epoch_len = 16'd0;
      for (int p = 0; p < 5; p++) begin
        fill_window(32'h3000_0000, 32'h7fff_ffff);
        tag = new_period();
        for (int s = 0; s < SLOTS; s++) slot_hi[tag][s] = 2;
        run_window(tag, 0);
      end
      idle(10);
      check_saturations();

      // Epoch by command, with the drain under backpressure
      $display("scenario: epoch by command, drain with backpressure");
      ready_percent = 40;
      fill_window(0, 1000);
      tag = new_period();
      run_window(tag, 10, 500);
      wait_drain();
      ready_percent = 100;

      // Windows that arrive during a drain are paused and add nothing
      $display("scenario: paused periods");
      fill_window(0, 5000);
      paused_before = paused_count;
      for (int p = 0; p < 3; p++) begin
        tag = new_period();
        for (int s = 0; s < SLOTS; s++) slot_hi[tag][s] = p;
        run_window(tag, 0);
      end
      ready_percent = 5;
      tick(0, 0, 0, 0, 0, 0, 1);
      idle(3);
      for (int p = 0; p < 3; p++) begin
        tag = new_period(p == 1);
        run_window(tag, 0);
      end
      expect_true(paused_count - paused_before == 2, "valid windows during the drain paused");
      ready_percent = 70;
      wait_drain();
      ready_percent = 100;

      // A command with nothing to drain, and a command during a drain
      $display("scenario: empty epoch, command while draining");
      tick(0, 0, 0, 0, 0, 0, 1);
      idle(20);
      fill_window(0, 100);
      tag = new_period();
      run_window(tag, 4);
      ready_percent = 30;
      tick(0, 0, 0, 0, 0, 0, 1);
      idle(5);
      tick(0, 0, 0, 0, 0, 0, 1);
      wait_drain();
      ready_percent = 100;

      // Slots that are disabled, and an invalid period, add nothing
      $display("scenario: disabled slots and invalid periods");
      fill_window(0, 32'hffff);
      tag = new_period();
      for (int s = 0; s < SLOTS; s++) slot_enable[tag][s] = (s % 2 == 0);
      run_window(tag, 3);
      tag = new_period(1);
      run_window(tag, 3);
      tick(0, 0, 0, 0, 0, 0, 1);
      wait_drain();

      // Windows of one direction with no clock between them, as at N = 1,024
      // with the window at 0, so that each word is read while the previous
      // window's sums are still being written
      $display("scenario: windows back to back without a gap");
      for (int p = 0; p < 4; p++) begin
        fill_window(0, 32'h00ff_ffff);
        tag = new_period();
        for (int s = 0; s < SLOTS; s++) slot_hi[tag][s] = 3;
        run_window(tag, 0, -1, BINS, 1);
      end
      tick();
      idle(4);
      tick(0, 0, 0, 0, 0, 0, 1);
      wait_drain();
      check_saturations();

      // Windows cut short, which only invalid periods have, each followed at
      // once by a whole window of the same direction
      $display("scenario: windows cut short");
      for (int p = 0; p < 6; p++) begin
        int cut_at = (p < 3) ? 1 + 4 * p : 8 * p + 3;
        fill_window(0, 32'h0000_ffff);
        tag = new_period(1);
        for (int s = 0; s < SLOTS; s++) slot_hi[tag][s] = 1;
        run_window(tag, 0, -1, cut_at, 1);
        tag = new_period();
        for (int s = 0; s < SLOTS; s++) slot_hi[tag][s] = 1;
        run_window(tag, 0, -1, BINS, 1);
      end
      tick();
      idle(4);
      tick(0, 0, 0, 0, 0, 0, 1);
      wait_drain();
      check_saturations();

      // Reset in the middle of a drain, then an access in the first clock after it
      $display("scenario: reset in mid-drain");
      fill_window(0, 32'h00ff_ffff);
      for (int p = 0; p < 2; p++) begin
        tag = new_period();
        for (int s = 0; s < SLOTS; s++) slot_hi[tag][s] = p;
        run_window(tag, 2);
      end
      tick(0, 0, 0, 0, 0, 0, 1);
      idle(300);
      reset_pulse(2);
      fill_window(0, 32'h0000_ffff);
      tag = new_period();
      run_window(tag, 0, 0);
      wait_drain();
      check_saturations();
      expect_true(epoch_count == 1, "one epoch after reset");
    end

    idle(10);
    $display("tb_bw_pdap: %0d drain beats checked, %0d valid and %0d paused periods, %0d clocks",
             beats_seen, valid_count_seen, paused_count, cycle);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
