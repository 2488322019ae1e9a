// Register block unit testbench

`timescale 1ns / 1ps
`include "bw_defs.vh"

module tb_bw_csr #(
    parameter LANES = 4,
    parameter SLOTS = 4,
    parameter LOG2N_MAX = 10,
    parameter RANDOM_ACCESSES = 20000
);

  localparam CH = `BW_DMA_CHANNELS;
  localparam CFG_W = `BW_CFG_W;
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam SCHED_W = `BW_SCHED_STEPS * SLOTS * ENTRY_W;
  localparam longint WATCHDOG = 2_000_000;
  localparam RECIP_BUSY_CLOCKS = 26;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // Register addresses
  localparam int ID = 'h000, PARAMS = 'h004, CTRL = 'h008, STATUS = 'h00C, IRQ_STATUS = 'h010;
  localparam int IRQ_ENABLE = 'h014, FFT_SIZE = 'h018, TOLERANCE = 'h01C, FFT_SCALE = 'h020;
  localparam int DC_SHIFT = 'h040, SAT_LIMIT = 'h044, DROP_LIMIT = 'h048, VAR_FLOOR = 'h04C;
  localparam int TONE_CTRL = 'h050, TONE_RELEASE = 'h054, TONE_STATUS = 'h058, TONE_FREQ = 'h05C;
  localparam int LANE_MASK = 'h060, LANE_UNMASK = 'h064;
  localparam int EXCISE_CTRL = 'h080, EXCISE_RATIO = 'h084, EXCISE_STAT = 'h088;
  localparam int BEAM_BANK = 'h0C0, BEAM_SHIFT = 'h0C4, HOST_BANK = 'h0C8, SCHED_LEN = 'h0CC;
  localparam int SCHED_STEP = 'h0D0;
  localparam int ZC_ROOT = 'h100, ZC_PRIME = 'h104, ZC_K0 = 'h108, ZC_LEN = 'h10C;
  localparam int ZC_SHIFT = 'h110, ZC_AMP = 'h114, ZC_RECIP = 'h118;
  localparam int WIN_START = 'h140, DET_CTRL = 'h144, DET_THRESH = 'h148, SNAP_SEL = 'h14C;
  localparam int EPOCH_LEN = 'h150, PATH_COUNT = 'h154, EPOCH_COUNT = 'h158, PDAP_SAT_COUNT = 'h15C;
  localparam int COH_CTRL = 'h180, COH_SEED = 'h184, COH_LOOP = 'h188, COH_LOCK = 'h18C;
  localparam int COH_FREQ = 'h190, COH_PHASE = 'h194, COH_ERROR = 'h198, COH_STATUS = 'h19C;
  localparam int COH_BLOCKS = 'h1A0, COH_OBSERVED = 'h1A4, COH_SKIPPED = 'h1A8;
  localparam int COH_ABORTED = 'h1AC, COH_WRITTEN = 'h1B0, COH_GATE = 'h1B4, COH_LOOP_LOCKED = 'h1B8;
  localparam int RING = 'h200, DMA_ERROR = 'h260, DMA_ERROR_ADDR_LO = 'h264, DMA_ERROR_ADDR_HI = 'h268;
  localparam int COV_CTRL = 'h1C0, COV_QUIET = 'h1C4, COV_SET = 'h1C8, COV_STATUS = 'h1CC;
  localparam int COV_STARTED = 'h1D0, COV_BLOCKS = 'h1D4, COV_ABORTED = 'h1D8, COV_WRITTEN = 'h1DC;
  localparam int COV_TRAINED = 'h1E0, COV_QUIET_PERIODS = 'h1E4, COV_SETS_APPLIED = 'h1E8;
  localparam int COV_SETS_DISCARDED = 'h1EC, COV_FALLBACK = 'h1F0, COV_SATURATED = 'h1F4;
  localparam int COV_ADAPTED = 'h1F8, COV_SETS = 'h1FC, COV_ROUNDS_DROPPED = 'h2C0;
  localparam int COV_CLAMPED = 'h2C4, COV_NONPOSITIVE = 'h2C8;
  localparam int RING_COH = 'h280, RING_COV = 'h2A0;
  localparam int COUNTERS = 'h300, LANE_STATS = 'h400, SLOT_FLOOR = 'h500, WINDOW = 'h8000;

  logic clk = 1'b0;
  logic rst;
  always #5 clk = ~clk;

  // DUT ports
  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
  logic s_axil_rvalid, s_axil_rready;
  logic [15:0] s_axil_awaddr, s_axil_araddr;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic irq;
  logic cfg_enable;
  logic [3:0] cfg_log2n;
  logic [7:0] cfg_tolerance;
  logic [CFG_W-1:0] cfg_period;
  logic [SCHED_W-1:0] cfg_sched;
  logic [2:0] cfg_sched_len;
  logic cfg_commit_apply;
  logic cfg_commit_break;
  logic [3:0] cfg_dc_shift;
  logic [15:0] cfg_sat_limit, cfg_drop_limit;
  logic [31:0] cfg_var_floor;
  logic cfg_tone_enable;
  logic [3:0] cfg_tone_gain;
  logic [31:0] cfg_tone_release_level;
  logic [3:0] cfg_tone_release_periods;
  logic [15:0] cfg_epoch_len;
  logic cmd_epoch_end;
  logic [LANES-1:0] cmd_unmask;
  logic [CH*64-1:0] cfg_ring_base;
  logic [CH*32-1:0] cfg_ring_size, cfg_ring_read;
  logic [CH-1:0] cmd_ring_restart;
  logic period_open, framer_locked, table_empty;
  logic [255:0] framer_counters;
  logic event_slip, event_cancel, event_table_full;
  logic [LANES-1:0] lane_mask;
  logic [LANES*32-1:0] lane_power, lane_variance;
  logic [LANES*16-1:0] lane_sat_count, lane_drop_count;
  logic event_lane_masked;
  logic [1:0] tone_state;
  logic [31:0] tone_freq;
  logic excise_stat_valid;
  logic [4:0] excise_stat_zeroed;
  logic [11:0] excise_stat_over;
  logic [1:0] beam_bank_busy;
  logic cb_valid, cb_ready, cb_write, cb_bank, cb_adapted;
  logic [12:0] cb_addr;
  logic [31:0] cb_wdata;
  logic cb_rsp_valid;
  logic [31:0] cb_rsp_rdata;
  logic cb_rsp_error;
  logic event_ifft_saturation;
  logic [SLOTS*32-1:0] detect_floor;
  logic [31:0] detect_path_count, pdap_epoch_count, pdap_saturation_count;
  logic pdap_draining, event_epoch_drained;
  logic [CH*32-1:0] ring_write, ring_admit, ring_drops;
  logic [CH-1:0] ring_stopped;
  logic event_dma_error;
  logic [2:0] dma_error_channel;
  logic [1:0] dma_error_resp;
  logic [63:0] dma_error_addr;
  logic [15:0] cfg_coh_lock_threshold;
  logic [7:0] cfg_coh_lock_count;
  logic [31:0] coh_frequency, coh_phase;
  logic [15:0] coh_error;
  logic coh_locked, event_coh_unlock;
  logic [31:0] coh_blocks, coh_observed, coh_skipped, coh_aborted, coh_written;
  logic cfg_cov_null, cfg_cov_hold;
  logic [3:0] cfg_cov_load;
  logic [7:0] set_applied_number;
  logic set_waiting, event_set_applied, null_solving, event_fallback;
  logic [3:0] event_saturated, cov_open, cov_complete;
  logic set_done, set_discard;
  logic [  3:0] event_clamped;
  logic [  9:0] event_nonpositive;
  logic [159:0] framer_cov_counters;
  logic cov_event_started, cov_event_completed, cov_event_trained, cov_event_round_dropped;
  logic [ 3:0] cov_event_aborted;
  logic [31:0] cov_written;

  bw_csr #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(3'd0),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .cfg_enable(cfg_enable),
      .cfg_log2n(cfg_log2n),
      .cfg_tolerance(cfg_tolerance),
      .cfg_period(cfg_period),
      .cfg_sched(cfg_sched),
      .cfg_sched_len(cfg_sched_len),
      .cfg_commit_apply(cfg_commit_apply),
      .cfg_commit_break(cfg_commit_break),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_sat_limit(cfg_sat_limit),
      .cfg_drop_limit(cfg_drop_limit),
      .cfg_var_floor(cfg_var_floor),
      .cfg_tone_enable(cfg_tone_enable),
      .cfg_tone_gain(cfg_tone_gain),
      .cfg_tone_release_level(cfg_tone_release_level),
      .cfg_tone_release_periods(cfg_tone_release_periods),
      .cfg_epoch_len(cfg_epoch_len),
      .cmd_epoch_end(cmd_epoch_end),
      .cmd_unmask(cmd_unmask),
      .cfg_ring_base(cfg_ring_base),
      .cfg_ring_size(cfg_ring_size),
      .cfg_ring_read(cfg_ring_read),
      .cmd_ring_restart(cmd_ring_restart),
      .period_open(period_open),
      .framer_locked(framer_locked),
      .table_empty(table_empty),
      .framer_counters(framer_counters),
      .event_slip(event_slip),
      .event_cancel(event_cancel),
      .event_table_full(event_table_full),
      .lane_mask(lane_mask),
      .lane_power(lane_power),
      .lane_variance(lane_variance),
      .lane_sat_count(lane_sat_count),
      .lane_drop_count(lane_drop_count),
      .event_lane_masked(event_lane_masked),
      .tone_state(tone_state),
      .tone_freq(tone_freq),
      .excise_stat_valid(excise_stat_valid),
      .excise_stat_zeroed(excise_stat_zeroed),
      .excise_stat_over(excise_stat_over),
      .beam_bank_busy(beam_bank_busy),
      .cb_valid(cb_valid),
      .cb_ready(cb_ready),
      .cb_write(cb_write),
      .cb_bank(cb_bank),
      .cb_adapted(cb_adapted),
      .cb_addr(cb_addr),
      .cb_wdata(cb_wdata),
      .cb_rsp_valid(cb_rsp_valid),
      .cb_rsp_rdata(cb_rsp_rdata),
      .cb_rsp_error(cb_rsp_error),
      .event_ifft_saturation(event_ifft_saturation),
      .detect_floor(detect_floor),
      .detect_path_count(detect_path_count),
      .pdap_epoch_count(pdap_epoch_count),
      .pdap_draining(pdap_draining),
      .pdap_saturation_count(pdap_saturation_count),
      .event_epoch_drained(event_epoch_drained),
      .ring_write(ring_write),
      .ring_admit(ring_admit),
      .ring_drops(ring_drops),
      .ring_stopped(ring_stopped),
      .event_dma_error(event_dma_error),
      .dma_error_channel(dma_error_channel),
      .dma_error_resp(dma_error_resp),
      .dma_error_addr(dma_error_addr),
      .cfg_coh_lock_threshold(cfg_coh_lock_threshold),
      .cfg_coh_lock_count(cfg_coh_lock_count),
      .coh_frequency(coh_frequency),
      .coh_phase(coh_phase),
      .coh_error(coh_error),
      .coh_locked(coh_locked),
      .event_coh_unlock(event_coh_unlock),
      .coh_blocks(coh_blocks),
      .coh_observed(coh_observed),
      .coh_skipped(coh_skipped),
      .coh_aborted(coh_aborted),
      .coh_written(coh_written),
      .cfg_cov_null(cfg_cov_null),
      .cfg_cov_hold(cfg_cov_hold),
      .cfg_cov_load(cfg_cov_load),
      .set_applied_number(set_applied_number),
      .set_waiting(set_waiting),
      .event_set_applied(event_set_applied),
      .framer_cov_counters(framer_cov_counters),
      .null_solving(null_solving),
      .event_fallback(event_fallback),
      .event_saturated(event_saturated),
      .set_done(set_done),
      .set_discard(set_discard),
      .cov_open(cov_open),
      .cov_complete(cov_complete),
      .cov_event_started(cov_event_started),
      .cov_event_completed(cov_event_completed),
      .cov_event_trained(cov_event_trained),
      .cov_event_aborted(cov_event_aborted),
      .cov_event_round_dropped(cov_event_round_dropped),
      .event_clamped(event_clamped),
      .event_nonpositive(event_nonpositive),
      .cov_written(cov_written)
  );

  longint now;
  int errors;

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", now, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------
  // Register model, written from the register map
  // ---------------------------------------------------------------------

  int unsigned             shadow_mask       [int];
  int unsigned             shadow_val        [int];
  int unsigned             active_val        [int];
  int unsigned             reset_val         [int];
  bit                      enable;
  bit                      pending;
  bit          [      3:0] log2n;
  bit                      host_bank;
  bit                      host_adapted;
  bit          [     12:0] irq_enable_val;
  bit          [     12:0] irq_status_val;
  bit          [     31:0] fallback_val;
  bit          [     31:0] saturated_val;
  bit          [     31:0] cov_count_val     [4];
  bit          [     31:0] round_drop_val;
  bit          [     31:0] clamped_val;
  bit          [     31:0] nonpositive_val;
  int unsigned             pending_fallback;
  int unsigned             pending_saturated;
  int unsigned             ring_val          [int];
  bit          [     31:0] recip_active;
  bit          [     31:0] recip_now;
  longint                  recip_start_at;
  bit          [      4:0] excise_zeroed_val;
  bit          [     11:0] excise_over_val;
  // Pulses expected in the next clock
  bit                      expect_apply;
  bit                      expect_break;
  bit                      expect_epoch_end;
  bit          [   CH-1:0] expect_restart;
  bit          [LANES-1:0] expect_unmask;

  function automatic void define_shadow(input int addr, input int unsigned mask,
                                        input int unsigned value);
    shadow_mask[addr] = mask;
    reset_val[addr]   = value;
  endfunction

  function automatic int unsigned sched_mask(input int half);
    int unsigned mask = 0;
    for (int s = 0; s < 8; s++) if (half * 8 + s < SLOTS) mask |= 32'h7 << (4 * s);
    return mask;
  endfunction

  function automatic void model_init();
    define_shadow(TOLERANCE, 'hFF, 4);
    define_shadow(FFT_SCALE, 'hFFF, (1 << (LOG2N_MAX - 5)) - 1);
    define_shadow(DC_SHIFT, 'hF, 8);
    define_shadow(SAT_LIMIT, 'hFFFF, 'hFFFF);
    define_shadow(DROP_LIMIT, 'hFFFF, 'hFFFF);
    define_shadow(VAR_FLOOR, 'hFFFF_FFFF, 0);
    define_shadow(TONE_CTRL, 'hFF1, 0);
    define_shadow(TONE_RELEASE, 'hFFFF_FFFF, 0);
    define_shadow(EXCISE_CTRL, 'h1, 0);
    define_shadow(EXCISE_RATIO, 'hFFFF, 0);
    define_shadow(BEAM_BANK, 'h1, 0);
    define_shadow(BEAM_SHIFT, 'hF, 0);
    define_shadow(SCHED_LEN, 'h7, 1);
    for (int t = 0; t < 4; t++) begin
      for (int half = 0; half < 2; half++) begin
        int unsigned value = 0;
        if (t == 0) value = sched_mask(half) & 32'h4444_4444;
        define_shadow(SCHED_STEP + 8 * t + 4 * half, sched_mask(half), value);
      end
    end
    define_shadow(ZC_ROOT, 'hFFF, 0);
    define_shadow(ZC_PRIME, 'hFFF, 0);
    define_shadow(ZC_K0, 'hFFF, 0);
    define_shadow(ZC_LEN, 'h1FFF, 0);
    define_shadow(ZC_SHIFT, 'hFFF, 0);
    define_shadow(ZC_AMP, 'hFFFF, 0);
    define_shadow(WIN_START, 'hFFF, 0);
    define_shadow(DET_CTRL, 'h31, 0);
    define_shadow(DET_THRESH, 'hFFFF, 0);
    define_shadow(SNAP_SEL, 'hFFFFF, 0);
    define_shadow(EPOCH_LEN, 'hFFFF, 0);
    define_shadow(COH_CTRL, 'h3F1, 0);
    define_shadow(COH_SEED, 'hFFFF_FFFF, 0);
    define_shadow(COH_LOOP, 'h1F1F, 'h0302);
    define_shadow(COH_LOCK, 'hFF_FFFF, (8 << 16) | 546);
    define_shadow(COH_GATE, 'hF_FFFF, 0);
    define_shadow(COH_LOOP_LOCKED, 'h1_1F1F, 'h0302);
    define_shadow(COV_CTRL, 'hF7F, 0);
    define_shadow(COV_QUIET, 'h1, 0);
  endfunction

  function automatic void model_reset();
    foreach (shadow_mask[addr]) begin
      shadow_val[addr] = reset_val[addr];
      active_val[addr] = reset_val[addr];
    end
    enable = 0;
    pending = 0;
    log2n = LOG2N_MAX;
    host_bank = 1;
    host_adapted = 0;
    irq_enable_val = 0;
    irq_status_val = 0;
    fallback_val = 0;
    saturated_val = 0;
    cov_count_val = '{0, 0, 0, 0};
    round_drop_val = 0;
    clamped_val = 0;
    nonpositive_val = 0;
    pending_fallback = 0;
    pending_saturated = 0;
    for (int c = 0; c < CH; c++) for (int f = 0; f < 4; f++) ring_val[ring_addr(c)+4*f] = 0;
    recip_active = 0;
    recip_now = 0;
    recip_start_at = -100;
    excise_zeroed_val = 0;
    excise_over_val = 0;
    expect_apply = 0;
    expect_break = 0;
    expect_epoch_end = 0;
    expect_restart = 0;
    expect_unmask = 0;
  endfunction

  function automatic int unsigned strobe_mask(input bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit recip_ready();
    return !(now >= recip_start_at && now <= recip_start_at + RECIP_BUSY_CLOCKS);
  endfunction

  function automatic bit [31:0] reciprocal(input int nzc);
    return nzc == 0 ? 32'h03FF_FFFF : (32'd1 << 25) / nzc;
  endfunction

  // Channels 0 to 2 at RING + 32 c, channels 3 and 4 at RING_COH and RING_COV
  function automatic int ring_addr(input int channel);
    return channel == 4 ? RING_COV : channel == 3 ? RING_COH : RING + 32 * channel;
  endfunction

  function automatic bit is_ring(input int addr, output int channel, output int field);
    field = (addr % 32) / 4;
    for (channel = 0; channel < CH; channel++) begin
      if (addr >= ring_addr(channel) && addr < ring_addr(channel) + 32) return 1;
    end
    return 0;
  endfunction

  // Value that a read returns, or -1 with SLVERR
  function automatic bit model_read(input int addr, output bit [31:0] value);
    int channel, field;
    value = 0;
    if (shadow_mask.exists(addr)) begin
      value = shadow_val[addr];
      return 1;
    end
    if (is_ring(addr, channel, field)) begin
      case (field)
        0, 1, 2, 3: value = ring_val[ring_addr(channel)+4*field];
        4: value = ring_write[channel*32+:32];
        5: value = ring_admit[channel*32+:32];
        6: value = ring_drops[channel*32+:32];
        default: return 0;
      endcase
      return 1;
    end
    if (addr >= COUNTERS && addr < COUNTERS + 32) begin
      value = framer_counters[(addr-COUNTERS)*8+:32];
      return 1;
    end
    if (addr >= LANE_STATS && addr < LANE_STATS + 256) begin
      int lane = (addr - LANE_STATS) / 16;
      int word = (addr % 16) / 4;
      if (lane >= LANES || word == 3) return 0;
      value = word == 0 ? lane_power[lane*32+:32] : word == 1 ? lane_variance[lane*32+:32] :
          {lane_drop_count[lane*16+:16], lane_sat_count[lane*16+:16]};
      return 1;
    end
    if (addr >= SLOT_FLOOR && addr < SLOT_FLOOR + 64) begin
      int slot = (addr - SLOT_FLOOR) / 4;
      if (slot >= SLOTS) return 0;
      value = detect_floor[slot*32+:32];
      return 1;
    end
    case (addr)
      ID: value = 32'h4257_0001;
      PARAMS: value = {8'd0, 4'd8, 4'(LOG2N_MAX), 8'(SLOTS), 8'(LANES)};
      CTRL: value = {pending, enable};
      STATUS:
      value = {
        1'(5'(ring_stopped) >> 4),
        tone_state,
        4'(ring_stopped),
        1'b0,
        beam_bank_busy,
        pdap_draining,
        !recip_ready(),
        pending,
        table_empty,
        framer_locked
      };
      IRQ_STATUS: value = irq_status_val;
      IRQ_ENABLE: value = irq_enable_val;
      FFT_SIZE: value = log2n;
      TONE_STATUS: value = tone_state;
      TONE_FREQ: value = tone_freq;
      LANE_MASK: value = lane_mask;
      LANE_UNMASK: value = 0;
      EXCISE_STAT: value = {excise_over_val, 11'd0, excise_zeroed_val};
      HOST_BANK: value = {host_adapted, host_bank};
      ZC_RECIP: value = recip_now;
      PATH_COUNT: value = detect_path_count;
      EPOCH_COUNT: value = pdap_epoch_count;
      PDAP_SAT_COUNT: value = pdap_saturation_count;
      DMA_ERROR: value = {dma_error_resp, 1'd0, dma_error_channel};
      DMA_ERROR_ADDR_LO: value = dma_error_addr[31:0];
      DMA_ERROR_ADDR_HI: value = dma_error_addr[63:32];
      COH_FREQ: value = coh_frequency;
      COH_PHASE: value = coh_phase;
      COH_ERROR: value = 32'(signed'(coh_error));
      COH_STATUS: value = coh_locked;
      COH_BLOCKS: value = coh_blocks;
      COH_OBSERVED: value = coh_observed;
      COH_SKIPPED: value = coh_skipped;
      COH_ABORTED: value = coh_aborted;
      COH_WRITTEN: value = coh_written;
      COV_SET: value = set_applied_number;
      COV_STATUS: value = {cov_complete, cov_open, 2'd0, set_waiting, null_solving};
      COV_STARTED: value = cov_count_val[0];
      COV_BLOCKS: value = cov_count_val[1];
      COV_ABORTED: value = cov_count_val[2];
      COV_WRITTEN: value = cov_written;
      COV_TRAINED: value = cov_count_val[3];
      COV_QUIET_PERIODS: value = framer_cov_counters[0+:32];
      COV_SETS_APPLIED: value = framer_cov_counters[32+:32];
      COV_SETS_DISCARDED: value = framer_cov_counters[64+:32];
      COV_SETS: value = framer_cov_counters[96+:32];
      COV_ADAPTED: value = framer_cov_counters[128+:32];
      COV_FALLBACK: value = fallback_val;
      COV_SATURATED: value = saturated_val;
      COV_ROUNDS_DROPPED: value = round_drop_val;
      COV_CLAMPED: value = clamped_val;
      COV_NONPOSITIVE: value = nonpositive_val;
      default: return 0;
    endcase
    return 1;
  endfunction

  function automatic bit window_ok(input int unsigned w0);
    return w0 + 1024 <= (1 << log2n);
  endfunction

  // A register write that takes effect in this clock; returns the response
  function automatic bit [1:0] model_write(input int addr, input bit [31:0] data,
                                           input bit [3:0] strb);
    int unsigned mask = strobe_mask(strb);
    bit [31:0] bits = data & mask;
    int channel, field;
    if (addr >= WINDOW) return SLVERR;
    if (shadow_mask.exists(addr)) begin
      shadow_val[addr] = ((shadow_val[addr] & ~mask) | bits) & shadow_mask[addr];
      if (addr == ZC_PRIME && strb[1:0] != 0) begin
        recip_start_at = now + 1;
      end
      return OKAY;
    end
    if (is_ring(addr, channel, field)) begin
      if (field > 3) return SLVERR;
      ring_val[addr] = (ring_val[addr] & ~mask) | bits;
      return OKAY;
    end
    case (addr)
      CTRL: begin
        enable = strb[0] ? data[0] : enable;
        if (bits[1]) pending = 1;
        expect_epoch_end = bits[2];
        expect_restart   = bits[4+:CH];
      end
      IRQ_STATUS: irq_status_val &= ~bits[12:0];
      IRQ_ENABLE: irq_enable_val = ((irq_enable_val & ~mask) | bits) & 13'h1FFF;
      HOST_BANK: begin
        host_bank = strb[0] ? data[0] : host_bank;
        host_adapted = strb[0] ? data[1] : host_adapted;
      end
      LANE_UNMASK: expect_unmask = bits[LANES-1:0];
      FFT_SIZE: begin
        bit [31:0] size = (log2n & ~mask) | bits;
        if (enable || !table_empty || size < 10 || size > LOG2N_MAX ||
            active_val[WIN_START] + 1024 > (1 << size))
          return SLVERR;
        log2n = size;
      end
      default: return SLVERR;
    endcase
    return OKAY;
  endfunction

  // Registers whose change breaks coherent blocks, from the Aborts list
  function automatic bit breaks_blocks(input int addr);
    if (addr >= SCHED_STEP && addr < SCHED_STEP + 32) return 1;
    case (addr)
      FFT_SCALE, EXCISE_CTRL, EXCISE_RATIO, BEAM_BANK, BEAM_SHIFT, SCHED_LEN: return 1;
      ZC_ROOT, ZC_PRIME, ZC_K0, ZC_LEN, ZC_SHIFT, ZC_AMP, WIN_START: return 1;
      COH_CTRL, COH_SEED: return 1;
      default: return 0;
    endcase
  endfunction

  // Commit application in this clock, returning its interrupt events
  function automatic bit [12:0] model_apply(input bit opening);
    bit [12:0] events = 0;
    if (pending && recip_ready() && (opening || !enable)) begin
      bit keep_window = !window_ok(shadow_val[WIN_START]);
      int unsigned window = active_val[WIN_START];
      expect_break = 0;
      foreach (shadow_mask[addr]) begin
        if (breaks_blocks(
                addr
            ) && !(addr == WIN_START && keep_window) && shadow_val[addr] != active_val[addr])
          expect_break = 1;
      end
      foreach (shadow_mask[addr]) active_val[addr] = shadow_val[addr];
      if (keep_window) active_val[WIN_START] = window;
      recip_active = recip_now;
      pending = 0;
      expect_apply = 1;
      events[7] = 1;
      events[8] = keep_window;
    end
    return events;
  endfunction

  // Configuration outputs from the applied values
  task automatic check_config();
    bit [  CFG_W-1:0] cfg = '0;
    bit [SCHED_W-1:0] sched = '0;
    cfg[`BW_CFG_FFT_SCALE] = active_val[FFT_SCALE];
    cfg[`BW_CFG_EXCISE_EN] = active_val[EXCISE_CTRL];
    cfg[`BW_CFG_EXCISE_RATIO] = active_val[EXCISE_RATIO];
    cfg[`BW_CFG_BEAM_BANK] = active_val[BEAM_BANK];
    cfg[`BW_CFG_BEAM_SHIFT] = active_val[BEAM_SHIFT];
    cfg[`BW_CFG_ZC_ROOT] = active_val[ZC_ROOT];
    cfg[`BW_CFG_ZC_NZC] = active_val[ZC_PRIME];
    cfg[`BW_CFG_ZC_K0] = active_val[ZC_K0];
    cfg[`BW_CFG_ZC_LEN] = active_val[ZC_LEN];
    cfg[`BW_CFG_ZC_SHIFT] = active_val[ZC_SHIFT];
    cfg[`BW_CFG_ZC_RECIP] = recip_active;
    cfg[`BW_CFG_ZC_AMP] = active_val[ZC_AMP];
    cfg[`BW_CFG_WIN_START] = active_val[WIN_START];
    cfg[`BW_CFG_DET_TAIL] = active_val[DET_CTRL] >> 4;
    cfg[`BW_CFG_DET_THRESH] = active_val[DET_THRESH];
    cfg[`BW_CFG_DET_EN] = active_val[DET_CTRL];
    cfg[`BW_CFG_SNAP] = active_val[SNAP_SEL];
    cfg[`BW_CFG_COH_EN] = active_val[COH_CTRL];
    cfg[`BW_CFG_COH_K] = active_val[COH_CTRL] >> 4;
    cfg[`BW_CFG_COH_MODE] = active_val[COH_CTRL] >> 8;
    cfg[`BW_CFG_COH_KP] = active_val[COH_LOOP];
    cfg[`BW_CFG_COH_KI] = active_val[COH_LOOP] >> 8;
    cfg[`BW_CFG_COH_SEED] = active_val[COH_SEED];
    cfg[`BW_CFG_COH_GATE] = active_val[COH_GATE];
    cfg[`BW_CFG_COH_REF_EN] = active_val[COH_GATE] >> 16;
    cfg[`BW_CFG_COH_REF_SHIFT] = active_val[COH_GATE] >> 17;
    cfg[`BW_CFG_COH_LOCKED_EN] = active_val[COH_LOOP_LOCKED] >> 16;
    cfg[`BW_CFG_COH_LOCKED_KP] = active_val[COH_LOOP_LOCKED];
    cfg[`BW_CFG_COH_LOCKED_KI] = active_val[COH_LOOP_LOCKED] >> 8;
    cfg[`BW_CFG_COV_EST] = active_val[COV_CTRL];
    cfg[`BW_CFG_COV_NULL] = active_val[COV_CTRL] >> 1;
    cfg[`BW_CFG_COV_MODE] = active_val[COV_CTRL] >> 3;
    cfg[`BW_CFG_COV_M] = active_val[COV_CTRL] >> 4;
    cfg[`BW_CFG_COV_QUIET] = active_val[COV_QUIET];
    for (int t = 0; t < 4; t++) begin
      for (int s = 0; s < SLOTS; s++) begin
        sched[(t*SLOTS+s)*ENTRY_W+:ENTRY_W] = active_val[SCHED_STEP+8*t+4*(s/8)] >> (4 * (s % 8));
      end
    end
    if (cfg_period !== cfg) fail("cfg_period differs from the applied registers");
    if (cfg_sched !== sched) fail("cfg_sched differs from the applied schedule");
    if (cfg_enable !== enable) fail("cfg_enable");
    if (cfg_log2n !== log2n) fail("cfg_log2n");
    if (cfg_tolerance !== 8'(active_val[TOLERANCE])) fail("cfg_tolerance");
    if (cfg_sched_len !== 3'(active_val[SCHED_LEN])) fail("cfg_sched_len");
    if (cfg_dc_shift !== 4'(active_val[DC_SHIFT])) fail("cfg_dc_shift");
    if (cfg_sat_limit !== 16'(active_val[SAT_LIMIT])) fail("cfg_sat_limit");
    if (cfg_drop_limit !== 16'(active_val[DROP_LIMIT])) fail("cfg_drop_limit");
    if (cfg_var_floor !== active_val[VAR_FLOOR]) fail("cfg_var_floor");
    if (cfg_tone_enable !== active_val[TONE_CTRL][0]) fail("cfg_tone_enable");
    if (cfg_tone_gain !== 4'(active_val[TONE_CTRL] >> 4)) fail("cfg_tone_gain");
    if (cfg_tone_release_periods !== 4'(active_val[TONE_CTRL] >> 8))
      fail("cfg_tone_release_periods");
    if (cfg_tone_release_level !== active_val[TONE_RELEASE]) fail("cfg_tone_release_level");
    if (cfg_epoch_len !== 16'(active_val[EPOCH_LEN])) fail("cfg_epoch_len");
    if (cfg_coh_lock_threshold !== 16'(active_val[COH_LOCK])) fail("cfg_coh_lock_threshold");
    if (cfg_coh_lock_count !== 8'(active_val[COH_LOCK] >> 16)) fail("cfg_coh_lock_count");
    if (cfg_cov_null !== active_val[COV_CTRL][1]) fail("cfg_cov_null");
    if (cfg_cov_hold !== active_val[COV_CTRL][2]) fail("cfg_cov_hold");
    if (cfg_cov_load !== 4'(active_val[COV_CTRL] >> 8)) fail("cfg_cov_load");
    for (int c = 0; c < CH; c++) begin
      if (cfg_ring_base[c*64+:64] !== {ring_val[ring_addr(c)+4], ring_val[ring_addr(c)]})
        fail("ring base");
      if (cfg_ring_size[c*32+:32] !== ring_val[ring_addr(c)+8]) fail("ring size");
      if (cfg_ring_read[c*32+:32] !== ring_val[ring_addr(c)+12]) fail("ring read pointer");
    end
    if (irq !== |(irq_status_val & irq_enable_val)) fail("irq level");
  endtask

  // ---------------------------------------------------------------------
  // AXI4-Lite master and the codebook responder
  // ---------------------------------------------------------------------

  typedef struct {
    int        addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        aw_delay;
    int        w_delay;
  } write_t;

  typedef struct {
    int addr;
    int delay;
  } read_t;

  typedef struct {
    bit        from_window;
    bit [1:0]  resp;
    bit [31:0] data;
  } answer_t;

  write_t         aw_queue          [$];
  write_t         w_queue           [$];
  read_t          ar_queue          [$];
  write_t         held_aw           [$];
  write_t         held_w            [$];
  answer_t        b_expect          [$];
  answer_t        r_expect          [$];
  int             ready_rate;
  int             writes_done;
  int             reads_done;
  int             aw_wait;
  int             w_wait;
  int             ar_wait;

  // Codebook responder state
  bit      [31:0] codebook          [int];
  int             cb_ready_rate;
  int             cb_error_rate;
  longint         cb_answer_at;
  bit             cb_answer_pending;
  bit             cb_answer_error;
  bit      [31:0] cb_answer_data;
  answer_t        cb_write_answers  [$];
  answer_t        cb_read_answers   [$];
  int             cb_forwarded;

  // Stimulus from the other units
  bit             opening_next;

  task automatic axi_write(input int addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                           input int aw_delay = 0, input int w_delay = 0);
    write_t op = '{addr: addr, data: data, strb: strb, aw_delay: aw_delay, w_delay: w_delay};
    aw_queue.push_back(op);
    w_queue.push_back(op);
  endtask

  task automatic axi_read(input int addr, input int delay = 0);
    read_t op = '{addr: addr, delay: delay};
    ar_queue.push_back(op);
  endtask

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        held_aw.size() == 0 && held_w.size() == 0 && b_expect.size() == 0 &&
        r_expect.size() == 0 && !s_axil_bvalid && !s_axil_rvalid;
  endfunction

  // Drive the master channels for this clock
  task automatic drive_master();
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_arvalid = 0;
    if (aw_queue.size() > 0) begin
      if (aw_wait >= aw_queue[0].aw_delay) begin
        s_axil_awvalid = 1;
        s_axil_awaddr  = 16'(aw_queue[0].addr);
      end
    end
    if (w_queue.size() > 0) begin
      if (w_wait >= w_queue[0].w_delay) begin
        s_axil_wvalid = 1;
        s_axil_wdata  = w_queue[0].data;
        s_axil_wstrb  = w_queue[0].strb;
      end
    end
    if (ar_queue.size() > 0) begin
      if (ar_wait >= ar_queue[0].delay) begin
        s_axil_arvalid = 1;
        s_axil_araddr  = 16'(ar_queue[0].addr);
      end
    end
    s_axil_bready = $urandom_range(99) < ready_rate;
    s_axil_rready = $urandom_range(99) < ready_rate;
  endtask

  // Codebook responder, answering like bw_beam
  task automatic drive_codebook();
    cb_ready = !cb_answer_pending && $urandom_range(99) < cb_ready_rate;
    cb_rsp_valid = 0;
    cb_rsp_rdata = 0;
    cb_rsp_error = 0;
    if (cb_answer_pending && now == cb_answer_at) begin
      cb_rsp_valid = 1;
      cb_rsp_error = cb_answer_error;
      cb_rsp_rdata = cb_answer_data;
      cb_answer_pending = 0;
    end
  endtask

  // Take what happened at the ports in this clock
  task automatic observe();
    bit b_free = !s_axil_bvalid || s_axil_bready;
    bit [31:0] value;
    bit [12:0] apply_events;

    // Responses
    if (s_axil_bvalid && s_axil_bready) begin
      if (b_expect.size() == 0) fail("write response with no write");
      else begin
        answer_t want = b_expect.pop_front();
        if (want.from_window) begin
          if (cb_write_answers.size() == 0) want.resp = SLVERR;
          else want = cb_write_answers.pop_front();
        end
        if (s_axil_bresp !== want.resp)
          fail($sformatf("bresp %b, expected %b", s_axil_bresp, want.resp));
        writes_done++;
      end
    end
    if (s_axil_rvalid && s_axil_rready) begin
      if (r_expect.size() == 0) fail("read response with no read");
      else begin
        answer_t want = r_expect.pop_front();
        if (want.from_window) begin
          if (cb_read_answers.size() == 0) want.resp = SLVERR;
          else want = cb_read_answers.pop_front();
        end
        if (s_axil_rresp !== want.resp)
          fail($sformatf("rresp %b, expected %b", s_axil_rresp, want.resp));
        if (want.resp == OKAY && s_axil_rdata !== want.data)
          fail($sformatf("rdata %h, expected %h", s_axil_rdata, want.data));
        if (s_axil_rresp === SLVERR && s_axil_rdata !== 32'd0)
          fail($sformatf("rdata %h with SLVERR, expected zero", s_axil_rdata));
        reads_done++;
      end
    end

    // Reads take the value of this clock
    if (s_axil_arvalid && s_axil_arready) begin
      read_t   op = ar_queue.pop_front();
      answer_t want;
      want.from_window = op.addr >= WINDOW && (host_adapted || host_bank != active_val[BEAM_BANK]);
      want.resp = model_read(op.addr & 'hFFFC, value) ? OKAY : SLVERR;
      want.data = value;
      r_expect.push_back(want);
      ar_wait = 0;
    end else if (ar_queue.size() > 0) ar_wait++;

    // Codebook requests
    if (cb_valid && cb_ready) begin
      int key = {cb_adapted, cb_bank, cb_addr};
      cb_forwarded++;
      if (cb_bank !== host_bank) fail("codebook request to the wrong bank");
      if (cb_adapted && cb_write) fail("write forwarded to the applied set");
      if (!cb_write && cb_adapted !== host_adapted) fail("cb_adapted differs from HOST_BANK");
      cb_answer_pending = 1;
      cb_answer_error = (!cb_adapted && beam_bank_busy[cb_bank]) ||
          $urandom_range(99) < cb_error_rate;
      cb_answer_at = now + (cb_answer_error ? 2 : 3);
      cb_answer_data = 0;
      if (!cb_answer_error) begin
        if (cb_write) codebook[key] = cb_wdata;
        else cb_answer_data = codebook.exists(key) ? codebook[key] : 32'hDEAD_0000 ^ key;
      end
      if (cb_write) cb_write_answers.push_back('{1, cb_answer_error ? SLVERR : OKAY, 0});
      else cb_read_answers.push_back('{1, cb_answer_error ? SLVERR : OKAY, cb_answer_data});
    end

    // Commit application sees the state before this clock's write
    apply_events = model_apply(period_open);

    // A write whose address and data are both held, with the response channel free
    if (held_aw.size() > 0 && held_w.size() > 0 && b_free) begin
      write_t  aw = held_aw.pop_front();
      write_t  w = held_w.pop_front();
      answer_t want;
      want.from_window = aw.addr >= WINDOW && w.strb == 4'hF && !host_adapted &&
          host_bank != active_val[BEAM_BANK];
      want.resp = want.from_window ? OKAY : model_write(aw.addr & 'hFFFC, w.data, w.strb);
      want.data = 0;
      b_expect.push_back(want);
    end

    // Handshakes move into the holding registers
    if (s_axil_awvalid && s_axil_awready) begin
      held_aw.push_back(aw_queue.pop_front());
      aw_wait = 0;
    end else if (aw_queue.size() > 0) aw_wait++;
    if (s_axil_wvalid && s_axil_wready) begin
      held_w.push_back(w_queue.pop_front());
      w_wait = 0;
    end else if (w_queue.size() > 0) w_wait++;

    // Events and statistics
    irq_status_val |= apply_events;
    pending_fallback += event_fallback;
    pending_saturated += event_saturated;
    irq_status_val |= {
      set_done && pending_fallback != 0,
      event_set_applied,
      event_coh_unlock,
      excise_stat_valid && excise_stat_over != 0,
      2'b00,
      event_dma_error,
      event_epoch_drained,
      event_ifft_saturation,
      event_lane_masked,
      event_table_full,
      event_cancel,
      event_slip
    };
    if (excise_stat_valid) begin
      excise_zeroed_val = excise_stat_zeroed;
      excise_over_val   = excise_stat_over;
    end
    if (set_done) begin
      fallback_val += pending_fallback;
      saturated_val += pending_saturated;
    end
    if (set_done || set_discard) begin
      pending_fallback  = 0;
      pending_saturated = 0;
    end
    cov_count_val[0] += cov_event_started;
    cov_count_val[1] += cov_event_completed;
    cov_count_val[2] += cov_event_aborted;
    cov_count_val[3] += cov_event_trained;
    round_drop_val += cov_event_round_dropped;
    clamped_val += event_clamped;
    nonpositive_val += event_nonpositive;
    if (recip_start_at + RECIP_BUSY_CLOCKS == now) recip_now = reciprocal(shadow_val[ZC_PRIME]);
  endtask

  // Pulses of the clock after a write or an application
  task automatic check_pulses();
    if (cfg_commit_apply !== expect_apply)
      fail($sformatf("cfg_commit_apply %b, expected %b", cfg_commit_apply, expect_apply));
    if (cfg_commit_break !== (expect_apply && expect_break))
      fail($sformatf(
           "cfg_commit_break %b, expected %b", cfg_commit_break, expect_apply && expect_break));
    if (cfg_commit_apply) commits_seen++;
    if (cfg_commit_break) breaks_seen++;
    if (cmd_epoch_end !== expect_epoch_end) fail("cmd_epoch_end");
    if (cmd_ring_restart !== expect_restart) fail("cmd_ring_restart");
    if (cmd_unmask !== expect_unmask) fail("cmd_unmask");
    expect_apply = 0;
    expect_epoch_end = 0;
    expect_restart = 0;
    expect_unmask = 0;
  endtask

  // Drive the unit side with fresh values
  int event_rate;
  int drop_rate;
  bit solver_counts;
  bit solver_pulse;
  int commits_seen;
  int breaks_seen;

  task automatic drive_units();
    event_slip = $urandom_range(999) < event_rate;
    event_cancel = $urandom_range(999) < event_rate;
    event_table_full = $urandom_range(999) < event_rate;
    event_lane_masked = $urandom_range(999) < event_rate;
    event_ifft_saturation = $urandom_range(999) < event_rate;
    event_epoch_drained = $urandom_range(999) < event_rate;
    event_dma_error = $urandom_range(999) < event_rate;
    excise_stat_valid = $urandom_range(999) < event_rate;
    event_coh_unlock = $urandom_range(999) < event_rate;
    event_set_applied = $urandom_range(999) < event_rate;
    event_fallback = $urandom_range(999) < event_rate;
    event_saturated = $urandom_range(99) < 20 ? $urandom_range(8) : 0;
    set_done = $urandom_range(99) < 3;
    set_discard = $urandom_range(99) < 2;
    cov_event_started = $urandom_range(99) < 10;
    cov_event_completed = $urandom_range(99) < 10;
    cov_event_trained = $urandom_range(99) < 10;
    cov_event_aborted = $urandom_range(99) < 10 ? $urandom_range(8) : 0;
    cov_event_round_dropped = $urandom_range(99) < drop_rate;
    event_clamped = set_done && solver_counts ? 4'($urandom_range(8)) : 4'd0;
    event_nonpositive = set_done && solver_counts ? 10'($urandom_range(512)) : 10'd0;
    if (solver_pulse) begin
      event_clamped = 4'd8;
      event_nonpositive = 10'd512;
      solver_pulse = 0;
    end
    excise_stat_zeroed = $urandom;
    excise_stat_over   = $urandom_range(99) < 50 ? 0 : $urandom;
    if ($urandom_range(99) < 5) begin
      for (int w = 0; w < 8; w++) framer_counters[w*32+:32] = $urandom;
      for (int l = 0; l < LANES; l++) begin
        lane_power[l*32+:32] = $urandom;
        lane_variance[l*32+:32] = $urandom;
        lane_sat_count[l*16+:16] = $urandom;
        lane_drop_count[l*16+:16] = $urandom;
      end
      for (int s = 0; s < SLOTS; s++) detect_floor[s*32+:32] = $urandom;
      for (int c = 0; c < CH; c++) begin
        ring_write[c*32+:32] = $urandom;
        ring_admit[c*32+:32] = $urandom;
        ring_drops[c*32+:32] = $urandom;
      end
      lane_mask = $urandom;
      tone_state = $urandom;
      tone_freq = $urandom;
      detect_path_count = $urandom;
      pdap_epoch_count = $urandom;
      pdap_saturation_count = $urandom;
      pdap_draining = $urandom;
      ring_stopped = $urandom;
      framer_locked = $urandom;
      dma_error_channel = $urandom;
      dma_error_resp = $urandom;
      dma_error_addr = {$urandom, $urandom};
      coh_frequency = $urandom;
      coh_phase = $urandom;
      coh_error = $urandom;
      coh_locked = $urandom;
      coh_blocks = $urandom;
      coh_observed = $urandom;
      coh_skipped = $urandom;
      coh_aborted = $urandom;
      coh_written = $urandom;
      set_applied_number = $urandom;
      set_waiting = $urandom;
      null_solving = $urandom;
      cov_open = $urandom;
      cov_complete = $urandom;
      for (int w = 0; w < 5; w++) framer_cov_counters[w*32+:32] = $urandom;
      cov_written = $urandom;
    end
  endtask

  // One clock: drive after the rising edge, check and step the model before the next one
  bit table_empty_next;
  int opening_rate;

  task automatic cycle();
    drive_master();
    drive_codebook();
    drive_units();
    period_open  = opening_next || $urandom_range(999) < opening_rate;
    opening_next = 0;
    table_empty  = table_empty_next;
    @(negedge clk);
    #1;
    if (!rst) begin
      check_pulses();
      check_config();
      observe();
    end
    now++;
    if (now > WATCHDOG) $fatal(1, "watchdog: %0d cycles", now);
    @(posedge clk);
    #1;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) cycle();
  endtask

  task automatic settle();
    int guard = 0;
    while (!idle()) begin
      cycle();
      guard++;
      if (guard > 5000) $fatal(1, "accesses never completed");
    end
    run(2);
  endtask

  task automatic apply_reset(input int cycles);
    rst = 1;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    repeat (cycles) cycle();
    rst = 0;
    held_aw.delete();
    held_w.delete();
    b_expect.delete();
    r_expect.delete();
    cb_write_answers.delete();
    cb_read_answers.delete();
    cb_answer_pending = 0;
    aw_wait = 0;
    w_wait = 0;
    ar_wait = 0;
    model_reset();
  endtask

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------

  int mapped[$];

  function automatic void list_registers();
    foreach (shadow_mask[addr]) mapped.push_back(addr);
    mapped.push_back(ID);
    mapped.push_back(PARAMS);
    mapped.push_back(CTRL);
    mapped.push_back(STATUS);
    mapped.push_back(IRQ_STATUS);
    mapped.push_back(IRQ_ENABLE);
    mapped.push_back(FFT_SIZE);
    mapped.push_back(TONE_STATUS);
    mapped.push_back(TONE_FREQ);
    mapped.push_back(LANE_MASK);
    mapped.push_back(LANE_UNMASK);
    mapped.push_back(EXCISE_STAT);
    mapped.push_back(HOST_BANK);
    mapped.push_back(ZC_RECIP);
    mapped.push_back(PATH_COUNT);
    mapped.push_back(EPOCH_COUNT);
    mapped.push_back(PDAP_SAT_COUNT);
    mapped.push_back(DMA_ERROR);
    mapped.push_back(DMA_ERROR_ADDR_LO);
    mapped.push_back(DMA_ERROR_ADDR_HI);
    for (int a = COH_FREQ; a <= COH_WRITTEN; a += 4) mapped.push_back(a);
    for (int a = COV_SET; a <= COV_SETS; a += 4) mapped.push_back(a);
    mapped.push_back(COV_ROUNDS_DROPPED);
    mapped.push_back(COV_CLAMPED);
    mapped.push_back(COV_NONPOSITIVE);
    for (int c = 0; c < 5; c++) for (int f = 0; f < 8; f++) mapped.push_back(ring_addr(c) + 4 * f);
    for (int w = 0; w < 8; w++) mapped.push_back(COUNTERS + 4 * w);
    for (int l = 0; l < 16; l++)
    for (int w = 0; w < 4; w++) mapped.push_back(LANE_STATS + 16 * l + 4 * w);
    for (int s = 0; s < 16; s++) mapped.push_back(SLOT_FLOOR + 4 * s);
  endfunction

  // Reset values of every register
  task automatic scenario_reset_values();
    foreach (mapped[i]) axi_read(mapped[i]);
    settle();
    $display("[%0d] reset values: %0d registers read", now, mapped.size());
  endtask

  // Access in the first clock after reset, then reset in mid-traffic
  task automatic scenario_first_clock();
    int before_writes = writes_done;
    rst = 1;
    run(3);
    axi_write(TOLERANCE, 32'h55);
    axi_read(ID);
    apply_reset_keep();
    if (!(s_axil_awvalid === 1 && s_axil_awready === 1 && s_axil_arready === 1))
      fail("no handshake in the first clock after reset");
    settle();
    if (writes_done != before_writes + 1) fail("first-clock write not answered");
    $display("[%0d] access in the first clock after reset", now);

    // Reset while accesses are in flight
    for (int i = 0; i < 20; i++) begin
      axi_write(mapped[$urandom_range(mapped.size()-1)], $urandom, $urandom, $urandom_range(3),
                $urandom_range(3));
      axi_read(mapped[$urandom_range(mapped.size()-1)], $urandom_range(2));
    end
    run(7);
    apply_reset(3);
    settle();
    axi_read(TOLERANCE);
    settle();
    $display("[%0d] reset in mid-traffic", now);
  endtask

  // Reset that keeps the queued first accesses, so they meet the first clock
  task automatic apply_reset_keep();
    write_t aw[$] = aw_queue;
    write_t w [$] = w_queue;
    read_t  ar[$] = ar_queue;
    apply_reset(3);
    aw_queue = aw;
    w_queue  = w;
    ar_queue = ar;
    // The handshake is checked in the first clock, before it is stepped
    drive_master();
    s_axil_bready = 1;
    s_axil_rready = 1;
    #1;
  endtask

  // Every writable register takes and returns its bits, with strobes
  task automatic scenario_read_write();
    foreach (shadow_mask[addr]) begin
      axi_write(addr, $urandom, $urandom, $urandom_range(2), $urandom_range(2));
      axi_read(addr, $urandom_range(4));
    end
    for (int c = 0; c < CH; c++) begin
      for (int f = 0; f < 4; f++) begin
        axi_write(ring_addr(c) + 4 * f, $urandom, $urandom);
        axi_read(ring_addr(c) + 4 * f);
      end
    end
    axi_write(IRQ_ENABLE, $urandom);
    axi_write(HOST_BANK, 0);
    axi_read(HOST_BANK);
    axi_write(HOST_BANK, 1);
    settle();
    $display("[%0d] read and write of every register", now);
  endtask

  // Unmapped addresses, read-only registers and beyond the build
  task automatic scenario_slverr();
    int addrs[$] = '{
        'h024,
        'h03C,
        'h068,
        'h08C,
        'h11C,
        'h160,
        'h21C,
        'h27C,
        'h26C,
        'h29C,
        'h2A0,
        'h17C,
        'h1BC,
        COH_FREQ,
        COH_ERROR,
        COH_WRITTEN,
        RING_COH + 16,
        'h320,
        'h40C,
        'h600,
        'h7FFC,
        ID,
        STATUS,
        ZC_RECIP,
        PATH_COUNT,
        COUNTERS,
        LANE_MASK,
        RING + 16,
        EXCISE_STAT
    };
    foreach (addrs[i]) begin
      axi_write(addrs[i], $urandom);
      axi_read(addrs[i]);
    end
    for (int l = LANES; l < 16; l++) begin
      for (int w = 0; w < 4; w++) axi_read(LANE_STATS + 16 * l + 4 * w);
    end
    for (int s = SLOTS; s < 16; s++) axi_read(SLOT_FLOOR + 4 * s);
    // Locked and refused sizes
    axi_write(CTRL, 1);
    axi_write(FFT_SIZE, LOG2N_MAX);
    axi_write(CTRL, 0);
    table_empty_next = 0;
    axi_write(FFT_SIZE, 10, 4'hF, 4, 0);
    settle();
    table_empty_next = 1;
    axi_write(FFT_SIZE, 9);
    axi_write(FFT_SIZE, 13);
    axi_write(FFT_SIZE, 'h10A);
    axi_write(FFT_SIZE, 10);
    axi_read(FFT_SIZE);
    settle();
    // Window rule against a smaller size
    if (LOG2N_MAX > 10) begin
      axi_write(FFT_SIZE, LOG2N_MAX);
      axi_write(WIN_START, 1024);
      axi_write(CTRL, 2);
      run(40);
      axi_write(FFT_SIZE, 10);
      axi_read(FFT_SIZE);
      axi_write(WIN_START, 0);
      axi_write(CTRL, 2);
      run(40);
      axi_write(FFT_SIZE, 10);
      axi_read(FFT_SIZE);
    end
    settle();
    $display("[%0d] SLVERR cases", now);
  endtask

  // Write-one-to-clear status and the interrupt level
  task automatic scenario_w1c();
    event_rate = 0;
    axi_write(IRQ_ENABLE, 'h7FF);
    settle();
    event_rate = 200;
    run(30);
    event_rate = 0;
    run(2);
    axi_read(IRQ_STATUS);
    axi_write(IRQ_STATUS, 'h555);
    axi_read(IRQ_STATUS);
    axi_write(IRQ_STATUS, 'h7FF, 4'h1);
    axi_read(IRQ_STATUS);
    axi_write(IRQ_STATUS, 'h7FF);
    axi_read(IRQ_STATUS);
    settle();
    if (irq !== 0) fail("irq still high after clearing every bit");
    // Events during the clears
    event_rate = 300;
    repeat (20) begin
      axi_write(IRQ_STATUS, $urandom);
      axi_read(IRQ_STATUS);
    end
    settle();
    event_rate = 0;
    axi_write(IRQ_ENABLE, 0);
    settle();
    $display("[%0d] write-one-to-clear and irq", now);
  endtask

  // Commit rules: boundary, disabled, reciprocal, window and the same-clock case
  task automatic scenario_commit();
    int prime = 1021;
    // Applies while disabled once the reciprocal is ready
    axi_write(ZC_PRIME, prime);
    axi_write(TOLERANCE, 9);
    axi_write(CTRL, 2);
    settle();
    run(RECIP_BUSY_CLOCKS + 4);
    if (cfg_tolerance !== 9) fail("commit while disabled did not apply");
    if (cfg_period[`BW_CFG_ZC_RECIP] !== reciprocal(prime)) fail("reciprocal not applied");

    // Waits for an opening while enabled
    axi_write(CTRL, 1);
    axi_write(TOLERANCE, 3);
    axi_write(CTRL, 3);
    settle();
    run(20);
    if (cfg_tolerance !== 9) fail("commit applied without an opening");
    opening_next = 1;
    run(3);
    if (cfg_tolerance !== 3) fail("commit did not apply at the opening");

    // Waits for the reciprocal
    axi_write(ZC_PRIME, 509);
    axi_write(CTRL, 3);
    settle();
    opening_next = 1;
    run(3);
    if (cfg_period[`BW_CFG_ZC_NZC] !== 12'(prime))
      fail("commit applied while the reciprocal was busy");
    run(RECIP_BUSY_CLOCKS);
    opening_next = 1;
    run(3);
    if (cfg_period[`BW_CFG_ZC_NZC] !== 12'd509) fail("commit did not apply after the reciprocal");

    // COMMIT write in the clock of the opening applies at the next one
    axi_write(TOLERANCE, 5);
    settle();
    axi_write(CTRL, 3);
    cycle();
    if (held_aw.size() != 1 || held_w.size() != 1) fail("COMMIT write not accepted at once");
    opening_next = 1;
    cycle();
    if (dut.u_regs.commit_pending_reg !== 1'b1)
      fail("COMMIT write did not take effect in the opening clock");
    run(4);
    if (cfg_tolerance !== 3) fail("commit written in the opening clock applied at that opening");
    opening_next = 1;
    run(3);
    if (cfg_tolerance !== 5) fail("commit written in the opening clock did not apply at the next");

    // A pending commit applies while a new COMMIT write lands in the same clock
    axi_write(TOLERANCE, 7);
    axi_write(CTRL, 3);
    settle();
    axi_write(CTRL, 3);
    cycle();
    opening_next = 1;
    cycle();
    run(3);
    if (cfg_tolerance !== 7) fail("pending commit did not apply");
    axi_read(CTRL);
    settle();
    opening_next = 1;
    run(3);

    // Window refused, rest applied
    axi_write(WIN_START, 4000);
    axi_write(TOLERANCE, 6);
    axi_write(CTRL, 3);
    settle();
    opening_next = 1;
    run(3);
    if (cfg_tolerance !== 6 || cfg_period[`BW_CFG_WIN_START] !== 12'd0)
      fail("window rule at commit");
    axi_read(IRQ_STATUS);
    axi_write(WIN_START, 0);
    axi_write(CTRL, 0);
    axi_write(CTRL, 2);
    settle();
    run(4);
    $display("[%0d] commit rules", now);
  endtask

  // Commit at the next opening and count its break
  task automatic commit_at_opening(input string what, input bit want_break);
    int commits = commits_seen;
    int breaks = breaks_seen;
    axi_write(CTRL, 3);
    settle();
    opening_next = 1;
    run(3);
    if (commits_seen != commits + 1) fail($sformatf("%s: commit did not apply", what));
    if ((breaks_seen != breaks) != want_break)
      fail($sformatf("%s: break %0d, expected %0d", what, breaks_seen - breaks, want_break));
  endtask

  // Commits of the quiet bit and other settings that leave coherent blocks alone
  task automatic scenario_commit_break();
    axi_write(CTRL, 1);
    settle();
    axi_write(COV_QUIET, 1);
    commit_at_opening("quiet bit set", 0);
    axi_write(COV_QUIET, 0);
    commit_at_opening("quiet bit cleared", 0);
    axi_write(COV_QUIET, 1);
    axi_write(COV_CTRL, 'h617);
    axi_write(TOLERANCE, 11);
    axi_write(DET_THRESH, 'h300);
    axi_write(COH_LOOP, 'h405);
    axi_write(COH_LOCK, 'h40100);
    commit_at_opening("quiet bit with settings outside the list", 0);
    axi_write(BEAM_SHIFT, active_val[BEAM_SHIFT]);
    axi_write(COV_QUIET, 0);
    commit_at_opening("beam shift rewritten unchanged", 0);
    axi_write(WIN_START, 4000);
    commit_at_opening("window start refused", 0);
    axi_write(WIN_START, 0);
    axi_write(BEAM_SHIFT, active_val[BEAM_SHIFT] ^ 1);
    axi_write(COV_QUIET, 1);
    commit_at_opening("beam shift changed with the quiet bit", 1);
    axi_write(COH_SEED, active_val[COH_SEED] + 1);
    commit_at_opening("seed changed", 1);
    axi_write(SCHED_STEP + 8, active_val[SCHED_STEP+8] ^ 'h4);
    commit_at_opening("sweep step changed", 1);
    axi_write(COV_QUIET, 0);
    axi_write(CTRL, 0);
    settle();
    run(4);
    $display("[%0d] commit breaks: %0d of %0d commits", now, breaks_seen, commits_seen);
  endtask

  // Dropped rounds are counted one per pulse
  task automatic scenario_round_drops();
    bit [31:0] drops_before;
    settle();
    drop_rate = 0;
    run(2);
    drops_before = round_drop_val;
    drop_rate = 100;
    run(7);
    drop_rate = 0;
    run(2);
    if (round_drop_val != drops_before + 7) fail("dropped rounds not counted once each");
    axi_read(COV_ROUNDS_DROPPED);
    settle();
    drop_rate = 5;
    $display("[%0d] dropped rounds counted", now);
  endtask

  // The solver's clamps and nonpositive directions are added as reported,
  // the largest counts of a set included
  task automatic scenario_solver_counts();
    bit [31:0] clamped_before;
    bit [31:0] nonpositive_before;
    settle();
    solver_counts = 0;
    run(2);
    clamped_before = clamped_val;
    nonpositive_before = nonpositive_val;
    solver_pulse = 1;
    run(3);
    if (clamped_val != clamped_before + 8 || nonpositive_val != nonpositive_before + 512)
      fail("solver counts not added");
    axi_read(COV_CLAMPED);
    axi_read(COV_NONPOSITIVE);
    settle();
    solver_counts = 1;
    $display("[%0d] solver clamp and nonpositive counts", now);
  endtask

  // Codebook window: forwarding, answers, refusals
  task automatic scenario_codebook();
    cb_error_rate  = 0;
    beam_bank_busy = 0;
    axi_write(BEAM_BANK, 0);
    axi_write(HOST_BANK, 1);
    axi_write(CTRL, 2);
    settle();
    run(RECIP_BUSY_CLOCKS + 4);
    // Host bank 1, beams on bank 0
    for (int i = 0; i < 40; i++) begin
      int addr = WINDOW + 4 * $urandom_range(8191);
      axi_write(addr, $urandom, 4'hF, $urandom_range(2), $urandom_range(2));
      axi_read(addr, $urandom_range(3));
    end
    axi_write(WINDOW + 8, 32'h1234, 4'h3);
    settle();
    // Errors from bw_beam
    cb_error_rate  = 50;
    beam_bank_busy = 2'b10;
    for (int i = 0; i < 20; i++) begin
      axi_write(WINDOW + 4 * $urandom_range(8191), $urandom);
      axi_read(WINDOW + 4 * $urandom_range(8191));
    end
    settle();
    cb_error_rate  = 0;
    beam_bank_busy = 0;
    // The applied beam bank is refused without forwarding
    axi_write(HOST_BANK, 0);
    settle();
    begin
      int forwarded = cb_forwarded;
      axi_write(WINDOW + 64, $urandom);
      axi_read(WINDOW + 64);
      settle();
      if (cb_forwarded != forwarded) fail("access to the applied beam bank was forwarded");
    end
    // The applied set is read through the window and never written
    axi_write(HOST_BANK, 3);
    settle();
    for (int i = 0; i < 20; i++) begin
      int forwarded = cb_forwarded;
      axi_write(WINDOW + 4 * $urandom_range(8191), $urandom);
      settle();
      if (cb_forwarded != forwarded) fail("write to the applied set was forwarded");
      axi_read(WINDOW + 4 * $urandom_range(8191), $urandom_range(3));
      settle();
    end
    axi_write(HOST_BANK, 2);
    settle();
    for (int i = 0; i < 10; i++) axi_read(WINDOW + 4 * $urandom_range(8191));
    settle();
    axi_write(HOST_BANK, 1);
    settle();
    $display("[%0d] codebook window, %0d accesses forwarded", now, cb_forwarded);
  endtask

  // Commands and back-to-back accesses at full rate
  task automatic scenario_full_rate();
    longint start;
    int reads = reads_done;
    ready_rate = 100;
    axi_write(CTRL, 'hF4);
    axi_write(LANE_UNMASK, $urandom);
    settle();
    start = now;
    for (int i = 0; i < 32; i++) axi_read(mapped[$urandom_range(mapped.size()-1)]);
    settle();
    if (now - start > 32 + 6) fail($sformatf("32 reads took %0d clocks", now - start));
    start = now;
    for (int i = 0; i < 32; i++) axi_write(SCHED_STEP + 4 * (i % 8), $urandom);
    settle();
    if (now - start > 32 + 6) fail($sformatf("32 writes took %0d clocks", now - start));
    ready_rate = 70;
    $display("[%0d] full-rate reads and writes", now);
  endtask

  // Random traffic against the model
  task automatic scenario_random(input int accesses);
    opening_rate = 3;
    event_rate = 5;
    cb_error_rate = 10;
    for (int i = 0; i < accesses; i++) begin
      int draw = $urandom_range(99);
      int addr = mapped[$urandom_range(mapped.size()-1)];
      if (draw < 5) addr = 4 * $urandom_range('h1FFF);
      if (draw < 10) addr = WINDOW + 4 * $urandom_range(8191);
      if (addr == BEAM_BANK || addr == HOST_BANK || addr == FFT_SIZE) addr = TOLERANCE;
      if (draw % 2 == 0) begin
        bit [31:0] data = $urandom;
        if (addr == CTRL) data &= 'hF7;
        if (addr == ZC_PRIME && $urandom_range(3) != 0) data = 0;
        axi_write(addr, data, $urandom_range(99) < 80 ? 4'hF : 4'($urandom), $urandom_range(2),
                  $urandom_range(2));
      end else begin
        axi_read(addr, $urandom_range(2));
      end
      if (aw_queue.size() > 4 || ar_queue.size() > 4) begin
        while (aw_queue.size() > 1 || ar_queue.size() > 1) cycle();
      end
      if ($urandom_range(999) == 0) begin
        table_empty_next = $urandom;
      end
    end
    settle();
    opening_rate = 0;
    event_rate = 0;
    table_empty_next = 1;
    $display("[%0d] random traffic: %0d writes, %0d reads answered", now, writes_done, reads_done);
  endtask

  initial begin
    errors = 0;
    now = 0;
    ready_rate = 70;
    cb_ready_rate = 60;
    cb_error_rate = 0;
    cb_forwarded = 0;
    event_rate = 0;
    drop_rate = 5;
    commits_seen = 0;
    breaks_seen = 0;
    opening_rate = 0;
    opening_next = 0;
    writes_done = 0;
    reads_done = 0;
    table_empty_next = 1;
    beam_bank_busy = 0;
    s_axil_awaddr = 0;
    s_axil_araddr = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    framer_counters = '0;
    lane_power = '0;
    lane_variance = '0;
    lane_sat_count = '0;
    lane_drop_count = '0;
    detect_floor = '0;
    ring_write = '0;
    ring_admit = '0;
    ring_drops = '0;
    lane_mask = '0;
    tone_state = 0;
    tone_freq = 0;
    detect_path_count = 0;
    pdap_epoch_count = 0;
    pdap_saturation_count = 0;
    pdap_draining = 0;
    ring_stopped = 0;
    framer_locked = 0;
    dma_error_channel = 0;
    dma_error_resp = 0;
    dma_error_addr = 0;
    coh_frequency = 0;
    coh_phase = 0;
    coh_error = 0;
    coh_locked = 0;
    coh_blocks = 0;
    coh_observed = 0;
    coh_skipped = 0;
    coh_aborted = 0;
    coh_written = 0;
    event_coh_unlock = 0;
    set_applied_number = 0;
    set_waiting = 0;
    null_solving = 0;
    cov_open = 0;
    cov_complete = 0;
    framer_cov_counters = 0;
    cov_event_started = 0;
    cov_event_completed = 0;
    cov_event_trained = 0;
    cov_event_aborted = 0;
    cov_event_round_dropped = 0;
    event_clamped = 0;
    event_nonpositive = 0;
    solver_counts = 1;
    solver_pulse = 0;
    cov_written = 0;
    event_set_applied = 0;
    event_fallback = 0;
    event_saturated = 0;
    set_done = 0;
    set_discard = 0;
    model_init();
    model_reset();
    list_registers();
    rst = 1;
    @(posedge clk);
    #1;
    apply_reset(4);
    $display("csr test: LANES %0d SLOTS %0d LOG2N_MAX %0d", LANES, SLOTS, LOG2N_MAX);

    scenario_reset_values();
    scenario_first_clock();
    scenario_read_write();
    scenario_slverr();
    scenario_w1c();
    scenario_commit();
    scenario_commit_break();
    scenario_round_drops();
    scenario_solver_counts();
    scenario_codebook();
    scenario_full_rate();
    scenario_random(RANDOM_ACCESSES / 2);
    ready_rate = 100;
    scenario_random(RANDOM_ACCESSES / 4);
    ready_rate = 30;
    scenario_random(RANDOM_ACCESSES / 4);
    scenario_first_clock();

    $display("csr test: %0d cycles, %0d writes, %0d reads", now, writes_done, reads_done);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "csr test failed");
    end
    $finish;
  end

endmodule
