// Period framer and period table

`include "bw_defs.vh"

module bw_framer #(
    parameter LANES     = 16,
    parameter SLOTS     = 16,
    parameter LOG2N_MAX = 12
) (
    input  wire                                               clk,
    input  wire                                               rst,
    input  wire                                               trigger,
    input  wire [                               `BW_TS_W-1:0] trigger_timestamp,
    input  wire                                               cfg_enable,
    input  wire [                            `BW_LOG2N_W-1:0] cfg_log2n,
    input  wire [                                        7:0] cfg_tolerance,
    input  wire [                              `BW_CFG_W-1:0] cfg_period,
    input  wire [`BW_SCHED_STEPS*SLOTS*`BW_SWEEP_ENTRY_W-1:0] cfg_sched,
    input  wire [                                        2:0] cfg_sched_len,
    input  wire                                               cfg_commit_apply,
    input  wire                                               cfg_commit_break,
    output wire                                               period_open,
    output wire                                               locked,
    output wire                                               table_empty,
    output wire [                                   32*8-1:0] counters,
    output wire                                               event_slip,
    output wire                                               event_cancel,
    output wire                                               event_table_full,
    output wire                                               m_valid,
    output wire                                               m_sop,
    output wire [                              `BW_TAG_W-1:0] m_tag,
    output wire [                            `BW_INDEX_W-1:0] m_index,
    output wire [                        `BW_TABLE_DEPTH-1:0] table_open,
    output wire [              `BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    output wire [                  `BW_TABLE_DEPTH*LANES-1:0] table_mask,
    output wire [               `BW_TABLE_DEPTH*`BW_TS_W-1:0] table_timestamp,
    output wire [           `BW_TABLE_DEPTH*`BW_PERIOD_W-1:0] table_period,
    output wire [                        `BW_TABLE_DEPTH-1:0] table_invalid,
    output wire [                        `BW_TABLE_DEPTH-1:0] table_paused,
    output wire [                        `BW_TABLE_DEPTH-1:0] table_break,
    input  wire                                               mask_post_valid,
    input  wire [                              `BW_TAG_W-1:0] mask_post_tag,
    input  wire [                                  LANES-1:0] mask_post_lanes,
    input  wire                                               ing_flag_valid,
    input  wire [                              `BW_TAG_W-1:0] ing_flag_tag,
    input  wire [                                  LANES-1:0] ing_flag_dropout,
    input  wire [                                  LANES-1:0] ing_flag_saturation,
    input  wire                                               fft_flag_valid,
    input  wire [                              `BW_TAG_W-1:0] fft_flag_tag,
    input  wire [                                  LANES-1:0] fft_flag_overflow,
    input  wire                                               beam_flag_valid,
    input  wire [                              `BW_TAG_W-1:0] beam_flag_tag,
    input  wire                                               beam_flag_saturation,
    input  wire                                               zc_flag_valid,
    input  wire [                              `BW_TAG_W-1:0] zc_flag_tag,
    input  wire                                               zc_flag_saturation,
    input  wire                                               win_done_valid,
    input  wire [                              `BW_TAG_W-1:0] win_done_tag,
    input  wire                                               win_done_complete,
    input  wire                                               pdap_class_valid,
    input  wire [                              `BW_TAG_W-1:0] pdap_class_tag,
    input  wire                                               pdap_class_paused,
    input  wire                                               detect_release_valid,
    input  wire [                              `BW_TAG_W-1:0] detect_release_tag,
    input  wire                                               pdap_release_valid,
    input  wire [                              `BW_TAG_W-1:0] pdap_release_tag,
    input  wire                                               dma_release_valid,
    input  wire [                              `BW_TAG_W-1:0] dma_release_tag,
    input  wire                                               cfg_cov_hold,
    input  wire                                               set_done,
    input  wire                                               set_done_bank,
    input  wire                                               set_done_host_bank,
    input  wire [                                  LANES-1:0] set_done_mask,
    output wire                                               set_discard,
    output wire                                               set_applied_valid,
    output wire                                               set_applied_bank,
    output wire [                              `BW_SET_W-1:0] set_applied_number,
    output wire                                               set_waiting,
    output wire [              `BW_TABLE_DEPTH*`BW_SET_W-1:0] table_set,
    output wire [                        `BW_TABLE_DEPTH-1:0] table_set_bank,
    output wire [                        `BW_TABLE_DEPTH-1:0] table_set_ready,
    output wire [                        `BW_TABLE_DEPTH-1:0] table_element_fault,
    output wire [                        `BW_TABLE_DEPTH-1:0] table_cov_abort,
    output wire                                               event_set_applied,
    output wire [                                   32*5-1:0] cov_counters
);

  localparam TAG_W = `BW_TAG_W;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam IDX_W = `BW_INDEX_W;
  localparam COUNT_BITS = LOG2N_MAX;
  localparam CFG_W = `BW_CFG_W;
  localparam TS_W = `BW_TS_W;
  localparam PERIOD_W = `BW_PERIOD_W;
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam STEP_W = SLOTS * ENTRY_W;
  localparam SWEEP_W = 16 * ENTRY_W;
  localparam COUNT_W = 32;
  localparam RELEASES = 3;

  // Counter words
  localparam CNT_TRIGGERS = 0;
  localparam CNT_VALID = 1;
  localparam CNT_INVALID = 2;
  localparam CNT_PAUSED = 3;
  localparam CNT_SLIPS = 4;
  localparam CNT_CANCELLED = 5;
  localparam CNT_TABLE_FULL = 6;
  localparam CNT_LAST_PERIOD = 7;

  // Flywheel state
  reg locked_reg;
  reg [COUNT_BITS-1:0] index_reg;
  reg [COUNT_BITS:0] early_start_reg;
  reg [COUNT_BITS-1:0] last_index_reg;
  reg pending_reg;
  reg [TS_W-1:0] pending_ts_reg;
  reg await_late_reg;
  reg fresh_reg;
  reg [TAG_W-1:0] cur_tag_reg;
  reg [TAG_W-1:0] next_tag_reg;
  reg [PERIOD_W-1:0] number_reg;

  // Entry configuration write, one clock after the opening
  reg open_d_reg;
  reg [TAG_W-1:0] open_tag_d_reg;
  reg [1:0] step_reg;

  // Period table
  reg [DEPTH-1:0] open_reg;
  reg [DEPTH-1:0] triggered_reg;
  reg [DEPTH-1:0] mark_reg;
  reg [DEPTH-1:0] unit_sat_reg;
  reg [DEPTH-1:0] fft_done_reg;
  reg [DEPTH-1:0] classed_reg;
  reg [DEPTH-1:0] paused_reg;
  reg [DEPTH-1:0] break_reg;
  reg [DEPTH-1:0] quiet_reg;
  reg [DEPTH*RELEASES-1:0] release_reg;
  reg [DEPTH*LANES-1:0] fault_reg;
  reg [DEPTH*LANES-1:0] mask_reg;
  reg [DEPTH*CFG_W-1:0] cfg_reg;
  reg [DEPTH*TS_W-1:0] ts_reg;
  reg [DEPTH*PERIOD_W-1:0] period_reg;

  // Output stream
  reg m_valid_reg;
  reg m_sop_reg;
  reg [TAG_W-1:0] m_tag_reg;
  reg [IDX_W-1:0] m_index_reg;

  // Counters and events
  reg [COUNT_W*8-1:0] count_reg;
  reg inc_trigger_reg;
  reg inc_valid_reg;
  reg [2:0] inc_invalid_reg;
  reg inc_paused_reg;
  reg inc_slip_reg;
  reg inc_cancel_reg;
  reg inc_full_reg;
  reg [2:0] inc_quiet_reg;
  reg [COUNT_W-1:0] quiet_count_reg;

  // Flywheel zones of this clock
  wire at_wrap = locked_reg & (index_reg == {COUNT_BITS{1'b0}});
  wire in_early = locked_reg & ({1'b0, index_reg} >= early_start_reg);
  wire in_tolerance = index_reg <= {{(COUNT_BITS - 8) {1'b0}}, cfg_tolerance};
  wire in_late = locked_reg & in_tolerance & ~at_wrap;
  wire timeout = await_late_reg & ~in_tolerance;
  wire disable_cut = locked_reg & ~cfg_enable;

  // Classify the trigger
  wire trig = trigger & cfg_enable;
  wire on_time_early = trig & in_early & ~pending_reg;
  wire on_time_wrap = trig & at_wrap & ~pending_reg;
  wire on_time_late = trig & in_late & await_late_reg;
  wire slip_locked = trig & locked_reg & ~(on_time_early | on_time_wrap | on_time_late);
  wire lock_try = trig & ~locked_reg;
  wire plain_lock = lock_try & fresh_reg & ~(|open_reg);

  // Decide the opening
  wire entry_free = ~open_reg[next_tag_reg];
  wire trig_open = slip_locked | lock_try;
  wire wrap_open = at_wrap & cfg_enable & ~slip_locked;
  wire want_open = trig_open | wrap_open;
  wire do_open = want_open & entry_free;
  wire full = want_open & ~entry_free;
  wire slip = trig_open & ~plain_lock & entry_free;
  wire refused = (trig_open | (wrap_open & (trig | pending_reg))) & full;
  wire dropped = pending_reg & (slip_locked | ~cfg_enable);

  // Close the running period
  wire close_short = locked_reg & ~at_wrap & (slip_locked | disable_cut | timeout);
  wire cancel = await_late_reg & (timeout | disable_cut);
  wire continuing = locked_reg & ~at_wrap & ~disable_cut & ~timeout & ~trig_open;

  wire [TS_W-1:0] open_ts = trig ? trigger_timestamp : pending_reg ? pending_ts_reg : {TS_W{1'b0}};
  wire open_triggered = trig | pending_reg;

  // Sweep step of the entry being written
  wire [1:0] step_use = cfg_commit_apply ? 2'd0 : step_reg;
  wire [2:0] sched_len = (cfg_sched_len == 3'd0) ? 3'd1 :
                         (cfg_sched_len > 3'd4) ? 3'd4 : cfg_sched_len;
  wire [2:0] step_after = {1'b0, step_use} + 3'd1;
  wire [1:0] step_next = (step_after >= sched_len) ? 2'd0 : step_after[1:0];
  wire [STEP_W-1:0] sched_step[0:`BW_SCHED_STEPS-1];
  wire [STEP_W-1:0] step_entries = sched_step[step_use];

  genvar s;
  generate
    for (s = 0; s < `BW_SCHED_STEPS; s = s + 1) begin : g_sched
      assign sched_step[s] = cfg_sched[s*STEP_W+:STEP_W];
    end
  endgenerate
  wire [SWEEP_W-1:0] sweep_field = {{(SWEEP_W - STEP_W) {1'b0}}, step_entries};
  wire [CFG_W-1:0] cfg_entry = {
    cfg_period[CFG_W-1:`BW_CFG_SWEEP_LSB+SWEEP_W], sweep_field, cfg_period[`BW_CFG_SWEEP_LSB-1:0]
  };

  // Decode the tags of this clock
  wire [DEPTH-1:0] open_hit;
  wire [DEPTH-1:0] cfg_hit;
  wire [DEPTH-1:0] late_hit;
  wire [DEPTH-1:0] short_hit;
  wire [DEPTH-1:0] sat_hit;
  wire [DEPTH-1:0] fft_hit;
  wire [DEPTH-1:0] mask_hit;
  wire [DEPTH-1:0] class_hit;
  wire [DEPTH-1:0] freeing;
  wire [DEPTH-1:0] free_invalid;
  wire [DEPTH*LANES-1:0] fault_next;
  wire [DEPTH*RELEASES-1:0] release_next;
  wire [DEPTH-1:0] invalid_now;
  wire [DEPTH-1:0] element_fault;

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      localparam [TAG_W-1:0] TAG = e;
      wire [LANES-1:0] mask = mask_reg[e*LANES+:LANES];
      wire [LANES-1:0] fault = fault_reg[e*LANES+:LANES];
      wire ing_hit = ing_flag_valid & (ing_flag_tag == TAG);
      wire [RELEASES-1:0] release_hit = {
        dma_release_valid & (dma_release_tag == TAG),
        pdap_release_valid & (pdap_release_tag == TAG),
        detect_release_valid & (detect_release_tag == TAG)
      };

      assign open_hit[e] = do_open & (next_tag_reg == TAG);
      assign cfg_hit[e] = open_d_reg & (open_tag_d_reg == TAG);
      assign late_hit[e] = on_time_late & (cur_tag_reg == TAG);
      assign short_hit[e] = (slip & open_reg[e] & ~fft_done_reg[e]) |
                            (close_short & (cur_tag_reg == TAG));
      assign sat_hit[e] = (beam_flag_valid & (beam_flag_tag == TAG) & beam_flag_saturation) |
                          (zc_flag_valid & (zc_flag_tag == TAG) & zc_flag_saturation);
      assign fft_hit[e] = fft_flag_valid & (fft_flag_tag == TAG);
      assign mask_hit[e] = mask_post_valid & (mask_post_tag == TAG);
      assign class_hit[e] = pdap_class_valid & (pdap_class_tag == TAG);
      assign fault_next[e*LANES+:LANES] =
          fault | ({LANES{ing_hit}} & (ing_flag_dropout | ing_flag_saturation)) |
          ({LANES{fft_hit[e]}} & fft_flag_overflow);
      assign release_next[e*RELEASES+:RELEASES] = release_reg[e*RELEASES+:RELEASES] | release_hit;
      assign freeing[e] = open_reg[e] & (&release_next[e*RELEASES+:RELEASES]);
      assign free_invalid[e] = freeing[e] & triggered_reg[e] & ~classed_reg[e] & ~class_hit[e];
      assign element_fault[e] = mark_reg[e] | (|(fault & ~mask)) | (&mask);
      assign invalid_now[e] = element_fault[e] | unit_sat_reg[e] | quiet_reg[e];
    end
  endgenerate

  // Classify the reported period
  wire class_counted = pdap_class_valid & open_reg[pdap_class_tag] &
                       triggered_reg[pdap_class_tag] & ~classed_reg[pdap_class_tag];
  wire class_invalid = class_counted & invalid_now[pdap_class_tag];
  wire class_paused = class_counted & ~invalid_now[pdap_class_tag] & pdap_class_paused;
  wire class_valid = class_counted & ~invalid_now[pdap_class_tag] & ~pdap_class_paused;

  reg [2:0] free_invalid_count;
  reg [2:0] free_quiet_count;
  integer k;
  always @(*) begin
    free_invalid_count = 3'd0;
    free_quiet_count   = 3'd0;
    for (k = 0; k < DEPTH; k = k + 1) begin
      free_invalid_count = free_invalid_count + {2'd0, free_invalid[k]};
      free_quiet_count   = free_quiet_count + {2'd0, free_invalid[k] & quiet_reg[k]};
    end
  end
  wire class_quiet = class_invalid & quiet_reg[pdap_class_tag];

  // Advance the flywheel
  always @(posedge clk) begin
    if (rst) begin
      locked_reg <= 1'b0;
      index_reg <= {COUNT_BITS{1'b0}};
      early_start_reg <= {1'b1, {COUNT_BITS{1'b0}}};
      last_index_reg <= {COUNT_BITS{1'b1}};
      pending_reg <= 1'b0;
      await_late_reg <= 1'b0;
      fresh_reg <= 1'b1;
      cur_tag_reg <= {TAG_W{1'b0}};
      next_tag_reg <= {TAG_W{1'b0}};
      number_reg <= {PERIOD_W{1'b0}};
      open_d_reg <= 1'b0;
      open_tag_d_reg <= {TAG_W{1'b0}};
      step_reg <= 2'd0;
    end else begin
      early_start_reg <= ({{COUNT_BITS{1'b0}}, 1'b1} << cfg_log2n) -
                         {{(COUNT_BITS - 7) {1'b0}}, cfg_tolerance};
      last_index_reg <= ~({COUNT_BITS{1'b1}} << cfg_log2n);
      locked_reg <= do_open | (locked_reg & cfg_enable & ~timeout & ~full);
      if (do_open) begin
        index_reg <= {{(COUNT_BITS - 1) {1'b0}}, 1'b1};
      end else if (locked_reg) begin
        index_reg <= (index_reg == last_index_reg) ? {COUNT_BITS{1'b0}} : index_reg + 1'b1;
      end
      pending_reg <= on_time_early | (pending_reg & ~at_wrap & ~slip_locked & cfg_enable);
      await_late_reg <= (do_open & wrap_open & ~open_triggered) |
                        (await_late_reg & ~on_time_late & ~timeout & cfg_enable);
      fresh_reg <= ~cfg_enable | (fresh_reg & ~trig);
      if (do_open) begin
        cur_tag_reg  <= next_tag_reg;
        next_tag_reg <= next_tag_reg + 1'b1;
        number_reg   <= number_reg + 1'b1;
      end
      open_d_reg <= do_open;
      open_tag_d_reg <= next_tag_reg;
      if (open_d_reg) begin
        step_reg <= step_next;
      end else if (cfg_commit_apply) begin
        step_reg <= 2'd0;
      end
    end
  end

  // Hold the early timestamp
  always @(posedge clk) begin
    if (on_time_early) begin
      pending_ts_reg <= trigger_timestamp;
    end
  end

  // Update the entry flags
  integer i;
  always @(posedge clk) begin
    if (rst) begin
      open_reg <= {DEPTH{1'b0}};
      triggered_reg <= {DEPTH{1'b0}};
      mark_reg <= {DEPTH{1'b0}};
      unit_sat_reg <= {DEPTH{1'b0}};
      fft_done_reg <= {DEPTH{1'b0}};
      classed_reg <= {DEPTH{1'b0}};
      paused_reg <= {DEPTH{1'b0}};
      break_reg <= {DEPTH{1'b0}};
      quiet_reg <= {DEPTH{1'b0}};
      release_reg <= {(DEPTH * RELEASES) {1'b0}};
      fault_reg <= {(DEPTH * LANES) {1'b0}};
      mask_reg <= {(DEPTH * LANES) {1'b0}};
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (open_hit[i]) begin
          open_reg[i] <= 1'b1;
          triggered_reg[i] <= open_triggered;
          mark_reg[i] <= slip;
          unit_sat_reg[i] <= 1'b0;
          fft_done_reg[i] <= 1'b0;
          classed_reg[i] <= 1'b0;
          paused_reg[i] <= 1'b0;
          break_reg[i] <= trig_open;
          quiet_reg[i] <= 1'b0;
          release_reg[i*RELEASES+:RELEASES] <= {RELEASES{1'b0}};
          fault_reg[i*LANES+:LANES] <= {LANES{1'b0}};
          mask_reg[i*LANES+:LANES] <= {LANES{1'b0}};
        end else begin
          if (freeing[i]) begin
            open_reg[i] <= 1'b0;
          end
          if (late_hit[i]) begin
            triggered_reg[i] <= 1'b1;
          end
          if (short_hit[i]) begin
            mark_reg[i] <= 1'b1;
          end

          // A commit is seen in the clock after the opening that it applied
          // in, so its break is written with the period settings
          if (cfg_hit[i] & cfg_commit_break) begin
            break_reg[i] <= 1'b1;
          end
          if (cfg_hit[i]) begin
            quiet_reg[i] <= cfg_entry[`BW_CFG_COV_QUIET];
          end

          // Take the posts
          if (sat_hit[i]) begin
            unit_sat_reg[i] <= 1'b1;
          end
          if (fft_hit[i]) begin
            fft_done_reg[i] <= 1'b1;
          end
          if (class_hit[i]) begin
            classed_reg[i] <= 1'b1;
            paused_reg[i]  <= pdap_class_paused;
          end
          release_reg[i*RELEASES+:RELEASES] <= release_next[i*RELEASES+:RELEASES];
          fault_reg[i*LANES+:LANES] <= fault_next[i*LANES+:LANES];
          if (mask_hit[i]) begin
            mask_reg[i*LANES+:LANES] <= mask_post_lanes;
          end
        end
      end
    end
  end

  // Write the entry data
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (open_hit[i]) begin
        ts_reg[i*TS_W+:TS_W] <= open_ts;
        period_reg[i*PERIOD_W+:PERIOD_W] <= number_reg + 1'b1;
      end else if (late_hit[i]) begin
        ts_reg[i*TS_W+:TS_W] <= trigger_timestamp;
      end
      if (cfg_hit[i]) begin
        cfg_reg[i*CFG_W+:CFG_W] <= cfg_entry;
      end
    end
  end

  // Register the stream
  wire [IDX_W-1:0] index_wide;

  generate
    if (IDX_W > COUNT_BITS) begin : g_index_pad
      assign index_wide = {{(IDX_W - COUNT_BITS) {1'b0}}, index_reg};
    end else begin : g_index_full
      assign index_wide = index_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
      m_sop_reg   <= 1'b0;
    end else begin
      m_valid_reg <= do_open | continuing;
      m_sop_reg   <= do_open;
    end
  end

  always @(posedge clk) begin
    m_tag_reg   <= do_open ? next_tag_reg : cur_tag_reg;
    m_index_reg <= do_open ? {IDX_W{1'b0}} : index_wide;
  end

  // Count the events
  always @(posedge clk) begin
    if (rst) begin
      inc_trigger_reg <= 1'b0;
      inc_valid_reg <= 1'b0;
      inc_invalid_reg <= 3'd0;
      inc_paused_reg <= 1'b0;
      inc_slip_reg <= 1'b0;
      inc_cancel_reg <= 1'b0;
      inc_full_reg <= 1'b0;
      inc_quiet_reg <= 3'd0;
      quiet_count_reg <= {COUNT_W{1'b0}};
      count_reg <= {(COUNT_W * 8) {1'b0}};
    end else begin
      inc_trigger_reg <= trig;
      inc_valid_reg <= class_valid;
      inc_invalid_reg <= free_invalid_count + {2'd0, class_invalid} + {2'd0, refused} +
                         {2'd0, dropped};
      inc_paused_reg <= class_paused;
      inc_slip_reg <= slip;
      inc_cancel_reg <= cancel;
      inc_full_reg <= refused;
      inc_quiet_reg <= free_quiet_count + {2'd0, class_quiet};
      quiet_count_reg <= quiet_count_reg + {29'd0, inc_quiet_reg};
      count_reg[CNT_TRIGGERS*COUNT_W+:COUNT_W] <=
          count_reg[CNT_TRIGGERS*COUNT_W+:COUNT_W] + {31'd0, inc_trigger_reg};
      count_reg[CNT_VALID*COUNT_W+:COUNT_W] <=
          count_reg[CNT_VALID*COUNT_W+:COUNT_W] + {31'd0, inc_valid_reg};
      count_reg[CNT_INVALID*COUNT_W+:COUNT_W] <=
          count_reg[CNT_INVALID*COUNT_W+:COUNT_W] + {29'd0, inc_invalid_reg};
      count_reg[CNT_PAUSED*COUNT_W+:COUNT_W] <=
          count_reg[CNT_PAUSED*COUNT_W+:COUNT_W] + {31'd0, inc_paused_reg};
      count_reg[CNT_SLIPS*COUNT_W+:COUNT_W] <=
          count_reg[CNT_SLIPS*COUNT_W+:COUNT_W] + {31'd0, inc_slip_reg};
      count_reg[CNT_CANCELLED*COUNT_W+:COUNT_W] <=
          count_reg[CNT_CANCELLED*COUNT_W+:COUNT_W] + {31'd0, inc_cancel_reg};
      count_reg[CNT_TABLE_FULL*COUNT_W+:COUNT_W] <=
          count_reg[CNT_TABLE_FULL*COUNT_W+:COUNT_W] + {31'd0, inc_full_reg};
      count_reg[CNT_LAST_PERIOD*COUNT_W+:COUNT_W] <= number_reg;
    end
  end

  // Decide the weights of each period
  wire [DEPTH-1:0] set_break;
  wire [COUNT_W*4-1:0] set_counters;

  bw_framer_sets #(
      .LANES(LANES)
  ) u_sets (
      .clk               (clk),
      .rst               (rst),
      .open_valid        (do_open),
      .open_tag          (next_tag_reg),
      .open_restart      (trig_open),
      .cfg_valid         (open_d_reg),
      .cfg_tag           (open_tag_d_reg),
      .cfg_estimate      (cfg_entry[`BW_CFG_COV_EST]),
      .cfg_mode          (cfg_entry[`BW_CFG_COV_MODE]),
      .cfg_null          (cfg_entry[`BW_CFG_COV_NULL]),
      .cfg_bank          (cfg_entry[`BW_CFG_BEAM_BANK]),
      .applied_null      (cfg_period[`BW_CFG_COV_NULL]),
      .applied_bank      (cfg_period[`BW_CFG_BEAM_BANK]),
      .applied_hold      (cfg_cov_hold),
      .mask_valid        (mask_post_valid),
      .mask_tag          (mask_post_tag),
      .mask_lanes        (mask_post_lanes),
      .entry_mask        (mask_reg),
      .set_done          (set_done),
      .set_done_bank     (set_done_bank),
      .set_done_host_bank(set_done_host_bank),
      .set_done_mask     (set_done_mask),
      .set_discard       (set_discard),
      .set_applied_valid (set_applied_valid),
      .set_applied_bank  (set_applied_bank),
      .set_applied_number(set_applied_number),
      .set_waiting       (set_waiting),
      .table_set         (table_set),
      .table_set_bank    (table_set_bank),
      .table_set_ready   (table_set_ready),
      .table_set_break   (set_break),
      .table_cov_abort   (table_cov_abort),
      .event_set_applied (event_set_applied),
      .counters          (set_counters)
  );

  // Outputs
  assign period_open = do_open & ~rst;
  assign locked = locked_reg;
  assign table_empty = ~(|open_reg);
  assign counters = count_reg;
  assign event_slip = inc_slip_reg;
  assign event_cancel = inc_cancel_reg;
  assign event_table_full = inc_full_reg;
  assign m_valid = m_valid_reg & ~rst;
  assign m_sop = m_sop_reg & ~rst;
  assign m_tag = m_tag_reg;
  assign m_index = m_index_reg;
  assign table_open = open_reg;
  assign table_cfg = cfg_reg;
  assign table_mask = mask_reg;
  assign table_timestamp = ts_reg;
  assign table_period = period_reg;
  assign table_invalid = invalid_now;
  assign table_paused = paused_reg;
  assign table_break = break_reg | set_break;
  assign table_element_fault = element_fault;
  assign cov_counters = {set_counters, quiet_count_reg};

endmodule
