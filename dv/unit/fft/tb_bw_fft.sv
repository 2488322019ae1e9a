// Forward transform testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_fft;

  parameter LANES = 4;
  parameter LOG2N_MAX = 12;
  parameter SEED = 1;
  parameter TONE_FRAMES = 0;

  localparam TAG_W = `BW_TAG_W;
  localparam TAGS = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam INDEX_W = `BW_INDEX_W;
  localparam DATA_W = LANES * 32;
  localparam HISTORY = 1 << 14;
  localparam WATCHDOG_CYCLES = 4000000;

  // Frame kinds of the model
  localparam KIND_RANDOM = 0;
  localparam KIND_IMPULSE = 1;
  localparam KIND_TONE = 2;
  localparam KIND_FULL_SCALE = 3;
  localparam KIND_LOUD_TONE = 4;

  // Result groups
  localparam GROUP_IMPULSE = 1;
  localparam GROUP_TONE = 2;
  localparam GROUP_RANDOM = 3;
  localparam GROUP_LEVEL = 10;
  localparam GROUP_OTHER = 30;

  import "DPI-C" function void fft_model_frame(
    int id,
    int lanes,
    int log2n,
    int scale,
    int kind,
    int parameter_value,
    int seed
  );
  import "DPI-C" function int fft_model_input(
    int id,
    int lane,
    int position
  );
  import "DPI-C" function int fft_model_output(
    int id,
    int lane,
    int position
  );
  import "DPI-C" function int fft_model_overflow(int id);
  import "DPI-C" function int fft_model_clip_span(
    int id,
    int lane
  );
  import "DPI-C" function void fft_model_measure(
    int id,
    int lane,
    int position,
    int packed_value,
    int group
  );
  import "DPI-C" function real fft_model_snr_db(int group);
  import "DPI-C" function real fft_model_worst_error(int group);
  import "DPI-C" function real fft_model_bins(int group);
  import "DPI-C" function void fft_model_release(int id);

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
  wire  [    INDEX_W-1:0] m_index;
  wire  [     DATA_W-1:0] m_data;
  wire                    flag_valid;
  wire  [      TAG_W-1:0] flag_tag;
  wire  [      LANES-1:0] flag_overflow;

  always #1 clk = ~clk;

  bw_fft #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .cfg_log2n    (cfg_log2n),
      .table_cfg    (table_cfg),
      .s_valid      (s_valid),
      .s_sop        (s_sop),
      .s_tag        (s_tag),
      .s_index      (s_index),
      .s_data       (s_data),
      .m_valid      (m_valid),
      .m_sop        (m_sop),
      .m_tag        (m_tag),
      .m_index      (m_index),
      .m_data       (m_data),
      .flag_valid   (flag_valid),
      .flag_tag     (flag_tag),
      .flag_overflow(flag_overflow)
  );

  // A frame of the plan
  typedef struct {
    int id;
    int tag;
    int log2n;
    int scale;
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
  int frames_checked;
  int frames_passed;
  int bins_checked;
  int posts_seen;
  int overflow_posts;
  int flush_cycle;

  // Input sideband history, for the exact latency check
  bit history_valid[HISTORY];
  bit history_sop[HISTORY];
  int history_tag[HISTORY];

  // Output frame being checked
  bit out_open;
  bit out_last_bin;
  int out_position;
  int out_mismatches;
  int out_last_mismatch;
  frame_t out_frame;

  function automatic int latency(input int log2n);
    return (1 << log2n) + 2 * log2n + 3 * ((log2n - 1) / 2) + 1;
  endfunction

  function automatic int bitrev(input int value, input int bits);
    int result = 0;
    for (int index = 0; index < bits; index++) begin
      result = (result << 1) | ((value >> index) & 1);
    end
    return result;
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $error("tb_bw_fft: cycle %0d: %s", cycle, message);
    end
  endfunction

  // Compare the output against the delayed input and the model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_bw_fft: watchdog after %0d cycles", cycle);
    end
    rst_seen <= rst;
    if (rst && rst_seen) begin
      if (m_valid || flag_valid) begin
        fail("output valid during reset");
      end
    end else if (!rst) begin
      check_output();
    end
  end

  task automatic check_output();
    int past;
    int lat;
    bit expect_valid;
    bit expect_sop;
    int expect_tag;
    bit expect_post;
    int expect_overflow;

    lat = latency(cfg_log2n);
    past = cycle - lat;
    expect_valid = 1'b0;
    expect_sop = 1'b0;
    expect_tag = 0;
    if (past >= flush_cycle) begin
      expect_valid = history_valid[past%HISTORY];
      expect_sop   = history_sop[past%HISTORY];
      expect_tag   = history_tag[past%HISTORY];
    end

    if (m_valid !== expect_valid || (expect_valid && m_sop !== expect_sop)) begin
      fail($sformatf(
           "sideband valid %b sop %b, expected %b %b", m_valid, m_sop, expect_valid, expect_sop));
    end
    if (expect_valid && m_tag !== expect_tag[TAG_W-1:0]) begin
      fail($sformatf("tag %0d, expected %0d", m_tag, expect_tag));
    end

    // Overflow post in the clock after the frame's last bin
    expect_post = out_open && (out_last_bin || !m_valid || m_sop);
    if (flag_valid !== expect_post) begin
      fail($sformatf("flag_valid %b, expected %b", flag_valid, expect_post));
    end else if (expect_post) begin
      posts_seen++;
      if (flag_tag !== out_frame.tag[TAG_W-1:0]) begin
        fail($sformatf("flag_tag %0d, expected %0d", flag_tag, out_frame.tag));
      end
      if (out_frame.check && out_position == (1 << out_frame.log2n) - 1) begin
        expect_overflow = fft_model_overflow(out_frame.id);
        if (expect_overflow != 0) begin
          overflow_posts++;
          $display("tb_bw_fft: frame %0d posts overflow %b, model %b", out_frame.id, flag_overflow,
                   expect_overflow[LANES-1:0]);
        end
        if (flag_overflow !== expect_overflow[LANES-1:0]) begin
          fail($sformatf(
               "frame %0d overflow %b, expected %b",
               out_frame.id,
               flag_overflow,
               expect_overflow[LANES-1:0]
               ));
        end
      end
      finish_frame();
    end

    if (m_valid && m_sop) begin
      if (in_flight.size() == 0) begin
        fail("start of an output frame that was never sent");
        out_open = 1'b0;
      end else begin
        out_frame        = in_flight.pop_front();
        out_open         = 1'b1;
        out_position     = 0;
        out_mismatches   = 0;
        out_frame.length = 0;
      end
    end else if (out_open && m_valid) begin
      out_position++;
    end

    out_last_bin = 1'b0;
    if (out_open && m_valid) begin
      check_bin();
      out_last_bin = (out_position == (1 << out_frame.log2n) - 1);
    end
  endtask

  task automatic check_bin();
    int expected;
    int actual;

    if (m_index !== bitrev(out_position, out_frame.log2n)) begin
      fail($sformatf("index %0d at position %0d", m_index, out_position));
    end
    out_frame.length++;
    if (!out_frame.check) begin
      return;
    end
    bins_checked++;
    for (int lane = 0; lane < LANES; lane++) begin
      actual   = m_data[lane*32+:32];
      expected = fft_model_output(out_frame.id, lane, out_position);
      if (actual !== expected) begin
        if (out_mismatches == 0) begin
          fail($sformatf(
               "frame %0d lane %0d position %0d: %h, expected %h",
               out_frame.id,
               lane,
               out_position,
               actual,
               expected
               ));
        end
        out_mismatches++;
        out_last_mismatch = out_position;
      end
      fft_model_measure(out_frame.id, lane, out_position, actual, out_frame.group);
    end
  endtask

  task automatic finish_frame();
    if (out_frame.check) begin
      frames_checked++;
      if (out_mismatches != 0) begin
        fail($sformatf(
             "frame %0d: %0d bins differ, the last at position %0d",
             out_frame.id,
             out_mismatches,
             out_last_mismatch
             ));
      end else if (out_frame.length == (1 << out_frame.log2n)) begin
        frames_passed++;
      end else begin
        fail($sformatf("frame %0d ended after %0d bins", out_frame.id, out_frame.length));
      end
    end
    fft_model_release(out_frame.id);
    out_open = 1'b0;
  endtask

  // Plan a frame; the model makes its samples and expected bins
  task automatic add_frame(input int kind, input int parameter_value, input int scale,
                           input int length, input int gap, input int group);
    frame_t frame;
    frame.id     = next_id++;
    frame.tag    = next_tag;
    next_tag     = (next_tag + 1) % TAGS;
    frame.log2n  = cfg_log2n;
    frame.scale  = scale;
    frame.length = length;
    frame.gap    = gap;
    frame.check  = 1'b1;
    frame.group  = group;
    fft_model_frame(frame.id, LANES, frame.log2n, scale, kind, parameter_value, SEED);
    plan.push_back(frame);
  endtask

  // Plan a loud tone that clips only in the last stage, at the output position
  // of its bin, on the even lanes. Every other stage halves.
  task automatic add_edge_frame(input int bin);
    int position;
    int expected;
    int span;
    position = bitrev(bin, cfg_log2n);
    expected = ((cfg_log2n - 1) << 24) | (position << 12) | position;
    add_frame(KIND_LOUD_TONE, bin, (1 << (cfg_log2n - 1)) - 1, 1 << cfg_log2n, 0, GROUP_OTHER);
    for (int lane = 0; lane < LANES; lane++) begin
      span = fft_model_clip_span(next_id - 1, lane);
      if (span != ((lane % 2 == 0) ? expected : -1)) begin
        fail($sformatf("bin %0d lane %0d clips at %h, expected %h", bin, lane, span,
                       (lane % 2 == 0) ? expected : -1));
      end
    end
  endtask

  // A frame is exact when it is full and every start that enters before its
  // last bin leaves comes a whole number of frames after its own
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
      if (plan[index].length < size) begin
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

  // Drive the plan, one sample per lane per clock
  task automatic run_plan();
    frame_t frame;
    logic [CFG_W-1:0] entry;
    mark_damaged();
    while (plan.size() != 0) begin
      frame = plan.pop_front();
      idle(frame.gap);
      entry = table_cfg[frame.tag*CFG_W+:CFG_W];
      entry[`BW_CFG_FFT_SCALE] = frame.scale[11:0];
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
        for (int lane = 0; lane < LANES; lane++) begin
          s_data[lane*32+:32] = fft_model_input(frame.id, lane, position);
        end
        record_input(1'b1, position == 0, frame.tag);
      end
    end
    idle(latency(cfg_log2n) + 8);
    if (in_flight.size() != 0 || out_open) begin
      fail($sformatf("%0d frames did not come out", in_flight.size()));
      in_flight.delete();
      out_open = 1'b0;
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
    out_open = 1'b0;
    out_last_bin = 1'b0;
  endtask

  task automatic set_size(input int log2n);
    cfg_log2n   = log2n[`BW_LOG2N_W-1:0];
    flush_cycle = cycle + 1;
  endtask

  task automatic report_group(input string name, input int group);
    if (fft_model_bins(group) > 0) begin
      $display("tb_bw_fft: %s: SNR %0.2f dB against float64, worst error %0.2f LSB, %0.0f bins",
               name, fft_model_snr_db(group), fft_model_worst_error(group), fft_model_bins(group));
    end
  endtask

  // Scaling for an input 12 dB below full scale, with no overflow in practice
  function automatic int level_schedule(input int log2n);
    return (log2n == 12) ? 12'h557 : (log2n == 11) ? 12'h2ab : 12'h0ab;
  endfunction

  localparam int LEVEL_RMS = 5820;

  initial begin
    int sizes[3];
    int size_count;
    int short_length;

    cycle          = 0;
    errors         = 0;
    next_id        = 0;
    next_tag       = 0;
    frames_checked = 0;
    frames_passed  = 0;
    bins_checked   = 0;
    posts_seen     = 0;
    overflow_posts = 0;
    flush_cycle    = 0;
    out_open       = 1'b0;
    out_last_bin   = 1'b0;
    table_cfg      = '0;
    s_valid        = 1'b0;
    s_sop          = 1'b0;
    s_tag          = '0;
    s_index        = '0;
    s_data         = '0;
    rst            = 1'b1;
    cfg_log2n      = LOG2N_MAX[`BW_LOG2N_W-1:0];
    size_count     = LOG2N_MAX - 9;
    sizes          = '{10, 11, 12};
    $display("tb_bw_fft: LANES %0d, LOG2N_MAX %0d, seed %0d", LANES, LOG2N_MAX, SEED);
    apply_reset(5);

    // Impulses
    $display("tb_bw_fft: impulses at several positions, N = %0d", 1 << LOG2N_MAX);
    set_size(LOG2N_MAX);
    add_frame(KIND_IMPULSE, 0, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_IMPULSE);
    add_frame(KIND_IMPULSE, 1, 12'h000, 1 << LOG2N_MAX, 0, GROUP_IMPULSE);
    add_frame(KIND_IMPULSE, (1 << LOG2N_MAX) - 1, 12'h555, 1 << LOG2N_MAX, 0, GROUP_IMPULSE);
    add_frame(KIND_IMPULSE, 1234, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_IMPULSE);
    run_plan();
    report_group("impulses", GROUP_IMPULSE);

    // Tones on every bin
    set_size(10);
    $display("tb_bw_fft: a tone on every bin at N = 1024, %0d frames",
             (TONE_FRAMES > 0) ? TONE_FRAMES : 1024 / LANES);
    for (int frame = 0; frame < ((TONE_FRAMES > 0) ? TONE_FRAMES : 1024 / LANES); frame++) begin
      add_frame(KIND_TONE, frame * LANES, 12'h3ff, 1024, 0, GROUP_TONE);
    end
    run_plan();
    report_group("tones", GROUP_TONE);

    // Random vectors at every size, at the accuracy target's level
    for (int size = 0; size < size_count; size++) begin
      set_size(sizes[size]);
      $display("tb_bw_fft: random frames at N = %0d, back to back", 1 << sizes[size]);
      for (int frame = 0; frame < 3; frame++) begin
        add_frame(KIND_RANDOM, LEVEL_RMS, level_schedule(sizes[size]), 1 << sizes[size], 0,
                  GROUP_LEVEL + sizes[size]);
      end
      add_frame(KIND_RANDOM, 3000, 12'hfff, 1 << sizes[size], 0, GROUP_RANDOM);
      add_frame(KIND_RANDOM, 300, 12'h000, 1 << sizes[size], 0, GROUP_RANDOM);
      run_plan();
      report_group($sformatf("input 12 dB below full scale, N = %0d", 1 << sizes[size]),
                   GROUP_LEVEL + sizes[size]);
    end

    // Scaling changes between frames that follow without a gap
    set_size(LOG2N_MAX);
    $display("tb_bw_fft: scaling changes between back-to-back frames");
    add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 12'h0ff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 12'hf0f, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 12'h3c3, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    run_plan();

    // A schedule that overflows, with lanes 6 dB apart
    $display("tb_bw_fft: overflowing schedules");
    add_frame(KIND_FULL_SCALE, 8000, 12'h000, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_frame(KIND_FULL_SCALE, 8000, 12'h001, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_frame(KIND_FULL_SCALE, 16000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    run_plan();

    // Overflow in the first or the last bin alone, where a frame start meets
    // the overflow bits of the frame before it
    $display("tb_bw_fft: overflow in the first or the last bin alone");
    add_edge_frame(0);
    add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_edge_frame((1 << LOG2N_MAX) - 1);
    add_edge_frame(0);
    add_edge_frame((1 << LOG2N_MAX) - 1);
    add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    run_plan();

    // Size changes with the unit empty
    for (int size = size_count - 1; size >= 0; size--) begin
      $display("tb_bw_fft: size change to N = %0d", 1 << sizes[size]);
      set_size(sizes[size]);
      add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << sizes[size], 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 12'h555, 1 << sizes[size], 0, GROUP_OTHER);
      run_plan();
    end

    // Restarts: a frame cut by the next start, one cut by valid falling
    set_size(LOG2N_MAX);
    for (int trial = 0; trial < 3; trial++) begin
      short_length = $urandom_range((1 << LOG2N_MAX) - 1, 1);
      $display("tb_bw_fft: restart after %0d samples", short_length);
      add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 12'hfff, short_length, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 12'h0f0, 1 << LOG2N_MAX, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 12'hfff, short_length / 2 + 1, 0, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 17 + trial * 300, GROUP_OTHER);
      add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
      run_plan();
    end

    // Reset in mid-traffic, then clean frames
    $display("tb_bw_fft: reset in mid-traffic");
    add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    fork
      run_plan();
      begin
        repeat ((1 << LOG2N_MAX) + 900) @(negedge clk);
        apply_reset(3);
      end
    join
    add_frame(KIND_RANDOM, 2000, 12'hfff, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    add_frame(KIND_RANDOM, 2000, 12'h00f, 1 << LOG2N_MAX, 0, GROUP_OTHER);
    run_plan();

    report_group("impulses", GROUP_IMPULSE);
    report_group("tones", GROUP_TONE);
    for (int size = 0; size < size_count; size++) begin
      report_group($sformatf("input 12 dB below full scale, N = %0d", 1 << sizes[size]),
                   GROUP_LEVEL + sizes[size]);
    end
    $display("tb_bw_fft: %0d frames checked, %0d exact, %0d bins, %0d posts", frames_checked,
             frames_passed, bins_checked, posts_seen);
    if (overflow_posts == 0) begin
      fail("no frame overflowed");
    end
    if (errors == 0 && frames_checked > 0 && frames_passed == frames_checked) begin
      $display("tb_bw_fft: PASS");
    end else begin
      $display("tb_bw_fft: FAIL, %0d errors", errors);
      $fatal(1, "tb_bw_fft: failed");
    end
    $finish;
  end

endmodule
