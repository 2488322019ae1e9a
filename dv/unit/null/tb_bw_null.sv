// Nulling solver testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_null;

  parameter LANES = 16;
  parameter MACS = 4;

  localparam SUBBANDS = `BW_SUBBANDS;
  localparam PAIRS = `BW_COV_PAIRS;
  localparam WORDS = 64 * 16;
  localparam SOLVE_CLOCKS = `BW_NULL_SOLVE_CLOCKS;
  localparam ROUND_WATCHDOG = 60000;

  // Round kinds of the stimulus
  localparam KIND_WELL = 0;
  localparam KIND_ILL = 1;
  localparam KIND_ZERO = 2;
  localparam KIND_IDENTITY = 3;
  localparam KIND_SATURATE = 4;
  localparam KIND_TINY = 5;
  localparam KIND_FULL_SCALE = 6;
  localparam KIND_RANDOM = 7;
  localparam KIND_INDEFINITE = 8;
  localparam KIND_LIMITS = 9;
  localparam KIND_PAIR = 10;
  localparam KIND_BANDED = 11;

  import "DPI-C" function void null_case(
    int seed,
    int kind,
    int loading,
    int lane_mask,
    int interferers,
    int snapshots,
    int extra_shift,
    int elements_built
  );
  import "DPI-C" function int null_estimate_real(
    int subband,
    int entry
  );
  import "DPI-C" function int null_estimate_imag(
    int subband,
    int entry
  );
  import "DPI-C" function int null_estimate_exponent(int subband);
  import "DPI-C" function int null_quiescent(
    int direction,
    int element,
    int subband
  );
  import "DPI-C" function int null_expected(
    int direction,
    int element,
    int subband
  );
  import "DPI-C" function int null_expected_limited(
    int direction,
    int element
  );
  import "DPI-C" function int null_expected_fallback(int subband);
  import "DPI-C" function int null_expected_fallbacks();
  import "DPI-C" function int null_expected_saturated();
  import "DPI-C" function int null_expected_clamped();
  import "DPI-C" function int null_expected_nonpositive();
  import "DPI-C" function void null_observe(
    int direction,
    int element,
    int subband,
    int word
  );
  import "DPI-C" function int null_float_check(int print);
  import "DPI-C" function real null_worst_error_db();
  import "DPI-C" function real null_total_error_db();
  import "DPI-C" function real null_mean_depth_db();
  import "DPI-C" function real null_shallowest_depth_db();
  import "DPI-C" function int null_depths();
  import "DPI-C" function int null_vectors();
  import "DPI-C" function int null_identity_words();
  import "DPI-C" function int null_identity_inexact();

  // Clock and ports
  logic                                clk = 1'b0;
  logic                                rst;
  logic                                cfg_null;
  logic [                         3:0] cfg_load;
  logic                                cfg_bank;
  logic                                round_valid;
  wire                                 round_ready;
  logic                                round_half;
  logic [                   LANES-1:0] round_mask;
  logic [              SUBBANDS*5-1:0] round_exponent;
  wire                                 est_rd_valid;
  wire                                 est_rd_half;
  wire  [                         7:0] est_rd_pair;
  logic [             SUBBANDS*64-1:0] est_rd_data;
  wire                                 null_cb_valid;
  logic                                null_cb_ready;
  wire                                 null_cb_bank;
  wire  [                         9:0] null_cb_addr;
  logic                                null_cb_rvalid;
  logic [SUBBANDS*`BW_CPLX_W-1:0]      null_cb_rdata;
  wire                                 set_wr_valid;
  wire                                 set_wr_bank;
  wire  [                SUBBANDS-1:0] set_wr_enable;
  wire  [                         9:0] set_wr_addr;
  wire  [SUBBANDS*`BW_CPLX_W-1:0]      set_wr_data;
  logic [                         1:0] set_bank_busy;
  logic                                set_applied_valid;
  logic                                set_applied_bank;
  logic                                set_waiting;
  logic                                set_discard;
  wire                                 set_done;
  wire                                 set_done_bank;
  wire                                 set_done_host_bank;
  wire  [                   LANES-1:0] set_done_mask;
  wire                                 event_fallback;
  wire  [                         3:0] event_saturated;
  wire  [                         3:0] event_clamped;
  wire  [                         9:0] event_nonpositive;
  wire                                 status_solving;

  always #1 clk = ~clk;

  bw_null #(
      .LANES(LANES),
      .MACS (MACS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .cfg_null          (cfg_null),
      .cfg_load          (cfg_load),
      .cfg_bank          (cfg_bank),
      .round_valid       (round_valid),
      .round_ready       (round_ready),
      .round_half        (round_half),
      .round_mask        (round_mask),
      .round_exponent    (round_exponent),
      .est_rd_valid      (est_rd_valid),
      .est_rd_half       (est_rd_half),
      .est_rd_pair       (est_rd_pair),
      .est_rd_data       (est_rd_data),
      .null_cb_valid     (null_cb_valid),
      .null_cb_ready     (null_cb_ready),
      .null_cb_bank      (null_cb_bank),
      .null_cb_addr      (null_cb_addr),
      .null_cb_rvalid    (null_cb_rvalid),
      .null_cb_rdata     (null_cb_rdata),
      .set_wr_valid      (set_wr_valid),
      .set_wr_bank       (set_wr_bank),
      .set_wr_enable     (set_wr_enable),
      .set_wr_addr       (set_wr_addr),
      .set_wr_data       (set_wr_data),
      .set_bank_busy     (set_bank_busy),
      .set_applied_valid (set_applied_valid),
      .set_applied_bank  (set_applied_bank),
      .set_waiting       (set_waiting),
      .set_discard       (set_discard),
      .set_done          (set_done),
      .set_done_bank     (set_done_bank),
      .set_done_host_bank(set_done_host_bank),
      .set_done_mask     (set_done_mask),
      .event_fallback    (event_fallback),
      .event_saturated   (event_saturated),
      .event_clamped     (event_clamped),
      .event_nonpositive (event_nonpositive),
      .status_solving    (status_solving)
  );

  // Estimate halves and codebook banks
  logic [63:0] estimate_memory[2][PAIRS][SUBBANDS];
  logic [SUBBANDS*`BW_CPLX_W-1:0] codebook[2][WORDS];

  // Run state
  string test;
  int seed;
  longint cycle;
  int errors;
  bit in_reset;

  // Scenario settings
  int late_handover;
  int next_round_clocks;
  int rounds_dropped;
  int stall_percent;
  int stall_period;
  int stall_burst;
  int stall_window;
  int stall_busy;
  longint stall_origin;
  int busy_percent;

  // Expected round
  bit round_open;
  bit round_abandoned;
  longint discard_cycle;
  longint handover_cycle;
  longint last_write_cycle;
  int expect_set_bank;
  int expect_host_bank;
  int expect_half;
  logic [LANES-1:0] expect_mask;
  int writes_seen;
  int saturated_seen;
  int fallbacks_seen;
  bit done_seen;
  longint done_cycle;
  int reads_seen[WORDS];
  int written[WORDS];
  int estimate_reads;
  int mismatches[SUBBANDS];
  int rounds_checked;
  int solve_worst;
  int solve_best;
  bit check_solve_target;
  int solve_over_target;
  bit previous_open;
  int previous_set_bank;
  int previous_host_bank;
  logic [LANES-1:0] previous_mask;
  longint previous_done_cycle;
  int expect_clamped;
  int expect_nonpositive;
  int previous_clamped;
  int previous_nonpositive;

  // Round offer
  bit previous_reset;
  bit previous_cfg_null;
  bit previous_set_waiting;
  longint ready_low_until;
  int ready_checked;
  int clamped_seen;
  int nonpositive_seen;

  // Port trace of the round, by clock from the handover, for the schedule check
  bit check_schedule;
  bit ready_log[$];
  bit read_log[$];
  int address_log[$];
  bit busy_seen;
  longint write_clock[WORDS];
  int schedules_checked;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 40) $display("tb_bw_null: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit masked_element(input int element);
    if (element >= LANES) return 1'b1;
    return expect_mask[element];
  endfunction

  // Estimate reads, answered 2 clocks later
  logic       est_stage_valid;
  logic       est_stage_half;
  logic [7:0] est_stage_pair;

  always @(posedge clk) begin
    est_stage_valid <= est_rd_valid && !in_reset;
    est_stage_half  <= est_rd_half;
    est_stage_pair  <= est_rd_pair;
    if (est_stage_valid && est_stage_pair < PAIRS) begin
      for (int subband = 0; subband < SUBBANDS; subband++) begin
        est_rd_data[64*subband+:64] <= estimate_memory[est_stage_half][est_stage_pair][subband];
      end
    end else begin
      est_rd_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
  end

  // Codebook reads, accepted with ready and answered 3 clocks later
  logic       cb_stage_valid[3];
  logic       cb_stage_bank [3];
  logic [9:0] cb_stage_addr [3];

  always @(posedge clk) begin
    cb_stage_valid[0] <= null_cb_valid && null_cb_ready && !in_reset;
    cb_stage_bank[0]  <= null_cb_bank;
    cb_stage_addr[0]  <= null_cb_addr;
    for (int stage = 1; stage < 3; stage++) begin
      cb_stage_valid[stage] <= cb_stage_valid[stage-1];
      cb_stage_bank[stage]  <= cb_stage_bank[stage-1];
      cb_stage_addr[stage]  <= cb_stage_addr[stage-1];
    end
  end

  always @(*) begin
    null_cb_rvalid = cb_stage_valid[2];
    if (cb_stage_valid[2]) null_cb_rdata = codebook[cb_stage_bank[2]][cb_stage_addr[2]];
    else null_cb_rdata = {SUBBANDS{32'hdead_beef}};
  end

  // Drop ready as the period loads do: in a fixed share of clocks or at random
  always @(posedge clk) begin
    if (in_reset) begin
      null_cb_ready <= 1'b0;
    end else if (stall_window > 0) begin
      null_cb_ready <= ((cycle + 1 - stall_origin) % stall_window + stall_window) % stall_window >= stall_busy;
    end else if (stall_burst > 0) begin
      null_cb_ready <= (cycle % (4 * stall_burst)) >= stall_burst;
    end else if (stall_period > 0) begin
      null_cb_ready <= (cycle % stall_period) != 0;
    end else begin
      null_cb_ready <= ($urandom % 100) >= stall_percent;
    end
  end

  // Check every codebook read and set write of a round
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 3000000) $fatal(1, "tb_bw_null: watchdog at cycle %0d", cycle);
    if (cycle > 0 && cycle % 100000 == 0) $display("tb_bw_null: cycle %0d, %0d rounds checked", cycle, rounds_checked);
    if (!in_reset) check_outputs();
    previous_reset = rst;
    previous_cfg_null = cfg_null;
    previous_set_waiting = set_waiting;
  end

  task automatic check_outputs();
    int direction;
    int element;
    int limited;

    check_offer();

    // A clock with both a discard pulse and a handover still belongs to the abandoned round
    if (cycle == discard_cycle && cycle == handover_cycle) begin
      if (set_done) fail("set_done in the clock of a discard pulse");
      return;
    end

    // Codebook reads
    if (null_cb_valid && null_cb_ready) begin
      direction = null_cb_addr[9:4];
      element = null_cb_addr[3:0];
      if (!round_open || (round_abandoned && cycle != discard_cycle)) begin
        fail($sformatf("codebook read of word %0d outside a solve", null_cb_addr));
      end else begin
        if (null_cb_bank !== expect_host_bank[0]) begin
          fail($sformatf("codebook read from bank %0d, host bank is %0d", null_cb_bank, expect_host_bank));
        end
        if (masked_element(element)) begin
          fail($sformatf("codebook read of masked or missing element %0d", element));
        end
        if (!round_abandoned) reads_seen[null_cb_addr]++;
      end
    end

    // Estimate reads
    // A discard stops the reads after its own clock, so a read in that clock is let pass
    if (est_rd_valid) begin
      if (!round_open || (round_abandoned && cycle != discard_cycle)) fail("estimate read outside a solve");
      else if (est_rd_pair >= PAIRS) fail($sformatf("estimate read of pair %0d", est_rd_pair));
      else if (est_rd_half !== expect_half[0]) fail($sformatf("estimate read from half %0d", est_rd_half));
      else estimate_reads++;
    end

    // Set writes
    if (set_wr_valid) begin
      direction = set_wr_addr[9:4];
      element = set_wr_addr[3:0];
      if (!round_open || (round_abandoned && cycle != discard_cycle)) begin
        fail($sformatf("set write of word %0d outside a solve", set_wr_addr));
      end else begin
        if (set_bank_busy[set_wr_bank]) fail($sformatf("set write into busy set bank %0d", set_wr_bank));
        if (set_wr_bank !== expect_set_bank[0]) begin
          fail($sformatf("set write into set bank %0d, expected %0d", set_wr_bank, expect_set_bank));
        end
        if (set_wr_enable !== {SUBBANDS{1'b1}}) fail($sformatf("set write enable %b", set_wr_enable));
        if (element >= LANES) fail($sformatf("set write of missing element %0d", element));
        written[set_wr_addr]++;
        write_clock[set_wr_addr] = cycle;
        writes_seen++;
        last_write_cycle = cycle;
        for (int subband = 0; subband < SUBBANDS; subband++) begin
          int expect_word;
          int seen_word;
          expect_word = null_expected(direction, element, subband);
          seen_word = set_wr_data[32*subband+:32];
          null_observe(direction, element, subband, seen_word);
          if (seen_word !== expect_word) begin
            mismatches[subband]++;
            fail($sformatf("weight d %0d e %0d b %0d: expected %08x, seen %08x", direction, element, subband,
                           expect_word, seen_word));
          end
        end
        limited = null_expected_limited(direction, element);
        if (event_saturated !== limited[3:0]) begin
          fail($sformatf("event_saturated %0d with word d %0d e %0d, expected %0d", event_saturated, direction,
                         element, limited));
        end
      end
    end
    if (event_saturated !== 0) saturated_seen += event_saturated;
    if (event_saturated !== 0 && !set_wr_valid) fail("event_saturated without a write");

    // Solving from the clock after the handover up to set_done
    if (round_open && !round_abandoned && !done_seen && !set_done && cycle > handover_cycle && !status_solving) begin
      fail("status_solving low during a solve");
    end

    // SOLVING low in every clock without a solve, and from the clock after a discard
    if (status_solving && (!round_open || done_seen || (round_abandoned && cycle > discard_cycle))) begin
      fail("status_solving high with no solve in progress");
    end

    // SOLVING ends with the last step, before set_done
    if (set_done && status_solving && !previous_open) fail("status_solving high in the clock of set_done");

    // Completion of the round before, in the clock of a new handover
    if (set_done && previous_open) begin
      previous_open = 1'b0;
      previous_done_cycle = cycle;
      if (set_done_bank !== previous_set_bank[0]) fail($sformatf("set_done_bank %0d", set_done_bank));
      if (set_done_host_bank !== previous_host_bank[0]) fail($sformatf("set_done_host_bank %0d", set_done_host_bank));
      if (set_done_mask !== previous_mask) fail($sformatf("set_done_mask %h, expected %h", set_done_mask, previous_mask));
    end else if (set_done) begin
      if (!round_open || round_abandoned || done_seen) begin
        fail("set_done without a solve");
      end else begin
        done_seen = 1'b1;
        done_cycle = cycle;
        if (set_done_bank !== expect_set_bank[0]) fail($sformatf("set_done_bank %0d", set_done_bank));
        if (set_done_host_bank !== expect_host_bank[0]) fail($sformatf("set_done_host_bank %0d", set_done_host_bank));
        if (set_done_mask !== expect_mask) fail($sformatf("set_done_mask %h, expected %h", set_done_mask, expect_mask));
      end
    end
    // Fallbacks come with the writes, because bw_csr adds them at set_done
    if (event_fallback) begin
      if (!round_open || (round_abandoned && cycle != discard_cycle) || done_seen || set_done) begin
        fail("event_fallback outside the writes of a set");
      end else begin
        fallbacks_seen++;
      end
    end
  endtask

  // round_ready is low in the clock after a reset clock, while solving, in the two clocks from the
  // end of a solve (set_done, or a discard pulse in its clock), and in the clock after one with
  // nulling disabled or a set waiting
  task automatic check_offer();
    bit expect_ready;
    longint due;
    if (set_done) ready_low_until = cycle + 1;
    if (set_discard && round_open && round_abandoned && discard_cycle == cycle && writes_seen == set_words_built()) begin
      due = handover_cycle + SOLVE_CLOCKS;
      if (last_write_cycle + 1 > due) due = last_write_cycle + 1;
      if (cycle == due) ready_low_until = cycle + 1;
    end
    expect_ready = !previous_reset && !status_solving && cycle > ready_low_until && previous_cfg_null &&
        !previous_set_waiting;
    ready_checked++;
    if (round_ready !== expect_ready) begin
      fail($sformatf("round_ready %b, expected %b (solving %b, reset %b, nulling %b, waiting %b before)", round_ready,
                     expect_ready, status_solving, previous_reset, previous_cfg_null, previous_set_waiting));
    end

    // Corner counts of a set only with its set_done
    if (set_done) begin
      int clamped;
      int nonpositive;
      clamped = previous_open ? previous_clamped : expect_clamped;
      nonpositive = previous_open ? previous_nonpositive : expect_nonpositive;
      clamped_seen = event_clamped;
      nonpositive_seen = event_nonpositive;
      if (event_clamped !== clamped[3:0] || event_nonpositive !== nonpositive[9:0]) begin
        fail($sformatf("event_clamped %0d and event_nonpositive %0d with set_done, expected %0d and %0d",
                       event_clamped, event_nonpositive, clamped, nonpositive));
      end
    end else if (event_clamped !== 0 || event_nonpositive !== 0) begin
      fail($sformatf("event_clamped %0d and event_nonpositive %0d without set_done", event_clamped,
                     event_nonpositive));
    end
  endtask

  function automatic int set_words_built();
    return 64 * (LANES < 16 ? LANES : 16);
  endfunction

  // Trace the codebook port and the set bank from the handover clock on
  always @(posedge clk) begin
    if (!in_reset && round_open && !round_abandoned && cycle >= handover_cycle && !done_seen) begin
      ready_log.push_back(null_cb_ready);
      read_log.push_back(null_cb_valid);
      address_log.push_back(int'(null_cb_addr));
      if (set_bank_busy != 0) busy_seen = 1'b1;
    end
  end

  // Codebook reads, set writes, SOLVING and set_done against the schedule of the specification
  // (Nulling solver, Order and timing), driven by the ready that the port gave. The durations hold
  // for the 16-element build with four lanes per engine and no busy set bank.
  task automatic check_schedule_round(input string name);
    bit expect_read[$];
    int expect_address[$];
    int last_step[16];
    int last_issue[16];
    int back_last[16];
    int weights;
    int elements;
    int clock;
    int forward_start;
    int first_row;
    int forms_start;
    int first_issue;
    int last_write;
    int expect_done;
    int read_errors;
    int write_errors;

    if (LANES != 16 || MACS != 4 || busy_seen) begin
      $display("tb_bw_null: round %s: schedule not checked (build or busy set bank)", name);
      return;
    end
    elements = LANES < 16 ? LANES : 16;
    weights = 4 * elements;
    read_errors = 0;
    write_errors = 0;
    for (int group = 0; group < 16; group++) begin
      // Codebook steps of the group
      if (group == 0) clock = 2;
      else if (group == 1) clock = last_step[0] + 2;
      else clock = (last_step[group-1] > last_issue[group-2] ? last_step[group-1] : last_issue[group-2]) + 2;
      for (int direction = 4 * group; direction < 4 * group + 4; direction++) begin
        for (int element = 0; element < 16; element++) begin
          if (masked_element(element)) begin
            clock++;
            continue;
          end
          if (clock >= ready_log.size()) break;
          while (expect_read.size() < clock) begin
            expect_read.push_back(1'b0);
            expect_address.push_back(0);
          end
          expect_read.push_back(1'b1);
          expect_address.push_back(16 * direction + element);
          while (clock + 1 < ready_log.size() && !ready_log[clock]) begin
            clock++;
            expect_read.push_back(1'b1);
            expect_address.push_back(16 * direction + element);
          end
          clock++;
        end
      end
      last_step[group] = clock - 1;

      // Substitutions, forms and weights of the group
      forward_start = 926;
      if (group >= 1 && back_last[group-1] + 2 > forward_start) forward_start = back_last[group-1] + 2;
      if (last_step[group] + 5 > forward_start) forward_start = last_step[group] + 5;
      if (group >= 2 && last_issue[group-2] + 2 > forward_start) forward_start = last_issue[group-2] + 2;
      // The first row of a later group waits for the last row of the group before. Its forward
      // substitution runs 157 clocks from 9 clocks after that row or from its own start, whichever
      // is later, which gives the 164 clocks of a group that starts two clocks after the one before.
      first_row = forward_start;
      if (group >= 1 && back_last[group-1] + 9 > first_row) first_row = back_last[group-1] + 9;
      back_last[group] = first_row + 157 - 1 + 165;
      forms_start = back_last[group] + 11;
      if (group >= 1 && last_issue[group-1] + 2 > forms_start) forms_start = last_issue[group-1] + 2;
      first_issue = forms_start + 135;
      last_issue[group] = first_issue + weights - 1;
      for (int index = 0; index < weights; index++) begin
        int word;
        word = 16 * (4 * group + index / elements) + index % elements;
        if (write_clock[word] - handover_cycle != first_issue + index + 4) begin
          write_errors++;
          if (write_errors <= 5) begin
            fail($sformatf("round %s: word %0d written %0d clocks after the handover, the schedule gives %0d", name,
                           word, write_clock[word] - handover_cycle, first_issue + index + 4));
          end
        end
      end
    end

    // Every clock of the port against the expected reads
    for (int index = 0; index < read_log.size(); index++) begin
      bit expected;
      expected = index < expect_read.size() ? expect_read[index] : 1'b0;
      if (read_log[index] !== expected || (expected && address_log[index] != expect_address[index])) begin
        read_errors++;
        if (read_errors <= 5) begin
          fail($sformatf("round %s: clock %0d after the handover: read %b of word %0d, the schedule gives %b of word %0d",
                         name, index, read_log[index], address_log[index], expected,
                         index < expect_address.size() ? expect_address[index] : 0));
        end
      end
    end

    // SOLVING through the last step, set_done in the clock after it
    last_write = last_issue[15] + 4;
    expect_done = (last_write > SOLVE_CLOCKS - 1 ? last_write : SOLVE_CLOCKS - 1) + 1;
    if (done_cycle - handover_cycle != expect_done) begin
      fail($sformatf("round %s: set_done %0d clocks after the handover, the schedule gives %0d", name,
                     done_cycle - handover_cycle, expect_done));
    end
    schedules_checked++;
    $display("tb_bw_null: round %s: schedule gives the last read step at %0d, the last write at %0d and set_done at %0d; %0d read and %0d write clocks differ",
             name, last_step[15], last_write, expect_done, read_errors, write_errors);
  endtask

  // Load one round of the stimulus into the estimate half and the codebook bank
  task automatic load_round(input int case_seed, input int kind, input int loading, input int mask, input int interferers,
                            input int snapshots, input int extra_shift, input int half, input int host_bank);
    null_case(case_seed, kind, loading, mask, interferers, snapshots, extra_shift, LANES);
    fill_memories(half, host_bank);
  endtask

  // Copy the stimulus round into one estimate half and codebook bank
  task automatic fill_memories(input int half, input int host_bank);
    for (int subband = 0; subband < SUBBANDS; subband++) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        estimate_memory[half][pair][subband] = {null_estimate_imag(subband, pair), null_estimate_real(subband, pair)};
      end
    end

    // Fill the other half and bank with noise, so a wrong read shows
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int subband = 0; subband < SUBBANDS; subband++) estimate_memory[1-half][pair][subband] = {$urandom, $urandom};
    end
    for (int word = 0; word < WORDS; word++) begin
      for (int subband = 0; subband < SUBBANDS; subband++) begin
        codebook[host_bank][word][32*subband+:32] = null_quiescent(word / 16, word % 16, subband);
        codebook[1-host_bank][word][32*subband+:32] = $urandom;
      end
    end
    for (int subband = 0; subband < SUBBANDS; subband++) begin
      round_exponent[5*subband+:5] = null_estimate_exponent(subband);
    end
  endtask

  // Hand the round over and expect it to be taken
  task automatic hand_over(input int loading, input int mask, input int half, input int host_bank,
                           input bit immediate = 1'b0);
    if (!immediate) @(negedge clk);

    // Keep the expectations of a round whose set_done falls in this clock
    previous_open = round_open && !done_seen && !round_abandoned;
    previous_set_bank = expect_set_bank;
    previous_host_bank = expect_host_bank;
    previous_mask = expect_mask;
    previous_clamped = expect_clamped;
    previous_nonpositive = expect_nonpositive;
    expect_clamped = null_expected_clamped();
    expect_nonpositive = null_expected_nonpositive();
    cfg_null = 1'b1;
    cfg_load = loading[3:0];
    cfg_bank = host_bank[0];
    round_half = half[0];
    round_mask = mask[LANES-1:0];
    round_valid = 1'b1;
    expect_mask = mask[LANES-1:0];
    expect_host_bank = host_bank;
    expect_half = half;
    if (set_applied_valid) expect_set_bank = !set_applied_bank;
    else if (set_bank_busy[0]) expect_set_bank = 1;
    else expect_set_bank = 0;
    round_open = 1'b1;
    round_abandoned = 1'b0;
    handover_cycle = cycle;
    last_write_cycle = -1;
    writes_seen = 0;
    saturated_seen = 0;
    fallbacks_seen = 0;
    done_seen = 1'b0;
    estimate_reads = 0;
    for (int word = 0; word < WORDS; word++) begin
      reads_seen[word] = 0;
      write_clock[word] = -1;
      written[word] = 0;
    end
    for (int subband = 0; subband < SUBBANDS; subband++) mismatches[subband] = 0;
    ready_log.delete();
    read_log.delete();
    address_log.delete();
    busy_seen = 1'b0;
    @(negedge clk);
    round_valid = 1'b0;
    cfg_load = $urandom;
    cfg_bank = $urandom;
    round_half = $urandom;
    round_mask = {$urandom, $urandom};
    if (!status_solving) fail("status_solving low in the clock after the handover");
  endtask

  // Wait for set_done, then check the round
  task automatic finish_round(input string name, input bit next_at_once = 1'b0);
    int elapsed;
    int expect_done;
    while (!done_seen && cycle - handover_cycle < ROUND_WATCHDOG) @(negedge clk);
    if (!done_seen) $fatal(1, "tb_bw_null: watchdog, no set_done %0d clocks after the handover", ROUND_WATCHDOG);
    if (!next_at_once) begin
      repeat (SUBBANDS + 4) @(negedge clk);
      if (status_solving) fail("status_solving high after set_done");
    end

    // Timing of the completion
    elapsed = int'(last_write_cycle - handover_cycle);
    expect_done = (elapsed + 1 > SOLVE_CLOCKS) ? elapsed + 1 : SOLVE_CLOCKS;
    if (done_cycle - handover_cycle != expect_done) begin
      fail($sformatf("set_done %0d clocks after the handover, expected %0d (last write at %0d)",
                     done_cycle - handover_cycle, expect_done, elapsed));
    end
    if (elapsed > solve_worst) solve_worst = elapsed;
    if (elapsed < solve_best) solve_best = elapsed;
    if (elapsed >= SOLVE_CLOCKS) solve_over_target++;
    check_round(name);
    if (check_schedule) check_schedule_round(name);
    $display("tb_bw_null: round %s: last write %0d clocks after the handover, set_done at %0d, %0d fallbacks, %0d saturated, %0d subbands clamped, %0d directions not positive",
             name, elapsed, done_cycle - handover_cycle, fallbacks_seen, saturated_seen, clamped_seen,
             nonpositive_seen);
    round_open = 1'b0;
    rounds_checked++;
  endtask

  // Reads, writes, counts and float64 accuracy of the round
  task automatic check_round(input string name);
    int identity_failures;
    int words;

    // Every word read and written once
    words = 0;
    for (int word = 0; word < WORDS; word++) begin
      int element;
      element = word % 16;
      if (element < LANES) words++;
      if (reads_seen[word] != (masked_element(element) ? 0 : 1)) begin
        fail($sformatf("codebook word %0d read %0d times", word, reads_seen[word]));
      end
      if (written[word] != (element < LANES ? 1 : 0)) begin
        fail($sformatf("set word %0d written %0d times", word, written[word]));
      end
    end
    if (writes_seen != words) fail($sformatf("%0d set writes, expected %0d", writes_seen, words));
    if (estimate_reads != 16 + PAIRS) fail($sformatf("%0d estimate reads, expected %0d", estimate_reads, 16 + PAIRS));

    // Weights that differ, by subband
    for (int subband = 0; subband < SUBBANDS; subband++) begin
      if (mismatches[subband] != 0) begin
        $display("tb_bw_null: round %s: subband %0d has %0d weights that differ, reference fallback %0d", name,
                 subband, mismatches[subband], null_expected_fallback(subband));
      end
    end

    // Counts against the reference
    if (fallbacks_seen != null_expected_fallbacks()) begin
      fail($sformatf("%0d fallback pulses, expected %0d", fallbacks_seen, null_expected_fallbacks()));
    end
    if (saturated_seen != null_expected_saturated()) begin
      fail($sformatf("%0d saturated weights counted, expected %0d", saturated_seen, null_expected_saturated()));
    end

    // Float64 accuracy of what was written
    identity_failures = null_float_check(1);
    if (identity_failures != 0) fail($sformatf("%0d identity weights more than 1 LSB from w", identity_failures));
  endtask

  task automatic run_round(input string name, input int case_seed, input int kind, input int loading, input int mask,
                           input int interferers, input int snapshots, input int extra_shift);
    int half;
    int host_bank;
    half = $urandom % 2;
    host_bank = $urandom % 2;
    $display("tb_bw_null: round %s, kind %0d, L %0d, mask %h, half %0d, host bank %0d", name, kind, loading, mask, half,
             host_bank);
    load_round(case_seed, kind, loading, mask, interferers, snapshots, extra_shift, half, host_bank);
    hand_over(loading, mask, half, host_bank);

    // A second handover during the solve, from the other half, must be ignored
    if (late_handover > 0) begin
      fork
        begin
          repeat (late_handover) @(negedge clk);
          $display("tb_bw_null: second handover at cycle %0d, during the solve", cycle);
          round_valid = 1'b1;
          round_half = !half[0];
          round_mask = 0;
          @(negedge clk);
          round_valid = 1'b0;
        end
      join_none
    end
    finish_round(name);
  endtask

  // Rounds without fallbacks, each handed over in the clock after the previous set_done
  task automatic back_to_back(input int rounds);
    int half;
    int host_bank;
    for (int index = 0; index < rounds; index++) begin
      half = index % 2;
      host_bank = (index / 2) % 2;
      $display("tb_bw_null: round back-to-back-%0d, half %0d, host bank %0d", index, half, host_bank);
      load_round(seed * 20 + index, KIND_WELL, 6, 0, 2, 256, 0, half, host_bank);
      hand_over(6, 0, half, host_bank, index > 0);
      finish_round($sformatf("back-to-back-%0d", index), 1'b1);
    end
    repeat (SUBBANDS + 4) @(negedge clk);
    if (status_solving) fail("status_solving high after set_done");
  endtask

  // Abandon a solve with the discard pulse after a given number of clocks
  task automatic discard_round(input int case_seed, input int after);
    int half;
    int host_bank;
    half = $urandom % 2;
    host_bank = $urandom % 2;
    $display("tb_bw_null: discard %0d clocks after the handover", after + 1);
    load_round(case_seed, KIND_WELL, 6, 0, 2, 256, 0, half, host_bank);
    hand_over(6, 0, half, host_bank);
    repeat (after) @(negedge clk);
    set_discard = 1'b1;
    round_abandoned = 1'b1;
    discard_cycle = cycle;
    @(negedge clk);
    set_discard = 1'b0;
    if (status_solving) fail("status_solving high in the clock after the discard");
    repeat (SOLVE_CLOCKS + 3000) @(negedge clk);
    if (done_seen) fail("set_done after a discard");
    round_open = 1'b0;
  endtask

  // A round that must be dropped: the solver writes and reads nothing
  task automatic dropped_round(input string why);
    $display("tb_bw_null: round dropped, %s", why);
    @(negedge clk);
    round_valid = 1'b1;
    round_half = $urandom;
    round_mask = 0;
    @(negedge clk);
    round_valid = 1'b0;
    if (status_solving) fail($sformatf("round taken with %s", why));
    repeat (200) @(negedge clk);
  endtask

  task automatic apply_reset(input int clocks, input bit at_once = 1'b0);
    if (!at_once) @(negedge clk);
    rst = 1'b1;
    in_reset = 1'b1;
    round_valid = 1'b0;
    set_discard = 1'b0;
    repeat (clocks) begin
      @(negedge clk);
      if (null_cb_valid || est_rd_valid || set_wr_valid || set_done || event_fallback || event_saturated != 0 ||
          status_solving) begin
        fail("output active in reset");
      end
    end
    round_open = 1'b0;
    rst = 1'b0;
    in_reset = 1'b0;
  endtask

  // Scenarios
  task automatic run_test();
    case (test)
      "well": begin
        for (int index = 0; index < 4; index++) begin
          run_round($sformatf("well-%0d", index), seed * 10 + index, KIND_WELL, 4 + 2 * index, 0, 1 + index % 3,
                    256 << index % 2, 0);
        end
      end
      "interferers": begin
        run_round("one interferer", seed, KIND_WELL, 8, 0, 1, 512, 0);
        late_handover = 2500;
        run_round("two interferers, second handover ignored", seed + 1, KIND_WELL, 8, 0, 2, 512, 0);
        late_handover = 0;
      end
      "ill": begin
        run_round("ill L=15", seed, KIND_ILL, 15, 0, 2, 8, 0);
        run_round("ill L=15 rank 1", seed + 1, KIND_ILL, 15, 0, 1, 1, 0);
        run_round("ill L=0", seed + 2, KIND_ILL, 0, 0, 2, 8, 0);
        run_round("ill L=0 rank 3", seed + 3, KIND_ILL, 0, 0, 3, 3, 0);
      end
      "masked": begin
        run_round("one lane masked", seed, KIND_WELL, 10, 'h0001, 2, 256, 0);
        run_round("four lanes masked", seed + 1, KIND_WELL, 12, 'h8421, 1, 256, 0);
        run_round("all but one masked", seed + 2, KIND_WELL, 6, 'hfffe & ((1 << LANES) - 1), 1, 256, 0);
        run_round("identity, lanes masked", seed + 3, KIND_IDENTITY, 15, 'h0300, 0, 0, 0);
      end
      "zero": begin
        run_round("some subbands zero", seed, KIND_ZERO, 6, 0, 1, 256, 0);
        run_round("all zero, one lane unmasked", seed + 1, KIND_WELL, 6, 'hfffe & ((1 << LANES) - 1), 0, 0, 0);
        run_round("all zero, every lane masked", seed + 2, KIND_WELL, 6, (1 << LANES) - 1, 0, 0, 0);
      end
      "saturate": begin
        run_round("saturate L=15", seed, KIND_SATURATE, 15, 0, 2, 256, 0);
        run_round("saturate L=10", seed + 1, KIND_SATURATE, 10, 0, 1, 256, 0);
      end
      "extremes": begin
        run_round("tiny estimate", seed, KIND_TINY, 8, 0, 1, 16, 0);
        run_round("full-scale estimate", seed + 1, KIND_FULL_SCALE, 6, 0, 1, 512, 0);
        run_round("limits", seed + 2, KIND_LIMITS, 0, 0, 0, 0, 0);
        run_round("limits L=15", seed + 3, KIND_LIMITS, 15, 'h0010, 0, 0, 0);
        run_round("indefinite", seed + 4, KIND_INDEFINITE, 15, 0, 0, 0, 0);
      end
      "pair": begin
        run_round("one pair, L=4", seed, KIND_PAIR, 4, 0, 0, 0, 0);
        run_round("pairs of the first b + 2 elements in subband b, L=4", seed, KIND_PAIR, 4, 0, 1, 0, 0);
      end
      "identity": begin
        run_round("identity L=0", seed, KIND_IDENTITY, 0, 0, 0, 0, 0);
        run_round("identity L=4", seed + 1, KIND_IDENTITY, 4, 0, 0, 0, 0);
        run_round("identity L=15", seed + 2, KIND_IDENTITY, 15, 'h8001, 0, 0, 0);
      end
      "random": begin
        for (int index = 0; index < 6; index++) begin
          run_round($sformatf("random-%0d", index), seed * 100 + index, KIND_RANDOM, $urandom % 16,
                    $urandom & ((1 << LANES) - 1) & 'h5a5a, 1 + $urandom % 3, 4 + $urandom % 300, 0);
        end
      end
      "clocks": begin
        // The period loads take at most a quarter of the codebook port
        stall_period = 4;
        check_solve_target = 1'b1;
        run_round("clocks, no mask", seed, KIND_WELL, 6, 0, 2, 256, 0);
        run_round("clocks, one lane masked", seed + 1, KIND_WELL, 6, 'h0002, 2, 256, 0);
        stall_period = 0;
        stall_burst = 256;
        run_round("clocks, port taken 256 clocks in every 1,024", seed + 2, KIND_WELL, 6, 0, 2, 256, 0);
        stall_burst = 0;
      end
      "discard_done": begin
        // A discard in the clock in which set_done would come
        discard_round(seed, SOLVE_CLOCKS - 1);
        run_round("after the discard", seed + 1, KIND_WELL, 6, 0, 2, 256, 0);
      end
      "back_to_back": begin
        back_to_back(3);
      end
      "ownership": begin
        // Applied set in bank 0, so the set goes to bank 1, whose busy bit pulses
        set_applied_valid = 1'b1;
        set_applied_bank = 1'b0;
        busy_percent = 20;
        run_round("set bank 1 with busy pulses", seed, KIND_WELL, 6, 0, 1, 256, 0);
        set_applied_bank = 1'b1;
        run_round("set bank 0 with busy pulses", seed + 1, KIND_WELL, 6, 0, 1, 256, 0);
        set_applied_valid = 1'b0;
        busy_percent = 0;
        set_bank_busy = 2'b01;
        run_round("no applied set, bank 0 busy", seed + 2, KIND_WELL, 6, 0, 1, 256, 0);
        set_bank_busy = 2'b00;
        cfg_null = 1'b0;
        dropped_round("nulling disabled");
        set_waiting = 1'b1;
        dropped_round("a set waiting");
        set_waiting = 1'b0;
        run_round("after the dropped rounds", seed + 3, KIND_WELL, 6, 0, 1, 256, 0);
      end
      "discard": begin
        discard_round(seed, 0);
        discard_round(seed + 1, 150);
        discard_round(seed + 2, 3000);
        discard_round(seed + 4, SOLVE_CLOCKS - 401);
        run_round("after the discards", seed + 3, KIND_WELL, 6, 0, 2, 256, 0);
      end
      "reset": begin
        int points[3];

        // Reset during the estimate reads, the substitutions, and after the last write
        points[0] = 5;
        points[1] = 2000 + $urandom % 2000;
        points[2] = SOLVE_CLOCKS - 400;
        for (int index = 0; index < 3; index++) begin
          load_round(seed + 2 * index, KIND_WELL, 6, 0, 2, 256, 0, index % 2, 1 - index % 2);
          hand_over(6, 0, index % 2, 1 - index % 2);
          repeat (points[index]) @(negedge clk);
          $display("tb_bw_null: reset %0d clocks after the handover", cycle - handover_cycle + 1);
          apply_reset(3);

          // A round in the first clock after reset
          load_round(seed + 2 * index + 1, KIND_WELL, 8, 'h0004, 1, 256, 0, 1 - index % 2, index % 2);
          hand_over(8, 'h0004, 1 - index % 2, index % 2, 1'b1);
          finish_round($sformatf("first clock after reset %0d", index));
        end
      end
      default: begin
        bit found;
        run_corner_test(found);
        if (!found) $fatal(1, "tb_bw_null: unknown test %s", test);
      end
    endcase
  endtask

  `include "tb_bw_null_corners.svh"

  // Busy pulses on the bank that the set goes to
  always @(posedge clk) begin
    if (busy_percent > 0 && !in_reset) begin
      set_bank_busy[expect_set_bank] <= ($urandom % 100) < busy_percent;
      set_bank_busy[1-expect_set_bank] <= set_applied_valid && set_applied_bank == 1 - expect_set_bank;
    end
  end

  // Port trace, off unless +port_trace=<file> is given
  int trace_file = 0;

  initial begin
    string trace_name;
    if ($value$plusargs("port_trace=%s", trace_name)) begin
      trace_file = $fopen(trace_name, "w");
      if (trace_file == 0) $fatal(1, "tb_bw_null: cannot open port trace %s", trace_name);
      $display("tb_bw_null: port trace in %s", trace_name);
      $fdisplay(trace_file, {"# cycle rst round_ready est_rd_valid est_rd_half est_rd_pair null_cb_valid ",
                             "null_cb_bank null_cb_addr set_wr_valid set_wr_bank set_wr_enable set_wr_addr ",
                             "set_wr_data set_done set_done_bank set_done_host_bank set_done_mask ",
                             "event_fallback event_saturated event_clamped event_nonpositive status_solving"});
    end
  end

  // Sample every output at the edge that ends its clock
  always @(posedge clk) begin
    if (trace_file != 0) begin
      $fdisplay(trace_file, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", cycle, rst,
                round_ready, est_rd_valid, est_rd_half, est_rd_pair, null_cb_valid, null_cb_bank, null_cb_addr,
                set_wr_valid, set_wr_bank, set_wr_enable, set_wr_addr, set_wr_data, set_done, set_done_bank,
                set_done_host_bank, set_done_mask, event_fallback, event_saturated, event_clamped,
                event_nonpositive, status_solving);
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "well";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    rounds_checked = 0;
    solve_worst = 0;
    solve_best = 1 << 30;
    solve_over_target = 0;
    check_solve_target = 1'b0;
    late_handover = 0;
    stall_percent = 25;
    stall_period = 0;
    stall_burst = 0;
    stall_window = 0;
    stall_busy = 0;
    stall_origin = 0;
    previous_open = 1'b0;
    previous_reset = 1'b1;
    previous_cfg_null = 1'b0;
    previous_set_waiting = 1'b0;
    ready_low_until = -1;
    ready_checked = 0;
    check_schedule = 1'b0;
    schedules_checked = 0;
    busy_percent = 0;
    round_open = 1'b0;
    round_abandoned = 1'b0;
    cfg_null = 1'b1;
    cfg_load = 0;
    cfg_bank = 0;
    round_valid = 1'b0;
    round_half = 1'b0;
    round_mask = 0;
    round_exponent = 0;
    set_bank_busy = 2'b00;
    set_applied_valid = 1'b0;
    set_applied_bank = 1'b0;
    set_waiting = 1'b0;
    set_discard = 1'b0;
    rst = 1'b1;
    in_reset = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    in_reset = 1'b0;
    @(negedge clk);

    $display("tb_bw_null: test %s, seed %0d, LANES %0d, MACS %0d", test, seed, LANES, MACS);
    run_test();

    // Figures
    if (rounds_checked > 0) begin
      $display("tb_bw_null: %0d rounds, last write %0d to %0d clocks after the handover (target %0d)", rounds_checked,
               solve_best, solve_worst, SOLVE_CLOCKS);
    end
    if (null_vectors() > 0) begin
      $display("tb_bw_null: float64 error: worst vector %.1f dB, all vectors %.1f dB over %0d vectors",
               null_worst_error_db(), null_total_error_db(), null_vectors());
    end
    if (null_depths() > 0) begin
      $display("tb_bw_null: interferer response against the quiescent peak: mean %.1f dB, shallowest %.1f dB",
               null_mean_depth_db(), null_shallowest_depth_db());
    end
    if (null_identity_words() > 0) begin
      $display("tb_bw_null: identity: %0d weights, %0d not equal to w", null_identity_words(), null_identity_inexact());
    end
    $display("tb_bw_null: round_ready checked in %0d clocks", ready_checked);
    if (check_schedule) $display("tb_bw_null: schedule checked in %0d rounds", schedules_checked);
    if (check_schedule && schedules_checked == 0) fail("no round checked against the schedule");
    if (check_solve_target && solve_over_target > 0) begin
      $display("tb_bw_null: %0d rounds wrote their last weight %0d clocks or more after the handover",
               solve_over_target, SOLVE_CLOCKS);
      fail("solve time over the target");
    end
    if (errors == 0 && rounds_checked > 0) begin
      $display("tb_bw_null: PASS");
    end else begin
      $display("tb_bw_null: FAIL, %0d errors", errors);
      $fatal(1, "tb_bw_null: failed");
    end
    $finish;
  end

endmodule
