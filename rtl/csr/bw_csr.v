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
    output wire [                                        3:0] cfg_dc_shift,
    output wire [                                       15:0] cfg_sat_limit,
    output wire [                                       15:0] cfg_drop_limit,
    output wire [                                       31:0] cfg_var_floor,
    output wire                                               cfg_tone_enable,
    output wire [                                        3:0] cfg_tone_gain,
    output wire [                                       31:0] cfg_tone_release_level,
    output wire [                                        3:0] cfg_tone_release_periods,
    output wire [                                       15:0] cfg_epoch_len,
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
    input  wire [                                        1:0] dma_error_channel,
    input  wire [                                        1:0] dma_error_resp,
    input  wire [                                       63:0] dma_error_addr
);

  localparam CH = `BW_DMA_CHANNELS;
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam STEPS = `BW_SCHED_STEPS;
  localparam SCHED_W = STEPS * SLOTS * ENTRY_W;
  localparam IRQ_W = 10;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam [4:0] LANE_COUNT = LANES[4:0];
  localparam [4:0] SLOT_COUNT = SLOTS[4:0];
  localparam [1:0] CHANNEL_COUNT = CH[1:0];
  localparam [`BW_LOG2N_W-1:0] LOG2N_LIMIT = LOG2N_MAX[`BW_LOG2N_W-1:0];
  localparam [15:0] ID_VALUE_HI = 16'h4257;
  localparam [15:0] ID_VALUE_LO = 16'h0001;

  // Register addresses
  localparam [15:0] A_ID = 16'h000;
  localparam [15:0] A_PARAMS = 16'h004;
  localparam [15:0] A_CTRL = 16'h008;
  localparam [15:0] A_STATUS = 16'h00C;
  localparam [15:0] A_IRQ_STATUS = 16'h010;
  localparam [15:0] A_IRQ_ENABLE = 16'h014;
  localparam [15:0] A_FFT_SIZE = 16'h018;
  localparam [15:0] A_TOLERANCE = 16'h01C;
  localparam [15:0] A_FFT_SCALE = 16'h020;
  localparam [15:0] A_DC_SHIFT = 16'h040;
  localparam [15:0] A_SAT_LIMIT = 16'h044;
  localparam [15:0] A_DROP_LIMIT = 16'h048;
  localparam [15:0] A_VAR_FLOOR = 16'h04C;
  localparam [15:0] A_TONE_CTRL = 16'h050;
  localparam [15:0] A_TONE_RELEASE = 16'h054;
  localparam [15:0] A_TONE_STATUS = 16'h058;
  localparam [15:0] A_TONE_FREQ = 16'h05C;
  localparam [15:0] A_LANE_MASK = 16'h060;
  localparam [15:0] A_LANE_UNMASK = 16'h064;
  localparam [15:0] A_EXCISE_CTRL = 16'h080;
  localparam [15:0] A_EXCISE_RATIO = 16'h084;
  localparam [15:0] A_EXCISE_STAT = 16'h088;
  localparam [15:0] A_BEAM_BANK = 16'h0C0;
  localparam [15:0] A_BEAM_SHIFT = 16'h0C4;
  localparam [15:0] A_HOST_BANK = 16'h0C8;
  localparam [15:0] A_SCHED_LEN = 16'h0CC;
  localparam [15:0] A_SCHED_STEP = 16'h0D0;
  localparam [15:0] A_ZC_ROOT = 16'h100;
  localparam [15:0] A_ZC_PRIME = 16'h104;
  localparam [15:0] A_ZC_K0 = 16'h108;
  localparam [15:0] A_ZC_LEN = 16'h10C;
  localparam [15:0] A_ZC_SHIFT = 16'h110;
  localparam [15:0] A_ZC_AMP = 16'h114;
  localparam [15:0] A_ZC_RECIP = 16'h118;
  localparam [15:0] A_WIN_START = 16'h140;
  localparam [15:0] A_DET_CTRL = 16'h144;
  localparam [15:0] A_DET_THRESH = 16'h148;
  localparam [15:0] A_SNAP_SEL = 16'h14C;
  localparam [15:0] A_EPOCH_LEN = 16'h150;
  localparam [15:0] A_PATH_COUNT = 16'h154;
  localparam [15:0] A_EPOCH_COUNT = 16'h158;
  localparam [15:0] A_PDAP_SAT_COUNT = 16'h15C;
  localparam [15:0] A_RING = 16'h200;
  localparam [15:0] A_DMA_ERROR = 16'h260;
  localparam [15:0] A_DMA_ERROR_ADDR_LO = 16'h264;
  localparam [15:0] A_DMA_ERROR_ADDR_HI = 16'h268;
  localparam [15:0] A_COUNTERS = 16'h300;
  localparam [15:0] A_LANE_STATS = 16'h400;
  localparam [15:0] A_SLOT_FLOOR = 16'h500;

  // Ring register words
  localparam [2:0] RING_BASE_LO = 3'd0;
  localparam [2:0] RING_BASE_HI = 3'd1;
  localparam [2:0] RING_SIZE = 3'd2;
  localparam [2:0] RING_READ = 3'd3;
  localparam [2:0] RING_WRITE = 3'd4;
  localparam [2:0] RING_ADMIT = 3'd5;
  localparam [2:0] RING_DROPS = 3'd6;

  // Lane statistic words
  localparam [1:0] LANE_POWER = 2'd0;
  localparam [1:0] LANE_VARIANCE = 2'd1;
  localparam [1:0] LANE_COUNTS = 2'd2;

  // Control bits
  localparam CTRL_ENABLE = 0;
  localparam CTRL_COMMIT = 1;
  localparam CTRL_EPOCH_END = 2;
  localparam CTRL_RESTART = 4;

  // Interrupt bits
  localparam IRQ_SLIP = 0;
  localparam IRQ_CANCEL = 1;
  localparam IRQ_TABLE_FULL = 2;
  localparam IRQ_LANE_MASKED = 3;
  localparam IRQ_IFFT_SATURATION = 4;
  localparam IRQ_EPOCH_DRAINED = 5;
  localparam IRQ_DMA_ERROR = 6;
  localparam IRQ_COMMIT_APPLIED = 7;
  localparam IRQ_WINDOW_REFUSED = 8;
  localparam IRQ_EXCISE_OVER = 9;

  // Shadowed fields, widths and positions
  localparam W_TOLERANCE = 8;
  localparam W_FFT_SCALE = 12;
  localparam W_DC_SHIFT = 4;
  localparam W_SAT_LIMIT = 16;
  localparam W_DROP_LIMIT = 16;
  localparam W_VAR_FLOOR = 32;
  localparam W_TONE_GAIN = 4;
  localparam W_TONE_PERIODS = 4;
  localparam W_TONE_LEVEL = 32;
  localparam W_EXCISE_RATIO = 16;
  localparam W_BEAM_SHIFT = 4;
  localparam W_SCHED_LEN = 3;
  localparam W_ZC = 12;
  localparam W_ZC_LEN = 13;
  localparam W_ZC_AMP = 16;
  localparam W_WIN_START = 12;
  localparam W_DET_TAIL = 2;
  localparam W_DET_THRESH = 16;
  localparam W_SNAP = 20;
  localparam W_EPOCH_LEN = 16;

  localparam F_TOLERANCE = 0;
  localparam F_FFT_SCALE = F_TOLERANCE + W_TOLERANCE;
  localparam F_DC_SHIFT = F_FFT_SCALE + W_FFT_SCALE;
  localparam F_SAT_LIMIT = F_DC_SHIFT + W_DC_SHIFT;
  localparam F_DROP_LIMIT = F_SAT_LIMIT + W_SAT_LIMIT;
  localparam F_VAR_FLOOR = F_DROP_LIMIT + W_DROP_LIMIT;
  localparam F_TONE_ENABLE = F_VAR_FLOOR + W_VAR_FLOOR;
  localparam F_TONE_GAIN = F_TONE_ENABLE + 1;
  localparam F_TONE_PERIODS = F_TONE_GAIN + W_TONE_GAIN;
  localparam F_TONE_LEVEL = F_TONE_PERIODS + W_TONE_PERIODS;
  localparam F_EXCISE_ENABLE = F_TONE_LEVEL + W_TONE_LEVEL;
  localparam F_EXCISE_RATIO = F_EXCISE_ENABLE + 1;
  localparam F_BEAM_BANK = F_EXCISE_RATIO + W_EXCISE_RATIO;
  localparam F_BEAM_SHIFT = F_BEAM_BANK + 1;
  localparam F_SCHED_LEN = F_BEAM_SHIFT + W_BEAM_SHIFT;
  localparam F_ZC_ROOT = F_SCHED_LEN + W_SCHED_LEN;
  localparam F_ZC_PRIME = F_ZC_ROOT + W_ZC;
  localparam F_ZC_K0 = F_ZC_PRIME + W_ZC;
  localparam F_ZC_LEN = F_ZC_K0 + W_ZC;
  localparam F_ZC_SHIFT = F_ZC_LEN + W_ZC_LEN;
  localparam F_ZC_AMP = F_ZC_SHIFT + W_ZC;
  localparam F_WIN_START = F_ZC_AMP + W_ZC_AMP;
  localparam F_DET_ENABLE = F_WIN_START + W_WIN_START;
  localparam F_DET_TAIL = F_DET_ENABLE + 1;
  localparam F_DET_THRESH = F_DET_TAIL + W_DET_TAIL;
  localparam F_SNAP = F_DET_THRESH + W_DET_THRESH;
  localparam F_EPOCH_LEN = F_SNAP + W_SNAP;
  localparam F_SCHED = F_EPOCH_LEN + W_EPOCH_LEN;
  localparam SHADOW_W = F_SCHED + SCHED_W;

  localparam [2:0] SWEEP_RESET = 3'b100;

  // Halve every FFT stage but the last five, which suits the reset N
  localparam UNSCALED_STAGES = 5;
  localparam [W_FFT_SCALE-1:0] FFT_SCALE_RESET =
      {W_FFT_SCALE{1'b1}} >> (W_FFT_SCALE - LOG2N_MAX + UNSCALED_STAGES);

  function [SHADOW_W-1:0] shadow_reset;
    input [ENTRY_W-1:0] sweep_entry;
    integer reset_slot;
    begin
      shadow_reset = {SHADOW_W{1'b0}};
      shadow_reset[F_TOLERANCE+:W_TOLERANCE] = 8'd4;
      shadow_reset[F_FFT_SCALE+:W_FFT_SCALE] = FFT_SCALE_RESET;
      shadow_reset[F_DC_SHIFT+:W_DC_SHIFT] = 4'd8;
      shadow_reset[F_SAT_LIMIT+:W_SAT_LIMIT] = 16'hFFFF;
      shadow_reset[F_DROP_LIMIT+:W_DROP_LIMIT] = 16'hFFFF;
      shadow_reset[F_SCHED_LEN+:W_SCHED_LEN] = 3'd1;
      for (reset_slot = 0; reset_slot < SLOTS; reset_slot = reset_slot + 1) begin
        shadow_reset[F_SCHED+reset_slot*ENTRY_W+:ENTRY_W] = sweep_entry;
      end
    end
  endfunction

  localparam [SHADOW_W-1:0] SHADOW_RESET = shadow_reset(SWEEP_RESET);

  // Byte-strobe merge
  function [31:0] blend;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    begin
      blend = (old & ~mask) | (data & mask);
    end
  endfunction

  // Register access port of the front end
  wire                   reg_write;
  wire [           13:0] reg_write_word;
  wire [           31:0] reg_write_data;
  wire [            3:0] reg_write_strb;
  reg                    reg_write_error;
  wire [           13:0] reg_read_word;
  reg  [           31:0] reg_read_data;
  reg                    reg_read_error;

  // Storage
  reg  [   SHADOW_W-1:0] shadow_reg;
  reg  [   SHADOW_W-1:0] active_reg;
  reg  [           31:0] recip_active_reg;
  reg                    enable_reg;
  reg                    commit_pending_reg;
  reg                    commit_apply_reg;
  reg  [`BW_LOG2N_W-1:0] log2n_reg;
  reg                    host_bank_reg;
  reg  [      IRQ_W-1:0] irq_status_reg;
  reg  [      IRQ_W-1:0] irq_enable_reg;
  wire [      CH*64-1:0] ring_base_reg;
  wire [      CH*32-1:0] ring_size_reg;
  wire [      CH*32-1:0] ring_read_reg;
  reg                    epoch_end_reg;
  reg  [         CH-1:0] restart_reg;
  reg  [      LANES-1:0] unmask_reg;
  reg  [            4:0] excise_zeroed_reg;
  reg  [`BW_INDEX_W-1:0] excise_over_reg;
  reg                    recip_start_reg;

  // Reciprocal of the prime length
  wire                   recip_busy;
  wire [           31:0] recip_value;

  bw_zc_recip u_recip (
      .clk  (clk),
      .rst  (rst),
      .start(recip_start_reg),
      .nzc  (shadow_reg[F_ZC_PRIME+:W_ZC]),
      .busy (recip_busy),
      .recip(recip_value)
  );

  wire recip_ready = ~recip_start_reg & ~recip_busy;

  // Front end
  wire window_open = host_bank_reg != active_reg[F_BEAM_BANK];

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
      .host_bank      (host_bank_reg),
      .window_open    (window_open),
      .cb_valid       (cb_valid),
      .cb_ready       (cb_ready),
      .cb_write       (cb_write),
      .cb_bank        (cb_bank),
      .cb_addr        (cb_addr),
      .cb_wdata       (cb_wdata),
      .cb_rsp_valid   (cb_rsp_valid),
      .cb_rsp_rdata   (cb_rsp_rdata),
      .cb_rsp_error   (cb_rsp_error)
  );

  // Decode the write
  wire [15:0] write_addr = {reg_write_word, 2'b00};
  wire [31:0] write_mask = {
    {8{reg_write_strb[3]}}, {8{reg_write_strb[2]}}, {8{reg_write_strb[1]}}, {8{reg_write_strb[0]}}
  };
  wire [31:0] write_bits = reg_write_data & write_mask;
  wire [13:0] sched_offset = reg_write_word - A_SCHED_STEP[15:2];
  wire write_sched = sched_offset < 14'd8;
  wire [1:0] write_channel = write_addr[6:5];
  wire [2:0] write_ring_field = write_addr[4:2];
  wire        write_ring = (write_addr[15:7] == A_RING[15:7]) &&
                           (write_channel < CHANNEL_COUNT) && (write_ring_field <= RING_READ);


  // Sweep schedule words, eight slots of 4 bits each
  wire [31:0] sched_word[0:2*STEPS-1];
  wire [SCHED_W-1:0] sched_written;
  wire [2:0] write_sched_word = sched_offset[2:0];

  genvar step_index;
  genvar half;
  genvar slot_index;
  generate
    for (step_index = 0; step_index < STEPS; step_index = step_index + 1) begin : g_step
      for (half = 0; half < 2; half = half + 1) begin : g_half
        localparam [2:0] WORD = step_index * 2 + half;
        for (slot_index = 0; slot_index < 8; slot_index = slot_index + 1) begin : g_slot
          localparam SLOT = half * 8 + slot_index;
          localparam LSB = (step_index * SLOTS + SLOT) * ENTRY_W;
          if (SLOT < SLOTS) begin : g_present
            assign sched_word[WORD][slot_index*4+:4] = {1'b0, shadow_reg[F_SCHED+LSB+:ENTRY_W]};
            wire [ENTRY_W-1:0] strobe = write_mask[slot_index*4+:ENTRY_W];
            wire [ENTRY_W-1:0] old = shadow_reg[F_SCHED+LSB+:ENTRY_W];
            assign sched_written[LSB+:ENTRY_W] = (write_sched_word == WORD) ?
                ((old & ~strobe) | (reg_write_data[slot_index*4+:ENTRY_W] & strobe)) : old;
          end else begin : g_absent
            assign sched_word[WORD][slot_index*4+:4] = 4'd0;
          end
        end
      end
    end
  endgenerate

  // Read words of the composite registers
  wire [31:0] word_tone_ctrl = {
    20'd0,
    shadow_reg[F_TONE_PERIODS+:W_TONE_PERIODS],
    shadow_reg[F_TONE_GAIN+:W_TONE_GAIN],
    3'd0,
    shadow_reg[F_TONE_ENABLE]
  };
  wire [31:0] word_det_ctrl = {
    26'd0, shadow_reg[F_DET_TAIL+:W_DET_TAIL], 3'd0, shadow_reg[F_DET_ENABLE]
  };
  wire [31:0] word_status = {
    18'd0,
    tone_state,
    1'b0,
    ring_stopped,
    1'b0,
    beam_bank_busy,
    pdap_draining,
    ~recip_ready,
    commit_pending_reg,
    table_empty,
    framer_locked
  };
  wire [31:0] word_params = {8'd0, DEPTH[3:0], LOG2N_MAX[3:0], SLOTS[7:0], LANES[7:0]};

  // Check the new FFT size and the window rule
  wire [31:0] size_merged = blend({28'd0, log2n_reg}, reg_write_data, write_mask);
  wire [`BW_LOG2N_W-1:0] size_new = size_merged[`BW_LOG2N_W-1:0];
  wire [12:0] size_window_limit = (13'd1 << size_new) - 13'd1024;
  wire size_ok = (size_merged[31:`BW_LOG2N_W] == 0) && (size_new >= `BW_LOG2N_1K) &&
                 (size_new <= LOG2N_LIMIT) && !enable_reg && table_empty &&
                 ({1'b0, active_reg[F_WIN_START+:W_WIN_START]} <= size_window_limit);

  always @(*) begin
    reg_write_error = 1'b0;
    if (write_addr[15]) begin
      reg_write_error = 1'b1;
    end else if (write_sched) begin
      reg_write_error = 1'b0;
    end else if (write_ring) begin
      reg_write_error = 1'b0;
    end else begin
      case (write_addr)
        A_CTRL, A_IRQ_STATUS, A_IRQ_ENABLE, A_TOLERANCE, A_FFT_SCALE, A_DC_SHIFT, A_SAT_LIMIT,
        A_DROP_LIMIT, A_VAR_FLOOR, A_TONE_CTRL, A_TONE_RELEASE, A_LANE_UNMASK, A_EXCISE_CTRL,
        A_EXCISE_RATIO, A_BEAM_BANK, A_BEAM_SHIFT, A_HOST_BANK, A_SCHED_LEN, A_ZC_ROOT,
        A_ZC_PRIME, A_ZC_K0, A_ZC_LEN, A_ZC_SHIFT, A_ZC_AMP, A_WIN_START, A_DET_CTRL,
        A_DET_THRESH, A_SNAP_SEL, A_EPOCH_LEN: begin
          reg_write_error = 1'b0;
        end
        A_FFT_SIZE: begin
          reg_write_error = !size_ok;
        end
        default: begin
          reg_write_error = 1'b1;
        end
      endcase
    end
  end

  wire write_ok = reg_write & ~reg_write_error;
  wire [31:0] ctrl_bits = (write_ok && write_addr == A_CTRL) ? write_bits : 32'd0;
  wire commit_request = ctrl_bits[CTRL_COMMIT];

  // Apply the commit at the period opening
  wire [12:0] window_limit = (13'd1 << log2n_reg) - 13'd1024;
  wire window_ok = {1'b0, shadow_reg[F_WIN_START+:W_WIN_START]} <= window_limit;
  wire apply = commit_pending_reg & recip_ready & (period_open | ~enable_reg);

  wire [SHADOW_W-1:0] window_keep_mask = {
    {(SHADOW_W - F_WIN_START - W_WIN_START) {1'b0}}, {W_WIN_START{~window_ok}}, {F_WIN_START{1'b0}}
  };

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= SHADOW_RESET;
      recip_active_reg <= 32'd0;
      commit_pending_reg <= 1'b0;
      commit_apply_reg <= 1'b0;
    end else begin
      if (apply) begin
        active_reg <= (shadow_reg & ~window_keep_mask) | (active_reg & window_keep_mask);
        recip_active_reg <= recip_value;
      end
      commit_pending_reg <= commit_request | (commit_pending_reg & ~apply);
      commit_apply_reg   <= apply;
    end
  end

  // Write the shadow registers
  always @(posedge clk) begin
    if (rst) begin
      shadow_reg <= SHADOW_RESET;
      recip_start_reg <= 1'b0;
    end else begin
      recip_start_reg <= write_ok && (write_addr == A_ZC_PRIME) && (reg_write_strb[1:0] != 2'b00);
      if (write_ok) begin
        case (write_addr)
          A_TOLERANCE: begin
            shadow_reg[F_TOLERANCE+:W_TOLERANCE] <=
                blend({24'd0, shadow_reg[F_TOLERANCE+:W_TOLERANCE]}, reg_write_data,
                      write_mask) [W_TOLERANCE-1:0];
          end
          A_FFT_SCALE: begin
            shadow_reg[F_FFT_SCALE+:W_FFT_SCALE] <=
                blend({20'd0, shadow_reg[F_FFT_SCALE+:W_FFT_SCALE]}, reg_write_data,
                      write_mask) [W_FFT_SCALE-1:0];
          end
          A_DC_SHIFT: begin
            shadow_reg[F_DC_SHIFT+:W_DC_SHIFT] <=
                blend({28'd0, shadow_reg[F_DC_SHIFT+:W_DC_SHIFT]}, reg_write_data,
                      write_mask) [W_DC_SHIFT-1:0];
          end
          A_SAT_LIMIT: begin
            shadow_reg[F_SAT_LIMIT+:W_SAT_LIMIT] <=
                blend({16'd0, shadow_reg[F_SAT_LIMIT+:W_SAT_LIMIT]}, reg_write_data,
                      write_mask) [W_SAT_LIMIT-1:0];
          end
          A_DROP_LIMIT: begin
            shadow_reg[F_DROP_LIMIT+:W_DROP_LIMIT] <=
                blend({16'd0, shadow_reg[F_DROP_LIMIT+:W_DROP_LIMIT]}, reg_write_data,
                      write_mask) [W_DROP_LIMIT-1:0];
          end
          A_VAR_FLOOR: begin
            shadow_reg[F_VAR_FLOOR+:W_VAR_FLOOR] <=
                blend(shadow_reg[F_VAR_FLOOR+:W_VAR_FLOOR], reg_write_data, write_mask);
          end
          A_TONE_CTRL: begin
            shadow_reg[F_TONE_ENABLE] <= blend(word_tone_ctrl, reg_write_data, write_mask) [0];
            shadow_reg[F_TONE_GAIN+:W_TONE_GAIN] <= blend(
                word_tone_ctrl, reg_write_data, write_mask
            ) [7:4];
            shadow_reg[F_TONE_PERIODS+:W_TONE_PERIODS] <= blend(
                word_tone_ctrl, reg_write_data, write_mask
            ) [11:8];
          end
          A_TONE_RELEASE: begin
            shadow_reg[F_TONE_LEVEL+:W_TONE_LEVEL] <=
                blend(shadow_reg[F_TONE_LEVEL+:W_TONE_LEVEL], reg_write_data, write_mask);
          end
          A_EXCISE_CTRL: begin
            shadow_reg[F_EXCISE_ENABLE] <=
                blend({31'd0, shadow_reg[F_EXCISE_ENABLE]}, reg_write_data, write_mask) [0];
          end
          A_EXCISE_RATIO: begin
            shadow_reg[F_EXCISE_RATIO+:W_EXCISE_RATIO] <=
                blend({16'd0, shadow_reg[F_EXCISE_RATIO+:W_EXCISE_RATIO]}, reg_write_data,
                      write_mask) [W_EXCISE_RATIO-1:0];
          end
          A_BEAM_BANK: begin
            shadow_reg[F_BEAM_BANK] <=
                blend({31'd0, shadow_reg[F_BEAM_BANK]}, reg_write_data, write_mask) [0];
          end
          A_BEAM_SHIFT: begin
            shadow_reg[F_BEAM_SHIFT+:W_BEAM_SHIFT] <=
                blend({28'd0, shadow_reg[F_BEAM_SHIFT+:W_BEAM_SHIFT]}, reg_write_data,
                      write_mask) [W_BEAM_SHIFT-1:0];
          end
          A_SCHED_LEN: begin
            shadow_reg[F_SCHED_LEN+:W_SCHED_LEN] <=
                blend({29'd0, shadow_reg[F_SCHED_LEN+:W_SCHED_LEN]}, reg_write_data,
                      write_mask) [W_SCHED_LEN-1:0];
          end
          A_ZC_ROOT: begin
            shadow_reg[F_ZC_ROOT+:W_ZC] <=
                blend({20'd0, shadow_reg[F_ZC_ROOT+:W_ZC]}, reg_write_data, write_mask) [W_ZC-1:0];
          end
          A_ZC_PRIME: begin
            shadow_reg[F_ZC_PRIME+:W_ZC] <=
                blend({20'd0, shadow_reg[F_ZC_PRIME+:W_ZC]}, reg_write_data, write_mask) [W_ZC-1:0];
          end
          A_ZC_K0: begin
            shadow_reg[F_ZC_K0+:W_ZC] <=
                blend({20'd0, shadow_reg[F_ZC_K0+:W_ZC]}, reg_write_data, write_mask) [W_ZC-1:0];
          end
          A_ZC_LEN: begin
            shadow_reg[F_ZC_LEN+:W_ZC_LEN] <= blend({19'd0, shadow_reg[F_ZC_LEN+:W_ZC_LEN]},
                                                    reg_write_data, write_mask) [W_ZC_LEN-1:0];
          end
          A_ZC_SHIFT: begin
            shadow_reg[F_ZC_SHIFT+:W_ZC] <=
                blend({20'd0, shadow_reg[F_ZC_SHIFT+:W_ZC]}, reg_write_data, write_mask) [W_ZC-1:0];
          end
          A_ZC_AMP: begin
            shadow_reg[F_ZC_AMP+:W_ZC_AMP] <= blend({16'd0, shadow_reg[F_ZC_AMP+:W_ZC_AMP]},
                                                    reg_write_data, write_mask) [W_ZC_AMP-1:0];
          end
          A_WIN_START: begin
            shadow_reg[F_WIN_START+:W_WIN_START] <=
                blend({20'd0, shadow_reg[F_WIN_START+:W_WIN_START]}, reg_write_data,
                      write_mask) [W_WIN_START-1:0];
          end
          A_DET_CTRL: begin
            shadow_reg[F_DET_ENABLE] <= blend(word_det_ctrl, reg_write_data, write_mask) [0];
            shadow_reg[F_DET_TAIL+:W_DET_TAIL] <= blend(
                word_det_ctrl, reg_write_data, write_mask
            ) [5:4];
          end
          A_DET_THRESH: begin
            shadow_reg[F_DET_THRESH+:W_DET_THRESH] <=
                blend({16'd0, shadow_reg[F_DET_THRESH+:W_DET_THRESH]}, reg_write_data,
                      write_mask) [W_DET_THRESH-1:0];
          end
          A_SNAP_SEL: begin
            shadow_reg[F_SNAP+:W_SNAP] <=
                blend({12'd0, shadow_reg[F_SNAP+:W_SNAP]}, reg_write_data, write_mask) [W_SNAP-1:0];
          end
          A_EPOCH_LEN: begin
            shadow_reg[F_EPOCH_LEN+:W_EPOCH_LEN] <=
                blend({16'd0, shadow_reg[F_EPOCH_LEN+:W_EPOCH_LEN]}, reg_write_data,
                      write_mask) [W_EPOCH_LEN-1:0];
          end
          default: begin
          end
        endcase

        // Write the schedule, eight slots per word
        if (write_sched) begin
          shadow_reg[F_SCHED+:SCHED_W] <= sched_written;
        end
      end
    end
  end

  // Write the direct registers
  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= 1'b0;
      log2n_reg <= LOG2N_LIMIT;
      host_bank_reg <= 1'b1;
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else if (write_ok) begin
      if (write_addr == A_CTRL) begin
        enable_reg <= blend({31'd0, enable_reg}, reg_write_data, write_mask) [CTRL_ENABLE];
      end
      if (write_addr == A_FFT_SIZE) begin
        log2n_reg <= size_new;
      end
      if (write_addr == A_HOST_BANK) begin
        host_bank_reg <= blend({31'd0, host_bank_reg}, reg_write_data, write_mask) [0];
      end
      if (write_addr == A_IRQ_ENABLE) begin
        irq_enable_reg <=
            blend({{(32 - IRQ_W) {1'b0}}, irq_enable_reg}, reg_write_data, write_mask) [IRQ_W-1:0];
      end
    end
  end

  // Ring registers of each channel
  wire [31:0] ring_word[0:31];

  genvar channel;
  generate
    for (channel = 0; channel < CH; channel = channel + 1) begin : g_ring
      localparam [1:0] CHANNEL = channel;
      reg  [31:0] base_lo_reg;
      reg  [31:0] base_hi_reg;
      reg  [31:0] size_reg;
      reg  [31:0] read_reg;
      wire        hit = write_ok && write_ring && (write_channel == CHANNEL);

      always @(posedge clk) begin
        if (rst) begin
          base_lo_reg <= 32'd0;
          base_hi_reg <= 32'd0;
          size_reg <= 32'd0;
          read_reg <= 32'd0;
        end else if (hit) begin
          case (write_ring_field)
            RING_BASE_LO: base_lo_reg <= blend(base_lo_reg, reg_write_data, write_mask);
            RING_BASE_HI: base_hi_reg <= blend(base_hi_reg, reg_write_data, write_mask);
            RING_SIZE: size_reg <= blend(size_reg, reg_write_data, write_mask);
            default: read_reg <= blend(read_reg, reg_write_data, write_mask);
          endcase
        end
      end

      assign ring_base_reg[channel*64+:64] = {base_hi_reg, base_lo_reg};
      assign ring_size_reg[channel*32+:32] = size_reg;
      assign ring_read_reg[channel*32+:32] = read_reg;
      assign ring_word[{CHANNEL, RING_BASE_LO}] = base_lo_reg;
      assign ring_word[{CHANNEL, RING_BASE_HI}] = base_hi_reg;
      assign ring_word[{CHANNEL, RING_SIZE}] = size_reg;
      assign ring_word[{CHANNEL, RING_READ}] = read_reg;
      assign ring_word[{CHANNEL, RING_WRITE}] = ring_write[channel*32+:32];
      assign ring_word[{CHANNEL, RING_ADMIT}] = ring_admit[channel*32+:32];
      assign ring_word[{CHANNEL, RING_DROPS}] = ring_drops[channel*32+:32];
      assign ring_word[{CHANNEL, 3'd7}] = 32'd0;
    end
    for (channel = CH; channel < 4; channel = channel + 1) begin : g_no_ring
      localparam [1:0] CHANNEL = channel;
      genvar field;
      for (field = 0; field < 8; field = field + 1) begin : g_field
        localparam [2:0] FIELD = field;
        assign ring_word[{CHANNEL, FIELD}] = 32'd0;
      end
    end
  endgenerate

  // Pulse the commands
  always @(posedge clk) begin
    if (rst) begin
      epoch_end_reg <= 1'b0;
      restart_reg <= {CH{1'b0}};
      unmask_reg <= {LANES{1'b0}};
    end else begin
      epoch_end_reg <= ctrl_bits[CTRL_EPOCH_END];
      restart_reg <= ctrl_bits[CTRL_RESTART+:CH];
      unmask_reg <= (write_ok && write_addr == A_LANE_UNMASK) ? write_bits[LANES-1:0] :
                    {LANES{1'b0}};
    end
  end

  // Collect the interrupt events
  wire [IRQ_W-1:0] irq_events;
  assign irq_events[IRQ_SLIP] = event_slip;
  assign irq_events[IRQ_CANCEL] = event_cancel;
  assign irq_events[IRQ_TABLE_FULL] = event_table_full;
  assign irq_events[IRQ_LANE_MASKED] = event_lane_masked;
  assign irq_events[IRQ_IFFT_SATURATION] = event_ifft_saturation;
  assign irq_events[IRQ_EPOCH_DRAINED] = event_epoch_drained;
  assign irq_events[IRQ_DMA_ERROR] = event_dma_error;
  assign irq_events[IRQ_COMMIT_APPLIED] = apply;
  assign irq_events[IRQ_WINDOW_REFUSED] = apply & ~window_ok;
  assign irq_events[IRQ_EXCISE_OVER] = excise_stat_valid & (|excise_stat_over);

  wire [IRQ_W-1:0] irq_clear =
      (write_ok && write_addr == A_IRQ_STATUS) ? write_bits[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      excise_zeroed_reg <= 5'd0;
      excise_over_reg <= {`BW_INDEX_W{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_events;
      if (excise_stat_valid) begin
        excise_zeroed_reg <= excise_stat_zeroed;
        excise_over_reg   <= excise_stat_over;
      end
    end
  end

  // Read mux
  wire [15:0] read_addr = {reg_read_word, 2'b00};
  wire [13:0] read_sched_offset = reg_read_word - A_SCHED_STEP[15:2];
  wire [1:0] read_channel = read_addr[6:5];
  wire [2:0] read_ring_field = read_addr[4:2];
  wire [3:0] read_lane = read_addr[7:4];
  wire [1:0] read_lane_field = read_addr[3:2];
  wire [3:0] read_slot = read_addr[5:2];
  wire [2:0] read_counter = read_addr[4:2];

  wire [31:0] counter_word[0:7];
  wire [31:0] lane_word[0:63];
  wire [31:0] floor_word[0:15];

  genvar word_index;
  generate
    for (word_index = 0; word_index < 8; word_index = word_index + 1) begin : g_counter
      assign counter_word[word_index] = framer_counters[word_index*32+:32];
    end
    for (word_index = 0; word_index < 16; word_index = word_index + 1) begin : g_lane
      localparam [3:0] LANE = word_index;
      if (word_index < LANES) begin : g_present
        assign lane_word[{LANE, LANE_POWER}] = lane_power[word_index*32+:32];
        assign lane_word[{LANE, LANE_VARIANCE}] = lane_variance[word_index*32+:32];
        assign lane_word[{
          LANE, LANE_COUNTS
        }] = {
          lane_drop_count[word_index*16+:16], lane_sat_count[word_index*16+:16]
        };
      end else begin : g_absent
        assign lane_word[{LANE, LANE_POWER}] = 32'd0;
        assign lane_word[{LANE, LANE_VARIANCE}] = 32'd0;
        assign lane_word[{LANE, LANE_COUNTS}] = 32'd0;
      end
      assign lane_word[{LANE, 2'd3}] = 32'd0;
      if (word_index < SLOTS) begin : g_floor
        assign floor_word[word_index] = detect_floor[word_index*32+:32];
      end else begin : g_no_floor
        assign floor_word[word_index] = 32'd0;
      end
    end
  endgenerate

  always @(*) begin
    reg_read_data  = 32'd0;
    reg_read_error = 1'b0;
    if (read_addr[15:7] == A_RING[15:7] && read_channel < CHANNEL_COUNT) begin
      reg_read_data  = ring_word[{read_channel, read_ring_field}];
      reg_read_error = read_ring_field > RING_DROPS;
    end else if (read_sched_offset < 14'd8) begin
      reg_read_data = sched_word[read_sched_offset[2:0]];
    end else if (read_addr[15:5] == A_COUNTERS[15:5]) begin
      reg_read_data = counter_word[read_counter];
    end else if (read_addr[15:8] == A_LANE_STATS[15:8]) begin
      reg_read_data  = lane_word[{read_lane, read_lane_field}];
      reg_read_error = ({1'b0, read_lane} >= LANE_COUNT) || (read_lane_field > LANE_COUNTS);
    end else if (read_addr[15:6] == A_SLOT_FLOOR[15:6]) begin
      reg_read_data  = floor_word[read_slot];
      reg_read_error = {1'b0, read_slot} >= SLOT_COUNT;
    end else begin
      case (read_addr)
        A_ID: reg_read_data = {ID_VALUE_HI, ID_VALUE_LO};
        A_PARAMS: reg_read_data = word_params;
        A_CTRL: reg_read_data = {30'd0, commit_pending_reg, enable_reg};
        A_STATUS: reg_read_data = word_status;
        A_IRQ_STATUS: reg_read_data = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
        A_IRQ_ENABLE: reg_read_data = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
        A_FFT_SIZE: reg_read_data = {28'd0, log2n_reg};
        A_TOLERANCE: reg_read_data = {24'd0, shadow_reg[F_TOLERANCE+:W_TOLERANCE]};
        A_FFT_SCALE: reg_read_data = {20'd0, shadow_reg[F_FFT_SCALE+:W_FFT_SCALE]};
        A_DC_SHIFT: reg_read_data = {28'd0, shadow_reg[F_DC_SHIFT+:W_DC_SHIFT]};
        A_SAT_LIMIT: reg_read_data = {16'd0, shadow_reg[F_SAT_LIMIT+:W_SAT_LIMIT]};
        A_DROP_LIMIT: reg_read_data = {16'd0, shadow_reg[F_DROP_LIMIT+:W_DROP_LIMIT]};
        A_VAR_FLOOR: reg_read_data = shadow_reg[F_VAR_FLOOR+:W_VAR_FLOOR];
        A_TONE_CTRL: reg_read_data = word_tone_ctrl;
        A_TONE_RELEASE: reg_read_data = shadow_reg[F_TONE_LEVEL+:W_TONE_LEVEL];
        A_TONE_STATUS: reg_read_data = {30'd0, tone_state};
        A_TONE_FREQ: reg_read_data = tone_freq;
        A_LANE_MASK: reg_read_data = {{(32 - LANES) {1'b0}}, lane_mask};
        A_LANE_UNMASK: reg_read_data = 32'd0;
        A_EXCISE_CTRL: reg_read_data = {31'd0, shadow_reg[F_EXCISE_ENABLE]};
        A_EXCISE_RATIO: reg_read_data = {16'd0, shadow_reg[F_EXCISE_RATIO+:W_EXCISE_RATIO]};
        A_EXCISE_STAT: begin
          reg_read_data = {{(16 - `BW_INDEX_W) {1'b0}}, excise_over_reg, 11'd0, excise_zeroed_reg};
        end
        A_BEAM_BANK: reg_read_data = {31'd0, shadow_reg[F_BEAM_BANK]};
        A_BEAM_SHIFT: reg_read_data = {28'd0, shadow_reg[F_BEAM_SHIFT+:W_BEAM_SHIFT]};
        A_HOST_BANK: reg_read_data = {31'd0, host_bank_reg};
        A_SCHED_LEN: reg_read_data = {29'd0, shadow_reg[F_SCHED_LEN+:W_SCHED_LEN]};
        A_ZC_ROOT: reg_read_data = {20'd0, shadow_reg[F_ZC_ROOT+:W_ZC]};
        A_ZC_PRIME: reg_read_data = {20'd0, shadow_reg[F_ZC_PRIME+:W_ZC]};
        A_ZC_K0: reg_read_data = {20'd0, shadow_reg[F_ZC_K0+:W_ZC]};
        A_ZC_LEN: reg_read_data = {19'd0, shadow_reg[F_ZC_LEN+:W_ZC_LEN]};
        A_ZC_SHIFT: reg_read_data = {20'd0, shadow_reg[F_ZC_SHIFT+:W_ZC]};
        A_ZC_AMP: reg_read_data = {16'd0, shadow_reg[F_ZC_AMP+:W_ZC_AMP]};
        A_ZC_RECIP: reg_read_data = recip_value;
        A_WIN_START: reg_read_data = {20'd0, shadow_reg[F_WIN_START+:W_WIN_START]};
        A_DET_CTRL: reg_read_data = word_det_ctrl;
        A_DET_THRESH: reg_read_data = {16'd0, shadow_reg[F_DET_THRESH+:W_DET_THRESH]};
        A_SNAP_SEL: reg_read_data = {12'd0, shadow_reg[F_SNAP+:W_SNAP]};
        A_EPOCH_LEN: reg_read_data = {16'd0, shadow_reg[F_EPOCH_LEN+:W_EPOCH_LEN]};
        A_PATH_COUNT: reg_read_data = detect_path_count;
        A_EPOCH_COUNT: reg_read_data = pdap_epoch_count;
        A_PDAP_SAT_COUNT: reg_read_data = pdap_saturation_count;
        A_DMA_ERROR: reg_read_data = {26'd0, dma_error_resp, 2'd0, dma_error_channel};
        A_DMA_ERROR_ADDR_LO: reg_read_data = dma_error_addr[31:0];
        A_DMA_ERROR_ADDR_HI: reg_read_data = dma_error_addr[63:32];
        default: reg_read_error = 1'b1;
      endcase
    end
  end

  // Period configuration from the applied registers
  assign cfg_period[`BW_CFG_FFT_SCALE] = active_reg[F_FFT_SCALE+:W_FFT_SCALE];
  assign cfg_period[`BW_CFG_EXCISE_EN] = active_reg[F_EXCISE_ENABLE];
  assign cfg_period[`BW_CFG_EXCISE_RATIO] = active_reg[F_EXCISE_RATIO+:W_EXCISE_RATIO];
  assign cfg_period[`BW_CFG_BEAM_BANK] = active_reg[F_BEAM_BANK];
  assign cfg_period[`BW_CFG_BEAM_SHIFT] = active_reg[F_BEAM_SHIFT+:W_BEAM_SHIFT];
  assign cfg_period[`BW_CFG_SWEEP] = {(16 * ENTRY_W) {1'b0}};
  assign cfg_period[`BW_CFG_ZC_ROOT] = active_reg[F_ZC_ROOT+:W_ZC];
  assign cfg_period[`BW_CFG_ZC_NZC] = active_reg[F_ZC_PRIME+:W_ZC];
  assign cfg_period[`BW_CFG_ZC_K0] = active_reg[F_ZC_K0+:W_ZC];
  assign cfg_period[`BW_CFG_ZC_LEN] = active_reg[F_ZC_LEN+:W_ZC_LEN];
  assign cfg_period[`BW_CFG_ZC_SHIFT] = active_reg[F_ZC_SHIFT+:W_ZC];
  assign cfg_period[`BW_CFG_ZC_RECIP] = recip_active_reg;
  assign cfg_period[`BW_CFG_ZC_AMP] = active_reg[F_ZC_AMP+:W_ZC_AMP];
  assign cfg_period[`BW_CFG_WIN_START] = active_reg[F_WIN_START+:W_WIN_START];
  assign cfg_period[`BW_CFG_DET_TAIL] = active_reg[F_DET_TAIL+:W_DET_TAIL];
  assign cfg_period[`BW_CFG_DET_THRESH] = active_reg[F_DET_THRESH+:W_DET_THRESH];
  assign cfg_period[`BW_CFG_DET_EN] = active_reg[F_DET_ENABLE];
  assign cfg_period[`BW_CFG_SNAP] = active_reg[F_SNAP+:W_SNAP];

  // Applied and direct settings
  assign cfg_enable = enable_reg;
  assign cfg_log2n = log2n_reg;
  assign cfg_tolerance = active_reg[F_TOLERANCE+:W_TOLERANCE];
  assign cfg_sched = active_reg[F_SCHED+:SCHED_W];
  assign cfg_sched_len = active_reg[F_SCHED_LEN+:W_SCHED_LEN];
  assign cfg_commit_apply = commit_apply_reg;
  assign cfg_dc_shift = active_reg[F_DC_SHIFT+:W_DC_SHIFT];
  assign cfg_sat_limit = active_reg[F_SAT_LIMIT+:W_SAT_LIMIT];
  assign cfg_drop_limit = active_reg[F_DROP_LIMIT+:W_DROP_LIMIT];
  assign cfg_var_floor = active_reg[F_VAR_FLOOR+:W_VAR_FLOOR];
  assign cfg_tone_enable = active_reg[F_TONE_ENABLE];
  assign cfg_tone_gain = active_reg[F_TONE_GAIN+:W_TONE_GAIN];
  assign cfg_tone_release_level = active_reg[F_TONE_LEVEL+:W_TONE_LEVEL];
  assign cfg_tone_release_periods = active_reg[F_TONE_PERIODS+:W_TONE_PERIODS];
  assign cfg_epoch_len = active_reg[F_EPOCH_LEN+:W_EPOCH_LEN];
  assign cmd_epoch_end = epoch_end_reg;
  assign cmd_unmask = unmask_reg;
  assign cfg_ring_base = ring_base_reg;
  assign cfg_ring_size = ring_size_reg;
  assign cfg_ring_read = ring_read_reg;
  assign cmd_ring_restart = restart_reg;
  assign irq = |(irq_status_reg & irq_enable_reg);

endmodule
