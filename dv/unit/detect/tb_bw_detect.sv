// Detection testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_detect;

  import bw_detect_model_pkg::*;

  parameter SLOTS = 4;
  parameter SEED = 1;
  parameter RANDOM_PERIODS = 12;

  localparam DEPTH = 8;
  localparam CFG_W = `BW_CFG_W;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int FIRST_RECORD_LIMIT = 48;
  localparam int LAST_RECORD_LIMIT = 200;

  logic                   clk = 1'b0;
  logic                   rst;
  logic [DEPTH*CFG_W-1:0] table_cfg;
  logic [   DEPTH*64-1:0] table_timestamp;
  logic [   DEPTH*32-1:0] table_period;
  logic [      DEPTH-1:0] table_invalid;
  logic [      DEPTH-1:0] table_paused;
  logic [    DEPTH*8-1:0] table_set;
  logic                   s_valid;
  logic                   s_sop;
  logic [            2:0] s_tag;
  logic [            9:0] s_index;
  logic [   SLOTS*32-1:0] s_data;
  logic                   s_done_valid;
  logic [            2:0] s_done_tag;
  logic                   s_done_complete;
  logic                   m_pwr_valid;
  logic                   m_pwr_sop;
  logic [            2:0] m_pwr_tag;
  logic [            9:0] m_pwr_index;
  logic [   SLOTS*32-1:0] m_pwr_data;
  logic                   m_pwr_done_valid;
  logic [            2:0] m_pwr_done_tag;
  logic                   m_pwr_done_complete;
  logic                   path_valid;
  logic [          255:0] path_data;
  logic                   release_valid;
  logic [            2:0] release_tag;
  logic [   SLOTS*32-1:0] floor;
  logic [           31:0] path_count;

  always #1 clk = ~clk;

  bw_detect #(
      .SLOTS(SLOTS)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .table_cfg          (table_cfg),
      .table_timestamp    (table_timestamp),
      .table_period       (table_period),
      .table_invalid      (table_invalid),
      .table_paused       (table_paused),
      .table_set          (table_set),
      .s_valid            (s_valid),
      .s_sop              (s_sop),
      .s_tag              (s_tag),
      .s_index            (s_index),
      .s_data             (s_data),
      .s_done_valid       (s_done_valid),
      .s_done_tag         (s_done_tag),
      .s_done_complete    (s_done_complete),
      .m_pwr_valid        (m_pwr_valid),
      .m_pwr_sop          (m_pwr_sop),
      .m_pwr_tag          (m_pwr_tag),
      .m_pwr_index        (m_pwr_index),
      .m_pwr_data         (m_pwr_data),
      .m_pwr_done_valid   (m_pwr_done_valid),
      .m_pwr_done_tag     (m_pwr_done_tag),
      .m_pwr_done_complete(m_pwr_done_complete),
      .path_valid         (path_valid),
      .path_data          (path_data),
      .release_valid      (release_valid),
      .release_tag        (release_tag),
      .floor              (floor),
      .path_count         (path_count)
  );

  // Inputs of one clock, kept to check the power stream
  typedef struct {
    bit valid;
    bit sop;
    int tag;
    int index;
    bit done_valid;
    int done_tag;
    bit done_complete;
    int data_i[SLOTS];
    int data_q[SLOTS];
  } clock_t;

  // A period waiting for its records
  typedef struct {
    int          period;
    longint      done_cycle;
    int          records;
    bit          first_seen;
    bit          check_floor;
    int unsigned floors[SLOTS];
    bit          slot_enable[SLOTS];
  } pending_t;

  detect_model model;
  period_t     setups                [DEPTH];
  int          window_i              [SLOTS] [BINS];
  int          window_q              [SLOTS] [BINS];
  clock_t      history               [    $];
  path_t       expected              [    $];
  pending_t    pending               [    $];
  int          releases_due          [DEPTH];
  longint      release_deadline      [DEPTH];
  int          done_schedule_tag     [    $];
  longint      done_schedule_at      [    $];
  bit          done_schedule_complete[    $];
  clock_t      drive;
  int          next_tag;
  int          next_period;
  longint      cycle;
  longint      reset_cycle;
  int          errors;
  int          records_seen;
  int          records_checked_since;
  int unsigned floor_model           [SLOTS];
  int unsigned path_total;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  // Write the period table from the setups
  task automatic apply_table();
    for (int d = 0; d < DEPTH; d++) begin
      logic [CFG_W-1:0] cfg = '0;
      cfg[`BW_CFG_DET_TAIL]   = 2'(setups[d].tail);
      cfg[`BW_CFG_DET_THRESH] = 16'(setups[d].thresh);
      cfg[`BW_CFG_DET_EN]     = setups[d].enable;
      cfg[`BW_CFG_WIN_START]  = 12'(setups[d].w0);
      for (int s = 0; s < 16; s++) begin
        cfg[`BW_CFG_SWEEP_LSB+3*s+`BW_SWEEP_EN] = setups[d].slot_enable[s];
        cfg[`BW_CFG_SWEEP_LSB+3*s+:2] = 2'(setups[d].slot_hi[s]);
      end
      // Fields that detection must ignore
      cfg[`BW_CFG_FFT_SCALE] = 12'hfff;
      cfg[`BW_CFG_ZC_RECIP] = 32'hdead_beef;
      table_cfg[d*CFG_W+:CFG_W] = cfg;
      table_timestamp[d*64+:64] = setups[d].timestamp;
      table_period[d*32+:32] = setups[d].period;
      table_invalid[d] = setups[d].invalid;
      table_paused[d] = setups[d].paused;
      table_set[d*8+:8] = 8'(setups[d].set);
    end
  endtask

  // Compare every output with the inputs and the model
  task automatic check_outputs();
    // Power stream, three clocks behind
    if (history.size() >= 3 && cycle - reset_cycle > 4) begin
      clock_t past = history[history.size()-3];
      if (m_pwr_valid !== past.valid) fail("m_pwr_valid");
      if (past.valid) begin
        if (m_pwr_sop !== past.sop || m_pwr_tag !== 3'(past.tag) || m_pwr_index !== 10'(past.index))
          fail("power stream sideband");
        for (int s = 0; s < SLOTS; s++) begin
          if (m_pwr_data[s*32+:32] !== power_of(past.data_i[s], past.data_q[s])) begin
            fail($sformatf(
                 "power of slot %0d bin %0d: %0d, expected %0d",
                 s,
                 past.index,
                 m_pwr_data[s*32+:32],
                 power_of(
                     past.data_i[s], past.data_q[s]
                 )
                 ));
          end
        end
      end
      if (m_pwr_done_valid !== past.done_valid) fail("m_pwr_done_valid");
      if (past.done_valid && (m_pwr_done_tag !== 3'(past.done_tag) ||
                              m_pwr_done_complete !== past.done_complete))
        fail("forwarded done event");
    end

    // Path records, in order, each in its period's time
    if (path_valid === 1'b1) begin
      records_seen++;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected record %h", path_data));
      end else begin
        path_t want = expected.pop_front();
        logic [255:0] want_bits = pack(want);
        if (path_data !== want_bits) begin
          fail($sformatf(
               "record slot %0d rank %0d period %0d\n  got  %h\n  want %h",
               want.slot,
               want.rank,
               want.period,
               path_data,
               want_bits
               ));
        end
        foreach (pending[p]) begin
          if (pending[p].period == want.period) begin
            longint delay = cycle - pending[p].done_cycle;
            if (!pending[p].first_seen && delay > FIRST_RECORD_LIMIT)
              fail($sformatf("first record of a period %0d clocks after done", delay));
            if (!pending[p].first_seen) $display("  first record %0d clocks after done", delay);
            pending[p].first_seen = 1;
            if (delay > LAST_RECORD_LIMIT) fail($sformatf("record %0d clocks after done", delay));
          end
        end
      end
    end else if (path_valid !== 1'b0) begin
      fail("path_valid unknown");
    end

    // Releases, once per done event
    if (release_valid === 1'b1) begin
      if (releases_due[release_tag] == 0)
        fail($sformatf("release of tag %0d not due", release_tag));
      else releases_due[release_tag]--;
    end
    for (int d = 0; d < DEPTH; d++) begin
      if (releases_due[d] > 0 && cycle > release_deadline[d])
        fail($sformatf("release of tag %0d late", d));
    end

    // Floors and the record count after each period's time
    while (pending.size() > 0 && cycle > pending[0].done_cycle + LAST_RECORD_LIMIT) begin
      pending_t done_period = pending.pop_front();
      if (done_period.check_floor) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (done_period.slot_enable[s]) floor_model[s] = done_period.floors[s];
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (floor[s*32+:32] !== floor_model[s])
          fail($sformatf("floor of slot %0d: %0d, expected %0d", s, floor[s*32+:32], floor_model[s]
               ));
      end
      path_total += done_period.records;
      if (path_count !== path_total)
        fail($sformatf("path_count %0d, expected %0d", path_count, path_total));
    end
  endtask

  // One clock: check, then drive
  task automatic tick();
    @(negedge clk);
    if (!rst) check_outputs();
    drive.done_valid = 0;
    if (done_schedule_at.size() > 0 && done_schedule_at[0] <= cycle) begin
      void'(done_schedule_at.pop_front());
      drive.done_valid    = 1;
      drive.done_tag      = done_schedule_tag.pop_front();
      drive.done_complete = done_schedule_complete.pop_front();
    end
    s_valid         = drive.valid;
    s_sop           = drive.valid && drive.sop;
    s_tag           = 3'(drive.tag);
    s_index         = 10'(drive.index);
    s_done_valid    = drive.done_valid;
    s_done_tag      = 3'(drive.done_tag);
    s_done_complete = drive.done_complete;
    for (int s = 0; s < SLOTS; s++) begin
      s_data[s*32+:16]    = 16'(drive.data_i[s]);
      s_data[s*32+16+:16] = 16'(drive.data_q[s]);
    end
    apply_table();
    history.push_back(drive);
    if (history.size() > 4) void'(history.pop_front());
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  endtask

  task automatic idle(int clocks);
    drive.valid = 0;
    drive.sop   = 0;
    for (int c = 0; c < clocks; c++) tick();
  endtask

  // Settings for the next window, on the next tag in ring order
  function automatic int new_setup(bit invalid = 0, bit paused = 0, bit enable = 1, int tail = 0,
                                   int thresh = 16'h0400);
    int tag = next_tag;
    next_tag              = (next_tag + 1) % DEPTH;
    setups[tag].invalid   = invalid;
    setups[tag].paused    = paused;
    setups[tag].enable    = enable;
    setups[tag].tail      = tail;
    setups[tag].thresh    = thresh;
    setups[tag].w0        = $urandom_range(0, 3072);
    setups[tag].period    = next_period++;
    setups[tag].timestamp = {$urandom(), $urandom()};
    setups[tag].set       = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 255);
    for (int s = 0; s < 16; s++) begin
      setups[tag].slot_enable[s] = 1;
      setups[tag].slot_hi[s]     = $urandom_range(0, 3);
    end
    return tag;
  endfunction

  // Stream one window, cut short at cut bins when cut < BINS, and schedule its done
  task automatic run_window(int tag, int done_delay = 1, int cut = BINS);
    int unsigned power[][BINS];
    path_t records[$];
    int unsigned floors[];
    pending_t entry;
    bit complete = (cut == BINS);

    for (int j = 0; j < cut; j++) begin
      drive.valid = 1;
      drive.sop   = (j == 0);
      drive.tag   = tag;
      drive.index = j;
      for (int s = 0; s < SLOTS; s++) begin
        drive.data_i[s] = window_i[s][j];
        drive.data_q[s] = window_q[s][j];
      end
      if (j == cut - 1) begin
        done_schedule_at.push_back(cycle + done_delay);
        done_schedule_tag.push_back(tag);
        done_schedule_complete.push_back(complete);
      end
      tick();
    end
    drive.valid = 0;

    // Expected results
    power = new[SLOTS];
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < BINS; j++) power[s][j] = power_of(window_i[s][j], window_q[s][j]);
    end
    entry.period = setups[tag].period;
    entry.done_cycle = cycle + done_delay;
    entry.records = 0;
    entry.first_seen = 0;
    entry.check_floor = complete && !setups[tag].invalid;
    for (int s = 0; s < SLOTS; s++) entry.slot_enable[s] = setups[tag].slot_enable[s];
    if (complete) begin
      model.records_of(setups[tag], power, records, floors);
      foreach (records[r]) expected.push_back(records[r]);
      entry.records = records.size();
      for (int s = 0; s < SLOTS; s++) entry.floors[s] = floors[s];
      $display("  period %0d tag %0d: %0d records expected", entry.period, tag, records.size());
    end
    pending.push_back(entry);
    releases_due[tag]++;
    release_deadline[tag] = cycle + done_delay + LAST_RECORD_LIMIT;
  endtask

  // Window contents
  task automatic clear_window();
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < BINS; j++) begin
        window_i[s][j] = 0;
        window_q[s][j] = 0;
      end
    end
  endtask

  task automatic noise_window(int amplitude);
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < BINS; j++) begin
        window_i[s][j] = $urandom_range(0, 2 * amplitude) - amplitude;
        window_q[s][j] = $urandom_range(0, 2 * amplitude) - amplitude;
      end
    end
  endtask

  task automatic reset_pulse(int clocks);
    rst = 1'b1;
    drive.valid = 0;
    drive.sop = 0;
    for (int c = 0; c < clocks; c++) tick();
    rst = 1'b0;
    expected.delete();
    pending.delete();
    done_schedule_at.delete();
    done_schedule_tag.delete();
    done_schedule_complete.delete();
    for (int d = 0; d < DEPTH; d++) releases_due[d] = 0;
    for (int s = 0; s < SLOTS; s++) floor_model[s] = 0;
    path_total  = 0;
    reset_cycle = cycle;
  endtask

  task automatic settle();
    idle(LAST_RECORD_LIMIT + 20);
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) fail(what);
    else $display("  ok: %s", what);
  endtask

  initial begin
    int tag;
    void'($urandom(SEED));
    model = new(SLOTS);
    cycle = 0;
    reset_cycle = 0;
    errors = 0;
    records_seen = 0;
    next_tag = 0;
    next_period = 100;
    path_total = 0;
    drive.valid = 0;
    drive.sop = 0;
    drive.tag = 0;
    drive.index = 0;
    drive.done_valid = 0;
    drive.done_tag = 0;
    drive.done_complete = 0;
    for (int s = 0; s < SLOTS; s++) begin
      drive.data_i[s] = 0;
      drive.data_q[s] = 0;
      floor_model[s]  = 0;
    end
    for (int d = 0; d < DEPTH; d++) begin
      void'(new_setup());
      releases_due[d] = 0;
    end
    table_cfg = '0;
    rst = 1'b1;
    $display("tb_bw_detect: %0d slots, seed %0d", SLOTS, SEED);
    idle(4);
    rst = 1'b0;
    reset_cycle = cycle;
    idle(4);

    // Peaks at known bins, at both edges and on a plateau
    $display("scenario: peaks at known bins");
    clear_window();
    for (int s = 0; s < SLOTS; s++) begin
      window_i[s][0] = 3000;
      window_i[s][1] = 100;
      window_i[s][100+s] = 5000;
      window_i[s][400] = 2000;
      window_i[s][401] = 2000;
      window_i[s][402] = 2000;
      window_i[s][1022] = 200;
      window_i[s][1023] = 2500;
      for (int j = 960; j < BINS - 1; j++) window_q[s][j] = (j % 3 == 0) ? 20 : 10;
    end
    tag = new_setup(.thresh(16'h0100));
    run_window(tag);
    settle();

    // Equal peaks: the lower bin ranks first and the ninth is dropped
    $display("scenario: ties");
    clear_window();
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < 10; k++) window_i[s][50+40*k] = 1000;
      window_q[s][700] = 999;
    end
    tag = new_setup(.thresh(16'h0000));
    run_window(tag, 0);
    settle();

    // Many peaks in noise
    $display("scenario: more than 8 peaks");
    noise_window(30000);
    tag = new_setup(.thresh(16'h0080), .tail(2));
    run_window(tag, 3);
    settle();

    // A peak exactly at the threshold is not above it, one unit more is
    $display("scenario: threshold edge");
    clear_window();
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = BINS - 64; j < BINS; j++) window_i[s][j] = 16;
      window_i[s][300] = 100;
      window_i[s][500] = 100;
      window_q[s][500] = 1;
      window_i[s][700] = 99;
    end
    tag = new_setup(.thresh(10000), .tail(0));
    run_window(tag);
    settle();
    expect_true(records_seen > 0 && expected.size() == 0, "threshold edge records");

    // Largest codes
    $display("scenario: full-scale power");
    noise_window(200);
    for (int s = 0; s < SLOTS; s++) begin
      window_i[s][10]   = -32768;
      window_q[s][10]   = -32768;
      window_i[s][1000] = -32768;
      window_q[s][1000] = 32767;
    end
    tag = new_setup(.thresh(16'hffff), .tail(3));
    run_window(tag);
    settle();

    // A full-scale tail, so the product of floor and factor uses its top bits
    $display("scenario: full-scale floor");
    clear_window();
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = BINS - 64; j < BINS; j++) begin
        window_i[s][j] = -32768;
        window_q[s][j] = -32768;
      end
      window_i[s][100] = 32767;
      window_i[s][200] = -32768;
      window_q[s][200] = 16384;
      window_i[s][300] = -32768;
      window_q[s][300] = 2;
    end
    tag = new_setup(.thresh(16'h0081), .tail(0));
    run_window(tag);
    settle();

    // Every tail length
    for (int tail = 0; tail < 4; tail++) begin
      $display("scenario: tail of %0d bins", 64 << tail);
      noise_window(3000);
      for (int s = 0; s < SLOTS; s++) window_i[s][200+10*s] = 30000;
      tag = new_setup(.thresh(16'h0a00), .tail(tail));
      run_window(tag, tail);
    end
    settle();

    // Only the last slot reports, so the walker passes every other slot first
    $display("scenario: records in the last slot only");
    noise_window(2000);
    window_i[SLOTS-1][333] = 30000;
    tag = new_setup(.thresh(16'h0800));
    for (int s = 0; s < SLOTS - 1; s++) setups[tag].slot_enable[s] = 0;
    run_window(tag, 0);
    settle();

    // Windows back to back, with random settings and period states
    $display("scenario: %0d windows back to back", RANDOM_PERIODS);
    for (int p = 0; p < RANDOM_PERIODS; p++) begin
      automatic int kind = $urandom_range(0, 9);
      noise_window($urandom_range(100, 32767));
      for (int s = 0; s < SLOTS; s++) begin
        for (int k = 0; k < 4; k++)
        window_i[s][$urandom_range(0, BINS-1)] = $urandom_range(0, 32767);
      end
      tag = new_setup(
          .invalid(kind == 0),
          .paused(kind == 1),
          .enable(kind != 2),
          .tail($urandom_range(0, 3)),
          .thresh($urandom_range(0, 16'h0600))
      );
      for (int s = 0; s < SLOTS; s++) setups[tag].slot_enable[s] = ($urandom_range(0, 4) != 0);
      run_window(tag, $urandom_range(0, 3));
    end
    settle();

    // A window cut short, then a full one right after it
    $display("scenario: incomplete window");
    noise_window(5000);
    tag = new_setup();
    setups[tag].invalid = 1;
    run_window(tag, 0, 700);
    tag = new_setup();
    run_window(tag, 2);
    settle();

    // A window cut at its last bin
    $display("scenario: window without its last bin");
    tag = new_setup();
    setups[tag].invalid = 1;
    run_window(tag, 1, BINS - 1);
    settle();

    // Reset in the middle of a window, then in the middle of emission
    $display("scenario: reset in mid-window");
    noise_window(20000);
    tag = new_setup(.thresh(0));
    drive.valid = 1;
    for (int j = 0; j < 500; j++) begin
      drive.sop   = (j == 0);
      drive.tag   = tag;
      drive.index = j;
      tick();
    end
    reset_pulse(3);
    idle(2);
    noise_window(20000);
    tag = new_setup(.thresh(0));
    run_window(tag);
    settle();

    $display("scenario: reset during emission");
    tag = new_setup(.thresh(0));
    run_window(tag, 0);
    idle(30);
    reset_pulse(2);
    noise_window(20000);
    tag = new_setup(.thresh(0));
    run_window(tag);
    settle();
    expect_true(records_seen > 0, "records seen");

    // Outcome
    for (int d = 0; d < DEPTH; d++)
    if (releases_due[d] != 0) fail($sformatf("tag %0d never released", d));
    if (expected.size() != 0) fail($sformatf("%0d records never emitted", expected.size()));
    $display("tb_bw_detect: %0d records checked, %0d clocks", records_seen, cycle);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
