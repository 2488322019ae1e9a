// Broadway-CS top level

`include "bw_defs.vh"

module bw_top #(
    parameter LANES     = 16,
    parameter SLOTS     = 16,
    parameter LOG2N_MAX = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,

    // Element lanes
    input  wire [       LANES-1:0] s_lane_tvalid,
    input  wire [    LANES*32-1:0] s_lane_tdata,
    output wire [       LANES-1:0] s_lane_tready,

    // Period strobe
    input  wire                    trigger,
    input  wire [   `BW_TS_W-1:0]  trigger_timestamp,

    // Control slave
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [            15:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    output wire [             1:0] s_axil_bresp,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    input  wire [            15:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    irq,

    // Host memory master, write channels
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [             3:0] m_axi_awid,
    output wire [            63:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    output wire [           255:0] m_axi_wdata,
    output wire [            31:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    input  wire [             3:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp
);

  localparam TAG_W   = `BW_TAG_W;
  localparam DEPTH   = `BW_TABLE_DEPTH;
  localparam IDX_W   = `BW_INDEX_W;
  localparam WIDX_W  = `BW_WIN_INDEX_W;
  localparam CFG_W   = `BW_CFG_W;
  localparam LDATA_W = LANES * `BW_CPLX_W;
  localparam BDATA_W = SLOTS * `BW_CPLX_W;
  localparam PDATA_W = SLOTS * `BW_POWER_W;
  localparam SCHED_W = `BW_SCHED_STEPS * SLOTS * `BW_SWEEP_ENTRY_W;
  localparam CH      = `BW_DMA_CHANNELS;

  // Stream latencies of excision and beamforming, which set the lead of the
  // Zadoff-Chu reference
  localparam EXCISE_LATENCY = 23;
  localparam BEAM_LATENCY   = 7;

  // Reset copies, one per unit and one for the lane readies
  wire rst_lanes;
  wire rst_csr;
  wire rst_framer;
  wire rst_ingress;
  wire rst_fft;
  wire rst_excise;
  wire rst_beam;
  wire rst_cov;
  wire rst_null;
  wire rst_zc;
  wire rst_ifft;
  wire rst_detect;
  wire rst_pdap;
  wire rst_coherent;
  wire rst_dma;

  bw_reset_sync #(
      .COPIES(15)
  ) u_reset_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .rst_out({
        rst_lanes,
        rst_csr,
        rst_framer,
        rst_ingress,
        rst_fft,
        rst_excise,
        rst_beam,
        rst_cov,
        rst_null,
        rst_zc,
        rst_ifft,
        rst_detect,
        rst_pdap,
        rst_coherent,
        rst_dma
      })
  );

  assign s_lane_tready = {LANES{~rst_lanes}};

  // Configuration and status between bw_csr and the units
  wire                      cfg_enable;
  wire [  `BW_LOG2N_W-1:0]  cfg_log2n;
  wire [               7:0] cfg_tolerance;
  wire [         CFG_W-1:0] cfg_period;
  wire [       SCHED_W-1:0] cfg_sched;
  wire [               2:0] cfg_sched_len;
  wire                      cfg_commit_apply;
  wire                      cfg_commit_break;
  wire [               3:0] cfg_dc_shift;
  wire [              15:0] cfg_sat_limit;
  wire [              15:0] cfg_drop_limit;
  wire [              31:0] cfg_var_floor;
  wire                      cfg_tone_enable;
  wire [               3:0] cfg_tone_gain;
  wire [              31:0] cfg_tone_release_level;
  wire [               3:0] cfg_tone_release_periods;
  wire [              15:0] cfg_epoch_len;
  wire [              15:0] cfg_coh_lock_threshold;
  wire [               7:0] cfg_coh_lock_count;
  wire                      cmd_epoch_end;
  wire [         LANES-1:0] cmd_unmask;
  wire [         CH*64-1:0] cfg_ring_base;
  wire [         CH*32-1:0] cfg_ring_size;
  wire [         CH*32-1:0] cfg_ring_read;
  wire [            CH-1:0] cmd_ring_restart;

  wire                      period_open;
  wire                      framer_locked;
  wire                      table_empty;
  wire [            32*8-1:0] framer_counters;
  wire                      event_slip;
  wire                      event_cancel;
  wire                      event_table_full;

  wire [         LANES-1:0] lane_mask;
  wire [      LANES*32-1:0] lane_power;
  wire [      LANES*32-1:0] lane_variance;
  wire [      LANES*16-1:0] lane_sat_count;
  wire [      LANES*16-1:0] lane_drop_count;
  wire                      event_lane_masked;
  wire [               1:0] tone_state;
  wire [              31:0] tone_freq;

  wire                      excise_stat_valid;
  wire [               4:0] excise_stat_zeroed;
  wire [    IDX_W-1:0]      excise_stat_over;

  wire [               1:0] beam_bank_busy;
  wire                      cb_valid;
  wire                      cb_ready;
  wire                      cb_write;
  wire                      cb_bank;
  wire [              12:0] cb_addr;
  wire [              31:0] cb_wdata;
  wire                      cb_rsp_valid;
  wire [              31:0] cb_rsp_rdata;
  wire                      cb_rsp_error;

  wire                      event_ifft_saturation;
  wire [      SLOTS*32-1:0] detect_floor;
  wire [              31:0] detect_path_count;
  wire [              31:0] pdap_epoch_count;
  wire                      pdap_draining;
  wire [              31:0] pdap_saturation_count;
  wire                      event_epoch_drained;

  wire [         CH*32-1:0] ring_write;
  wire [         CH*32-1:0] ring_admit;
  wire [         CH*32-1:0] ring_drops;
  wire [            CH-1:0] ring_stopped;
  wire                      event_dma_error;
  wire [               2:0] dma_error_channel;
  wire [               1:0] dma_error_resp;
  wire [              63:0] dma_error_addr;
  wire [              31:0] coh_written;

  wire [              31:0] coh_phase;
  wire [              31:0] coh_frequency;
  wire [              15:0] coh_error;
  wire                      coh_locked;
  wire                      event_coh_unlock;
  wire [              31:0] coh_blocks;
  wire [              31:0] coh_observed;
  wire [              31:0] coh_skipped;
  wire [              31:0] coh_aborted;

  // Period table
  wire [             DEPTH-1:0] table_open;
  wire [       DEPTH*CFG_W-1:0] table_cfg;
  wire [       DEPTH*LANES-1:0] table_mask;
  wire [  DEPTH*`BW_TS_W-1:0]   table_timestamp;
  wire [DEPTH*`BW_PERIOD_W-1:0] table_period;
  wire [             DEPTH-1:0] table_invalid;
  wire [             DEPTH-1:0] table_paused;
  wire [             DEPTH-1:0] table_break;
  wire [DEPTH*`BW_SET_W-1:0] table_set;
  wire [             DEPTH-1:0] table_set_bank;
  wire [             DEPTH-1:0] table_set_ready;
  wire [             DEPTH-1:0] table_element_fault;
  wire [             DEPTH-1:0] table_cov_abort;

  // Covariance estimation, solver and sets
  wire                      cfg_cov_null;
  wire                      cfg_cov_hold;
  wire [`BW_COV_LOAD_W-1:0] cfg_cov_load;
  wire                      cb_adapted;
  wire                      set_discard;
  wire                      set_applied_valid;
  wire                      set_applied_bank;
  wire [     `BW_SET_W-1:0] set_applied_number;
  wire                      set_waiting;
  wire                      event_set_applied;
  wire [          32*5-1:0] framer_cov_counters;
  wire                      set_done;
  wire                      set_done_bank;
  wire                      set_done_host_bank;
  wire [         LANES-1:0] set_done_mask;
  wire                      null_solving;
  wire                      event_fallback;
  wire [               3:0] event_saturated;
  wire [               3:0] cov_open;
  wire [               3:0] cov_complete;
  wire                      cov_event_started;
  wire                      cov_event_completed;
  wire                      cov_event_trained;
  wire                      cov_event_round_dropped;
  wire                      round_ready;
  wire [               3:0] event_clamped;
  wire [               9:0] event_nonpositive;
  wire [               3:0] cov_event_aborted;
  wire [              31:0] cov_written;
  wire                      cov_valid;
  wire                      cov_first;
  wire                      cov_last;
  wire [     `BW_REC_W-1:0] cov_data;
  wire                      round_valid;
  wire                      round_half;
  wire [         LANES-1:0] round_mask;
  wire [`BW_SUBBANDS*`BW_COV_EXP_W-1:0] round_exponent;
  wire                      est_rd_valid;
  wire                      est_rd_half;
  wire [               7:0] est_rd_pair;
  wire [`BW_SUBBANDS*2*`BW_COV_VALUE_W-1:0] est_rd_data;
  wire                      null_cb_valid;
  wire                      null_cb_ready;
  wire                      null_cb_bank;
  wire [`BW_SET_ADDR_W-1:0] null_cb_addr;
  wire                      null_cb_rvalid;
  wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] null_cb_rdata;
  wire                      set_wr_valid;
  wire                      set_wr_bank;
  wire [  `BW_SUBBANDS-1:0] set_wr_enable;
  wire [`BW_SET_ADDR_W-1:0] set_wr_addr;
  wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] set_wr_data;
  wire [               1:0] set_bank_busy;

  // Unit posts to the period table
  wire                 mask_post_valid;
  wire [  TAG_W-1:0]   mask_post_tag;
  wire [  LANES-1:0]   mask_post_lanes;
  wire                 ing_flag_valid;
  wire [  TAG_W-1:0]   ing_flag_tag;
  wire [  LANES-1:0]   ing_flag_dropout;
  wire [  LANES-1:0]   ing_flag_saturation;
  wire                 fft_flag_valid;
  wire [  TAG_W-1:0]   fft_flag_tag;
  wire [  LANES-1:0]   fft_flag_overflow;
  wire                 beam_flag_valid;
  wire [  TAG_W-1:0]   beam_flag_tag;
  wire                 beam_flag_saturation;
  wire                 zc_flag_valid;
  wire [  TAG_W-1:0]   zc_flag_tag;
  wire                 zc_flag_saturation;
  wire                 pdap_class_valid;
  wire [  TAG_W-1:0]   pdap_class_tag;
  wire                 pdap_class_paused;
  wire                 detect_release_valid;
  wire [  TAG_W-1:0]   detect_release_tag;
  wire                 pdap_release_valid;
  wire [  TAG_W-1:0]   pdap_release_tag;
  wire                 dma_release_valid;
  wire [  TAG_W-1:0]   dma_release_tag;

  // Tone hint from excision
  wire                 tone_hint_valid;
  wire [  IDX_W-1:0]   tone_hint_bin;
  wire [  TAG_W-1:0]   tone_hint_tag;

  // Streams
  wire                 frm_valid;
  wire                 frm_sop;
  wire [  TAG_W-1:0]   frm_tag;
  wire [  IDX_W-1:0]   frm_index;

  wire                 ing_valid;
  wire                 ing_sop;
  wire [  TAG_W-1:0]   ing_tag;
  wire [  IDX_W-1:0]   ing_index;
  wire [LDATA_W-1:0]   ing_data;

  wire                 fft_valid;
  wire                 fft_sop;
  wire [  TAG_W-1:0]   fft_tag;
  wire [  IDX_W-1:0]   fft_index;
  wire [LDATA_W-1:0]   fft_data;

  wire                 exc_valid;
  wire                 exc_sop;
  wire [  TAG_W-1:0]   exc_tag;
  wire [  IDX_W-1:0]   exc_index;
  wire [LDATA_W-1:0]   exc_data;

  wire                 bm_valid;
  wire                 bm_sop;
  wire [  TAG_W-1:0]   bm_tag;
  wire [  IDX_W-1:0]   bm_index;
  wire [BDATA_W-1:0]   bm_data;

  wire                 zc_valid;
  wire                 zc_sop;
  wire [  TAG_W-1:0]   zc_tag;
  wire [  IDX_W-1:0]   zc_index;
  wire [BDATA_W-1:0]   zc_data;

  wire                 win_valid;
  wire                 win_sop;
  wire [  TAG_W-1:0]   win_tag;
  wire [ WIDX_W-1:0]   win_index;
  wire [BDATA_W-1:0]   win_data;
  wire                 win_done_valid;
  wire [  TAG_W-1:0]   win_done_tag;
  wire                 win_done_complete;

  wire                 pwr_valid;
  wire                 pwr_sop;
  wire [  TAG_W-1:0]   pwr_tag;
  wire [ WIDX_W-1:0]   pwr_index;
  wire [PDATA_W-1:0]   pwr_data;
  wire                 pwr_done_valid;
  wire [  TAG_W-1:0]   pwr_done_tag;
  wire                 pwr_done_complete;

  // Record channels into bw_dma
  wire                 path_valid;
  wire [`BW_REC_W-1:0] path_data;
  wire                 drain_valid;
  wire                 drain_ready;
  wire                 drain_first;
  wire                 drain_last;
  wire [`BW_REC_W-1:0] drain_data;
  wire                 coh_valid;
  wire                 coh_ready;
  wire                 coh_first;
  wire                 coh_last;
  wire [`BW_REC_W-1:0] coh_data;

  // Registers, shadowing, counters and interrupt
  bw_csr #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_csr (
      .clk                     (clk),
      .rst                     (rst_csr),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (s_axil_awprot),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (s_axil_arprot),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .irq                     (irq),
      .cfg_enable              (cfg_enable),
      .cfg_log2n               (cfg_log2n),
      .cfg_tolerance           (cfg_tolerance),
      .cfg_period              (cfg_period),
      .cfg_sched               (cfg_sched),
      .cfg_sched_len           (cfg_sched_len),
      .cfg_commit_apply        (cfg_commit_apply),
      .cfg_commit_break        (cfg_commit_break),
      .cfg_dc_shift            (cfg_dc_shift),
      .cfg_sat_limit           (cfg_sat_limit),
      .cfg_drop_limit          (cfg_drop_limit),
      .cfg_var_floor           (cfg_var_floor),
      .cfg_tone_enable         (cfg_tone_enable),
      .cfg_tone_gain           (cfg_tone_gain),
      .cfg_tone_release_level  (cfg_tone_release_level),
      .cfg_tone_release_periods(cfg_tone_release_periods),
      .cfg_epoch_len           (cfg_epoch_len),
      .cfg_coh_lock_threshold  (cfg_coh_lock_threshold),
      .cfg_coh_lock_count      (cfg_coh_lock_count),
      .cmd_epoch_end           (cmd_epoch_end),
      .cmd_unmask              (cmd_unmask),
      .cfg_ring_base           (cfg_ring_base),
      .cfg_ring_size           (cfg_ring_size),
      .cfg_ring_read           (cfg_ring_read),
      .cmd_ring_restart        (cmd_ring_restart),
      .period_open             (period_open),
      .framer_locked           (framer_locked),
      .table_empty             (table_empty),
      .framer_counters         (framer_counters),
      .event_slip              (event_slip),
      .event_cancel            (event_cancel),
      .event_table_full        (event_table_full),
      .lane_mask               (lane_mask),
      .lane_power              (lane_power),
      .lane_variance           (lane_variance),
      .lane_sat_count          (lane_sat_count),
      .lane_drop_count         (lane_drop_count),
      .event_lane_masked       (event_lane_masked),
      .tone_state              (tone_state),
      .tone_freq               (tone_freq),
      .excise_stat_valid       (excise_stat_valid),
      .excise_stat_zeroed      (excise_stat_zeroed),
      .excise_stat_over        (excise_stat_over),
      .beam_bank_busy          (beam_bank_busy),
      .cb_valid                (cb_valid),
      .cb_ready                (cb_ready),
      .cb_write                (cb_write),
      .cb_bank                 (cb_bank),
      .cb_adapted              (cb_adapted),
      .cb_addr                 (cb_addr),
      .cb_wdata                (cb_wdata),
      .cb_rsp_valid            (cb_rsp_valid),
      .cb_rsp_rdata            (cb_rsp_rdata),
      .cb_rsp_error            (cb_rsp_error),
      .event_ifft_saturation   (event_ifft_saturation),
      .detect_floor            (detect_floor),
      .detect_path_count       (detect_path_count),
      .pdap_epoch_count        (pdap_epoch_count),
      .pdap_draining           (pdap_draining),
      .pdap_saturation_count   (pdap_saturation_count),
      .event_epoch_drained     (event_epoch_drained),
      .ring_write              (ring_write),
      .ring_admit              (ring_admit),
      .ring_drops              (ring_drops),
      .ring_stopped            (ring_stopped),
      .event_dma_error         (event_dma_error),
      .dma_error_channel       (dma_error_channel),
      .dma_error_resp          (dma_error_resp),
      .dma_error_addr          (dma_error_addr),
      .coh_frequency           (coh_frequency),
      .coh_phase               (coh_phase),
      .coh_error               (coh_error),
      .coh_locked              (coh_locked),
      .event_coh_unlock        (event_coh_unlock),
      .coh_blocks              (coh_blocks),
      .coh_observed            (coh_observed),
      .coh_skipped             (coh_skipped),
      .coh_aborted             (coh_aborted),
      .coh_written             (coh_written),
      .cfg_cov_null            (cfg_cov_null),
      .cfg_cov_hold            (cfg_cov_hold),
      .cfg_cov_load            (cfg_cov_load),
      .set_applied_number      (set_applied_number),
      .set_waiting             (set_waiting),
      .event_set_applied       (event_set_applied),
      .framer_cov_counters     (framer_cov_counters),
      .null_solving            (null_solving),
      .event_fallback          (event_fallback),
      .event_saturated         (event_saturated),
      .set_done                (set_done),
      .set_discard             (set_discard),
      .cov_open                (cov_open),
      .cov_complete            (cov_complete),
      .cov_event_started       (cov_event_started),
      .cov_event_completed     (cov_event_completed),
      .cov_event_trained       (cov_event_trained),
      .cov_event_round_dropped (cov_event_round_dropped),
      .event_clamped           (event_clamped),
      .event_nonpositive       (event_nonpositive),
      .cov_event_aborted       (cov_event_aborted),
      .cov_written             (cov_written)
  );

  // Period counting, trigger tolerance and the period table
  bw_framer #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_framer (
      .clk                  (clk),
      .rst                  (rst_framer),
      .trigger              (trigger),
      .trigger_timestamp    (trigger_timestamp),
      .cfg_enable           (cfg_enable),
      .cfg_log2n            (cfg_log2n),
      .cfg_tolerance        (cfg_tolerance),
      .cfg_period           (cfg_period),
      .cfg_sched            (cfg_sched),
      .cfg_sched_len        (cfg_sched_len),
      .cfg_commit_apply     (cfg_commit_apply),
      .cfg_commit_break     (cfg_commit_break),
      .period_open          (period_open),
      .locked               (framer_locked),
      .table_empty          (table_empty),
      .counters             (framer_counters),
      .event_slip           (event_slip),
      .event_cancel         (event_cancel),
      .event_table_full     (event_table_full),
      .m_valid              (frm_valid),
      .m_sop                (frm_sop),
      .m_tag                (frm_tag),
      .m_index              (frm_index),
      .table_open           (table_open),
      .table_cfg            (table_cfg),
      .table_mask           (table_mask),
      .table_timestamp      (table_timestamp),
      .table_period         (table_period),
      .table_invalid        (table_invalid),
      .table_paused         (table_paused),
      .table_break          (table_break),
      .mask_post_valid      (mask_post_valid),
      .mask_post_tag        (mask_post_tag),
      .mask_post_lanes      (mask_post_lanes),
      .ing_flag_valid       (ing_flag_valid),
      .ing_flag_tag         (ing_flag_tag),
      .ing_flag_dropout     (ing_flag_dropout),
      .ing_flag_saturation  (ing_flag_saturation),
      .fft_flag_valid       (fft_flag_valid),
      .fft_flag_tag         (fft_flag_tag),
      .fft_flag_overflow    (fft_flag_overflow),
      .beam_flag_valid      (beam_flag_valid),
      .beam_flag_tag        (beam_flag_tag),
      .beam_flag_saturation (beam_flag_saturation),
      .zc_flag_valid        (zc_flag_valid),
      .zc_flag_tag          (zc_flag_tag),
      .zc_flag_saturation   (zc_flag_saturation),
      .win_done_valid       (win_done_valid),
      .win_done_tag         (win_done_tag),
      .win_done_complete    (win_done_complete),
      .pdap_class_valid     (pdap_class_valid),
      .pdap_class_tag       (pdap_class_tag),
      .pdap_class_paused    (pdap_class_paused),
      .detect_release_valid (detect_release_valid),
      .detect_release_tag   (detect_release_tag),
      .pdap_release_valid   (pdap_release_valid),
      .pdap_release_tag     (pdap_release_tag),
      .dma_release_valid    (dma_release_valid),
      .dma_release_tag      (dma_release_tag),
      .cfg_cov_hold         (cfg_cov_hold),
      .set_done             (set_done),
      .set_done_bank        (set_done_bank),
      .set_done_host_bank   (set_done_host_bank),
      .set_done_mask        (set_done_mask),
      .set_discard          (set_discard),
      .set_applied_valid    (set_applied_valid),
      .set_applied_bank     (set_applied_bank),
      .set_applied_number   (set_applied_number),
      .set_waiting          (set_waiting),
      .table_set            (table_set),
      .table_set_bank       (table_set_bank),
      .table_set_ready      (table_set_ready),
      .table_element_fault  (table_element_fault),
      .table_cov_abort      (table_cov_abort),
      .event_set_applied    (event_set_applied),
      .cov_counters         (framer_cov_counters)
  );

  // Lane conditioning, statistics, health and tone cancelling
  bw_ingress #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_ingress (
      .clk                     (clk),
      .rst                     (rst_ingress),
      .s_lane_tvalid           (s_lane_tvalid),
      .s_lane_tdata            (s_lane_tdata),
      .s_valid                 (frm_valid),
      .s_sop                   (frm_sop),
      .s_tag                   (frm_tag),
      .s_index                 (frm_index),
      .m_valid                 (ing_valid),
      .m_sop                   (ing_sop),
      .m_tag                   (ing_tag),
      .m_index                 (ing_index),
      .m_data                  (ing_data),
      .cfg_log2n               (cfg_log2n),
      .cfg_dc_shift            (cfg_dc_shift),
      .cfg_sat_limit           (cfg_sat_limit),
      .cfg_drop_limit          (cfg_drop_limit),
      .cfg_var_floor           (cfg_var_floor),
      .cfg_tone_enable         (cfg_tone_enable),
      .cfg_tone_gain           (cfg_tone_gain),
      .cfg_tone_release_level  (cfg_tone_release_level),
      .cfg_tone_release_periods(cfg_tone_release_periods),
      .cmd_unmask              (cmd_unmask),
      .table_mask              (table_mask),
      .mask_post_valid         (mask_post_valid),
      .mask_post_tag           (mask_post_tag),
      .mask_post_lanes         (mask_post_lanes),
      .flag_valid              (ing_flag_valid),
      .flag_tag                (ing_flag_tag),
      .flag_dropout            (ing_flag_dropout),
      .flag_saturation         (ing_flag_saturation),
      .tone_hint_valid         (tone_hint_valid),
      .tone_hint_bin           (tone_hint_bin),
      .tone_hint_tag           (tone_hint_tag),
      .fft_flag_valid          (fft_flag_valid),
      .fft_flag_tag            (fft_flag_tag),
      .fft_flag_overflow       (fft_flag_overflow),
      .lane_mask               (lane_mask),
      .lane_power              (lane_power),
      .lane_variance           (lane_variance),
      .lane_sat_count          (lane_sat_count),
      .lane_drop_count         (lane_drop_count),
      .event_lane_masked       (event_lane_masked),
      .tone_state              (tone_state),
      .tone_freq               (tone_freq)
  );

  // Forward transforms
  bw_fft #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_fft (
      .clk          (clk),
      .rst          (rst_fft),
      .cfg_log2n    (cfg_log2n),
      .table_cfg    (table_cfg),
      .s_valid      (ing_valid),
      .s_sop        (ing_sop),
      .s_tag        (ing_tag),
      .s_index      (ing_index),
      .s_data       (ing_data),
      .m_valid      (fft_valid),
      .m_sop        (fft_sop),
      .m_tag        (fft_tag),
      .m_index      (fft_index),
      .m_data       (fft_data),
      .flag_valid   (fft_flag_valid),
      .flag_tag     (fft_flag_tag),
      .flag_overflow(fft_flag_overflow)
  );

  // Narrowband excision
  bw_excise #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_excise (
      .clk              (clk),
      .rst              (rst_excise),
      .cfg_log2n        (cfg_log2n),
      .table_cfg        (table_cfg),
      .table_mask       (table_mask),
      .s_valid          (fft_valid),
      .s_sop            (fft_sop),
      .s_tag            (fft_tag),
      .s_index          (fft_index),
      .s_data           (fft_data),
      .m_valid          (exc_valid),
      .m_sop            (exc_sop),
      .m_tag            (exc_tag),
      .m_index          (exc_index),
      .m_data           (exc_data),
      .tone_hint_valid  (tone_hint_valid),
      .tone_hint_bin    (tone_hint_bin),
      .tone_hint_tag    (tone_hint_tag),
      .stat_valid       (excise_stat_valid),
      .stat_zeroed      (excise_stat_zeroed),
      .stat_over        (excise_stat_over)
  );

  // Beamforming
  bw_beam #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_beam (
      .clk            (clk),
      .rst            (rst_beam),
      .cfg_log2n      (cfg_log2n),
      .cfg_bank       (cfg_period[`BW_CFG_BEAM_BANK]),
      .table_open     (table_open),
      .table_cfg        (table_cfg),
      .table_mask       (table_mask),
      .table_set        (table_set),
      .table_set_bank   (table_set_bank),
      .table_set_ready  (table_set_ready),
      .s_valid        (exc_valid),
      .s_sop          (exc_sop),
      .s_tag          (exc_tag),
      .s_index        (exc_index),
      .s_data         (exc_data),
      .m_valid        (bm_valid),
      .m_sop          (bm_sop),
      .m_tag          (bm_tag),
      .m_index        (bm_index),
      .m_data         (bm_data),
      .flag_valid     (beam_flag_valid),
      .flag_tag       (beam_flag_tag),
      .flag_saturation(beam_flag_saturation),
      .bank_busy      (beam_bank_busy),
      .cb_valid       (cb_valid),
      .cb_ready       (cb_ready),
      .cb_write       (cb_write),
      .cb_bank        (cb_bank),
      .cb_adapted       (cb_adapted),
      .cb_addr        (cb_addr),
      .cb_wdata       (cb_wdata),
      .cb_rsp_valid   (cb_rsp_valid),
      .cb_rsp_rdata   (cb_rsp_rdata),
      .cb_rsp_error   (cb_rsp_error),
      .set_applied_valid(set_applied_valid),
      .set_applied_bank (set_applied_bank),
      .set_wr_valid     (set_wr_valid),
      .set_wr_bank      (set_wr_bank),
      .set_wr_enable    (set_wr_enable),
      .set_wr_addr      (set_wr_addr),
      .set_wr_data      (set_wr_data),
      .set_bank_busy    (set_bank_busy),
      .null_cb_valid    (null_cb_valid),
      .null_cb_ready    (null_cb_ready),
      .null_cb_bank     (null_cb_bank),
      .null_cb_addr     (null_cb_addr),
      .null_cb_rvalid   (null_cb_rvalid),
      .null_cb_rdata    (null_cb_rdata)
  );

  // Covariance of the excised element bins
  bw_cov #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_cov (
      .clk                (clk),
      .rst                (rst_cov),
      .cfg_log2n          (cfg_log2n),
      .table_cfg          (table_cfg),
      .table_mask         (table_mask),
      .table_timestamp    (table_timestamp),
      .table_period       (table_period),
      .table_element_fault(table_element_fault),
      .table_cov_abort    (table_cov_abort),
      .s_valid            (exc_valid),
      .s_sop              (exc_sop),
      .s_tag              (exc_tag),
      .s_index            (exc_index),
      .s_data             (exc_data),
      .m_cov_valid        (cov_valid),
      .m_cov_first        (cov_first),
      .m_cov_last         (cov_last),
      .m_cov_data         (cov_data),
      .round_valid        (round_valid),
      .round_half         (round_half),
      .round_mask         (round_mask),
      .round_exponent     (round_exponent),
      .round_ready        (round_ready),
      .est_rd_valid       (est_rd_valid),
      .est_rd_half        (est_rd_half),
      .est_rd_pair        (est_rd_pair),
      .est_rd_data        (est_rd_data),
      .event_started      (cov_event_started),
      .event_completed    (cov_event_completed),
      .event_trained      (cov_event_trained),
      .event_round_dropped(cov_event_round_dropped),
      .event_aborted      (cov_event_aborted),
      .status_open        (cov_open),
      .status_complete    (cov_complete)
  );

  // Adapted weights from each round of estimates
  bw_null #(
      .LANES(LANES)
  ) u_null (
      .clk               (clk),
      .rst               (rst_null),
      .cfg_null          (cfg_cov_null),
      .cfg_load          (cfg_cov_load),
      .cfg_bank          (cfg_period[`BW_CFG_BEAM_BANK]),
      .round_ready       (round_ready),
      .round_valid       (round_valid),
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
      .status_solving    (null_solving)
  );

  // Zadoff-Chu reference multiply. Its reference runs from the sideband at
  // the excision input, which leads the beams by the latencies of excision
  // and beamforming. The unit's checker asserts the lead.
  bw_zc #(
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX),
      .LEAD     (EXCISE_LATENCY + BEAM_LATENCY)
  ) u_zc (
      .clk            (clk),
      .rst            (rst_zc),
      .cfg_log2n      (cfg_log2n),
      .table_cfg      (table_cfg),
      .lead_valid     (fft_valid),
      .lead_sop       (fft_sop),
      .lead_tag       (fft_tag),
      .lead_index     (fft_index),
      .s_valid        (bm_valid),
      .s_sop          (bm_sop),
      .s_tag          (bm_tag),
      .s_index        (bm_index),
      .s_data         (bm_data),
      .m_valid        (zc_valid),
      .m_sop          (zc_sop),
      .m_tag          (zc_tag),
      .m_index        (zc_index),
      .m_data         (zc_data),
      .flag_valid     (zc_flag_valid),
      .flag_tag       (zc_flag_tag),
      .flag_saturation(zc_flag_saturation)
  );

  // Inverse transforms and delay window
  bw_ifft #(
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_ifft (
      .clk              (clk),
      .rst              (rst_ifft),
      .cfg_log2n        (cfg_log2n),
      .table_cfg        (table_cfg),
      .s_valid          (zc_valid),
      .s_sop            (zc_sop),
      .s_tag            (zc_tag),
      .s_index          (zc_index),
      .s_data           (zc_data),
      .m_valid          (win_valid),
      .m_sop            (win_sop),
      .m_tag            (win_tag),
      .m_index          (win_index),
      .m_data           (win_data),
      .done_valid       (win_done_valid),
      .done_tag         (win_done_tag),
      .done_complete    (win_done_complete),
      .event_saturation (event_ifft_saturation)
  );

  // Noise floor, peaks and path records
  bw_detect #(
      .SLOTS(SLOTS)
  ) u_detect (
      .clk              (clk),
      .rst              (rst_detect),
      .table_cfg        (table_cfg),
      .table_timestamp  (table_timestamp),
      .table_period     (table_period),
      .table_invalid    (table_invalid),
      .table_paused     (table_paused),
      .table_set        (table_set),
      .s_valid          (win_valid),
      .s_sop            (win_sop),
      .s_tag            (win_tag),
      .s_index          (win_index),
      .s_data           (win_data),
      .s_done_valid     (win_done_valid),
      .s_done_tag       (win_done_tag),
      .s_done_complete  (win_done_complete),
      .m_pwr_valid      (pwr_valid),
      .m_pwr_sop        (pwr_sop),
      .m_pwr_tag        (pwr_tag),
      .m_pwr_index      (pwr_index),
      .m_pwr_data       (pwr_data),
      .m_pwr_done_valid (pwr_done_valid),
      .m_pwr_done_tag   (pwr_done_tag),
      .m_pwr_done_complete(pwr_done_complete),
      .path_valid       (path_valid),
      .path_data        (path_data),
      .release_valid    (detect_release_valid),
      .release_tag      (detect_release_tag),
      .floor            (detect_floor),
      .path_count       (detect_path_count)
  );

  // Power-delay-angle profile accumulation and drain
  bw_pdap #(
      .SLOTS(SLOTS)
  ) u_pdap (
      .clk              (clk),
      .rst              (rst_pdap),
      .cfg_epoch_len    (cfg_epoch_len),
      .cmd_epoch_end    (cmd_epoch_end),
      .table_cfg        (table_cfg),
      .table_timestamp  (table_timestamp),
      .table_period     (table_period),
      .table_invalid    (table_invalid),
      .s_valid          (pwr_valid),
      .s_sop            (pwr_sop),
      .s_tag            (pwr_tag),
      .s_index          (pwr_index),
      .s_data           (pwr_data),
      .s_done_valid     (pwr_done_valid),
      .s_done_tag       (pwr_done_tag),
      .s_done_complete  (pwr_done_complete),
      .class_valid      (pdap_class_valid),
      .class_tag        (pdap_class_tag),
      .class_paused     (pdap_class_paused),
      .release_valid    (pdap_release_valid),
      .release_tag      (pdap_release_tag),
      .m_drain_valid    (drain_valid),
      .m_drain_ready    (drain_ready),
      .m_drain_first    (drain_first),
      .m_drain_last     (drain_last),
      .m_drain_data     (drain_data),
      .epoch_count      (pdap_epoch_count),
      .draining         (pdap_draining),
      .saturation_count (pdap_saturation_count),
      .event_drained    (event_epoch_drained)
  );

  // Coherent averaging and carrier-offset tracking
  bw_coherent #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_coherent (
      .clk               (clk),
      .rst               (rst_coherent),
      .table_cfg         (table_cfg),
      .table_mask        (table_mask),
      .table_timestamp   (table_timestamp),
      .table_period      (table_period),
      .table_invalid     (table_invalid),
      .table_break       (table_break),
      .s_valid           (win_valid),
      .s_sop             (win_sop),
      .s_tag             (win_tag),
      .s_index           (win_index),
      .s_data            (win_data),
      .cfg_lock_threshold(cfg_coh_lock_threshold),
      .cfg_lock_count    (cfg_coh_lock_count),
      .m_coh_valid       (coh_valid),
      .m_coh_ready       (coh_ready),
      .m_coh_first       (coh_first),
      .m_coh_last        (coh_last),
      .m_coh_data        (coh_data),
      .tracker_phase     (coh_phase),
      .tracker_frequency (coh_frequency),
      .tracker_error     (coh_error),
      .tracker_locked    (coh_locked),
      .event_unlock      (event_coh_unlock),
      .count_blocks      (coh_blocks),
      .count_observed    (coh_observed),
      .count_skipped     (coh_skipped),
      .count_aborted     (coh_aborted)
  );

  // Record writer
  bw_dma #(
      .SLOTS(SLOTS)
  ) u_dma (
      .clk              (clk),
      .rst              (rst_dma),
      .cfg_ring_base    (cfg_ring_base),
      .cfg_ring_size    (cfg_ring_size),
      .cfg_ring_read    (cfg_ring_read),
      .cmd_ring_restart (cmd_ring_restart),
      .table_cfg        (table_cfg),
      .table_timestamp  (table_timestamp),
      .table_period     (table_period),
      .table_set        (table_set),
      .table_invalid    (table_invalid),
      .table_paused     (table_paused),
      .s_path_valid     (path_valid),
      .s_path_data      (path_data),
      .s_drain_valid    (drain_valid),
      .s_drain_ready    (drain_ready),
      .s_drain_first    (drain_first),
      .s_drain_last     (drain_last),
      .s_drain_data     (drain_data),
      .s_coh_valid      (coh_valid),
      .s_coh_ready      (coh_ready),
      .s_coh_first      (coh_first),
      .s_coh_last       (coh_last),
      .s_coh_data       (coh_data),
      .s_cov_valid      (cov_valid),
      .s_cov_first      (cov_first),
      .s_cov_last       (cov_last),
      .s_cov_data       (cov_data),
      .s_win_valid      (win_valid),
      .s_win_sop        (win_sop),
      .s_win_tag        (win_tag),
      .s_win_index      (win_index),
      .s_win_data       (win_data),
      .s_win_done_valid (win_done_valid),
      .s_win_done_tag   (win_done_tag),
      .s_win_done_complete(win_done_complete),
      .release_valid    (dma_release_valid),
      .release_tag      (dma_release_tag),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .ring_write       (ring_write),
      .ring_admit       (ring_admit),
      .ring_drops       (ring_drops),
      .ring_stopped     (ring_stopped),
      .coh_written      (coh_written),
      .cov_written      (cov_written),
      .event_error      (event_dma_error),
      .error_channel    (dma_error_channel),
      .error_resp       (dma_error_resp),
      .error_addr       (dma_error_addr)
  );

endmodule
