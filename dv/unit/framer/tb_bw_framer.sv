// Framer unit testbench

`timescale 1ns / 1ps
`include "bw_defs.vh"

module tb_bw_framer #(
    parameter LANES          = 4,
    parameter SLOTS          = 4,
    parameter LOG2N_MAX      = 10,
    parameter RANDOM_PERIODS = 1500
);

  localparam TAG_W = `BW_TAG_W;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam STEP_W = SLOTS * ENTRY_W;
  localparam SCHED_W = `BW_SCHED_STEPS * STEP_W;
  localparam TS_W = `BW_TS_W;
  localparam longint WATCHDOG = 4_000_000;

  // Counter words
  localparam C_TRIGGERS = 0;
  localparam C_VALID = 1;
  localparam C_INVALID = 2;
  localparam C_PAUSED = 3;
  localparam C_SLIPS = 4;
  localparam C_CANCELLED = 5;
  localparam C_TABLE_FULL = 6;
  localparam C_LAST_PERIOD = 7;

  // Downstream post kinds
  localparam K_MASK = 0;
  localparam K_ING = 1;
  localparam K_FFT = 2;
  localparam K_BEAM = 3;
  localparam K_ZC = 4;
  localparam K_CLASS = 5;
  localparam K_DONE = 6;
  localparam K_REL_DETECT = 7;
  localparam K_REL_PDAP = 8;
  localparam K_REL_DMA = 9;
  localparam KINDS = 10;

  logic clk = 1'b0;
  logic rst;
  always #5 clk = ~clk;

  // DUT ports
  logic                   trigger;
  logic [       TS_W-1:0] trigger_timestamp;
  logic                   cfg_enable;
  logic [`BW_LOG2N_W-1:0] cfg_log2n;
  logic [            7:0] cfg_tolerance;
  logic [      CFG_W-1:0] cfg_period;
  logic                   cfg_cov_hold;
  logic                   set_done;
  logic                   set_done_bank;
  logic                   set_done_host_bank;
  logic [      LANES-1:0] set_done_mask;
  logic                   set_discard;
  logic                   set_applied_valid;
  logic                   set_applied_bank;
  logic [            7:0] set_applied_number;
  logic                   set_waiting;
  logic [    DEPTH*8-1:0] table_set;
  logic [      DEPTH-1:0] table_set_bank;
  logic [      DEPTH-1:0] table_set_ready;
  logic [      DEPTH-1:0] table_element_fault;
  logic [      DEPTH-1:0] table_cov_abort;
  logic                   event_set_applied;
  logic [       5*32-1:0] cov_counters;
  logic [    SCHED_W-1:0] cfg_sched;
  logic [            2:0] cfg_sched_len;
  logic                   cfg_commit_apply;
  logic                   cfg_commit_break;
  logic                   period_open;
  logic                   locked;
  logic                   table_empty;
  logic [          255:0] counters;
  logic                   event_slip;
  logic                   event_cancel;
  logic                   event_table_full;
  logic                   m_valid;
  logic                   m_sop;
  logic [      TAG_W-1:0] m_tag;
  logic [`BW_INDEX_W-1:0] m_index;
  logic [      DEPTH-1:0] table_open;
  logic [DEPTH*CFG_W-1:0] table_cfg;
  logic [DEPTH*LANES-1:0] table_mask;
  logic [ DEPTH*TS_W-1:0] table_timestamp;
  logic [   DEPTH*32-1:0] table_period;
  logic [      DEPTH-1:0] table_invalid;
  logic [      DEPTH-1:0] table_paused;
  logic [      DEPTH-1:0] table_break;
  logic                   mask_post_valid;
  logic [      TAG_W-1:0] mask_post_tag;
  logic [      LANES-1:0] mask_post_lanes;
  logic                   ing_flag_valid;
  logic [      TAG_W-1:0] ing_flag_tag;
  logic [      LANES-1:0] ing_flag_dropout;
  logic [      LANES-1:0] ing_flag_saturation;
  logic                   fft_flag_valid;
  logic [      TAG_W-1:0] fft_flag_tag;
  logic [      LANES-1:0] fft_flag_overflow;
  logic                   beam_flag_valid;
  logic [      TAG_W-1:0] beam_flag_tag;
  logic                   beam_flag_saturation;
  logic                   zc_flag_valid;
  logic [      TAG_W-1:0] zc_flag_tag;
  logic                   zc_flag_saturation;
  logic                   win_done_valid;
  logic [      TAG_W-1:0] win_done_tag;
  logic                   win_done_complete;
  logic                   pdap_class_valid;
  logic [      TAG_W-1:0] pdap_class_tag;
  logic                   pdap_class_paused;
  logic                   detect_release_valid;
  logic [      TAG_W-1:0] detect_release_tag;
  logic                   pdap_release_valid;
  logic [      TAG_W-1:0] pdap_release_tag;
  logic                   dma_release_valid;
  logic [      TAG_W-1:0] dma_release_tag;

  bw_framer #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .trigger             (trigger),
      .trigger_timestamp   (trigger_timestamp),
      .cfg_enable          (cfg_enable),
      .cfg_log2n           (cfg_log2n),
      .cfg_tolerance       (cfg_tolerance),
      .cfg_period          (cfg_period),
      .cfg_sched           (cfg_sched),
      .cfg_sched_len       (cfg_sched_len),
      .cfg_commit_apply    (cfg_commit_apply),
      .cfg_commit_break    (cfg_commit_break),
      .period_open         (period_open),
      .locked              (locked),
      .table_empty         (table_empty),
      .counters            (counters),
      .event_slip          (event_slip),
      .event_cancel        (event_cancel),
      .event_table_full    (event_table_full),
      .m_valid             (m_valid),
      .m_sop               (m_sop),
      .m_tag               (m_tag),
      .m_index             (m_index),
      .table_open          (table_open),
      .table_cfg           (table_cfg),
      .table_mask          (table_mask),
      .table_timestamp     (table_timestamp),
      .table_period        (table_period),
      .table_invalid       (table_invalid),
      .table_paused        (table_paused),
      .table_break         (table_break),
      .mask_post_valid     (mask_post_valid),
      .mask_post_tag       (mask_post_tag),
      .mask_post_lanes     (mask_post_lanes),
      .ing_flag_valid      (ing_flag_valid),
      .ing_flag_tag        (ing_flag_tag),
      .ing_flag_dropout    (ing_flag_dropout),
      .ing_flag_saturation (ing_flag_saturation),
      .fft_flag_valid      (fft_flag_valid),
      .fft_flag_tag        (fft_flag_tag),
      .fft_flag_overflow   (fft_flag_overflow),
      .beam_flag_valid     (beam_flag_valid),
      .beam_flag_tag       (beam_flag_tag),
      .beam_flag_saturation(beam_flag_saturation),
      .zc_flag_valid       (zc_flag_valid),
      .zc_flag_tag         (zc_flag_tag),
      .zc_flag_saturation  (zc_flag_saturation),
      .win_done_valid      (win_done_valid),
      .win_done_tag        (win_done_tag),
      .win_done_complete   (win_done_complete),
      .pdap_class_valid    (pdap_class_valid),
      .pdap_class_tag      (pdap_class_tag),
      .pdap_class_paused   (pdap_class_paused),
      .detect_release_valid(detect_release_valid),
      .detect_release_tag  (detect_release_tag),
      .pdap_release_valid  (pdap_release_valid),
      .pdap_release_tag    (pdap_release_tag),
      .dma_release_valid   (dma_release_valid),
      .dma_release_tag     (dma_release_tag),
      .cfg_cov_hold        (cfg_cov_hold),
      .set_done            (set_done),
      .set_done_bank       (set_done_bank),
      .set_done_host_bank  (set_done_host_bank),
      .set_done_mask       (set_done_mask),
      .set_discard         (set_discard),
      .set_applied_valid   (set_applied_valid),
      .set_applied_bank    (set_applied_bank),
      .set_applied_number  (set_applied_number),
      .set_waiting         (set_waiting),
      .table_set           (table_set),
      .table_set_bank      (table_set_bank),
      .table_set_ready     (table_set_ready),
      .table_element_fault (table_element_fault),
      .table_cov_abort     (table_cov_abort),
      .event_set_applied   (event_set_applied),
      .cov_counters        (cov_counters)
  );

  // ---------------------------------------------------------------------
  // Reference model of the period rules
  // ---------------------------------------------------------------------

  typedef struct {
    bit             open;
    bit             triggered;
    bit             marked;
    bit             fft_done;
    bit             classed;
    bit             paused;
    bit [2:0]       released;
    bit [LANES-1:0] mask;
    bit [LANES-1:0] fault;
    bit             unit_sat;
    bit [TS_W-1:0]  ts;
    bit [31:0]      number;
    bit [CFG_W-1:0] cfg;
  } entry_t;

  typedef struct {
    bit valid;
    bit sop;
    int tag;
    int index;
  } sample_t;

  // Model state
  entry_t             model_entry        [DEPTH];
  bit                 model_locked;
  int                 model_index;
  bit                 model_early;
  bit      [TS_W-1:0] model_early_ts;
  bit                 model_waiting;
  bit                 model_fresh;
  int                 model_cur_tag;
  int                 model_next_tag;
  bit      [    31:0] model_number;
  int                 model_step;
  bit                 model_open_d;
  int                 model_open_d_tag;
  bit      [    31:0] model_count        [    8];
  bit      [    31:0] model_quiet;
  bit                 model_opened;
  bit                 model_event_slip;
  bit                 model_event_cancel;
  bit                 model_event_full;
  sample_t            model_sample;

  function automatic bit entry_invalid(input entry_t entry);
    return entry.marked || entry.unit_sat || (|(entry.fault & ~entry.mask)) || (&entry.mask) ||
        entry.cfg[`BW_CFG_COV_QUIET];
  endfunction

  function automatic bit model_table_empty();
    for (int e = 0; e < DEPTH; e++) begin
      if (model_entry[e].open) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void model_reset();
    for (int e = 0; e < DEPTH; e++) model_entry[e] = '{default: '0};
    model_locked = 0;
    model_index = 0;
    model_early = 0;
    model_waiting = 0;
    model_fresh = 1;
    model_cur_tag = 0;
    model_next_tag = 0;
    model_number = 0;
    model_step = 0;
    model_open_d = 0;
    model_open_d_tag = 0;
    for (int c = 0; c < 8; c++) model_count[c] = 0;
    model_quiet = 0;
    model_opened = 0;
    model_event_slip = 0;
    model_event_cancel = 0;
    model_event_full = 0;
    model_sample = '{default: 0};
  endfunction

  // Open an entry in ring order
  function automatic void model_open(input bit [TS_W-1:0] ts, input bit triggered, input bit slip);
    int tag = model_next_tag;
    model_entry[tag] = '{default: '0};
    model_entry[tag].open = 1;
    model_entry[tag].triggered = triggered;
    model_entry[tag].marked = slip;
    model_entry[tag].ts = ts;
    model_entry[tag].number = model_number + 1;
    model_number = model_number + 1;
    model_cur_tag = tag;
    model_next_tag = (tag + 1) % DEPTH;
    model_opened = 1;
    model_open_d = 1;
    model_open_d_tag = tag;
    model_sample = '{valid: 1, sop: 1, tag: tag, index: 0};
    model_index = 1;
  endfunction

  // Mark every period still in bw_fft, as a slip does
  function automatic void model_slip_marks();
    for (int e = 0; e < DEPTH; e++) begin
      if (model_entry[e].open && !model_entry[e].fft_done) model_entry[e].marked = 1;
    end
  endfunction

  // One clock of the period rules, then the posts of the same clock
  function automatic void model_clock(input bit trig_in, input bit [TS_W-1:0] ts, input bit enable,
                                      input int n, input int tol);
    bit trig = trig_in && enable;
    bit open_d_now = model_open_d;
    int open_d_tag_now = model_open_d_tag;
    model_opened = 0;
    model_open_d = 0;
    model_event_slip = 0;
    model_event_cancel = 0;
    model_event_full = 0;
    model_sample = '{default: 0};
    if (trig) model_count[C_TRIGGERS]++;

    if (!enable) begin
      // Disable cuts the running period
      if (model_locked) begin
        if (model_index != 0) model_entry[model_cur_tag].marked = 1;
        if (model_waiting) begin
          model_count[C_CANCELLED]++;
          model_event_cancel = 1;
        end
        if (model_early) model_count[C_INVALID]++;
      end
      model_locked  = 0;
      model_early   = 0;
      model_waiting = 0;
      model_fresh   = 1;
    end else if (!model_locked) begin
      if (trig) begin
        if (model_entry[model_next_tag].open) begin
          model_count[C_INVALID]++;
          model_count[C_TABLE_FULL]++;
          model_event_full = 1;
        end else begin
          bit slip = !(model_fresh && model_table_empty());
          if (slip) begin
            model_slip_marks();
            model_count[C_SLIPS]++;
            model_event_slip = 1;
          end
          model_open(ts, 1, slip);
          model_locked = 1;
        end
        model_fresh = 0;
      end
    end else begin
      // Classify the trigger against the flywheel
      int kind = 0;  // 0 none, 1 early, 2 at wrap, 3 late, 4 slip
      if (trig) begin
        model_fresh = 0;
        if (tol > 0 && model_index >= n - tol && !model_early) kind = 1;
        else if (model_index == 0 && !model_early) kind = 2;
        else if (model_index >= 1 && model_index <= tol && model_waiting) kind = 3;
        else kind = 4;
      end
      if (kind == 4) begin
        if (model_early) model_count[C_INVALID]++;
        model_early = 0;
        if (model_index != 0) model_entry[model_cur_tag].marked = 1;
        if (model_waiting) begin
          model_count[C_CANCELLED]++;
          model_event_cancel = 1;
        end
        model_waiting = 0;
        if (model_entry[model_next_tag].open) begin
          model_count[C_INVALID]++;
          model_count[C_TABLE_FULL]++;
          model_event_full = 1;
          model_locked = 0;
        end else begin
          model_slip_marks();
          model_count[C_SLIPS]++;
          model_event_slip = 1;
          model_open(ts, 1, 1);
        end
      end else if (model_index == 0) begin
        bit has_trigger = model_early || kind == 2;
        bit [TS_W-1:0] open_ts = kind == 2 ? ts : (model_early ? model_early_ts : '0);
        if (model_entry[model_next_tag].open) begin
          if (has_trigger) begin
            model_count[C_INVALID]++;
            model_count[C_TABLE_FULL]++;
            model_event_full = 1;
          end
          model_locked = 0;
        end else begin
          model_open(open_ts, has_trigger, 0);
          model_waiting = !has_trigger;
        end
        model_early = 0;
      end else if (model_waiting && model_index > tol) begin
        // Cancel the period without its trigger
        model_count[C_CANCELLED]++;
        model_event_cancel = 1;
        model_entry[model_cur_tag].marked = 1;
        model_waiting = 0;
        model_locked = 0;
      end else begin
        if (kind == 1) begin
          model_early = 1;
          model_early_ts = ts;
        end
        if (kind == 3) begin
          model_entry[model_cur_tag].ts = ts;
          model_entry[model_cur_tag].triggered = 1;
          model_waiting = 0;
        end
        model_sample = '{valid: 1, sop: 0, tag: model_cur_tag, index: model_index};
        model_index  = (model_index + 1) % n;
      end
    end

    // Write the settings one clock after the opening
    if (open_d_now) begin
      int use_step = cfg_commit_apply ? 0 : model_step;
      int len = cfg_sched_len == 0 ? 1 : (cfg_sched_len > 4 ? 4 : int'(cfg_sched_len));
      bit [CFG_W-1:0] cfg = cfg_period;
      cfg[`BW_CFG_SWEEP_LSB+:16*ENTRY_W] = '0;
      cfg[`BW_CFG_SWEEP_LSB+:STEP_W] = cfg_sched[use_step*STEP_W+:STEP_W];
      model_entry[open_d_tag_now].cfg = cfg;
      model_step = (use_step + 1) % len;
    end else if (cfg_commit_apply) begin
      model_step = 0;
    end
    model_count[C_LAST_PERIOD] = model_number;

    // Posts of the same clock
    if (mask_post_valid) model_entry[mask_post_tag].mask = mask_post_lanes;
    if (ing_flag_valid) model_entry[ing_flag_tag].fault |= ing_flag_dropout | ing_flag_saturation;
    if (fft_flag_valid) begin
      model_entry[fft_flag_tag].fault |= fft_flag_overflow;
      model_entry[fft_flag_tag].fft_done = 1;
    end
    if (beam_flag_valid && beam_flag_saturation) model_entry[beam_flag_tag].unit_sat = 1;
    if (zc_flag_valid && zc_flag_saturation) model_entry[zc_flag_tag].unit_sat = 1;
    if (pdap_class_valid) begin
      entry_t entry = model_entry[pdap_class_tag];
      if (entry.triggered && !entry.classed) begin
        if (entry_invalid(entry)) begin
          model_count[C_INVALID]++;
          if (entry.cfg[`BW_CFG_COV_QUIET]) model_quiet++;
        end else if (pdap_class_paused) model_count[C_PAUSED]++;
        else model_count[C_VALID]++;
      end
      model_entry[pdap_class_tag].classed = 1;
      model_entry[pdap_class_tag].paused  = pdap_class_paused;
    end
    if (detect_release_valid) model_entry[detect_release_tag].released[0] = 1;
    if (pdap_release_valid) model_entry[pdap_release_tag].released[1] = 1;
    if (dma_release_valid) model_entry[dma_release_tag].released[2] = 1;
    for (int e = 0; e < DEPTH; e++) begin
      if (model_entry[e].open && &model_entry[e].released) begin
        model_entry[e].open = 0;
        if (model_entry[e].triggered && !model_entry[e].classed) begin
          model_count[C_INVALID]++;
          if (model_entry[e].cfg[`BW_CFG_COV_QUIET]) model_quiet++;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Downstream units: posts, class reports, done events and releases
  // ---------------------------------------------------------------------

  typedef struct {
    longint         time_at;
    int             kind;
    int             tag;
    bit [LANES-1:0] bits_a;
    bit [LANES-1:0] bits_b;
    bit             flag;
  } post_t;

  post_t  posts              [    $];
  longint last_at            [KINDS];
  longint now;
  longint release_hold_until;

  // Latencies of the emulated pipeline
  int     fft_latency;
  int     ifft_latency;
  int     release_spread;
  int     fault_rate;
  int     short_class_rate;

  bit     frame_live;
  int     frame_tag;
  longint frame_start;
  int     frame_length;
  longint frame_mask_at;

  // Pick the lane masks of the next frames (0 random, 1 none, 2 every lane)
  int     mask_mode;
  int     masks_posted;
  int     full_masks_posted;

  function automatic void schedule(input int kind, input longint at, input int tag,
                                   input bit [LANES-1:0] bits_a, input bit [LANES-1:0] bits_b,
                                   input bit flag, output longint placed);
    post_t post;
    if (at <= last_at[kind]) at = last_at[kind] + 1;
    last_at[kind] = at;
    post = '{time_at: at, kind: kind, tag: tag, bits_a: bits_a, bits_b: bits_b, flag: flag};
    posts.push_back(post);
    placed = at;
  endfunction

  function automatic bit [LANES-1:0] random_lanes(input int rate);
    bit [LANES-1:0] lanes = '0;
    for (int l = 0; l < LANES; l++) begin
      if ($urandom_range(999) < rate) lanes[l] = 1;
    end
    return lanes;
  endfunction

  // Schedule everything that the units report for one frame
  // Post the lane mask of a frame shortly after its sop, as bw_ingress does
  function automatic void frame_started(input int tag);
    bit [LANES-1:0] mask;
    int mask_draw = $urandom_range(99);
    case (mask_mode)
      1: mask = '0;
      2: mask = '1;
      default: mask = mask_draw < 70 ? '0 : (mask_draw < 95 ? random_lanes(300) : '1);
    endcase
    schedule(K_MASK, now + $urandom_range(1, 40), tag, mask, '0, 0, frame_mask_at);
  endfunction

  function automatic void frame_ended(input int tag, input longint start, input int length,
                                      input int n);
    longint mask_at, ing_at, fft_at, beam_at, zc_at, class_at, done_at, at;
    bit classed;
    mask_at = frame_mask_at;
    schedule(K_ING, now + 1, tag, random_lanes(fault_rate), random_lanes(fault_rate), 0, ing_at);
    schedule(K_FFT, now + fft_latency, tag, random_lanes(fault_rate), '0, 0, fft_at);
    schedule(K_BEAM, fft_at + 2, tag, '0, '0, $urandom_range(999) < fault_rate, beam_at);
    schedule(K_ZC, fft_at + 4, tag, '0, '0, $urandom_range(999) < fault_rate, zc_at);
    classed = length == n || $urandom_range(99) < short_class_rate;
    at = zc_at;
    if (mask_at > at) at = mask_at;
    if (ing_at > at) at = ing_at;
    if (classed) begin
      schedule(K_CLASS, at + ifft_latency, tag, '0, '0, $urandom_range(99) < 15, class_at);
      schedule(K_DONE, class_at + $urandom_range(1, 64), tag, '0, '0, length == n, done_at);
    end else begin
      schedule(K_DONE, at + ifft_latency, tag, '0, '0, 0, done_at);
    end
    for (int unit = 0; unit < 3; unit++) begin
      longint release_at = done_at + $urandom_range(1, release_spread);
      if (release_at < release_hold_until) release_at = release_hold_until + unit;
      schedule(K_REL_DETECT + unit, release_at, tag, '0, '0, 0, at);
    end
  endfunction

  // Follow the framer stream and detect frame ends
  function automatic void watch_stream(input int n);
    if (frame_live && (!m_valid || m_sop)) begin
      frame_ended(frame_tag, frame_start, frame_length, n);
      frame_live = 0;
    end
    if (m_sop) begin
      frame_live = 1;
      frame_tag = m_tag;
      frame_start = now;
      frame_length = 0;
      frame_started(m_tag);
    end
    if (m_valid) frame_length++;
  endfunction

  task automatic drive_posts();
    mask_post_valid = 0;
    ing_flag_valid = 0;
    fft_flag_valid = 0;
    beam_flag_valid = 0;
    zc_flag_valid = 0;
    pdap_class_valid = 0;
    win_done_valid = 0;
    detect_release_valid = 0;
    pdap_release_valid = 0;
    dma_release_valid = 0;
    for (int p = posts.size() - 1; p >= 0; p--) begin
      if (posts[p].time_at < now) begin
        fail($sformatf(
             "post of kind %0d for tag %0d fell behind the clock", posts[p].kind, posts[p].tag));
        posts.delete(p);
      end else if (posts[p].time_at == now) begin
        post_t post = posts[p];
        case (post.kind)
          K_MASK: begin
            mask_post_valid = 1;
            mask_post_tag   = post.tag;
            mask_post_lanes = post.bits_a;
            masks_posted++;
            if (&post.bits_a) full_masks_posted++;
          end
          K_ING: begin
            ing_flag_valid = 1;
            ing_flag_tag = post.tag;
            ing_flag_dropout = post.bits_a;
            ing_flag_saturation = post.bits_b;
          end
          K_FFT: begin
            fft_flag_valid = 1;
            fft_flag_tag = post.tag;
            fft_flag_overflow = post.bits_a;
          end
          K_BEAM: begin
            beam_flag_valid = 1;
            beam_flag_tag = post.tag;
            beam_flag_saturation = post.flag;
          end
          K_ZC: begin
            zc_flag_valid = 1;
            zc_flag_tag = post.tag;
            zc_flag_saturation = post.flag;
          end
          K_CLASS: begin
            pdap_class_valid = 1;
            pdap_class_tag = post.tag;
            pdap_class_paused = post.flag;
          end
          K_DONE: begin
            win_done_valid = 1;
            win_done_tag = post.tag;
            win_done_complete = post.flag;
          end
          K_REL_DETECT: begin
            detect_release_valid = 1;
            detect_release_tag   = post.tag;
          end
          K_REL_PDAP: begin
            pdap_release_valid = 1;
            pdap_release_tag   = post.tag;
          end
          default: begin
            dma_release_valid = 1;
            dma_release_tag   = post.tag;
          end
        endcase
        posts.delete(p);
      end
    end
  endtask

  function automatic void downstream_reset();
    posts.delete();
    for (int k = 0; k < KINDS; k++) last_at[k] = 0;
    frame_live = 0;
    release_hold_until = 0;
  endfunction

  // ---------------------------------------------------------------------
  // Trigger source and the settings that bw_csr would drive
  // ---------------------------------------------------------------------

  longint             trigger_times   [$];
  bit      [TS_W-1:0] timestamp_base;
  int                 errors;
  int                 commit_rate;
  int                 quiet_rate;
  bit                 commit_next;
  longint             commits_applied;
  longint             periods_seen;

  // Delayed model outputs
  sample_t            sample_d;
  bit                 locked_d;
  bit                 empty_d;
  bit event_slip_d, event_cancel_d, event_full_d;
  bit [31:0] count_d1 [8];
  bit [31:0] count_d2 [8];
  entry_t    entry_d   [DEPTH];

  function automatic int period_n();
    return 1 << cfg_log2n;
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", now, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Compare the DUT with the model, clock by clock
  task automatic check_outputs();
    if (m_valid !== sample_d.valid)
      fail($sformatf("m_valid %b, model %b", m_valid, sample_d.valid));
    if (sample_d.valid) begin
      if (m_sop !== sample_d.sop) fail($sformatf("m_sop %b, model %b", m_sop, sample_d.sop));
      if (m_tag !== TAG_W'(sample_d.tag))
        fail($sformatf("m_tag %0d, model %0d", m_tag, sample_d.tag));
      if (m_index !== 12'(sample_d.index))
        fail($sformatf("m_index %0d, model %0d", m_index, sample_d.index));
    end
    if (locked !== locked_d) fail($sformatf("locked %b, model %b", locked, locked_d));
    if (table_empty !== empty_d) fail($sformatf("table_empty %b, model %b", table_empty, empty_d));
    if (event_slip !== event_slip_d || event_cancel !== event_cancel_d || event_table_full !== event_full_d)
      fail($sformatf(
           "events %b%b%b, model %b%b%b",
           event_slip,
           event_cancel,
           event_table_full,
           event_slip_d,
           event_cancel_d,
           event_full_d
           ));
    for (int c = 0; c < 8; c++) begin
      if (counters[c*32+:32] !== count_d2[c])
        fail($sformatf("counter %0d is %0d, model %0d", c, counters[c*32+:32], count_d2[c]));
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (table_open[e] !== entry_d[e].open)
        fail($sformatf("entry %0d open %b, model %b", e, table_open[e], entry_d[e].open));
      if (entry_d[e].open) begin
        if (table_timestamp[e*TS_W+:TS_W] !== entry_d[e].ts)
          fail($sformatf("entry %0d timestamp", e));
        if (table_period[e*32+:32] !== entry_d[e].number)
          fail($sformatf(
               "entry %0d number %0d, model %0d", e, table_period[e*32+:32], entry_d[e].number));
        if (table_mask[e*LANES+:LANES] !== entry_d[e].mask) fail($sformatf("entry %0d mask", e));
        if (table_invalid[e] !== entry_invalid(entry_d[e]))
          fail($sformatf(
               "entry %0d invalid %b, model %b", e, table_invalid[e], entry_invalid(entry_d[e])));
        if (entry_d[e].classed && table_paused[e] !== entry_d[e].paused)
          fail($sformatf("entry %0d paused", e));
        if (!(model_open_d && e == model_open_d_tag)) begin
          if (table_cfg[e*CFG_W+:CFG_W] !== entry_d[e].cfg)
            fail($sformatf("entry %0d settings", e));
        end
      end
    end
  endtask

  // One clock: drive after the rising edge, then sample, check and step the model before the next
  // one. Scenario code runs between two calls, so its changes belong to the next clock.
  task automatic cycle();
    bit trig;
    int n;
    trig = trigger_times.size() > 0 && trigger_times[0] == now;
    while (trigger_times.size() > 0 && trigger_times[0] <= now) void'(trigger_times.pop_front());
    trigger = trig;
    trigger_timestamp = timestamp_base + TS_W'(now);
    if (commit_next) begin
      cfg_period = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      cfg_period[`BW_CFG_COV_QUIET] = $urandom_range(99) < quiet_rate;
      for (int w = 0; w < SCHED_W; w += 32) cfg_sched[w+:32] = $urandom;
      cfg_sched_len = $urandom_range(7);
      cfg_tolerance = $urandom_range(12);
      cfg_commit_apply = 1;
      cfg_commit_break = 1'($urandom_range(1));
      commits_applied++;
      commit_next = 0;
    end else begin
      cfg_commit_apply = 0;
      cfg_commit_break = 0;
    end
    drive_posts();
    @(negedge clk);
    #1;
    n = period_n();
    if (!rst) begin
      check_outputs();
      watch_stream(n);
      model_clock(trig, trigger_timestamp, cfg_enable, n, cfg_tolerance);
      if (period_open !== model_opened) begin
        fail($sformatf("period_open %b, model %b", period_open, model_opened));
      end
      if (model_opened) periods_seen++;
      if (period_open && $urandom_range(99) < commit_rate) commit_next = 1;
    end
    sample_d = model_sample;
    locked_d = model_locked;
    empty_d = model_table_empty();
    event_slip_d = model_event_slip;
    event_cancel_d = model_event_cancel;
    event_full_d = model_event_full;
    count_d2 = count_d1;
    count_d1 = model_count;
    entry_d = model_entry;
    now++;
    if (now > WATCHDOG) $fatal(1, "watchdog: %0d cycles", now);
    @(posedge clk);
    #1;
  endtask

  task automatic run(input longint cycles);
    repeat (cycles) cycle();
  endtask

  // Put a trigger at an absolute cycle
  function automatic void trigger_at(input longint at);
    trigger_times.push_back(at);
    trigger_times.sort();
  endfunction

  // Reset the DUT, the model and the downstream units
  task automatic apply_reset(input int cycles);
    rst = 1;
    repeat (cycles) cycle();
    rst = 0;
    model_reset();
    downstream_reset();
    sample_d = '{default: 0};
    locked_d = 0;
    empty_d = 1;
    event_slip_d = 0;
    event_cancel_d = 0;
    event_full_d = 0;
    for (int c = 0; c < 8; c++) begin
      count_d1[c] = 0;
      count_d2[c] = 0;
    end
    for (int e = 0; e < DEPTH; e++) entry_d[e] = '{default: '0};
    trigger_times.delete();
  endtask

  // Disable, let every period drain and check the invariant
  task automatic drain_and_check(input string name);
    cfg_enable = 0;
    trigger_times.delete();
    run(3);
    while (!table_empty) begin
      run(64);
      if (now > WATCHDOG) $fatal(1, "watchdog while draining");
    end
    run(4);
    if (cov_counters[31:0] !== model_quiet)
      fail($sformatf("%s: quiet periods %0d, model %0d", name, cov_counters[31:0], model_quiet));
    if (counters[C_VALID*32+:32] + counters[C_INVALID*32+:32] + counters[C_PAUSED*32+:32] !==
        counters[C_TRIGGERS*32+:32])
      fail($sformatf(
           "%s: valid %0d + invalid %0d + paused %0d != triggers %0d",
           name,
           counters[C_VALID*32+:32],
           counters[C_INVALID*32+:32],
           counters[C_PAUSED*32+:32],
           counters[C_TRIGGERS*32+:32]
           ));
    $display(
        "[%0d] %s: triggers %0d valid %0d invalid %0d paused %0d slips %0d cancelled %0d full %0d quiet %0d",
        now, name, counters[C_TRIGGERS*32+:32], counters[C_VALID*32+:32],
        counters[C_INVALID*32+:32], counters[C_PAUSED*32+:32], counters[C_SLIPS*32+:32],
        counters[C_CANCELLED*32+:32], counters[C_TABLE_FULL*32+:32], cov_counters[31:0]);
  endtask

  // Delta of one counter across a scenario
  function automatic int counter(input int c);
    return counters[c*32+:32];
  endfunction

  task automatic expect_delta(input string name, input int c, input int start_value,
                              input int delta);
    if (counter(c) - start_value != delta)
      fail($sformatf(
           "%s: counter %0d moved by %0d, expected %0d", name, c, counter(c) - start_value, delta));
  endtask

  // Enable and lock on a trigger a few clocks ahead
  task automatic start_locked(input int tol, output longint wrap);
    cfg_tolerance = tol;
    cfg_enable = 1;
    wrap = now + 3;
    trigger_at(wrap);
    run(4);
  endtask

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------

  task automatic scenario_clean(input int periods, input int tol);
    longint wrap;
    int n = period_n();
    int before_valid;
    start_locked(tol, wrap);
    for (int p = 1; p <= periods; p++) trigger_at(wrap + p * n);
    run(periods * n + n / 2);
    drain_and_check("clean periods");
  endtask

  task automatic scenario_early_one(input int tol);
    longint wrap;
    int n = period_n();
    int slips = counter(C_SLIPS);
    start_locked(tol, wrap);
    trigger_at(wrap + n - 1);
    trigger_at(wrap + 2 * n);
    run(3 * n);
    expect_delta(tol == 0 ? "one early, tolerance 0" : "one early", C_SLIPS, slips,
                 tol == 0 ? 2 : 0);
    drain_and_check(tol == 0 ? "one sample early, tolerance 0" : "one sample early");
  endtask

  task automatic scenario_two_early();
    longint wrap;
    int n = period_n();
    int slips = counter(C_SLIPS);
    int invalid = counter(C_INVALID);
    start_locked(8, wrap);
    trigger_at(wrap + n - 6);
    trigger_at(wrap + n - 3);
    run(2 * n);
    expect_delta("two early triggers", C_SLIPS, slips, 1);
    drain_and_check("two early triggers before one wrap");
  endtask

  // A slip marks the new period, the period that it cuts and the earlier periods
  // still in bw_fft, and no period whose frame has left bw_fft
  task automatic scenario_slip_marks();
    longint wrap;
    longint slip_at;
    int n = period_n();
    int first_tag = model_next_tag;
    int tags[4];
    int kept = counter(C_VALID) + counter(C_PAUSED);
    int invalid = counter(C_INVALID);
    int slips = counter(C_SLIPS);
    int saved_fft = fft_latency;
    int saved_faults = fault_rate;
    for (int p = 0; p < 4; p++) tags[p] = (first_tag + p) % DEPTH;
    fft_latency = n / 2 + 30;
    fault_rate  = 0;
    mask_mode   = 1;
    start_locked(4, wrap);
    trigger_at(wrap + n);
    trigger_at(wrap + 2 * n);
    slip_at = wrap + 2 * n + n / 4;
    trigger_at(slip_at);
    trigger_at(slip_at + n);
    trigger_at(slip_at + 2 * n);
    release_hold_until = slip_at + 100;
    run(slip_at - now + 2);
    $display("[%0d] slip marks: entries %0d %0d %0d %0d open %b invalid %b", now, tags[0], tags[1],
             tags[2], tags[3], table_open, table_invalid);
    if (!table_open[tags[0]] || table_invalid[tags[0]])
      fail("slip marked a period whose frame had left bw_fft");
    if (!table_invalid[tags[1]]) fail("slip missed the period still in bw_fft");
    if (!table_invalid[tags[2]]) fail("slip missed the period that it cut");
    if (!table_invalid[tags[3]]) fail("slip did not mark the period that it opened");
    run(3 * n);
    release_hold_until = 0;
    drain_and_check("slip marks only the periods that it damages");
    expect_delta("slip marks", C_SLIPS, slips, 1);
    if (counter(C_VALID) + counter(C_PAUSED) - kept != 3)
      fail("slip marks: the three undamaged periods were not all counted valid or paused");
    expect_delta("slip marks, invalid periods", C_INVALID, invalid, 3);
    fft_latency = saved_fft;
    fault_rate  = saved_faults;
    mask_mode   = 0;
  endtask

  // A period whose lanes are all masked is invalid, one with a fault on a masked
  // lane only is not
  task automatic scenario_all_masked();
    longint wrap;
    int n = period_n();
    int kept = counter(C_VALID) + counter(C_PAUSED);
    int invalid = counter(C_INVALID);
    int full_before = full_masks_posted;
    int saved_faults = fault_rate;
    fault_rate = 0;
    mask_mode  = 1;
    start_locked(4, wrap);
    trigger_at(wrap + n);
    trigger_at(wrap + 2 * n);
    trigger_at(wrap + 3 * n);
    run(n + n / 2);
    mask_mode = 2;
    run(n);
    mask_mode = 1;
    run(2 * n);
    if (full_masks_posted != full_before + 1) fail("all-masked scenario posted no full mask");
    drain_and_check("period with every lane masked");
    if (counter(C_VALID) + counter(C_PAUSED) - kept != 3)
      fail("every lane masked: the other three periods were not all counted valid or paused");
    expect_delta("every lane masked, invalid periods", C_INVALID, invalid, 1);
    fault_rate = saved_faults;
    mask_mode  = 0;
  endtask

  task automatic scenario_late();
    longint wrap;
    int n = period_n();
    int slips = counter(C_SLIPS);
    start_locked(8, wrap);
    trigger_at(wrap + n + 5);
    trigger_at(wrap + 2 * n);
    run(n + 8);
    if (table_timestamp[((wrap_tag() + DEPTH - 1) % DEPTH)*TS_W+:TS_W] !== timestamp_base + TS_W'(wrap + n + 5))
      fail("late trigger did not fill the timestamp");
    run(2 * n);
    expect_delta("late trigger", C_SLIPS, slips, 0);
    drain_and_check("late trigger within tolerance");
  endtask

  function automatic int wrap_tag();
    return model_next_tag;
  endfunction

  task automatic scenario_missing();
    longint wrap;
    int n = period_n();
    int cancelled = counter(C_CANCELLED);
    int slips = counter(C_SLIPS);
    start_locked(6, wrap);
    trigger_at(wrap + n);
    trigger_at(wrap + 3 * n + 100);
    trigger_at(wrap + 4 * n + 100);
    run(5 * n);
    expect_delta("missing trigger", C_CANCELLED, cancelled, 1);
    expect_delta("missing trigger relock", C_SLIPS, slips, 1);
    drain_and_check("missing trigger, then relock");
  endtask

  task automatic scenario_bounce();
    longint wrap;
    int n = period_n();
    int slips = counter(C_SLIPS);
    start_locked(8, wrap);
    trigger_at(wrap + n);
    trigger_at(wrap + n + 20);
    trigger_at(wrap + n + 40);
    trigger_at(wrap + 2 * n);
    trigger_at(wrap + 3 * n);
    run(4 * n);
    expect_delta("bouncing trigger", C_SLIPS, slips, 3);
    drain_and_check("bouncing trigger");
  endtask

  task automatic scenario_table_full();
    longint wrap;
    int n = period_n();
    int full = counter(C_TABLE_FULL);
    release_hold_until = now + 12 * 64 + 4 * n;
    start_locked(4, wrap);
    for (int t = 1; t <= 12; t++) trigger_at(wrap + 64 * t);
    run(12 * 64 + 8);
    if (counter(C_TABLE_FULL) == full) fail("table full: no trigger refused");
    if (locked) fail("table full: framer still locked");
    while (table_open == '1) run(16);
    trigger_at(now + 10);
    trigger_at(now + 10 + n);
    run(2 * n + 20);
    release_hold_until = 0;
    drain_and_check("table full");
  endtask

  task automatic scenario_disable_mid();
    longint wrap;
    int n = period_n();
    start_locked(4, wrap);
    trigger_at(wrap + n);
    trigger_at(wrap + 2 * n - 2);
    run(2 * n - 2);
    cfg_enable = 0;
    run(10);
    drain_and_check("disable in mid-period with an early trigger pending");
  endtask

  task automatic scenario_reenable();
    longint wrap;
    int n = period_n();
    int slips = counter(C_SLIPS);
    start_locked(4, wrap);
    trigger_at(wrap + n);
    run(n + n / 2);
    cfg_enable = 0;
    run(5);
    if (table_empty) fail("re-enable: table already empty, case not reached");
    cfg_enable = 1;
    trigger_at(now + 2);
    trigger_at(now + 2 + n);
    run(2 * n);
    expect_delta("first trigger after re-enable with periods in flight", C_SLIPS, slips, 1);
    drain_and_check("re-enable with periods in flight");
  endtask

  task automatic scenario_commit_boundary();
    longint wrap;
    int n = period_n();
    commit_rate = 100;
    start_locked(4, wrap);
    for (int p = 1; p <= 4; p++) trigger_at(wrap + p * n);
    run(4 * n + 4);
    commit_rate = 0;
    // Commit while disabled restarts the sweep without an opening
    cfg_enable  = 0;
    run(2);
    commit_next = 1;
    run(4);
    drain_and_check("commit at every period boundary");
  endtask

  task automatic scenario_reset_mid();
    longint wrap;
    int n = period_n();
    start_locked(4, wrap);
    for (int p = 1; p <= 3; p++) trigger_at(wrap + p * n);
    run(2 * n + n / 3);
    apply_reset(3);
    // Trigger in the first clock after reset
    cfg_enable = 1;
    trigger_at(now);
    trigger_at(now + n);
    run(2 * n + 2);
    if (counter(C_TRIGGERS) != 2)
      fail("reset: trigger in the first clock after reset was not counted");
    drain_and_check("reset in mid-traffic");
  endtask

  // Sets of adapted weights: completion, application at the next opening,
  // the decision at the mask post, the weights break, discards on a mask
  // change, hold and a bank mismatch, and the set counters
  int discard_pulses = 0;
  always @(posedge clk) if (!rst && set_discard) discard_pulses <= discard_pulses + 1;

  task automatic pulse_set_done(input bit bank, input bit host_bank);
    set_done = 1;
    set_done_bank = bank;
    set_done_host_bank = host_bank;
    set_done_mask = '0;
    run(1);
    set_done = 0;
  endtask

  function automatic int last_tag();
    return (model_next_tag + DEPTH - 1) % DEPTH;
  endfunction

  task automatic expect_decision(input string name, input int set, input bit bank, input bit brk);
    int tag = last_tag();
    if (!table_set_ready[tag]) fail($sformatf("%s: entry %0d undecided", name, tag));
    if (table_set[tag*8+:8] !== 8'(set))
      fail($sformatf("%s: entry %0d uses set %0d, expected %0d", name, tag, table_set[tag*8+:8], set
           ));
    if (set != 0 && table_set_bank[tag] !== bank) fail($sformatf("%s: set bank", name));
    if (table_break[tag] !== brk)
      fail($sformatf("%s: break %b, expected %b", name, table_break[tag], brk));
  endtask

  task automatic scenario_sets();
    longint wrap;
    int n = period_n();
    int discards = discard_pulses;
    bit [31:0] start_counts[5];
    for (int c = 0; c < 5; c++) start_counts[c] = cov_counters[c*32+:32];
    fault_rate = 0;
    mask_mode = 1;
    commit_rate = 0;
    cfg_period[`BW_CFG_COV_NULL] = 1;
    cfg_period[`BW_CFG_BEAM_BANK] = 0;
    cfg_period[`BW_CFG_COV_QUIET] = 0;
    start_locked(4, wrap);
    for (int p = 1; p <= 6; p++) trigger_at(wrap + p * n);
    run(wrap + 60 - now);
    expect_decision("no set yet", 0, 0, 1);
    pulse_set_done(1, 0);
    if (!set_waiting || set_applied_valid) fail("completed set does not wait");

    // Applied at the next opening and used after the mask post
    run(wrap + n + 60 - now);
    if (!set_applied_valid || set_applied_number !== 8'd1 || set_applied_bank !== 1'b1)
      fail("set 1 not applied at the opening after it completed");
    expect_decision("first period with set 1", 1, 1, 1);
    run(n);
    expect_decision("second period with set 1", 1, 1, 0);

    // A lane mask change discards it
    mask_mode = 2;
    run(wrap + 3 * n + 60 - now);
    if (set_applied_valid || set_applied_number !== 8'd0) fail("mask change kept the set");
    if (discard_pulses == discards) fail("mask change sent no discard");
    if (!table_cov_abort[last_tag()]) fail("mask change did not abort estimation");
    expect_decision("period after the mask change", 0, 0, 1);
    mask_mode = 1;
    run(wrap + 4 * n + 60 - now);
    expect_decision("period after the mask returns", 0, 0, 0);

    // Hold and a bank mismatch discard a completed set at once
    cfg_cov_hold = 1;
    pulse_set_done(0, 0);
    if (set_waiting) fail("set kept under hold");
    cfg_cov_hold = 0;
    pulse_set_done(0, 1);
    if (set_waiting) fail("set of another host bank kept");
    pulse_set_done(0, 0);
    if (!set_waiting) fail("set 4 does not wait");
    run(wrap + 5 * n + 60 - now);
    if (set_applied_number !== 8'd4) fail("set 4 not applied");
    expect_decision("period with set 4", 4, 0, 1);
    run(wrap + 6 * n + 60 - now);
    expect_decision("last period with set 4", 4, 0, 0);
    drain_and_check("sets of adapted weights");
    if (cov_counters[32+:32] - start_counts[1] != 2) fail("sets applied");
    if (cov_counters[64+:32] - start_counts[2] != 2) fail("sets discarded");
    if (cov_counters[96+:32] - start_counts[3] != 4) fail("sets completed");
    if (cov_counters[128+:32] - start_counts[4] != 4) fail("periods that used a set");
    cfg_period[`BW_CFG_COV_NULL] = 0;
    mask_mode = 0;
    $display("[%0d] sets: %0d discard pulses", now, discard_pulses - discards);
  endtask

  task automatic scenario_random(input int periods, input longint reset_after = 0);
    longint wrap;
    longint next;
    int n = period_n();
    int tol = $urandom_range(0, 12);
    start_locked(tol, wrap);
    next = wrap;
    commit_rate = 20;
    quiet_rate = 20;
    for (int p = 1; p <= periods; p++) begin
      int draw = $urandom_range(99);
      next += n;
      if (draw < 60) trigger_at(next);
      else if (draw < 75) trigger_at(next + $urandom_range(0, 2 * tol + 1) - tol);
      else if (draw < 82) trigger_at(next + $urandom_range(0, 2 * tol + 4) - tol - 2);
      else if (draw < 88) begin
        trigger_at(next);
        trigger_at(next + $urandom_range(1, n - 1));
      end else if (draw < 92) begin
        // Missing trigger
      end else if (draw < 96) begin
        next += $urandom_range(1, n - 1);
        trigger_at(next);
      end else begin
        trigger_at(next - $urandom_range(1, tol + 1));
        trigger_at(next);
      end
    end
    if (reset_after > 0) begin
      run(reset_after);
      commit_rate = 0;
      apply_reset(5);
      cfg_enable = 0;
      run(10);
      $display("[%0d] reset in random traffic after %0d cycles", now, reset_after);
      return;
    end
    run(longint'(periods + 1) * n);
    commit_rate = 0;
    drain_and_check($sformatf("random traffic, tolerance %0d", tol));
  endtask

  // Change N while disabled with the table empty
  task automatic set_size(input int log2n);
    cfg_enable = 0;
    run(2);
    cfg_log2n = log2n;
    run(2);
  endtask

  initial begin
    errors = 0;
    now = 0;
    timestamp_base = {$urandom, $urandom};
    rst = 1;
    trigger = 0;
    trigger_timestamp = '0;
    cfg_enable = 0;
    cfg_log2n = LOG2N_MAX;
    cfg_tolerance = 4;
    cfg_period = '0;
    cfg_cov_hold = 0;
    set_done = 0;
    set_done_bank = 0;
    set_done_host_bank = 0;
    set_done_mask = '0;
    quiet_rate = 0;
    cfg_sched = '0;
    cfg_sched_len = 1;
    cfg_commit_apply = 0;
    cfg_commit_break = 0;
    commit_rate = 0;
    commit_next = 0;
    commits_applied = 0;
    mask_mode = 0;
    masks_posted = 0;
    full_masks_posted = 0;
    periods_seen = 0;
    mask_post_lanes = '0;
    ing_flag_tag = '0;
    ing_flag_dropout = '0;
    ing_flag_saturation = '0;
    fft_flag_tag = '0;
    fft_flag_overflow = '0;
    mask_post_tag = '0;
    beam_flag_tag = '0;
    beam_flag_saturation = 0;
    zc_flag_tag = '0;
    zc_flag_saturation = 0;
    pdap_class_tag = '0;
    pdap_class_paused = 0;
    win_done_tag = '0;
    win_done_complete = 0;
    detect_release_tag = '0;
    pdap_release_tag = '0;
    dma_release_tag = '0;
    fft_latency = 40;
    ifft_latency = 30;
    release_spread = 40;
    fault_rate = 0;
    short_class_rate = 0;
    model_reset();
    downstream_reset();
    @(posedge clk);
    #1;
    apply_reset(4);
    $display("framer test: LANES %0d SLOTS %0d LOG2N_MAX %0d", LANES, SLOTS, LOG2N_MAX);

    scenario_clean(6, 4);
    scenario_early_one(1);
    scenario_early_one(0);
    scenario_two_early();
    scenario_slip_marks();
    scenario_all_masked();
    scenario_sets();
    scenario_late();
    scenario_missing();
    scenario_bounce();
    scenario_table_full();
    scenario_disable_mid();
    scenario_reenable();
    scenario_commit_boundary();
    scenario_reset_mid();

    // Slow pipeline, so slips reach periods still in bw_fft
    fft_latency = period_n() + 30;
    ifft_latency = period_n() / 2;
    release_spread = period_n();
    fault_rate = 20;
    short_class_rate = 20;
    scenario_bounce();
    scenario_random(RANDOM_PERIODS / 3);

    // Random traffic at every FFT size of the build
    for (int log2n = LOG2N_MAX; log2n >= 10; log2n--) begin
      set_size(log2n);
      fft_latency = $urandom_range(2, period_n() + 40);
      ifft_latency = $urandom_range(8, period_n());
      release_spread = $urandom_range(1, 200);
      fault_rate = $urandom_range(0, 40);
      scenario_random(RANDOM_PERIODS / 3);
    end

    // Reset in random traffic
    scenario_random(20, $urandom_range(5 * period_n(), 9 * period_n()));
    scenario_random(20);

    $display("framer test: %0d cycles, %0d periods, %0d commits, %0d mask posts, %0d full", now,
             periods_seen, commits_applied, masks_posted, full_masks_posted);
    if (full_masks_posted < 2) fail("random traffic posted no full lane mask");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "framer test failed");
    end
    $finish;
  end

endmodule
