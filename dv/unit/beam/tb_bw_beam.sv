// Beamforming unit testbench

`timescale 1ns / 1ps
`include "bw_defs.vh"

module tb_bw_beam;

  parameter LANES = 4;
  parameter SLOTS = 4;
  parameter LOG2N_MAX = 10;
  parameter PERIODS = 24;

  localparam CFG_W = `BW_CFG_W;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam TAG_W = `BW_TAG_W;
  localparam INDEX_W = `BW_INDEX_W;
  localparam LANE_DATA_W = LANES * 32;
  localparam DATA_W = SLOTS * 32;
  localparam LATENCY = 7;
  localparam LOAD_CLOCKS = SLOTS * LANES;
  localparam WATCHDOG_CYCLES = 3_000_000;

  logic                   clk = 1'b0;
  logic                   rst;
  logic [            3:0] cfg_log2n;
  logic                   cfg_bank;
  logic [      DEPTH-1:0] table_open;
  logic [DEPTH*CFG_W-1:0] table_cfg;
  logic [DEPTH*LANES-1:0] table_mask;
  logic                   s_valid;
  logic                   s_sop;
  logic [      TAG_W-1:0] s_tag;
  logic [    INDEX_W-1:0] s_index;
  logic [LANE_DATA_W-1:0] s_data;
  logic                   m_valid;
  logic                   m_sop;
  logic [      TAG_W-1:0] m_tag;
  logic [    INDEX_W-1:0] m_index;
  logic [     DATA_W-1:0] m_data;
  logic                   flag_valid;
  logic [      TAG_W-1:0] flag_tag;
  logic                   flag_saturation;
  logic [            1:0] bank_busy;
  logic                   cb_valid;
  logic                   cb_ready;
  logic                   cb_write;
  logic                   cb_bank;
  logic [           12:0] cb_addr;
  logic [           31:0] cb_wdata;
  logic                   cb_rsp_valid;
  logic [           31:0] cb_rsp_rdata;
  logic                   cb_rsp_error;

  always #1 clk = ~clk;

  bw_beam #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .cfg_log2n      (cfg_log2n),
      .cfg_bank       (cfg_bank),
      .table_open     (table_open),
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
      .flag_valid     (flag_valid),
      .flag_tag       (flag_tag),
      .flag_saturation(flag_saturation),
      .bank_busy      (bank_busy),
      .cb_valid       (cb_valid),
      .cb_ready       (cb_ready),
      .cb_write       (cb_write),
      .cb_bank        (cb_bank),
      .cb_addr        (cb_addr),
      .cb_wdata       (cb_wdata),
      .cb_rsp_valid   (cb_rsp_valid),
      .cb_rsp_rdata   (cb_rsp_rdata),
      .cb_rsp_error   (cb_rsp_error),
      .cb_adapted       (1'b0),
      .table_set        ({DEPTH * `BW_SET_W{1'b0}}),
      .table_set_bank   ({DEPTH{1'b0}}),
      .table_set_ready  ({DEPTH{1'b1}}),
      .set_applied_valid(1'b0),
      .set_applied_bank (1'b0),
      .set_wr_valid     (1'b0),
      .set_wr_bank      (1'b0),
      .set_wr_enable    (8'd0),
      .set_wr_addr      (10'd0),
      .set_wr_data      (256'd0),
      .set_bank_busy    (),
      .null_cb_valid    (1'b0),
      .null_cb_ready    (),
      .null_cb_bank     (1'b0),
      .null_cb_addr     (10'd0),
      .null_cb_rvalid   (),
      .null_cb_rdata    ()
  );

  // Reference model, written from the interface specification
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

  typedef struct {
    int clock;
    bit error;
    bit [31:0] rdata;
  } answer_t;

  // Codebook and the weights each load captured
  bit      [     31:0] codebook        [    2] [   64] [16] [8];
  bit      [     31:0] staged_weights  [SLOTS] [LANES] [ 8];
  bit      [     31:0] active_weights  [SLOTS] [LANES] [ 8];
  bit      [     31:0] load_weights    [SLOTS] [LANES] [ 8];

  // Period entries as the model sees them
  bit                  entry_bank      [DEPTH];
  bit      [      3:0] entry_shift     [DEPTH];
  bit      [      2:0] entry_sweep     [DEPTH] [SLOTS];
  bit      [LANES-1:0] entry_mask      [DEPTH];

  // Loader and bank state of the model
  bit      [DEPTH-1:0] open_seen;
  bit      [DEPTH-1:0] need;
  bit      [DEPTH-1:0] settling;
  bit                  last_valid;
  bit                  last_bank;
  bit                  applied_before;
  bit      [TAG_W-1:0] target;
  bit                  staged;
  bit      [TAG_W-1:0] staged_tag;
  bit                  loading;
  int                  load_start;
  bit      [TAG_W-1:0] load_tag;

  // Running period at the input
  bit                  active_ready;
  bit      [LANES-1:0] active_mask;
  bit      [      3:0] active_shift;
  bit                  frame_open;
  bit      [TAG_W-1:0] frame_tag;
  bit                  frame_flag;

  expect_t             expected        [    $];
  answer_t             answers         [    $];
  int                  log2n;
  int                  clock;
  int                  errors;
  int                  bins_checked;
  int                  live_bins;
  int                  posts_checked;
  int                  flagged_posts;
  int                  unready_periods;
  int                  accesses;
  int                  refusals;
  bit                  host_refused;

  function automatic void model_reset();
    open_seen      = '0;
    need           = '0;
    settling       = '0;
    last_valid     = 1'b0;
    last_bank      = 1'b0;
    applied_before = 1'b0;
    target         = '0;
    staged         = 1'b0;
    staged_tag     = '0;
    loading        = 1'b0;
    active_ready   = 1'b0;
    active_mask    = '0;
    active_shift   = '0;
    frame_open     = 1'b0;
    frame_tag      = '0;
    frame_flag     = 1'b0;
    expected.delete();
    answers.delete();
  endfunction

  function automatic bit [1:0] model_busy();
    bit [1:0] busy = 2'b00;
    bit newest_valid = last_valid;
    bit newest_bank = last_bank;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (settling[entry]) begin
        newest_valid = 1'b1;
        newest_bank  = entry_bank[entry];
      end
    end
    if (newest_valid && (|table_open) && newest_bank == applied_before) busy[newest_bank] = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (need[entry] && table_open[entry]) busy[entry_bank[entry]] = 1'b1;
    end
    return busy;
  endfunction

  function automatic int round_shift(longint value, int shift, ref bit clipped);
    longint result = (value + (longint'(1) <<< (14 + shift))) >>> (15 + shift);
    if (result > 32767) begin
      clipped = 1'b1;
      return 32767;
    end
    if (result < -32768) begin
      clipped = 1'b1;
      return -32768;
    end
    return int'(result);
  endfunction

  // Beams of one bin
  function automatic bit [DATA_W-1:0] beams(bit [LANE_DATA_W-1:0] data, int subband,
                                            ref bit clipped);
    bit [DATA_W-1:0] result;
    for (int slot = 0; slot < SLOTS; slot++) begin
      longint sum_real = 0;
      longint sum_imag = 0;
      int     out_real;
      int     out_imag;
      for (int lane = 0; lane < LANES; lane++) begin
        longint x_i = active_mask[lane] ? 0 : longint'($signed(data[lane*32+:16]));
        longint x_q = active_mask[lane] ? 0 : longint'($signed(data[lane*32+16+:16]));
        bit [31:0] weight = active_ready ? active_weights[slot][lane][subband] : 32'd0;
        longint w_i = longint'($signed(weight[15:0]));
        longint w_q = longint'($signed(weight[31:16]));
        sum_real += w_i * x_i - w_q * x_q;
        sum_imag += w_i * x_q + w_q * x_i;
      end
      out_real = round_shift(sum_real, active_shift, clipped);
      out_imag = round_shift(sum_imag, active_shift, clipped);
      result[slot*32+:32] = {out_imag[15:0], out_real[15:0]};
    end
    return result;
  endfunction

  // Capture the staging weights of the next period from the codebook
  function automatic void capture_load(int tag);
    for (int slot = 0; slot < SLOTS; slot++) begin
      bit [2:0] sweep = entry_sweep[tag][slot];
      int direction = 16 * sweep[1:0] + slot;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int subband = 0; subband < 8; subband++) begin
          load_weights[slot][lane][subband] =
              sweep[2] ? codebook[entry_bank[tag]][direction][lane][subband] : 32'd0;
        end
      end
    end
  endfunction

  // One clock of the model, from the inputs the unit samples at this edge
  task automatic model_clock();
    expect_t             item;
    bit                  take = s_valid && s_sop;
    bit                  clipped = 1'b0;
    bit      [DEPTH-1:0] rise = table_open & ~open_seen;
    bit      [DEPTH-1:0] need_next;
    bit                  finish = loading && (clock == load_start + LOAD_CLOCKS + 2);
    bit                  start;
    int                  subband;

    // Codebook access decided at the accept
    if (cb_valid && cb_ready) begin
      answer_t answer;
      int element = cb_addr[6:3];
      answer.error = model_busy() [cb_bank] || (element >= LANES);
      answer.clock = clock + (answer.error ? 2 : 3);
      answer.rdata = 32'd0;
      if (!answer.error) begin
        if (cb_write) begin
          codebook[cb_bank][cb_addr[12:7]][element][cb_addr[2:0]] = cb_wdata;
        end else begin
          answer.rdata = codebook[cb_bank][cb_addr[12:7]][element][cb_addr[2:0]];
        end
      end
      answers.push_back(answer);
      accesses++;
      if (answer.error) refusals++;
      host_refused = answer.error;
    end

    // Output expected for this input
    item.valid = s_valid;
    item.sop = take;
    item.tag = s_tag;
    item.index = s_index;
    item.flag = frame_open && (!s_valid || s_sop);
    item.flag_tag = frame_tag;
    item.flag_saturation = frame_flag;
    if (take) begin
      active_ready = staged && (staged_tag == s_tag);
      active_weights = staged_weights;
      active_mask = entry_mask[s_tag];
      active_shift = entry_shift[s_tag];
      if (!active_ready) unready_periods++;
    end
    subband   = (int'(s_index) & ((1 << log2n) - 1)) >> (log2n - 3);
    item.data = beams(s_data, subband, clipped);
    clipped   = clipped && s_valid;
    if (take) begin
      frame_open = 1'b1;
      frame_tag  = s_tag;
      frame_flag = clipped || !active_ready;
    end else if (!s_valid) begin
      frame_open = 1'b0;
    end else begin
      frame_flag = frame_flag || clipped;
    end
    expected.push_back(item);

    // Loader, one step per clock
    start = !take && !staged && !loading && need[target];
    need_next = rise | (need & table_open);
    if (take) need_next[s_tag] = 1'b0;
    if (finish) need_next[load_tag] = 1'b0;
    if (|settling) begin
      last_valid = 1'b1;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (settling[entry]) last_bank = entry_bank[entry];
      end
    end
    if (take) begin
      target  = s_tag + 1'b1;
      staged  = 1'b0;
      loading = 1'b0;
    end else if (start) begin
      loading    = 1'b1;
      load_start = clock;
      load_tag   = target;
      capture_load(target);
    end else if (finish) begin
      loading        = 1'b0;
      staged         = 1'b1;
      staged_tag     = load_tag;
      staged_weights = load_weights;
    end
    need           = need_next;
    settling       = rise;
    open_seen      = table_open;
    applied_before = cfg_bank;
  endtask

  // Compare the outputs of this clock with the model
  task automatic check_outputs();
    expect_t item;
    if (expected.size() < LATENCY) begin
      if (m_valid || flag_valid) begin
        $error("output before the pipeline filled at clock %0d", clock);
        errors++;
      end
    end else begin
      item = expected.pop_front();
      if (m_valid !== item.valid || (item.valid && (m_sop !== item.sop ||
          m_tag !== item.tag || m_index !== item.index))) begin
        $error("sideband mismatch at clock %0d", clock);
        errors++;
      end else if (item.valid) begin
        bins_checked++;
        if (item.data != '0) live_bins++;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (m_data[slot*32+:32] !== item.data[slot*32+:32]) begin
            $error("tag %0d bin %0d slot %0d: got %h, expected %h (clock %0d)", item.tag,
                   item.index, slot, m_data[slot*32+:32], item.data[slot*32+:32], clock);
            errors++;
            break;
          end
        end
      end
      if (flag_valid !== item.flag || (item.flag && (flag_tag !== item.flag_tag ||
          flag_saturation !== item.flag_saturation))) begin
        $error("flag mismatch at clock %0d: %b tag %0d %b, expected %b tag %0d %b", clock,
               flag_valid, flag_tag, flag_saturation, item.flag, item.flag_tag,
               item.flag_saturation);
        errors++;
      end else if (item.flag) begin
        posts_checked++;
        if (item.flag_saturation) flagged_posts++;
      end
    end

    // Codebook answers
    if (answers.size() > 0 && answers[0].clock == clock) begin
      answer_t answer = answers.pop_front();
      if (!cb_rsp_valid || cb_rsp_error !== answer.error || cb_rsp_rdata !== answer.rdata) begin
        $error("codebook answer at clock %0d: valid %b error %b data %h, expected error %b data %h",
               clock, cb_rsp_valid, cb_rsp_error, cb_rsp_rdata, answer.error, answer.rdata);
        errors++;
      end
    end else if (cb_rsp_valid) begin
      $error("unexpected codebook answer at clock %0d", clock);
      errors++;
    end
  endtask

  // Reset in the previous clock, known from the first clock on
  bit rst_last = 1'b0;

  always @(posedge clk) rst_last <= rst;

  always @(posedge clk) begin
    if (rst) begin
      model_reset();
      if (m_valid && clock > 0 && rst_last) begin
        $error("valid output in reset");
        errors++;
      end
    end else begin
      if (bank_busy !== model_busy()) begin
        $error("bank_busy %b, expected %b at clock %0d", bank_busy, model_busy(), clock);
        errors++;
      end
      check_outputs();
      model_clock();
    end
    clock <= clock + 1;
    if (clock > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired");
      $fatal(1, "tb_bw_beam watchdog");
    end
  end

  // Record the clocks of the last accept and of each entry opening
  // Stream loudness of the limit cases, and the direction whose weights
  // hold lanes 0 to 2 at one half
  localparam int AT_LIMIT = 2;
  localparam int PAST_LIMIT = 3;
  localparam int LIMIT_DIRECTION = 32;

  // Saturation posts and slot 0 bins at -32768, by tag
  bit post_seen      [DEPTH];
  bit post_saturation[DEPTH];
  int limit_bins     [DEPTH];

  always @(posedge clk) begin
    if (flag_valid) begin
      post_seen[flag_tag]       <= 1'b1;
      post_saturation[flag_tag] <= flag_saturation;
    end
    if (m_valid && m_data[15:0] == 16'h8000) limit_bins[m_tag] <= limit_bins[m_tag] + 1;
  end

  int               accept_clock;
  int               open_clock   [DEPTH];
  logic [DEPTH-1:0] open_probe;

  always @(posedge clk) begin
    if (cb_valid && cb_ready) accept_clock <= clock;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (table_open[entry] && !open_probe[entry]) open_clock[entry] <= clock;
    end
    open_probe <= table_open;
  end

  // Host side, one access at a time like the register block
  task automatic host_access(bit write, bit bank, int direction, int element, int subband,
                             bit [31:0] wdata, int intent = -1, bit now = 1'b0);
    if (!now) @(negedge clk);
    cb_valid = 1'b1;
    cb_write = write;
    cb_bank  = bank;
    cb_addr  = {direction[5:0], element[3:0], subband[2:0]};
    cb_wdata = wdata;
    do @(posedge clk); while (!cb_ready);
    @(negedge clk);
    cb_valid = 1'b0;
    cb_wdata = $urandom;
    while (!cb_rsp_valid) @(negedge clk);
    if (intent >= 0 && host_refused !== intent[0]) begin
      $error("access to bank %0d was %s, the case needs it %s", bank,
             host_refused ? "refused" : "taken", intent[0] ? "refused" : "taken");
      errors++;
    end
  endtask

  function automatic bit [31:0] random_weight(int loudness);
    int value_i;
    int value_q;
    if (loudness == 0) begin
      value_i = $urandom_range(0, 8191) - 4096;
      value_q = $urandom_range(0, 8191) - 4096;
    end else begin
      value_i = ($urandom_range(0, 1) != 0) ? 32767 : -32768;
      value_q = ($urandom_range(0, 1) != 0) ? 32767 : -32768;
    end
    return {value_q[15:0], value_i[15:0]};
  endfunction

  // Fill both banks with distinct weights
  task automatic fill_codebook(int loud_direction);
    for (int bank = 0; bank < 2; bank++) begin
      for (int direction = 0; direction < 64; direction++) begin
        for (int element = 0; element < LANES; element++) begin
          for (int subband = 0; subband < 8; subband++) begin
            host_access(1'b1, bank[0], direction, element, subband, random_weight(
                        direction == loud_direction), 0);
          end
        end
      end
    end
    $display("beam: codebook written, %0d accesses", accesses);
  endtask

  // Read back a sample of the codebook
  task automatic read_back(int count);
    for (int index = 0; index < count; index++) begin
      host_access(1'b0, $urandom_range(0, 1), $urandom_range(0, 63), $urandom_range(0, LANES - 1),
                  $urandom_range(0, 7), 32'd0, -1);
    end
  endtask

  // Stream plan, one entry per period
  typedef struct {
    int             tag;
    bit             bank;
    bit [3:0]       shift;
    bit [2:0]       sweep[SLOTS];
    bit [LANES-1:0] mask;
    int             count;
    int             gap;
    int             lead;
    int             loudness;
  } period_t;

  period_t plan[$];

  function automatic bit [INDEX_W-1:0] bit_reverse(int position);
    bit [INDEX_W-1:0] result = '0;
    for (int bit_index = 0; bit_index < log2n; bit_index++) begin
      result[log2n-1-bit_index] = position[bit_index];
    end
    return result;
  endfunction

  function automatic bit [LANE_DATA_W-1:0] lane_data(int loudness);
    bit [LANE_DATA_W-1:0] data;

    // Lanes 0 and 1 at -32768, and lane 2 at -2 past the limit
    if (loudness >= AT_LIMIT) begin
      data = '0;
      data[15:0] = 16'h8000;
      data[47:32] = 16'h8000;
      if (loudness == PAST_LIMIT) data[79:64] = 16'hfffe;
      return data;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      data[lane*32+:32] = random_weight(loudness);
    end
    return data;
  endfunction

  // Open an entry with stale settings, and write them one clock later. The
  // entry's bank is applied from the clock of the opening, as by a commit there.
  task automatic open_entry(period_t period);
    bit [CFG_W-1:0] cfg;
    table_open[period.tag] = 1'b1;
    cfg_bank = period.bank;
    table_cfg[period.tag*CFG_W+:CFG_W] = {8{$urandom}};
    @(negedge clk);
    cfg = {8{$urandom}};
    cfg[`BW_CFG_BEAM_BANK] = period.bank;
    cfg[`BW_CFG_BEAM_SHIFT] = period.shift;
    for (int slot = 0; slot < 16; slot++) begin
      cfg[`BW_CFG_SWEEP_LSB+3*slot+:3] = (slot < SLOTS) ? period.sweep[slot] : 3'($urandom);
    end
    table_cfg[period.tag*CFG_W+:CFG_W] = cfg;
    table_mask[period.tag*LANES+:LANES] = period.mask;
    entry_bank[period.tag] = period.bank;
    entry_shift[period.tag] = period.shift;
    entry_sweep[period.tag] = period.sweep;
    entry_mask[period.tag] = period.mask;
  endtask

  // Play the plan: bins, gaps, entry openings and closings
  int play_start;

  task automatic wait_play(int offset);
    while (clock < play_start + offset) @(negedge clk);
  endtask

  task automatic play();
    int sop_clock [$];
    int total = 0;
    foreach (plan[index]) begin
      if (plan[index].lead + 1 - total > 0) total = plan[index].lead + 1;
      total += plan[index].count + plan[index].gap;
    end
    total = 0;
    foreach (plan[index]) begin
      if (total < plan[index].lead + 1) total = plan[index].lead + 1;
    end
    play_start = clock + 1 + total;
    foreach (plan[index]) begin
      sop_clock.push_back(total);
      total += plan[index].count + plan[index].gap;
    end
    for (int now = 0; now < total + LATENCY + 4; now++) begin
      int current = -1;
      int position = 0;
      if (now == sop_clock[0]) $display("beam: stream of %0d periods starts", plan.size());
      foreach (plan[index]) begin
        if (now >= sop_clock[index] && now < sop_clock[index] + plan[index].count) begin
          current  = index;
          position = now - sop_clock[index];
        end
      end
      @(negedge clk);
      foreach (plan[index]) begin
        if (now == sop_clock[index] - plan[index].lead - 1) begin
          automatic period_t opening = plan[index];
          fork
            open_entry(opening);
          join_none
        end
        if (index >= 3 && now == sop_clock[index]) table_open[plan[index-3].tag] = 1'b0;
      end
      if (current >= 0) begin
        s_valid = 1'b1;
        s_sop   = (position == 0);
        s_tag   = plan[current].tag[TAG_W-1:0];
        s_index = bit_reverse(position);
        s_data  = lane_data(plan[current].loudness);
      end else begin
        s_valid = 1'b0;
        s_sop   = 1'b0;
        s_tag   = $urandom;
        s_index = $urandom;
        s_data  = {LANES{$urandom}};
      end
    end
    table_open = '0;
    plan.delete();
  endtask

  function automatic period_t make_period(int tag, bit bank, int count, int lead);
    period_t period;
    period.tag   = tag;
    period.bank  = bank;
    period.shift = $urandom_range(0, 6);
    for (int slot = 0; slot < SLOTS; slot++) begin
      period.sweep[slot] = {($urandom_range(0, 7) != 0), 2'($urandom)};
    end
    period.mask     = ($urandom_range(0, 2) == 0) ? LANES'($urandom) : '0;
    period.count    = count;
    period.gap      = 0;
    period.lead     = lead;
    period.loudness = 0;
    return period;
  endfunction

  task automatic apply_reset();
    @(negedge clk);
    rst = 1'b1;
    s_valid = 1'b0;
    s_sop = 1'b0;
    table_open = '0;
    cfg_bank = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
  endtask

  initial begin
    period_t period;
    int n;
    int tag;
    int meet_tags[2];
    int meet_accepts[2];
    rst        = 1'b1;
    s_valid    = 1'b0;
    s_sop      = 1'b0;
    s_tag      = '0;
    s_index    = '0;
    s_data     = '0;
    table_open = '0;
    cfg_bank   = 1'b0;
    table_cfg  = '0;
    table_mask = '0;
    cb_valid   = 1'b0;
    cb_write   = 1'b0;
    cb_bank    = 1'b0;
    cb_addr    = '0;
    cb_wdata   = '0;
    errors     = 0;
    clock      = 0;
    log2n      = LOG2N_MAX;
    cfg_log2n  = 4'(LOG2N_MAX);
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Host access in the first clock after reset, then the whole codebook
    host_access(1'b1, 1'b0, 0, 0, 0, 32'h1234_5678, 0, 1'b1);
    host_access(1'b0, 1'b0, 0, 0, 0, 32'd0, 0);
    if (LANES < 16) host_access(1'b1, 1'b1, 0, LANES, 0, 32'd1, 1);
    fill_codebook(16 * 3 + 1);
    read_back(40);

    tag = 0;
    for (int size_log2 = 10; size_log2 <= LOG2N_MAX; size_log2++) begin
      log2n = size_log2;
      cfg_log2n = 4'(size_log2);
      n = 1 << log2n;
      $display("beam: N = %0d", n);

      // Steady periods on bank 0, then a swap and a step change on one boundary.
      // The swap period opens while the last bank 0 period still waits for its load.
      for (int index = 0; index < 4; index++) begin
        plan.push_back(make_period(tag, 1'b0, n, (index == 3) ? 3 * n / 2 : n / 2));
        tag = (tag + 1) % DEPTH;
      end
      period = make_period(tag, 1'b1, n, 4 * n - (17 * n) / 10);
      for (int slot = 0; slot < SLOTS; slot++) begin
        period.sweep[slot] = {1'b1, ~plan[3].sweep[slot][1:0]};
      end
      plan.push_back(period);
      tag = (tag + 1) % DEPTH;

      // A loud direction with shift 0 saturates
      period = make_period(tag, 1'b1, n, n / 2);
      period.shift = 0;
      period.loudness = 1;
      period.sweep[1%SLOTS] = 3'b111;
      plan.push_back(period);
      tag = (tag + 1) % DEPTH;

      // A slip: a short frame, then a period whose entry opened too late
      period = make_period(tag, 1'b0, 100, n / 2);
      plan.push_back(period);
      tag = (tag + 1) % DEPTH;
      plan.push_back(make_period(tag, 1'b0, n, 5));
      tag = (tag + 1) % DEPTH;
      plan.push_back(make_period(tag, 1'b1, n, LOAD_CLOCKS + 3));
      tag = (tag + 1) % DEPTH;
      plan.push_back(make_period(tag, 1'b1, n, LOAD_CLOCKS + 2));
      tag = (tag + 1) % DEPTH;

      // A frame cut by valid falling, and one-bin frames
      period = make_period(tag, 1'b0, n / 4, n / 2);
      period.gap = 7;
      plan.push_back(period);
      tag = (tag + 1) % DEPTH;
      period = make_period(tag, 1'b0, 1, n / 4);
      plan.push_back(period);
      tag = (tag + 1) % DEPTH;
      plan.push_back(make_period(tag, 1'b0, n, 4));
      tag = (tag + 1) % DEPTH;
      plan.push_back(make_period(tag, 1'b1, n, n));
      tag = (tag + 1) % DEPTH;

      fork
        play();
        begin
          // Bank rules while periods run
          wait_play(3 * n / 4);
          host_access(1'b1, 1'b0, 5, 0, 1, 32'h0bad_0bad, 1);
          wait_play(17 * n / 10 + 40);
          host_access(1'b1, 1'b0, 5, 0, 1, 32'h0bad_0bad, 1);
          host_access(1'b0, 1'b0, 5, 0, 1, 32'd0, 1);
          host_access(1'b1, 1'b1, 5, 0, 1, 32'h0bad_0bad, 1);
          wait_play(2 * n + LOAD_CLOCKS + 8);
          host_access(1'b1, 1'b0, 5, 1, 2, random_weight(0), 0);
          host_access(1'b0, 1'b0, 5, 1, 2, 32'd0, 0);
          wait_play(19 * n / 4);
          host_access(1'b1, 1'b1, 5, 1, 2, random_weight(0), 1);
          host_access(1'b1, 1'b0, 5, 2, 2, random_weight(0), 0);
          read_back(10);
        end
      join
      idle_check();

      // Both banks are free once the table is empty
      host_access(1'b1, 1'b0, 6, 0, 7, random_weight(0), 0);
      host_access(1'b1, 1'b1, 6, 0, 7, random_weight(0), 0);
    end

    // Codebook writes that meet a period opening, at N = 1,024. A write accepted in
    // the clock before a bank 1 entry opens is taken and used by that period. A
    // write offered in the clock in which a bank 0 entry opens waits one clock and
    // is refused.
    log2n = 10;
    cfg_log2n = 4'd10;
    n = 1024;
    meet_tags[0] = (tag + 3) % DEPTH;
    meet_tags[1] = (tag + 5) % DEPTH;
    for (int index = 0; index < 6; index++) begin
      period = make_period(tag, (index == 3 || index == 4) ? 1'b1 : 1'b0, n, n / 2);
      if (index == 3) begin
        period.mask = '0;
        period.shift = 0;
        period.sweep[0] = 3'b101;
      end
      plan.push_back(period);
      tag = (tag + 1) % DEPTH;
    end
    fork
      play();
      begin
        int refusals_before;
        wait_play(3 * n - n / 2 - 2);
        $display("beam: write to bank 1 in the clock before its entry opens");
        host_access(1'b1, 1'b1, 16, 0, 0, 32'h3000_c000, 0, 1'b1);
        meet_accepts[0] = accept_clock;
        refusals_before = refusals;
        wait_play(5 * n - n / 2 - 1);
        $display("beam: write to bank 0 in the clock in which its entry opens");
        host_access(1'b1, 1'b0, 7, 0, 0, 32'h1111_2222, 1, 1'b1);
        meet_accepts[1] = accept_clock;
        if (refusals != refusals_before + 1) begin
          $error("the write at the bank 0 opening was not refused");
          errors++;
        end
      end
    join
    idle_check();
    $display("beam: accepts at %0d and %0d, openings at %0d and %0d", meet_accepts[0],
             meet_accepts[1], open_clock[meet_tags[0]], open_clock[meet_tags[1]]);
    if (open_clock[meet_tags[0]] != meet_accepts[0] + 1 ||
        meet_accepts[1] != open_clock[meet_tags[1]] + 1) begin
      $error("the codebook writes did not meet the openings as planned");
      errors++;
    end

    // Bank swaps while the block is disabled, with bank 0 periods in the table at
    // N = 1,024. The last entry opens while the period before it still runs, so
    // its load waits for that sop. cfg_bank then changes without an opening.
    // Bank 0 stays busy only while that load reads it or while cfg_bank of the
    // clock before selects it, and bank 1 is never busy.
    for (int index = 0; index < 3; index++) begin
      plan.push_back(make_period(tag, 1'b0, n, (index == 2) ? 5 * n / 4 : n / 2));
      tag = (tag + 1) % DEPTH;
    end
    fork
      play();
      begin
        wait_play(7 * n / 8);
        $display("beam: bank 1 applied while the last bank 0 period waits for its load");
        cfg_bank = 1'b1;
        wait_play(7 * n / 8 + 10);
        host_access(1'b1, 1'b0, 9, 0, 4, random_weight(0), 1);
        host_access(1'b1, 1'b1, 9, 0, 4, random_weight(0), 0);
        wait_play(n + LOAD_CLOCKS + 20);
        $display("beam: bank 0 free once its last load has finished");
        host_access(1'b1, 1'b0, 9, 1, 4, random_weight(0), 0);
        host_access(1'b0, 1'b0, 9, 1, 4, 32'd0, 0);
        wait_play(n + LOAD_CLOCKS + 60);
        $display("beam: bank 0 applied again");
        cfg_bank = 1'b0;
        wait_play(n + LOAD_CLOCKS + 62);
        host_access(1'b1, 1'b0, 9, 2, 4, random_weight(0), 1);
        host_access(1'b1, 1'b1, 9, 2, 4, random_weight(0), 0);
        wait_play(n + LOAD_CLOCKS + 100);
        $display("beam: accesses in the clock of a swap and in the clock after it");
        cfg_bank = 1'b1;
        host_access(1'b1, 1'b0, 9, 3, 4, random_weight(0), 1, 1'b1);
        wait_play(n + LOAD_CLOCKS + 120);
        cfg_bank = 1'b0;
        wait_play(n + LOAD_CLOCKS + 130);
        cfg_bank = 1'b1;
        @(negedge clk);
        host_access(1'b1, 1'b0, 9, 3, 5, random_weight(0), 0, 1'b1);
      end
    join
    idle_check();

    // Slot 0 sums to exactly -2^30, which rounds to the limit without a clip, then
    // to 2^15 below it, which clips
    $display("beam: sums at the negative limit and one step past it");
    for (int element = 0; element < LANES; element++) begin
      for (int subband = 0; subband < 8; subband++) begin
        host_access(1'b1, 1'b0, LIMIT_DIRECTION, element, subband,
                    (element < 3) ? 32'h0000_4000 : 32'd0, 0);
      end
    end
    for (int index = 0; index < 2; index++) begin
      period = make_period(tag, 1'b0, n, n / 2);
      period.mask = '0;
      period.shift = 0;
      period.loudness = index == 0 ? AT_LIMIT : PAST_LIMIT;
      for (int slot = 0; slot < SLOTS; slot++) period.sweep[slot] = 3'b000;
      period.sweep[0]  = {1'b1, 2'(LIMIT_DIRECTION / 16)};
      meet_tags[index] = tag;
      post_seen[tag]   = 1'b0;
      limit_bins[tag]  = 0;
      plan.push_back(period);
      tag = (tag + 1) % DEPTH;
    end
    play();
    idle_check();
    $display("beam: limit periods posted %b and %b, %0d and %0d bins at -32768",
             post_saturation[meet_tags[0]], post_saturation[meet_tags[1]],
             limit_bins[meet_tags[0]], limit_bins[meet_tags[1]]);
    if (!post_seen[meet_tags[0]] || post_saturation[meet_tags[0]] ||
        limit_bins[meet_tags[0]] != n) begin
      $error("a sum of exactly -32768 was flagged or not produced");
      errors++;
    end
    if (!post_seen[meet_tags[1]] || !post_saturation[meet_tags[1]] ||
        limit_bins[meet_tags[1]] != n) begin
      $error("a sum past -32768 was not clipped and flagged");
      errors++;
    end

    // Reset in the middle of a period, with a host access right after it
    log2n = 10;
    cfg_log2n = 4'd10;
    n = 1024;
    plan.push_back(make_period(tag, 1'b0, n, n / 2));
    plan.push_back(make_period((tag + 1) % DEPTH, 1'b1, n, n / 2));
    fork
      play();
      begin
        wait_play(n + n / 3);
        apply_reset();
        host_access(1'b0, 1'b1, 3, 0, 3, 32'd0, 0, 1'b1);
      end
    join
    plan.push_back(make_period(0, 1'b1, n, n / 2));
    plan.push_back(make_period(1, 1'b0, n, n / 2));
    play();
    idle_check();

    $display(
        "beam: %0d bins (%0d not zero), %0d posts (%0d flagged), %0d periods not ready, %0d accesses (%0d refused)",
        bins_checked, live_bins, posts_checked, flagged_posts, unready_periods, accesses, refusals);
    if (flagged_posts == 0 || unready_periods == 0 || refusals == 0 ||
        live_bins < bins_checked / 2) begin
      $error("a case was not reached");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_bw_beam failed");
    end
  end

  task automatic idle_check();
    repeat (LATENCY + 8) @(negedge clk);
    if (expected.size() > LATENCY || answers.size() != 0) begin
      $error("model still holds items");
      errors++;
    end
  endtask

endmodule
