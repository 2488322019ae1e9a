// Control and status registers

`include "bw_defs.vh"

module bw_csr #(
    parameter LANES     = 16,
    parameter SLOTS     = 16,
    parameter LOG2N_MAX = 12
) (
    input  wire                                               clk,
    input  wire                                               rst,
    input  wire                                               s_axil_awvalid,
    output wire                                               s_axil_awready,
    input  wire [                                       15:0] s_axil_awaddr,
    input  wire [                                        2:0] s_axil_awprot,
    input  wire                                               s_axil_wvalid,
    output wire                                               s_axil_wready,
    input  wire [                                       31:0] s_axil_wdata,
    input  wire [                                        3:0] s_axil_wstrb,
    output wire                                               s_axil_bvalid,
    input  wire                                               s_axil_bready,
    output wire [                                        1:0] s_axil_bresp,
    input  wire                                               s_axil_arvalid,
    output wire                                               s_axil_arready,
    input  wire [                                       15:0] s_axil_araddr,
    input  wire [                                        2:0] s_axil_arprot,
    output wire                                               s_axil_rvalid,
    input  wire                                               s_axil_rready,
    output wire [                                       31:0] s_axil_rdata,
    output wire [                                        1:0] s_axil_rresp,
    output wire                                               irq,
    output wire                                               cfg_enable,
    output wire [                            `BW_LOG2N_W-1:0] cfg_log2n,
    output wire [                                        7:0] cfg_tolerance,
    output wire [                              `BW_CFG_W-1:0] cfg_period,
    output wire [`BW_SCHED_STEPS*SLOTS*`BW_SWEEP_ENTRY_W-1:0] cfg_sched,
    output wire [                                        2:0] cfg_sched_len,
    output wire                                               cfg_commit_apply,
    output wire                                               cfg_commit_break,
    output wire [                                        3:0] cfg_dc_shift,
    output wire [                                       15:0] cfg_sat_limit,
    output wire [                                       15:0] cfg_drop_limit,
    output wire [                                       31:0] cfg_var_floor,
    output wire                                               cfg_tone_enable,
    output wire [                                        3:0] cfg_tone_gain,
    output wire [                                       31:0] cfg_tone_release_level,
    output wire [                                        3:0] cfg_tone_release_periods,
    output wire [                                       15:0] cfg_epoch_len,
    output wire [                                       15:0] cfg_coh_lock_threshold,
    output wire [                                        7:0] cfg_coh_lock_count,
    output wire                                               cmd_epoch_end,
    output wire [                                  LANES-1:0] cmd_unmask,
    output wire [                    `BW_DMA_CHANNELS*64-1:0] cfg_ring_base,
    output wire [                    `BW_DMA_CHANNELS*32-1:0] cfg_ring_size,
    output wire [                    `BW_DMA_CHANNELS*32-1:0] cfg_ring_read,
    output wire [                       `BW_DMA_CHANNELS-1:0] cmd_ring_restart,
    input  wire                                               period_open,
    input  wire                                               framer_locked,
    input  wire                                               table_empty,
    input  wire [                                   32*8-1:0] framer_counters,
    input  wire                                               event_slip,
    input  wire                                               event_cancel,
    input  wire                                               event_table_full,
    input  wire [                                  LANES-1:0] lane_mask,
    input  wire [                               LANES*32-1:0] lane_power,
    input  wire [                               LANES*32-1:0] lane_variance,
    input  wire [                               LANES*16-1:0] lane_sat_count,
    input  wire [                               LANES*16-1:0] lane_drop_count,
    input  wire                                               event_lane_masked,
    input  wire [                                        1:0] tone_state,
    input  wire [                                       31:0] tone_freq,
    input  wire                                               excise_stat_valid,
    input  wire [                                        4:0] excise_stat_zeroed,
    input  wire [                            `BW_INDEX_W-1:0] excise_stat_over,
    input  wire [                                        1:0] beam_bank_busy,
    output wire                                               cb_valid,
    input  wire                                               cb_ready,
    output wire                                               cb_write,
    output wire                                               cb_bank,
    output wire                                               cb_adapted,
    output wire [                                       12:0] cb_addr,
    output wire [                                       31:0] cb_wdata,
    input  wire                                               cb_rsp_valid,
    input  wire [                                       31:0] cb_rsp_rdata,
    input  wire                                               cb_rsp_error,
    input  wire                                               event_ifft_saturation,
    input  wire [                               SLOTS*32-1:0] detect_floor,
    input  wire [                                       31:0] detect_path_count,
    input  wire [                                       31:0] pdap_epoch_count,
    input  wire                                               pdap_draining,
    input  wire [                                       31:0] pdap_saturation_count,
    input  wire                                               event_epoch_drained,
    input  wire [                    `BW_DMA_CHANNELS*32-1:0] ring_write,
    input  wire [                    `BW_DMA_CHANNELS*32-1:0] ring_admit,
    input  wire [                    `BW_DMA_CHANNELS*32-1:0] ring_drops,
    input  wire [                       `BW_DMA_CHANNELS-1:0] ring_stopped,
    input  wire                                               event_dma_error,
    input  wire [                                        2:0] dma_error_channel,
    input  wire [                                        1:0] dma_error_resp,
    input  wire [                                       63:0] dma_error_addr,
    input  wire [                                       31:0] coh_frequency,
    input  wire [                                       31:0] coh_phase,
    input  wire [                                       15:0] coh_error,
    input  wire                                               coh_locked,
    input  wire                                               event_coh_unlock,
    input  wire [                                       31:0] coh_blocks,
    input  wire [                                       31:0] coh_observed,
    input  wire [                                       31:0] coh_skipped,
    input  wire [                                       31:0] coh_aborted,
    input  wire [                                       31:0] coh_written,
    output wire                                               cfg_cov_null,
    output wire                                               cfg_cov_hold,
    output wire [                         `BW_COV_LOAD_W-1:0] cfg_cov_load,
    input  wire [                              `BW_SET_W-1:0] set_applied_number,
    input  wire                                               set_waiting,
    input  wire                                               event_set_applied,
    input  wire [                                   32*5-1:0] framer_cov_counters,
    input  wire                                               null_solving,
    input  wire                                               event_fallback,
    input  wire [                                        3:0] event_saturated,
    input  wire                                               set_done,
    input  wire                                               set_discard,
    input  wire [                                        3:0] cov_open,
    input  wire [                                        3:0] cov_complete,
    input  wire                                               cov_event_started,
    input  wire                                               cov_event_completed,
    input  wire                                               cov_event_trained,
    input  wire                                               cov_event_round_dropped,
    input  wire [                                        3:0] event_clamped,
    input  wire [                                        9:0] event_nonpositive,
    input  wire [                                        3:0] cov_event_aborted,
    input  wire [                                       31:0] cov_written
);


  // Field widths and positions of the register map
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam STEPS = `BW_SCHED_STEPS;
  localparam SCHED_W = STEPS * SLOTS * ENTRY_W;
  localparam IRQ_W = 13;

  // Shadowed fields, widths and positions
  `include "bw_csr_fields.vh"

  localparam SHADOW_W = F_SCHED + SCHED_W;

  // Register access port of the front end
  wire                   reg_write;
  wire [           13:0] reg_write_word;
  wire [           31:0] reg_write_data;
  wire [            3:0] reg_write_strb;
  wire                   reg_write_error;
  wire [           13:0] reg_read_word;
  wire [           31:0] reg_read_data;
  wire                   reg_read_error;

  // Register file state
  wire [   SHADOW_W-1:0] shadow;
  wire [   SHADOW_W-1:0] active;
  wire [           31:0] recip_active;
  wire [           31:0] recip_value;
  wire                   recip_ready;
  wire                   enable;
  wire [`BW_LOG2N_W-1:0] log2n;
  wire                   host_bank;
  wire                   host_adapted;
  wire [      IRQ_W-1:0] irq_enable;
  wire                   commit_pending;
  wire                   apply;
  wire                   window_ok;

  // Interrupt state
  wire [      IRQ_W-1:0] irq_status;
  wire [            4:0] excise_zeroed;
  wire [`BW_INDEX_W-1:0] excise_over;
  wire [           31:0] fallback_count;
  wire [           31:0] saturated_count;
  wire [       32*4-1:0] cov_counts;
  wire [           31:0] round_drop_count;
  wire [           31:0] clamped_count;
  wire [           31:0] nonpositive_count;

  // Front end
  wire                   window_open = host_bank != active[F_BEAM_BANK];

  bw_csr_axil u_axil (
      .clk            (clk),
      .rst            (rst),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .reg_write      (reg_write),
      .reg_write_word (reg_write_word),
      .reg_write_data (reg_write_data),
      .reg_write_strb (reg_write_strb),
      .reg_write_error(reg_write_error),
      .reg_read_word  (reg_read_word),
      .reg_read_data  (reg_read_data),
      .reg_read_error (reg_read_error),
      .host_bank      (host_bank),
      .window_open    (window_open),
      .window_adapted (host_adapted),
      .cb_valid       (cb_valid),
      .cb_ready       (cb_ready),
      .cb_write       (cb_write),
      .cb_bank        (cb_bank),
      .cb_adapted     (cb_adapted),
      .cb_addr        (cb_addr),
      .cb_wdata       (cb_wdata),
      .cb_rsp_valid   (cb_rsp_valid),
      .cb_rsp_rdata   (cb_rsp_rdata),
      .cb_rsp_error   (cb_rsp_error)
  );

  // Shadow, applied and direct registers
  bw_csr_regs #(
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX),
      .SHADOW_W (SHADOW_W)
  ) u_regs (
      .clk            (clk),
      .rst            (rst),
      .reg_write      (reg_write),
      .reg_write_word (reg_write_word),
      .reg_write_data (reg_write_data),
      .reg_write_strb (reg_write_strb),
      .reg_write_error(reg_write_error),
      .period_open    (period_open),
      .table_empty    (table_empty),
      .shadow         (shadow),
      .active         (active),
      .recip_active   (recip_active),
      .recip_value    (recip_value),
      .recip_ready    (recip_ready),
      .enable         (enable),
      .enable_out     (cfg_enable),
      .log2n          (log2n),
      .log2n_out      (cfg_log2n),
      .host_bank      (host_bank),
      .host_adapted   (host_adapted),
      .irq_enable     (irq_enable),
      .commit_pending (commit_pending),
      .commit_apply   (cfg_commit_apply),
      .commit_break   (cfg_commit_break),
      .apply          (apply),
      .window_ok      (window_ok),
      .ring_base      (cfg_ring_base),
      .ring_size      (cfg_ring_size),
      .ring_read      (cfg_ring_read)
  );

  // Interrupts and command pulses
  bw_csr_events #(
      .LANES(LANES)
  ) u_events (
      .clk                  (clk),
      .rst                  (rst),
      .reg_write            (reg_write),
      .reg_write_word       (reg_write_word),
      .reg_write_data       (reg_write_data),
      .reg_write_strb       (reg_write_strb),
      .apply                (apply),
      .window_ok            (window_ok),
      .irq_enable           (irq_enable),
      .event_slip           (event_slip),
      .event_cancel         (event_cancel),
      .event_table_full     (event_table_full),
      .event_lane_masked    (event_lane_masked),
      .event_ifft_saturation(event_ifft_saturation),
      .event_epoch_drained  (event_epoch_drained),
      .event_dma_error      (event_dma_error),
      .event_coh_unlock     (event_coh_unlock),
      .event_set_applied    (event_set_applied),
      .event_fallback       (event_fallback),
      .event_saturated      (event_saturated),
      .event_clamped        (event_clamped),
      .event_nonpositive    (event_nonpositive),
      .set_done             (set_done),
      .set_discard          (set_discard),
      .cov_event_started    (cov_event_started),
      .cov_event_completed  (cov_event_completed),
      .cov_event_trained    (cov_event_trained),
      .cov_event_aborted    (cov_event_aborted),
      .cov_event_dropped    (cov_event_round_dropped),
      .excise_stat_valid    (excise_stat_valid),
      .excise_stat_zeroed   (excise_stat_zeroed),
      .excise_stat_over     (excise_stat_over),
      .irq_status           (irq_status),
      .fallback_count       (fallback_count),
      .saturated_count      (saturated_count),
      .cov_counts           (cov_counts),
      .round_drop_count     (round_drop_count),
      .clamped_count        (clamped_count),
      .nonpositive_count    (nonpositive_count),
      .excise_zeroed        (excise_zeroed),
      .excise_over          (excise_over),
      .irq                  (irq),
      .cmd_epoch_end        (cmd_epoch_end),
      .cmd_ring_restart     (cmd_ring_restart),
      .cmd_unmask           (cmd_unmask)
  );

  // Read data
  bw_csr_read #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX),
      .SHADOW_W (SHADOW_W)
  ) u_read (
      .reg_read_word        (reg_read_word),
      .reg_read_data        (reg_read_data),
      .reg_read_error       (reg_read_error),
      .shadow               (shadow),
      .enable               (enable),
      .log2n                (log2n),
      .commit_pending       (commit_pending),
      .host_bank            (host_bank),
      .host_adapted         (host_adapted),
      .recip_value          (recip_value),
      .recip_ready          (recip_ready),
      .irq_status           (irq_status),
      .irq_enable           (irq_enable),
      .excise_zeroed        (excise_zeroed),
      .excise_over          (excise_over),
      .ring_base            (cfg_ring_base),
      .ring_size            (cfg_ring_size),
      .ring_read            (cfg_ring_read),
      .framer_locked        (framer_locked),
      .table_empty          (table_empty),
      .framer_counters      (framer_counters),
      .lane_mask            (lane_mask),
      .lane_power           (lane_power),
      .lane_variance        (lane_variance),
      .lane_sat_count       (lane_sat_count),
      .lane_drop_count      (lane_drop_count),
      .tone_state           (tone_state),
      .tone_freq            (tone_freq),
      .beam_bank_busy       (beam_bank_busy),
      .detect_floor         (detect_floor),
      .detect_path_count    (detect_path_count),
      .pdap_epoch_count     (pdap_epoch_count),
      .pdap_draining        (pdap_draining),
      .pdap_saturation_count(pdap_saturation_count),
      .ring_write           (ring_write),
      .ring_admit           (ring_admit),
      .ring_drops           (ring_drops),
      .ring_stopped         (ring_stopped),
      .dma_error_channel    (dma_error_channel),
      .dma_error_resp       (dma_error_resp),
      .dma_error_addr       (dma_error_addr),
      .coh_frequency        (coh_frequency),
      .coh_phase            (coh_phase),
      .coh_error            (coh_error),
      .coh_locked           (coh_locked),
      .coh_blocks           (coh_blocks),
      .coh_observed         (coh_observed),
      .coh_skipped          (coh_skipped),
      .coh_aborted          (coh_aborted),
      .coh_written          (coh_written),
      .set_applied_number   (set_applied_number),
      .set_waiting          (set_waiting),
      .null_solving         (null_solving),
      .cov_open             (cov_open),
      .cov_complete         (cov_complete),
      .cov_counts           (cov_counts),
      .round_drop_count     (round_drop_count),
      .clamped_count        (clamped_count),
      .nonpositive_count    (nonpositive_count),
      .cov_written          (cov_written),
      .framer_cov_counters  (framer_cov_counters),
      .fallback_count       (fallback_count),
      .saturated_count      (saturated_count)
  );

  // Period configuration from the applied registers
  assign cfg_period[`BW_CFG_FFT_SCALE] = active[F_FFT_SCALE+:W_FFT_SCALE];
  assign cfg_period[`BW_CFG_EXCISE_EN] = active[F_EXCISE_ENABLE];
  assign cfg_period[`BW_CFG_EXCISE_RATIO] = active[F_EXCISE_RATIO+:W_EXCISE_RATIO];
  assign cfg_period[`BW_CFG_BEAM_BANK] = active[F_BEAM_BANK];
  assign cfg_period[`BW_CFG_BEAM_SHIFT] = active[F_BEAM_SHIFT+:W_BEAM_SHIFT];
  assign cfg_period[`BW_CFG_SWEEP] = {(16 * ENTRY_W) {1'b0}};
  assign cfg_period[`BW_CFG_ZC_ROOT] = active[F_ZC_ROOT+:W_ZC];
  assign cfg_period[`BW_CFG_ZC_NZC] = active[F_ZC_PRIME+:W_ZC];
  assign cfg_period[`BW_CFG_ZC_K0] = active[F_ZC_K0+:W_ZC];
  assign cfg_period[`BW_CFG_ZC_LEN] = active[F_ZC_LEN+:W_ZC_LEN];
  assign cfg_period[`BW_CFG_ZC_SHIFT] = active[F_ZC_SHIFT+:W_ZC];
  assign cfg_period[`BW_CFG_ZC_RECIP] = recip_active;
  assign cfg_period[`BW_CFG_ZC_AMP] = active[F_ZC_AMP+:W_ZC_AMP];
  assign cfg_period[`BW_CFG_WIN_START] = active[F_WIN_START+:W_WIN_START];
  assign cfg_period[`BW_CFG_DET_TAIL] = active[F_DET_TAIL+:W_DET_TAIL];
  assign cfg_period[`BW_CFG_DET_THRESH] = active[F_DET_THRESH+:W_DET_THRESH];
  assign cfg_period[`BW_CFG_DET_EN] = active[F_DET_ENABLE];
  assign cfg_period[`BW_CFG_SNAP] = active[F_SNAP+:W_SNAP];
  assign cfg_period[`BW_CFG_COH_EN] = active[F_COH_ENABLE];
  assign cfg_period[`BW_CFG_COH_K] = active[F_COH_K+:W_COH_K];
  assign cfg_period[`BW_CFG_COH_MODE] = active[F_COH_MODE+:W_COH_MODE];
  assign cfg_period[`BW_CFG_COH_KP] = active[F_COH_KP+:W_COH_SHIFT];
  assign cfg_period[`BW_CFG_COH_KI] = active[F_COH_KI+:W_COH_SHIFT];
  assign cfg_period[`BW_CFG_COH_SEED] = active[F_COH_SEED+:W_COH_SEED];
  assign cfg_period[`BW_CFG_COH_GATE] = active[F_COH_GATE+:16];
  assign cfg_period[`BW_CFG_COH_REF_EN] = active[F_COH_GATE+16];
  assign cfg_period[`BW_CFG_COH_REF_SHIFT] = active[F_COH_GATE+17+:3];
  assign cfg_period[`BW_CFG_COH_LOCKED_EN] = active[F_COH_LOCKED_ENABLE];
  assign cfg_period[`BW_CFG_COH_LOCKED_KP] = active[F_COH_LOCKED_KP+:W_COH_SHIFT];
  assign cfg_period[`BW_CFG_COH_LOCKED_KI] = active[F_COH_LOCKED_KI+:W_COH_SHIFT];
  assign cfg_period[`BW_CFG_COV_EST] = active[F_COV_ESTIMATE];
  assign cfg_period[`BW_CFG_COV_NULL] = active[F_COV_NULL];
  assign cfg_period[`BW_CFG_COV_MODE] = active[F_COV_MODE];
  assign cfg_period[`BW_CFG_COV_QUIET] = active[F_COV_QUIET];
  assign cfg_period[`BW_CFG_COV_M] = active[F_COV_M+:W_COV_M];

  // Applied settings
  assign cfg_tolerance = active[F_TOLERANCE+:W_TOLERANCE];
  assign cfg_sched = active[F_SCHED+:SCHED_W];
  assign cfg_sched_len = active[F_SCHED_LEN+:W_SCHED_LEN];
  assign cfg_dc_shift = active[F_DC_SHIFT+:W_DC_SHIFT];
  assign cfg_sat_limit = active[F_SAT_LIMIT+:W_SAT_LIMIT];
  assign cfg_drop_limit = active[F_DROP_LIMIT+:W_DROP_LIMIT];
  assign cfg_var_floor = active[F_VAR_FLOOR+:W_VAR_FLOOR];
  assign cfg_tone_enable = active[F_TONE_ENABLE];
  assign cfg_tone_gain = active[F_TONE_GAIN+:W_TONE_GAIN];
  assign cfg_tone_release_level = active[F_TONE_LEVEL+:W_TONE_LEVEL];
  assign cfg_tone_release_periods = active[F_TONE_PERIODS+:W_TONE_PERIODS];
  assign cfg_epoch_len = active[F_EPOCH_LEN+:W_EPOCH_LEN];
  assign cfg_coh_lock_threshold = active[F_COH_THRESHOLD+:W_COH_THRESHOLD];
  assign cfg_coh_lock_count = active[F_COH_COUNT+:W_COH_COUNT];
  assign cfg_cov_null = active[F_COV_NULL];
  assign cfg_cov_hold = active[F_COV_HOLD];
  assign cfg_cov_load = active[F_COV_LOAD+:W_COV_LOAD];

endmodule
