// Inverse transform and delay window testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_ifft;

  parameter SLOTS = 4;
  parameter LOG2N_MAX = 12;
  parameter SEED = 1;
  parameter TONE_FRAMES = 0;

  localparam TAG_W = `BW_TAG_W;
  localparam TAGS = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam INDEX_W = `BW_INDEX_W;
  localparam WIN_INDEX_W = `BW_WIN_INDEX_W;
  localparam WIN_BINS = `BW_WIN_BINS;
  localparam DATA_W = SLOTS * 32;
  localparam HISTORY = 1 << 14;
  localparam WATCHDOG_CYCLES = 4000000;

  // Frame kinds of the model
  localparam KIND_RANDOM = 0;
  localparam KIND_PATH = 1;
  localparam KIND_BIN = 2;
  localparam KIND_SATURATE = 3;
  localparam KIND_MULTIPATH = 4;

  // Result groups
  localparam GROUP_PATH = 1;
  localparam GROUP_BIN = 2;
  localparam GROUP_LEVEL = 10;
  localparam GROUP_CHANNEL = 40;
  localparam GROUP_OTHER = 30;

  localparam int LEVEL_RMS = 5820;

  import "DPI-C" function void ifft_model_frame(
    int id,
    int slots,
    int log2n,
    int kind,
    int parameter_value,
    int seed
  );
  import "DPI-C" function int ifft_model_input(
    int id,
    int slot,
    int position
  );
  import "DPI-C" function int ifft_model_output(
    int id,
    int slot,
    int position
  );
  import "DPI-C" function int ifft_model_saturated(
    int id,
    int position
  );
  import "DPI-C" function void ifft_model_measure(
    int id,
    int slot,
    int position,
    int packed_value,
    int group
  );
  import "DPI-C" function real ifft_model_snr_db(int group);
  import "DPI-C" function real ifft_model_worst_error(int group);
  import "DPI-C" function real ifft_model_bins(int group);
  import "DPI-C" function void ifft_model_release(int id);

  logic                   clk = 1'b0;
  logic                   rst;
  logic [`BW_LOG2N_W-1:0] cfg_log2n;
  logic [ TAGS*CFG_W-1:0] table_cfg;
  logic                   s_valid;
  logic                   s_sop;
  logic [      TAG_W-1:0] s_tag;
  logic [    INDEX_W-1:0] s_index;
  logic [     DATA_W-1:0] s_data;
  wire                    m_valid;
  wire                    m_sop;
  wire  [      TAG_W-1:0] m_tag;
  wire  [WIN_INDEX_W-1:0] m_index;
  wire  [     DATA_W-1:0] m_data;
  wire                    done_valid;
  wire  [      TAG_W-1:0] done_tag;
  wire                    done_complete;
  wire                    event_saturation;

  always #1 clk = ~clk;

  bw_ifft #(
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .cfg_log2n       (cfg_log2n),
      .table_cfg       (table_cfg),
      .s_valid         (s_valid),
      .s_sop           (s_sop),
      .s_tag           (s_tag),
      .s_index         (s_index),
      .s_data          (s_data),
      .m_valid         (m_valid),
      .m_sop           (m_sop),
      .m_tag           (m_tag),
      .m_index         (m_index),
      .m_data          (m_data),
      .done_valid      (done_valid),
      .done_tag        (done_tag),
      .done_complete   (done_complete),
      .event_saturation(event_saturation)
  );

  // A frame of the plan
  typedef struct {
    int id;
    int tag;
    int log2n;
    int start;
    int length;
    int gap;
    bit check;
    int group;
  } frame_t;

  frame_t plan[$];
  frame_t in_flight[$];

  int cycle;
  bit rst_seen;
  int errors;
  int next_id;
  int next_tag;
  int flush_cycle;
  int frames_checked;
  int frames_passed;
  int bins_checked;
  int done_seen;
  int done_complete_seen;
  int saturation_seen;

  bit history_valid[HISTORY];
  bit history_sop[HISTORY];
  int history_tag[HISTORY];

  // Expected state of the window stage
  bit exp_open;
  bit exp_pending;
  bit exp_window_last;
  bit exp_frame_last;
  int exp_position;
  int exp_mismatches;
  int exp_window_bins;
  frame_t exp_frame;

  function automatic int latency(input int log2n);
    return (1 << log2n) + 2 * log2n + 3 * ((log2n - 1) / 2) + 1;
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $error("tb_bw_ifft: cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_seen <= rst;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_bw_ifft: watchdog after %0d cycles", cycle);
    end
    if (rst && rst_seen) begin
      if (m_valid || done_valid || event_saturation) begin
        fail("output valid during reset");
      end
    end else if (!rst) begin
      check_output();
    end
  end

  // Follow the frame at the window stage from the delayed input, as the
  // specification states it, and compare
  task automatic check_output();
    int past;
    bit valid;
    bit sop;
    int tag;
    bit expect_done;
    bit expect_complete;
    bit in_window;
    int offset;
    int size;

    past  = cycle - latency(cfg_log2n);
    valid = 1'b0;
    sop   = 1'b0;
    tag   = 0;
    if (past >= flush_cycle) begin
      valid = history_valid[past%HISTORY];
      sop   = history_sop[past%HISTORY];
      tag   = history_tag[past%HISTORY];
    end

    // Done in the clock after the window's last bin or the frame's last position
    expect_done     = exp_pending && (exp_window_last || exp_frame_last ||
                                      (exp_open && (!valid || sop)));
    expect_complete = exp_window_last;
    if (done_valid !== expect_done) begin
      fail($sformatf("done_valid %b, expected %b", done_valid, expect_done));
    end else if (expect_done) begin
      done_seen++;
      if (done_tag !== exp_frame.tag[TAG_W-1:0] || done_complete !== expect_complete) begin
        fail($sformatf(
             "done tag %0d complete %b, expected %0d %b",
             done_tag,
             done_complete,
             exp_frame.tag,
             expect_complete
             ));
      end
      if (done_complete) begin
        done_complete_seen++;
      end
      finish_frame();
      exp_pending = 1'b0;
    end

    if (valid && sop) begin
      if (in_flight.size() == 0) begin
        fail("start of a frame that was never sent");
      end else begin
        if (exp_pending) begin
          fail("frame started before the last one was done");
        end
        exp_frame       = in_flight.pop_front();
        exp_open        = 1'b1;
        exp_pending     = 1'b1;
        exp_position    = 0;
        exp_mismatches  = 0;
        exp_window_bins = 0;
      end
    end else if (exp_open && valid) begin
      exp_position++;
    end else begin
      exp_open = 1'b0;
    end

    size            = 1 << exp_frame.log2n;
    offset          = exp_position - exp_frame.start;
    in_window       = exp_open && offset >= 0 && offset < WIN_BINS;
    exp_window_last = in_window && offset == WIN_BINS - 1;
    exp_frame_last  = exp_open && exp_position == size - 1;

    if (m_valid !== in_window) begin
      fail($sformatf("m_valid %b, expected %b", m_valid, in_window));
    end else if (in_window) begin
      if (m_sop !== (offset == 0) || m_index !== offset[WIN_INDEX_W-1:0] ||
          m_tag !== exp_frame.tag[TAG_W-1:0]) begin
        fail($sformatf(
             "window bin sop %b index %0d tag %0d, expected %b %0d %0d",
             m_sop,
             m_index,
             m_tag,
             offset == 0,
             offset,
             exp_frame.tag
             ));
      end
      check_bin();
    end else if (event_saturation) begin
      fail("event_saturation outside the window");
    end

    if (exp_frame_last) begin
      exp_open = 1'b0;
    end
  endtask

  task automatic check_bin();
    int actual;
    int expected;

    exp_window_bins++;
    if (event_saturation) begin
      saturation_seen++;
    end
    if (!exp_frame.check) begin
      return;
    end
    bins_checked++;
    if (event_saturation !== ifft_model_saturated(exp_frame.id, exp_position)) begin
      fail($sformatf("event_saturation %b at position %0d", event_saturation, exp_position));
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      actual   = m_data[slot*32+:32];
      expected = ifft_model_output(exp_frame.id, slot, exp_position);
      if (actual !== expected) begin
        if (exp_mismatches == 0) begin
          fail($sformatf(
               "frame %0d slot %0d position %0d: %h, expected %h",
               exp_frame.id,
               slot,
               exp_position,
               actual,
               expected
               ));
        end
        exp_mismatches++;
      end
      ifft_model_measure(exp_frame.id, slot, exp_position, actual, exp_frame.group);
    end
  endtask

  task automatic finish_frame();
    if (exp_frame.check) begin
      frames_checked++;
      if (exp_mismatches != 0) begin
        fail($sformatf("frame %0d: %0d window values differ", exp_frame.id, exp_mismatches));
      end else if (exp_window_bins != WIN_BINS) begin
        fail($sformatf("frame %0d: %0d window bins", exp_frame.id, exp_window_bins));
      end else begin
        frames_passed++;
      end
    end
    ifft_model_release(exp_frame.id);
  endtask

  task automatic add_frame(input int kind, input int parameter_value, input int start,
                           input int length, input int gap, input int group);
    frame_t frame;
    frame.id     = next_id++;
    frame.tag    = next_tag;
    next_tag     = (next_tag + 1) % TAGS;
    frame.log2n  = cfg_log2n;
    frame.start  = start;
    frame.length = length;
    frame.gap    = gap;
    frame.check  = 1'b1;
    frame.group  = group;
    ifft_model_frame(frame.id, SLOTS, frame.log2n, kind, parameter_value, SEED);
    plan.push_back(frame);
  endtask

  // A frame is exact when it is full, its window fits, and every start that
  // enters before its last position leaves comes a whole number of frames
  // after its own
  task automatic mark_damaged();
    int start[$];
    int time_now;
    int size;
    time_now = 0;
    foreach (plan[index]) begin
      time_now += plan[index].gap;
      start.push_back(time_now);
      time_now += plan[index].length;
    end
    foreach (plan[index]) begin
      size = 1 << plan[index].log2n;
      if (plan[index].length < size || plan[index].start + WIN_BINS > size) begin
        plan[index].check = 1'b0;
      end
      for (int later = index + 1; later < plan.size(); later++) begin
        if (start[later] < start[index] + size - 1 + latency(
                plan[index].log2n
            ) && (start[later] - start[index]) % size != 0) begin
          plan[index].check = 1'b0;
        end
      end
    end
  endtask

  task automatic record_input(input bit valid, input bit sop, input int tag);
    history_valid[cycle%HISTORY] = valid;
    history_sop[cycle%HISTORY]   = sop;
    history_tag[cycle%HISTORY]   = tag;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      s_valid = 1'b0;
      s_sop   = 1'b0;
      s_data  = 'x;
      record_input(1'b0, 1'b0, 0);
    end
  endtask

  task automatic run_plan();
    frame_t frame;
    logic [CFG_W-1:0] entry;
    mark_damaged();
    while (plan.size() != 0) begin
      frame = plan.pop_front();
      idle(frame.gap);
      entry = table_cfg[frame.tag*CFG_W+:CFG_W];
      entry[`BW_CFG_WIN_START] = frame.start[11:0];
      for (int position = 0; position < frame.length; position++) begin
        @(negedge clk);
        if (position == 0) begin
          table_cfg[frame.tag*CFG_W+:CFG_W] = entry;
          in_flight.push_back(frame);
        end
        s_valid = 1'b1;
        s_sop   = (position == 0);
        s_tag   = frame.tag[TAG_W-1:0];
        s_index = position[INDEX_W-1:0];
        for (int slot = 0; slot < SLOTS; slot++) begin
          s_data[slot*32+:32] = ifft_model_input(frame.id, slot, position);
        end
        record_input(1'b1, position == 0, frame.tag);
      end
    end
    idle(latency(cfg_log2n) + 8);
    if (in_flight.size() != 0 || exp_pending) begin
      fail($sformatf("%0d frames did not finish", in_flight.size() + exp_pending));
      in_flight.delete();
      exp_pending = 1'b0;
      exp_open = 1'b0;
    end
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    s_valid = 1'b0;
    s_sop = 1'b0;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    flush_cycle = cycle;
    in_flight.delete();
    exp_open = 1'b0;
    exp_pending = 1'b0;
    exp_window_last = 1'b0;
    exp_frame_last = 1'b0;
  endtask

  task automatic set_size(input int log2n);
    cfg_log2n   = log2n[`BW_LOG2N_W-1:0];
    flush_cycle = cycle + 1;
  endtask

  task automatic report_group(input string name, input int group);
    if (ifft_model_bins(group) > 0) begin
      $display("tb_bw_ifft: %s: SNR %0.2f dB against float64, worst error %0.2f LSB, %0.0f bins",
               name, ifft_model_snr_db(group), ifft_model_worst_error(group), ifft_model_bins(group
               ));
    end
  endtask

  initial begin
    int sizes[3];
    int size_count;
    int size;
    int short_length;

    cycle              = 0;
    errors             = 0;
    next_id            = 0;
    next_tag           = 0;
    flush_cycle        = 0;
    frames_checked     = 0;
    frames_passed      = 0;
    bins_checked       = 0;
    done_seen          = 0;
    done_complete_seen = 0;
    saturation_seen    = 0;
    exp_open           = 1'b0;
    exp_pending        = 1'b0;
    exp_window_last    = 1'b0;
    exp_frame_last     = 1'b0;
    table_cfg          = '0;
    s_valid            = 1'b0;
    s_sop              = 1'b0;
    s_tag              = '0;
    s_index            = '0;
    s_data             = '0;
    rst                = 1'b1;
    cfg_log2n          = LOG2N_MAX[`BW_LOG2N_W-1:0];
    size_count         = LOG2N_MAX - 9;
    sizes              = '{10, 11, 12};
    $display("tb_bw_ifft: SLOTS %0d, LOG2N_MAX %0d, seed %0d", SLOTS, LOG2N_MAX, SEED);
    apply_reset(5);

    // Single paths at several delays, and single bins
    size = 1 << LOG2N_MAX;
    $display("tb_bw_ifft: single paths and single bins, N = %0d", size);
    set_size(LOG2N_MAX);
    add_frame(KIND_PATH, 0, 0, size, 0, GROUP_PATH);
    add_frame(KIND_PATH, 5, 0, size, 0, GROUP_PATH);
    add_frame(KIND_PATH, 1000, size - WIN_BINS, size, 0, GROUP_PATH);
    add_frame(KIND_PATH, size - 1, size - WIN_BINS, size, 0, GROUP_PATH);
    add_frame(KIND_BIN, 0, 0, size, 0, GROUP_OTHER);
    add_frame(KIND_BIN, size - 1, 3, size, 0, GROUP_OTHER);
    run_plan();
    report_group("single paths", GROUP_PATH);

    // A tone on every bin
    set_size(10);
    $display("tb_bw_ifft: a tone on every bin at N = 1024, %0d frames",
             (TONE_FRAMES > 0) ? TONE_FRAMES : 1024 / SLOTS);
    for (int frame = 0; frame < ((TONE_FRAMES > 0) ? TONE_FRAMES : 1024 / SLOTS); frame++) begin
      add_frame(KIND_BIN, frame * SLOTS, 0, 1024, 0, GROUP_BIN);
    end
    run_plan();
    report_group("tones", GROUP_BIN);

    // Random bins at every size, 12 dB below full scale, window moving
    for (int index = 0; index < size_count; index++) begin
      set_size(sizes[index]);
      size = 1 << sizes[index];
      $display("tb_bw_ifft: random frames at N = %0d, window changes back to back", size);
      add_frame(KIND_RANDOM, LEVEL_RMS, 0, size, 0, GROUP_LEVEL + sizes[index]);
      add_frame(KIND_RANDOM, LEVEL_RMS, size - WIN_BINS, size, 0, GROUP_LEVEL + sizes[index]);
      add_frame(KIND_RANDOM, LEVEL_RMS, (size - WIN_BINS) / 3, size, 0, GROUP_LEVEL + sizes[index]);
      add_frame(KIND_RANDOM, LEVEL_RMS, 0, size, 0, GROUP_LEVEL + sizes[index]);
      add_frame(KIND_RANDOM, 1000, (size - WIN_BINS) / 2, size, 0, GROUP_OTHER);
      add_frame(KIND_MULTIPATH, LEVEL_RMS, 0, size, 0, GROUP_CHANNEL + sizes[index]);
      add_frame(KIND_MULTIPATH, LEVEL_RMS, 0, size, 0, GROUP_CHANNEL + sizes[index]);
      run_plan();
      report_group($sformatf("bins 12 dB below full scale, N = %0d", size),
                   GROUP_LEVEL + sizes[index]);
      report_group($sformatf("eight paths, bins 12 dB below full scale, N = %0d", size),
                   GROUP_CHANNEL + sizes[index]);
    end

    // Saturation at the window rounding
    set_size(LOG2N_MAX);
    size = 1 << LOG2N_MAX;
    $display("tb_bw_ifft: bins lined up to saturate the window");
    add_frame(KIND_SATURATE, 11, 0, size, 0, GROUP_OTHER);
    add_frame(KIND_SATURATE, 700, 512, size, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
    run_plan();
    if (saturation_seen == 0) begin
      fail("no window bin saturated");
    end

    // A window that breaks the rule never completes
    $display("tb_bw_ifft: window start beyond the rule");
    add_frame(KIND_RANDOM, 2000, size - 100, size, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
    run_plan();

    // Size changes with the unit empty
    for (int index = size_count - 1; index >= 0; index--) begin
      size = 1 << sizes[index];
      $display("tb_bw_ifft: size change to N = %0d", size);
      set_size(sizes[index]);
      add_frame(KIND_RANDOM, 2000, size - WIN_BINS, size, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
      run_plan();
    end

    // Restarts, cut by the next start or by valid falling
    set_size(LOG2N_MAX);
    size = 1 << LOG2N_MAX;
    for (int trial = 0; trial < 3; trial++) begin
      short_length = $urandom_range(size - 1, 1);
      $display("tb_bw_ifft: restart after %0d samples", short_length);
      add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, short_length / 2, short_length, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, size - WIN_BINS, size, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 0, short_length / 2 + 1, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 7, size, 17 + trial * 300, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
      run_plan();
    end

    // A frame cut after its window completed keeps its completed done
    $display("tb_bw_ifft: frame cut after its window");
    add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 0, size - 100, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 100, size, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
    run_plan();

    // A cut in the clock after the window's last bin, by the next start and by
    // valid falling, still gives a completed done
    if (size > WIN_BINS) begin
      $display("tb_bw_ifft: frames cut right after their window");
      add_frame(KIND_RANDOM, 2000, 100, 100 + WIN_BINS, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 200, 200 + WIN_BINS, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 0, size, 40, GROUP_OTHER);
      run_plan();
    end else begin
      $display("tb_bw_ifft: no frame cut right after its window, which needs N above 1024");
    end

    // Reset in mid-traffic, then clean frames
    $display("tb_bw_ifft: reset in mid-traffic");
    add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
    fork
      run_plan();
      begin
        repeat (size + 900) @(negedge clk);
        apply_reset(3);
      end
    join
    add_frame(KIND_RANDOM, 2000, 0, size, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, size - WIN_BINS, size, 0, GROUP_OTHER);
    run_plan();

    report_group("single paths", GROUP_PATH);
    report_group("tones", GROUP_BIN);
    for (int index = 0; index < size_count; index++) begin
      report_group($sformatf("bins 12 dB below full scale, N = %0d", 1 << sizes[index]),
                   GROUP_LEVEL + sizes[index]);
      report_group($sformatf("eight paths, bins 12 dB below full scale, N = %0d", 1 << sizes[index]
                   ), GROUP_CHANNEL + sizes[index]);
    end
    $display(
        "tb_bw_ifft: %0d frames checked, %0d exact, %0d window bins, %0d done (%0d complete), %0d saturated bins",
        frames_checked, frames_passed, bins_checked, done_seen, done_complete_seen,
        saturation_seen);
    if (errors == 0 && frames_checked > 0 && frames_passed == frames_checked) begin
      $display("tb_bw_ifft: PASS");
    end else begin
      $display("tb_bw_ifft: FAIL, %0d errors", errors);
      $fatal(1, "tb_bw_ifft: failed");
    end
    $finish;
  end

endmodule
