// Excision testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_excise;

  import bw_excise_model_pkg::*;

  parameter LANES = 4;
  parameter LOG2N_MAX = 10;
  parameter LOG2N = 10;
  parameter SEED = 1;

  localparam N = 1 << LOG2N;
  localparam DEPTH = 8;
  localparam CFG_W = `BW_CFG_W;
  localparam longint WATCHDOG_CYCLES = 40 * N + 200000;

  logic                   clk = 1'b0;
  logic                   rst;
  logic [            3:0] cfg_log2n;
  logic [DEPTH*CFG_W-1:0] table_cfg;
  logic [DEPTH*LANES-1:0] table_mask;
  logic                   s_valid;
  logic                   s_sop;
  logic [            2:0] s_tag;
  logic [           11:0] s_index;
  logic [   LANES*32-1:0] s_data;
  logic                   m_valid;
  logic                   m_sop;
  logic [            2:0] m_tag;
  logic [           11:0] m_index;
  logic [   LANES*32-1:0] m_data;
  logic                   tone_hint_valid;
  logic [           11:0] tone_hint_bin;
  logic [            2:0] tone_hint_tag;
  logic                   stat_valid;
  logic [            4:0] stat_zeroed;
  logic [           11:0] stat_over;

  always #1 clk = ~clk;

  bw_excise #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .cfg_log2n      (cfg_log2n),
      .table_cfg      (table_cfg),
      .table_mask     (table_mask),
      .s_valid        (s_valid),
      .s_sop          (s_sop),
      .s_tag          (s_tag),
      .s_index        (s_index),
      .s_data         (s_data),
      .m_valid        (m_valid),
      .m_sop          (m_sop),
      .m_tag          (m_tag),
      .m_index        (m_index),
      .m_data         (m_data),
      .tone_hint_valid(tone_hint_valid),
      .tone_hint_bin  (tone_hint_bin),
      .tone_hint_tag  (tone_hint_tag),
      .stat_valid     (stat_valid),
      .stat_zeroed    (stat_zeroed),
      .stat_over      (stat_over)
  );

  excise_model model;

  // Frame contents in natural bin order
  int          frame_i         [    N] [LANES];
  int          frame_q         [    N] [LANES];
  int          ratio           [DEPTH];
  bit          enable          [DEPTH];
  bit          mask_bits       [DEPTH] [LANES];
  int          frame_tag;
  bit          reset_request;
  longint      cycle;
  int          errors;
  int          checks;
  int          stat_count;
  int          last_zeroed;
  int          last_over;
  int          last_hint;
  bit          last_hint_valid;
  int          hint_count;
  bit          hint_tag_seen   [DEPTH];
  bit          zeroed_seen     [    N];
  int          index_at        [int];

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int b = 0; b < LOG2N; b++) if (value & (1 << b)) result |= 1 << (LOG2N - 1 - b);
    return result;
  endfunction

  function automatic int noise(int amplitude);
    return $urandom_range(0, 2 * amplitude) - amplitude;
  endfunction

  // Background noise on every bin
  function automatic void fill_noise(int amplitude, int guard_from = N);
    for (int k = 0; k < N; k++) begin
      for (int l = 0; l < LANES; l++) begin
        int level = (k >= guard_from) ? amplitude / 50 : amplitude;
        frame_i[k][l] = noise(level);
        frame_q[k][l] = noise(level);
      end
    end
  endfunction

  function automatic void put_tone(int bin, int amplitude, real phase_step = 0.0);
    for (int l = 0; l < LANES; l++) begin
      frame_i[bin][l] = int'(amplitude * $cos(phase_step * l));
      frame_q[bin][l] = int'(amplitude * $sin(phase_step * l));
    end
  endfunction

  // Leakage of a tone at bin + offset, a sinc in the neighbouring bins
  function automatic void put_leaking_tone(int bin, real offset, int amplitude);
    for (int d = -6; d <= 6; d++) begin
      real distance = d - offset;
      real gain = $sin(3.14159265358979 * distance) / (3.14159265358979 * distance);
      int  k = (bin + d + N) % N;
      for (int l = 0; l < LANES; l++) begin
        frame_i[k][l] += int'(amplitude * gain);
        frame_q[k][l] += 0;
      end
    end
  endfunction

  task automatic compare_outputs();
    beat_t beat = model.expected_beat();
    stat_t stat;
    bit have_stat = model.expected_stat(stat);
    bit ok = 1;
    checks++;
    if (m_valid !== beat.valid) ok = 0;
    if (beat.valid && (m_sop !== beat.sop || m_tag !== 3'(beat.tag) || m_index !== 12'(beat.index)))
      ok = 0;
    for (int l = 0; l < LANES; l++) begin
      if (m_data[l*32+:16] !== 16'(beat.data_i[l]) || m_data[l*32+16+:16] !== 16'(beat.data_q[l]))
        ok = 0;
    end
    if (stat_valid !== have_stat) ok = 0;
    if (have_stat) begin
      if (stat_zeroed !== 5'(stat.zeroed) || stat_over !== 12'(stat.over)) ok = 0;
      if (tone_hint_valid !== stat.hint) ok = 0;
      if (stat.hint && tone_hint_bin !== 12'(stat.hint_bin)) ok = 0;
      if (stat.hint && tone_hint_tag !== 3'(stat.hint_tag)) ok = 0;
    end else if (tone_hint_valid !== 1'b0) begin
      ok = 0;
    end
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "MISMATCH at cycle %0d: valid %b/%b index %0d/%0d zero %b stat %b/%b zeroed %0d/%0d over %0d/%0d hint %b %0d/%0d tag %0d/%0d",
            cycle, m_valid, beat.valid, m_index, beat.index, beat.zero, stat_valid, have_stat,
            stat_zeroed, stat.zeroed, stat_over, stat.over, tone_hint_valid, tone_hint_bin,
            stat.hint_bin, tone_hint_tag, stat.hint_tag);
      end
    end
    if (m_valid && m_data == '0 && beat.zero) zeroed_seen[m_index] = 1;
    if (stat_valid) begin
      stat_count++;
      last_zeroed = stat_zeroed;
      last_over = stat_over;
      last_hint_valid = tone_hint_valid;
      last_hint = tone_hint_bin;
      if (tone_hint_valid && have_stat && stat.hint) begin
        hint_count++;
        hint_tag_seen[stat.hint_tag] = 1;
      end
    end
  endtask

  // One clock: check, then drive and model the inputs
  task automatic tick(bit valid, bit sop, int position, int index = -1);
    inputs_t in;
    int bin = (index >= 0) ? index : bit_reverse(position);
    @(negedge clk);
    rst = reset_request;
    if (!rst) compare_outputs();
    s_valid = valid;
    s_sop   = valid && sop;
    s_tag   = 3'(frame_tag);
    s_index = valid ? 12'(bin) : 12'd0;
    for (int l = 0; l < LANES; l++) begin
      s_data[l*32+:16] = valid ? 16'(frame_i[bin][l]) : 16'd0;
      s_data[l*32+16+:16] = valid ? 16'(frame_q[bin][l]) : 16'd0;
    end
    for (int d = 0; d < DEPTH; d++) begin
      table_cfg[d*CFG_W+13+:16] = 16'(ratio[d]);
      table_cfg[d*CFG_W+12] = enable[d];
      for (int l = 0; l < LANES; l++) table_mask[d*LANES+l] = mask_bits[d][l];
    end
    in.rst   = rst;
    in.valid = s_valid;
    in.sop   = s_sop;
    in.tag   = s_tag;
    in.index = s_index;
    for (int l = 0; l < MAX_LANES; l++) begin
      in.data_i[l] = (l < LANES) ? $signed(s_data[l*32+:16]) : 0;
      in.data_q[l] = (l < LANES) ? $signed(s_data[l*32+16+:16]) : 0;
      for (int d = 0; d < DEPTH; d++) in.table_mask[d][l] = (l < LANES) ? mask_bits[d][l] : 1'b0;
    end
    for (int d = 0; d < DEPTH; d++) begin
      in.table_ratio[d]  = ratio[d];
      in.table_enable[d] = enable[d];
    end
    in.log2n = cfg_log2n;
    model.step(in);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  endtask

  // The table mask of a period may change after its sop, which the unit must ignore
  task automatic run_frame(int length = N, bit flip_mask = 0);
    for (int p = 0; p < length; p++) begin
      if (flip_mask && p == length / 2) mask_bits[frame_tag][0] = !mask_bits[frame_tag][0];
      tick(1'b1, p == 0, p, index_at.exists(p) ? index_at[p] : -1);
    end
    frame_tag = (frame_tag + 1) % DEPTH;
  endtask

  // Run a full frame whose entry takes new excision settings in the clock of
  // position at
  task automatic run_frame_changing(int at, bit new_enable, int new_ratio);
    for (int p = 0; p < N; p++) begin
      if (p == at) begin
        enable[frame_tag] = new_enable;
        ratio[frame_tag]  = new_ratio;
      end
      tick(1'b1, p == 0, p);
    end
    frame_tag = (frame_tag + 1) % DEPTH;
  endtask

  task automatic run_gap(int clocks);
    for (int c = 0; c < clocks; c++) tick(1'b0, 1'b0, 0);
  endtask

  // Let the last frame's results come out
  task automatic drain();
    run_gap(24);
  endtask

  task automatic clear_seen();
    for (int k = 0; k < N; k++) zeroed_seen[k] = 0;
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("CHECK FAILED: %s", what);
    end else begin
      $display("  ok: %s", what);
    end
  endtask

  initial begin
    int strong_bins[$];
    int strongest;
    void'($urandom(SEED));
    model = new(LANES);
    cycle = 0;
    errors = 0;
    checks = 0;
    stat_count = 0;
    hint_count = 0;
    for (int d = 0; d < DEPTH; d++) hint_tag_seen[d] = 0;
    frame_tag = 0;
    rst = 1'b1;
    reset_request = 1'b1;
    cfg_log2n = LOG2N;
    table_cfg = '0;
    table_mask = '0;
    s_valid = 0;
    s_sop = 0;
    s_tag = 0;
    s_index = 0;
    s_data = '0;
    for (int d = 0; d < DEPTH; d++) begin
      ratio[d]  = 16'h0800;
      enable[d] = 1'b1;
      for (int l = 0; l < LANES; l++) mask_bits[d][l] = 1'b0;
    end
    $display("tb_bw_excise: %0d lanes, N = %0d, seed %0d", LANES, N, SEED);
    run_gap(3);
    reset_request = 1'b0;
    run_gap(4);

    // Tone on a bin
    $display("scenario: tone on a bin");
    fill_noise(1500);
    put_tone(300, 20000, 0.5);
    clear_seen();
    run_frame();
    run_frame();
    drain();
    expect_true(zeroed_seen[300], "tone bin zeroed");
    expect_true(last_hint_valid && last_hint == 300, "hint names the tone bin");

    // Tone midway between two bins
    $display("scenario: tone between two bins");
    fill_noise(1500);
    put_leaking_tone(200, 0.5, 18000);
    clear_seen();
    run_frame();
    run_frame();
    drain();
    expect_true(zeroed_seen[200] && zeroed_seen[201], "both neighbours of a half-bin tone zeroed");
    expect_true(last_hint_valid && (last_hint == 200 || last_hint == 201),
                "hint names one of the two bins");

    // Tone in the guard bins, where the band is otherwise empty
    $display("scenario: tone in the guard bins");
    fill_noise(1500, N - N / 8);
    put_tone(N - 20, 8000);
    clear_seen();
    run_frame();
    drain();
    expect_true(zeroed_seen[N-20], "guard-bin tone zeroed");

    // More candidates than the budget
    $display("scenario: more than 16 candidates");
    fill_noise(1500);
    run_frame();
    for (int c = 0; c < 30; c++) put_tone(bit_reverse(20 + 30 * c), 15000 + 100 * c);
    run_frame();
    drain();
    $display("  zeroed %0d, over the budget %0d", last_zeroed, last_over);
    expect_true(last_zeroed == 16 && last_over == 14, "16 zeroed and 14 counted over the budget");

    // Strongest candidate arrives after 16 weaker ones
    $display("scenario: strongest candidate arrives last");
    fill_noise(1500);
    run_frame();
    strong_bins.delete();
    for (int c = 0; c < 17; c++) begin
      strong_bins.push_back(bit_reverse(40 + 50 * c));
      put_tone(strong_bins[c], (c == 16) ? 30000 : 12000 + 200 * c);
    end
    strongest = strong_bins[16];
    clear_seen();
    run_frame();
    drain();
    expect_true(!zeroed_seen[strongest] && last_over == 1,
                "first frame spends the budget before the strongest");
    clear_seen();
    run_frame();
    drain();
    expect_true(zeroed_seen[strongest], "prior list reserves budget for the strongest");
    expect_true(last_hint == strongest, "hint names the strongest bin");
    expect_true(!zeroed_seen[strong_bins[0]] && last_over == 1,
                "weakest new candidate is over the budget");

    // Equal powers rank by arrival
    $display("scenario: equal candidate powers");
    fill_noise(1500);
    for (int c = 0; c < 20; c++) put_tone(bit_reverse(30 + 40 * c), 16000);
    run_frame();
    clear_seen();
    run_frame();
    drain();
    expect_true(zeroed_seen[bit_reverse(30)] && !zeroed_seen[bit_reverse(30+40*19)],
                "equal candidates keep arrival order in the prior list");
    expect_true(last_hint == bit_reverse(30), "hint takes the earliest of equal bins");

    // Neighbourhood at the frame edges
    $display("scenario: frame edges");
    fill_noise(1500);
    for (int p = 0; p < 8; p++) begin
      put_tone(bit_reverse(p), 25000);
      put_tone(bit_reverse(N - 1 - p), 25000);
    end
    put_tone(bit_reverse(8), 6000);
    put_tone(bit_reverse(N - 9), 6000);
    clear_seen();
    run_frame();
    drain();
    expect_true(!zeroed_seen[bit_reverse(8)] && !zeroed_seen[bit_reverse(N-9)],
                "bins next to the edge windows use both sides");

    // A lane masked in the period does not count
    $display("scenario: masked lane");
    fill_noise(1500);
    for (int l = 0; l < LANES; l++) begin
      frame_i[500][l] = (l == 1) ? 30000 : 0;
      frame_q[500][l] = 0;
    end
    for (int d = 0; d < DEPTH; d++) mask_bits[d][1] = 1'b1;
    clear_seen();
    run_frame();
    drain();
    expect_true(!zeroed_seen[500], "tone on a masked lane alone is not excised");
    for (int d = 0; d < DEPTH; d++) mask_bits[d][1] = 1'b0;

    // Excision disabled for one period
    $display("scenario: excision disabled");
    fill_noise(1500);
    put_tone(77, 20000);
    enable[frame_tag] = 1'b0;
    clear_seen();
    run_frame();
    drain();
    expect_true(!zeroed_seen[77] && last_zeroed == 0, "disabled period passes unchanged");
    for (int d = 0; d < DEPTH; d++) enable[d] = 1'b1;

    // Settings change in the clock in which they are read and in the clock after
    $display("scenario: settings changed around the clock of their read");
    fill_noise(1500);
    put_tone(77, 8000);
    enable[frame_tag] = 1'b0;
    clear_seen();
    run_frame_changing(15, 1'b1, 16'h0800);
    drain();
    expect_true(zeroed_seen[77], "enable set 15 clocks after the sop takes effect");
    clear_seen();
    run_frame_changing(16, 1'b0, 16'h0800);
    drain();
    expect_true(zeroed_seen[77], "enable cleared 16 clocks after the sop is ignored");
    clear_seen();
    run_frame_changing(16, 1'b1, 16'hffff);
    drain();
    expect_true(zeroed_seen[77], "ratio raised 16 clocks after the sop is ignored");
    for (int d = 0; d < DEPTH; d++) begin
      enable[d] = 1'b1;
      ratio[d]  = 16'h0800;
    end

    // Short frames, gaps and back-to-back frames
    $display("scenario: short frames");
    fill_noise(1500);
    put_tone(123, 20000);
    run_frame(N / 2);
    run_frame(3);
    run_gap(5);
    run_frame(1);
    run_frame();
    run_frame();
    run_gap(30);

    // Random frames
    $display("scenario: random frames");
    for (int f = 0; f < 6; f++) begin
      fill_noise(500 + $urandom_range(0, 2000));
      for (int c = $urandom_range(0, 24); c > 0; c--)
      put_tone($urandom_range(0, N - 1), $urandom_range(3000, 25000));
      ratio[frame_tag] = $urandom_range(16'h0200, 16'h1000);
      mask_bits[frame_tag][$urandom_range(0, LANES-1)] = $urandom_range(0, 1);
      run_frame(N, f % 2);
    end
    drain();

    // Reset in mid-frame, then traffic at once
    $display("scenario: reset in mid-frame");
    run_frame(N / 3);
    reset_request = 1'b1;
    run_gap(2);
    reset_request = 1'b0;
    run_frame();
    run_frame();
    drain();

    // Prior bin repeated after the reserve is spent
    $display("scenario: repeated prior bin");
    fill_noise(1500);
    for (int p = 1; p <= 3; p++) put_tone(bit_reverse(100 * p), 20000);
    run_frame();
    put_tone(bit_reverse(500), 20000);
    index_at[400] = bit_reverse(100);
    clear_seen();
    run_frame();
    drain();
    index_at.delete();
    expect_true(zeroed_seen[bit_reverse(500)] && last_over == 0,
                "new candidate after a repeated prior bin is zeroed");
    run_frame();
    drain();

    // Every hint carried its frame's tag, and the tags went round the table
    begin
      int tags;
      tags = 0;
      for (int d = 0; d < DEPTH; d++) tags += hint_tag_seen[d];
      $display("  %0d hints checked with their tags, %0d of %0d tags seen", hint_count, tags,
               DEPTH);
      expect_true(hint_count >= 10 && tags == DEPTH, "hints of every tag carry the frame's tag");
    end

    $display("tb_bw_excise: %0d cycles, %0d checks, %0d frames with counts, %0d errors", cycle,
             checks, stat_count, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
