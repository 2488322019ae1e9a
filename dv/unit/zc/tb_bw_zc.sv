// Zadoff-Chu unit testbench

`timescale 1ns / 1ps
`include "bw_defs.vh"

module tb_bw_zc;

  parameter SLOTS = 16;
  parameter LOG2N_MAX = 12;
  parameter RANDOM_SETS = 4;
  parameter LEAD = 26;

  localparam CFG_W = `BW_CFG_W;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam TAG_W = `BW_TAG_W;
  localparam INDEX_W = `BW_INDEX_W;
  localparam DATA_W = SLOTS * 32;
  localparam LATENCY = 4;
  localparam WATCHDOG_CYCLES = 2_000_000;
  localparam real PI = 3.14159265358979323846;

  logic                   clk = 1'b0;
  logic                   rst;
  logic [            3:0] cfg_log2n;
  logic [DEPTH*CFG_W-1:0] table_cfg;
  logic                   lead_valid;
  logic                   lead_sop;
  logic [      TAG_W-1:0] lead_tag;
  logic [    INDEX_W-1:0] lead_index;
  logic                   s_valid;
  logic                   s_sop;
  logic [      TAG_W-1:0] s_tag;
  logic [    INDEX_W-1:0] s_index;
  logic [     DATA_W-1:0] s_data;
  logic                   m_valid;
  logic                   m_sop;
  logic [      TAG_W-1:0] m_tag;
  logic [    INDEX_W-1:0] m_index;
  logic [     DATA_W-1:0] m_data;
  logic                   flag_valid;
  logic [      TAG_W-1:0] flag_tag;
  logic                   flag_saturation;

  logic                   recip_rst;
  logic                   recip_start;
  logic [           11:0] recip_nzc;
  logic                   recip_busy;
  logic [           31:0] recip_value;

  always #1 clk = ~clk;

  bw_zc #(
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX),
      .LEAD     (LEAD)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .cfg_log2n      (cfg_log2n),
      .table_cfg      (table_cfg),
      .lead_valid     (lead_valid),
      .lead_sop       (lead_sop),
      .lead_tag       (lead_tag),
      .lead_index     (lead_index),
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
      .flag_valid     (flag_valid),
      .flag_tag       (flag_tag),
      .flag_saturation(flag_saturation)
  );

  bw_zc_recip recip_dut (
      .clk  (clk),
      .rst  (recip_rst),
      .start(recip_start),
      .nzc  (recip_nzc),
      .busy (recip_busy),
      .recip(recip_value)
  );

  // Reference model, written from the interface specification
  typedef struct {
    int root;
    int nzc;
    int k0;
    int len;
    int shift;
    int amp;
    longint recip;
  } params_t;

  typedef struct {
    bit               valid;
    bit               sop;
    bit [TAG_W-1:0]   tag;
    bit [INDEX_W-1:0] index;
    bit [DATA_W-1:0]  data;
  } bin_t;

  typedef struct {
    bit               valid;
    bit               sop;
    bit [TAG_W-1:0]   tag;
    bit [INDEX_W-1:0] index;
    bit [DATA_W-1:0]  data;
    bit               flag;
    bit [TAG_W-1:0]   flag_tag;
    bit               flag_saturation;
  } expect_t;

  int                  cosine_table    [ 1024];
  int                  sine_table      [ 1024];
  params_t             entry_params    [DEPTH];
  params_t             held;
  bit                  frame_open;
  bit      [TAG_W-1:0] frame_tag;
  bit                  frame_saturated;
  expect_t             expected        [    $];
  bin_t                upstream        [    $];

  int                  cycle;
  int                  errors;
  int                  bins_checked;
  int                  guard_bins;
  int                  posts_checked;
  int                  saturated_posts;
  int                  float_checks;
  int                  log2n;

  function automatic int round_real(real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic void build_table();
    for (int offset = 0; offset < 1024; offset++) begin
      cosine_table[offset] = round_real(32767.0 * $cos(2.0 * PI * offset / 4096.0));
      sine_table[offset]   = round_real(32767.0 * $sin(2.0 * PI * offset / 4096.0));
    end
  endfunction

  function automatic longint shift_round(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // Reference of bin k under one parameter set
  function automatic void reference(input int k, input params_t p, output int ref_i,
                                    output int ref_q, output bit occupied, output int m);
    int     n = 1 << log2n;
    int     d;
    int     t;
    longint phase;
    int     address;
    int     quarter;
    int     offset;
    int     c;
    int     sn;
    d        = (k - p.k0) & (n - 1);
    occupied = (d < p.len) && (p.nzc != 0);
    ref_i    = 0;
    ref_q    = 0;
    m        = 0;
    if (!occupied) return;
    m       = (d + p.shift) % p.nzc;
    t       = ((m * (m + 1)) / 2) % p.nzc;
    phase   = (longint'(p.root) * t) % p.nzc;
    address = int'((2 * 4096 * phase + p.nzc) / (2 * p.nzc)) % 4096;
    quarter = address / 1024;
    offset  = address % 1024;
    case (quarter)
      0: begin
        c  = cosine_table[offset];
        sn = sine_table[offset];
      end
      1: begin
        c  = -sine_table[offset];
        sn = cosine_table[offset];
      end
      2: begin
        c  = -cosine_table[offset];
        sn = -sine_table[offset];
      end
      default: begin
        c  = sine_table[offset];
        sn = -cosine_table[offset];
      end
    endcase
    ref_i = int'(shift_round(longint'(p.amp) * c, 16));
    ref_q = int'(shift_round(longint'(p.amp) * sn, 16));
  endfunction

  // Compare the quantized reference with the sequence's own definition
  function automatic void check_convention(int ref_i, int ref_q, int m, params_t p);
    real angle = PI * real'(p.root) * real'(m) * real'(m + 1) / real'(p.nzc);
    real gain = 32767.0 * real'(p.amp) / 65536.0;
    real want_i = gain * $cos(angle);
    real want_q = gain * $sin(angle);
    float_checks++;
    if ((ref_i - want_i > 28.0) || (want_i - ref_i > 28.0) ||
        (ref_q - want_q > 28.0) || (want_q - ref_q > 28.0)) begin
      $error("model reference (%0d, %0d) is not conj(x_u(%0d)) = (%f, %f)", ref_i, ref_q, m,
             want_i, want_q);
      errors++;
    end
  endfunction

  function automatic int saturate(longint value, ref bit clipped);
    if (value > 32767) begin
      clipped = 1'b1;
      return 32767;
    end
    if (value < -32768) begin
      clipped = 1'b1;
      return -32768;
    end
    return int'(value);
  endfunction

  // Expected output for one input clock
  function automatic expect_t model_step(bit valid, bit sop, bit [TAG_W-1:0] tag,
                                         bit [INDEX_W-1:0] index, bit [DATA_W-1:0] data);
    expect_t item;
    int      ref_i;
    int      ref_q;
    int      m;
    bit      occupied;
    bit      clipped = 1'b0;
    item.valid = valid;
    item.sop = valid && sop;
    item.tag = tag;
    item.index = index;
    item.flag = frame_open && (!valid || sop);
    item.flag_tag = frame_tag;
    item.flag_saturation = frame_saturated;
    if (valid && sop) held = entry_params[tag];
    reference(index, held, ref_i, ref_q, occupied, m);
    if (occupied && ($urandom_range(0, 63) == 0)) check_convention(ref_i, ref_q, m, held);
    for (int slot = 0; slot < SLOTS; slot++) begin
      longint beam_i = longint'($signed(data[slot*32+:16]));
      longint beam_q = longint'($signed(data[slot*32+16+:16]));
      longint real_part = beam_i * ref_i - beam_q * ref_q;
      longint imag_part = beam_i * ref_q + beam_q * ref_i;
      int out_i = saturate(shift_round(real_part, 15), clipped);
      int out_q = saturate(shift_round(imag_part, 15), clipped);
      item.data[slot*32+:32] = {out_q[15:0], out_i[15:0]};
    end
    if (valid && sop) begin
      frame_open      = 1'b1;
      frame_tag       = tag;
      frame_saturated = clipped;
    end else if (!valid) begin
      frame_open = 1'b0;
    end else begin
      frame_saturated = frame_saturated || clipped;
    end
    if (valid && !occupied) guard_bins++;
    return item;
  endfunction

  function automatic void model_reset();
    held = '{default: 0};
    frame_open = 1'b0;
    frame_tag = '0;
    frame_saturated = 1'b0;
    expected.delete();
    upstream.delete();
    for (int count = 0; count < LEAD; count++) upstream.push_back('{default: 0});
  endfunction

  // Compare the outputs of this clock with the model. A bin reaches the
  // outputs LEAD + LATENCY clocks after its sideband was on lead_*.
  task automatic check_outputs();
    expect_t item;
    if (expected.size() < LEAD + LATENCY) begin
      if (m_valid || flag_valid) begin
        $error("output before the pipeline filled at cycle %0d", cycle);
        errors++;
      end
      return;
    end
    item = expected.pop_front();
    if (m_valid !== item.valid || (item.valid && (m_sop !== item.sop || m_tag !== item.tag ||
                                                 m_index !== item.index))) begin
      $error(
          "sideband mismatch at cycle %0d: valid %b sop %b tag %0d index %0d, expected %b %b %0d %0d",
          cycle, m_valid, m_sop, m_tag, m_index, item.valid, item.sop, item.tag, item.index);
      errors++;
    end else if (item.valid) begin
      bins_checked++;
      if (m_data !== item.data) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (m_data[slot*32+:32] !== item.data[slot*32+:32]) begin
            $error("bin %0d slot %0d: got %h, expected %h (cycle %0d)", item.index, slot,
                   m_data[slot*32+:32], item.data[slot*32+:32], cycle);
            errors++;
            break;
          end
        end
      end
    end
    if (flag_valid !== item.flag || (item.flag && (flag_tag !== item.flag_tag ||
                                                  flag_saturation !== item.flag_saturation))) begin
      $error("flag mismatch at cycle %0d: %b tag %0d sat %b, expected %b tag %0d sat %b", cycle,
             flag_valid, flag_tag, flag_saturation, item.flag, item.flag_tag, item.flag_saturation);
      errors++;
    end else if (item.flag) begin
      posts_checked++;
      if (item.flag_saturation) saturated_posts++;
    end
  endtask

  // Drive one clock of the bin stream: its sideband on lead_* now, and the
  // beams LEAD clocks later on s_*, as the units upstream do
  task automatic drive(bit valid, bit sop, bit [TAG_W-1:0] tag, bit [INDEX_W-1:0] index,
                       bit [DATA_W-1:0] data);
    bin_t arriving;
    @(negedge clk);
    check_outputs();
    lead_valid = valid;
    lead_sop   = sop;
    lead_tag   = tag;
    lead_index = index;
    upstream.push_back('{valid, sop, tag, index, data});
    arriving = upstream.pop_front();
    s_valid  = arriving.valid;
    s_sop    = arriving.sop;
    s_tag    = arriving.tag;
    s_index  = arriving.index;
    s_data   = arriving.data;
    expected.push_back(model_step(valid, sop, tag, index, data));
  endtask

  task automatic idle(int clocks);
    for (int count = 0; count < clocks; count++) begin
      drive(1'b0, 1'b0, $urandom, $urandom, '0);
    end
  endtask

  function automatic bit [INDEX_W-1:0] bit_reverse(int position);
    bit [INDEX_W-1:0] result = '0;
    for (int bit_index = 0; bit_index < log2n; bit_index++) begin
      result[log2n-1-bit_index] = position[bit_index];
    end
    return result;
  endfunction

  // Beam data, loud enough to saturate when asked
  function automatic bit [DATA_W-1:0] beam_data(int loudness);
    bit [DATA_W-1:0] data;
    for (int slot = 0; slot < SLOTS; slot++) begin
      int value_i;
      int value_q;
      case (loudness)
        0: begin
          value_i = $urandom_range(0, 8191) - 4096;
          value_q = $urandom_range(0, 8191) - 4096;
        end
        1: begin
          value_i = $urandom_range(0, 65535) - 32768;
          value_q = $urandom_range(0, 65535) - 32768;
        end
        default: begin
          value_i = ($urandom_range(0, 1) != 0) ? 32767 - $urandom_range(0, 15) :
              -32768 + $urandom_range(0, 15);
          value_q = ($urandom_range(0, 1) != 0) ? 32767 - $urandom_range(0, 15) :
              -32768 + $urandom_range(0, 15);
        end
      endcase
      data[slot*32+:32] = {value_q[15:0], value_i[15:0]};
    end
    return data;
  endfunction

  // Write one period entry and keep its reference parameters
  task automatic write_entry(int tag, params_t p);
    bit [CFG_W-1:0] cfg;
    cfg = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    cfg[`BW_CFG_ZC_ROOT] = p.root[11:0];
    cfg[`BW_CFG_ZC_NZC] = p.nzc[11:0];
    cfg[`BW_CFG_ZC_K0] = p.k0[11:0];
    cfg[`BW_CFG_ZC_LEN] = p.len[12:0];
    cfg[`BW_CFG_ZC_SHIFT] = p.shift[11:0];
    cfg[`BW_CFG_ZC_RECIP] = p.recip[31:0];
    cfg[`BW_CFG_ZC_AMP] = p.amp[15:0];
    table_cfg[tag*CFG_W+:CFG_W] = cfg;
    entry_params[tag] = p;
  endtask

  // Scribble over an entry whose period has already started
  task automatic scribble_entry(int tag);
    params_t p;
    p.root  = $urandom_range(0, 4095);
    p.nzc   = $urandom_range(0, 4095);
    p.k0    = $urandom_range(0, 4095);
    p.len   = $urandom_range(0, 8191);
    p.shift = $urandom_range(0, 4095);
    p.amp   = $urandom_range(0, 65535);
    p.recip = $urandom;
    write_entry(tag, p);
  endtask

  // Run the divider the way the register block does
  task automatic reciprocal(int nzc, output longint value);
    @(negedge clk);
    recip_start = 1'b1;
    recip_nzc   = nzc[11:0];
    @(negedge clk);
    recip_start = 1'b0;
    while (recip_busy) @(negedge clk);
    value = recip_value;
  endtask

  // Send one period, cut after count bins
  task automatic send_period(int tag, params_t p, int count, int loudness);
    int n = 1 << log2n;
    for (int position = 0; position < count && position < n; position++) begin
      drive(1'b1, position == 0, tag[TAG_W-1:0], bit_reverse(position), beam_data(loudness));
      if (position == 2) scribble_entry((tag + DEPTH - 1) % DEPTH);
    end
  endtask

  function automatic bit is_prime(int value);
    if (value < 2) return 1'b0;
    for (int divisor = 2; divisor * divisor <= value; divisor++) begin
      if (value % divisor == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic params_t make_params(int root, int nzc, int k0, int len, int shift, int amp);
    params_t p;
    p.root  = root;
    p.nzc   = nzc;
    p.k0    = k0;
    p.len   = len;
    p.shift = shift;
    p.amp   = amp;
    p.recip = (nzc == 0) ? 64'h3ff_ffff : (64'd1 << 25) / nzc;
    return p;
  endfunction

  function automatic params_t random_params();
    int nzc;
    do nzc = $urandom_range(2, 4095); while (!is_prime(nzc));
    return make_params(
        $urandom_range(
            1, nzc - 1
        ),
        nzc,
        $urandom_range(
            0, 4095
        ),
        $urandom_range(
            1, 8191
        ),
        $urandom_range(
            0, 4095
        ),
        $urandom_range(
            1, 65535)
    );
  endfunction

  // Exhaustive reciprocal check, with a restart in flight
  task automatic check_reciprocals();
    longint value;
    longint want;
    int mismatches = 0;
    for (int nzc = 0; nzc < 4096; nzc++) begin
      reciprocal(nzc, value);
      want = (nzc == 0) ? 64'h3ff_ffff : (64'd1 << 25) / nzc;
      if (value != want) begin
        $error("reciprocal of %0d is %0d, expected %0d", nzc, value, want);
        mismatches++;
      end
      if (nzc % 1024 == 1023) $display("reciprocal: %0d lengths checked", nzc + 1);
    end
    @(negedge clk);
    recip_start = 1'b1;
    recip_nzc   = 12'd7;
    @(negedge clk);
    recip_start = 1'b0;
    repeat (10) @(negedge clk);
    reciprocal(4093, value);
    if (value != (64'd1 << 25) / 4093) begin
      $error("restarted reciprocal is %0d", value);
      mismatches++;
    end
    errors += mismatches;
    $display("reciprocal: exhaustive check done, %0d mismatches", mismatches);
  endtask

  task automatic apply_reset(int clocks);
    @(negedge clk);
    rst = 1'b1;
    s_valid = 1'b0;
    s_sop = 1'b0;
    lead_valid = 1'b0;
    lead_sop = 1'b0;
    model_reset();
    repeat (clocks) begin
      @(negedge clk);
      if (m_valid || flag_valid) begin
        $error("output in reset at cycle %0d", cycle);
        errors++;
      end
    end
    rst = 1'b0;
  endtask

  // Directed and random periods at one FFT size
  task automatic run_size(int size_log2);
    params_t sets[$];
    int n;
    int tag = 0;
    log2n = size_log2;
    n = 1 << log2n;
    cfg_log2n = log2n[3:0];
    $display("zc: N = %0d", n);

    sets.push_back(make_params(1, 1021, 0, 8191, 0, 65535));
    sets.push_back(make_params(7, 839, 50, 839, 100, 40000));
    sets.push_back(make_params(29, 4093, n - 100, n / 2, 4000, 30000));
    sets.push_back(make_params(4092, 4093, 4095, 8191, 4095, 65535));
    sets.push_back(make_params(2, 3, 5, 20, 1, 12345));
    sets.push_back(make_params(1, 2, 0, 8191, 0, 65535));
    sets.push_back(make_params(0, 1, 3, 100, 7, 50000));
    sets.push_back(make_params(5, 0, 0, 8191, 0, 65535));
    sets.push_back(make_params(25, 139, n - 1, 139 * 3, 77, 65535));
    for (int index = 0; index < RANDOM_SETS; index++) sets.push_back(random_params());

    // Back-to-back full periods, each with a new root
    foreach (sets[index]) begin
      write_entry(tag, sets[index]);
      send_period(tag, sets[index], n, (index % 3 == 0) ? 2 : (index % 3));
      tag = (tag + 1) % DEPTH;
    end

    // Short frames cut by a sop, a falling valid and a one-bin frame
    write_entry(tag, sets[1]);
    send_period(tag, sets[1], 37, 1);
    tag = (tag + 1) % DEPTH;
    write_entry(tag, sets[2]);
    send_period(tag, sets[2], 1, 2);
    tag = (tag + 1) % DEPTH;
    write_entry(tag, sets[3]);
    send_period(tag, sets[3], 300, 2);
    idle(5);
    for (int position = 0; position < 40; position++) begin
      drive(1'b1, 1'b0, tag[TAG_W-1:0], bit_reverse(300 + position), beam_data(1));
    end
    idle(3);
    tag = (tag + 1) % DEPTH;
    write_entry(tag, sets[0]);
    send_period(tag, sets[0], n, 0);
    tag = (tag + 1) % DEPTH;

    // Reset in the middle of a period, then a first access right after
    write_entry(tag, sets[4]);
    send_period(tag, sets[4], n / 3, 1);
    apply_reset(3);
    tag = 0;
    write_entry(tag, sets[8]);
    send_period(tag, sets[8], n, 1);
    tag = 1;
    idle(LEAD + LATENCY + 5);
  endtask

  initial begin
    rst         = 1'b1;
    recip_rst   = 1'b1;
    lead_valid  = 1'b0;
    lead_sop    = 1'b0;
    lead_tag    = '0;
    lead_index  = '0;
    s_valid     = 1'b0;
    s_sop       = 1'b0;
    s_tag       = '0;
    s_index     = '0;
    s_data      = '0;
    cfg_log2n   = 4'd10;
    table_cfg   = '0;
    recip_start = 1'b0;
    recip_nzc   = '0;
    errors      = 0;
    log2n       = 10;
    build_table();
    model_reset();
    repeat (4) @(negedge clk);
    rst       = 1'b0;
    recip_rst = 1'b0;

    fork
      check_reciprocals();
      begin
        for (int size_log2 = 10; size_log2 <= LOG2N_MAX; size_log2++) begin
          run_size(size_log2);
        end
      end
    join

    $display("zc: %0d bins, %0d guard bins, %0d posts (%0d saturated), %0d float checks",
             bins_checked, guard_bins, posts_checked, saturated_posts, float_checks);
    if (saturated_posts == 0 || posts_checked == 0 || guard_bins == 0) begin
      $error("a case was not reached");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_bw_zc failed");
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired");
      $fatal(1, "tb_bw_zc watchdog");
    end
  end

  initial cycle = 0;

endmodule
