// Read multiplexer of bw_csr

`include "bw_defs.vh"

module bw_csr_read #(
    parameter LANES     = 16,
    parameter SLOTS     = 16,
    parameter LOG2N_MAX = 12,
    parameter SHADOW_W  = 32
) (
    input  wire [                   13:0] reg_read_word,
    output reg  [                   31:0] reg_read_data,
    output reg                            reg_read_error,
    input  wire [           SHADOW_W-1:0] shadow,
    input  wire                           enable,
    input  wire [        `BW_LOG2N_W-1:0] log2n,
    input  wire                           commit_pending,
    input  wire                           host_bank,
    input  wire                           host_adapted,
    input  wire [                   31:0] recip_value,
    input  wire                           recip_ready,
    input  wire [                   12:0] irq_status,
    input  wire [                   12:0] irq_enable,
    input  wire [                    4:0] excise_zeroed,
    input  wire [        `BW_INDEX_W-1:0] excise_over,
    input  wire [`BW_DMA_CHANNELS*64-1:0] ring_base,
    input  wire [`BW_DMA_CHANNELS*32-1:0] ring_size,
    input  wire [`BW_DMA_CHANNELS*32-1:0] ring_read,
    input  wire                           framer_locked,
    input  wire                           table_empty,
    input  wire [               32*8-1:0] framer_counters,
    input  wire [              LANES-1:0] lane_mask,
    input  wire [           LANES*32-1:0] lane_power,
    input  wire [           LANES*32-1:0] lane_variance,
    input  wire [           LANES*16-1:0] lane_sat_count,
    input  wire [           LANES*16-1:0] lane_drop_count,
    input  wire [                    1:0] tone_state,
    input  wire [                   31:0] tone_freq,
    input  wire [                    1:0] beam_bank_busy,
    input  wire [           SLOTS*32-1:0] detect_floor,
    input  wire [                   31:0] detect_path_count,
    input  wire [                   31:0] pdap_epoch_count,
    input  wire                           pdap_draining,
    input  wire [                   31:0] pdap_saturation_count,
    input  wire [`BW_DMA_CHANNELS*32-1:0] ring_write,
    input  wire [`BW_DMA_CHANNELS*32-1:0] ring_admit,
    input  wire [`BW_DMA_CHANNELS*32-1:0] ring_drops,
    input  wire [   `BW_DMA_CHANNELS-1:0] ring_stopped,
    input  wire [                    2:0] dma_error_channel,
    input  wire [                    1:0] dma_error_resp,
    input  wire [                   63:0] dma_error_addr,
    input  wire [                   31:0] coh_frequency,
    input  wire [                   31:0] coh_phase,
    input  wire [                   15:0] coh_error,
    input  wire                           coh_locked,
    input  wire [                   31:0] coh_blocks,
    input  wire [                   31:0] coh_observed,
    input  wire [                   31:0] coh_skipped,
    input  wire [                   31:0] coh_aborted,
    input  wire [                   31:0] coh_written,
    input  wire [          `BW_SET_W-1:0] set_applied_number,
    input  wire                           set_waiting,
    input  wire                           null_solving,
    input  wire [                    3:0] cov_open,
    input  wire [                    3:0] cov_complete,
    input  wire [               32*4-1:0] cov_counts,
    input  wire [                   31:0] round_drop_count,
    input  wire [                   31:0] clamped_count,
    input  wire [                   31:0] nonpositive_count,
    input  wire [                   31:0] cov_written,
    input  wire [               32*5-1:0] framer_cov_counters,
    input  wire [                   31:0] fallback_count,
    input  wire [                   31:0] saturated_count
);

  // Register map
  localparam CH = `BW_DMA_CHANNELS;
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam STEPS = `BW_SCHED_STEPS;
  localparam IRQ_W = 13;
  localparam RINGS = 5;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam [4:0] LANE_COUNT = LANES[4:0];
  localparam [4:0] SLOT_COUNT = SLOTS[4:0];
  localparam [2:0] CHANNEL_COUNT = CH[2:0];
  localparam [15:0] ID_VALUE_HI = 16'h4257;
  localparam [15:0] ID_VALUE_LO = 16'h0001;

  // Writable register addresses and ring words
  `include "bw_csr_write_map.vh"

  // Read-only register addresses
  localparam [15:0] A_ID = 16'h000;
  localparam [15:0] A_PARAMS = 16'h004;
  localparam [15:0] A_STATUS = 16'h00C;
  localparam [15:0] A_TONE_STATUS = 16'h058;
  localparam [15:0] A_TONE_FREQ = 16'h05C;
  localparam [15:0] A_LANE_MASK = 16'h060;
  localparam [15:0] A_EXCISE_STAT = 16'h088;
  localparam [15:0] A_ZC_RECIP = 16'h118;
  localparam [15:0] A_PATH_COUNT = 16'h154;
  localparam [15:0] A_EPOCH_COUNT = 16'h158;
  localparam [15:0] A_PDAP_SAT_COUNT = 16'h15C;
  localparam [15:0] A_COH_FREQ = 16'h190;
  localparam [15:0] A_COH_PHASE = 16'h194;
  localparam [15:0] A_COH_ERROR = 16'h198;
  localparam [15:0] A_COH_STATUS = 16'h19C;
  localparam [15:0] A_COH_BLOCKS = 16'h1A0;
  localparam [15:0] A_COH_OBSERVED = 16'h1A4;
  localparam [15:0] A_COH_SKIPPED = 16'h1A8;
  localparam [15:0] A_COH_ABORTED = 16'h1AC;
  localparam [15:0] A_COH_WRITTEN = 16'h1B0;
  localparam [15:0] A_COV_SET = 16'h1C8;
  localparam [15:0] A_COV_STATUS = 16'h1CC;
  localparam [15:0] A_COV_STARTED = 16'h1D0;
  localparam [15:0] A_COV_BLOCKS = 16'h1D4;
  localparam [15:0] A_COV_ABORTED = 16'h1D8;
  localparam [15:0] A_COV_WRITTEN = 16'h1DC;
  localparam [15:0] A_COV_TRAINED = 16'h1E0;
  localparam [15:0] A_COV_QUIET_PERIODS = 16'h1E4;
  localparam [15:0] A_COV_SETS_APPLIED = 16'h1E8;
  localparam [15:0] A_COV_SETS_DISCARDED = 16'h1EC;
  localparam [15:0] A_COV_FALLBACK = 16'h1F0;
  localparam [15:0] A_COV_SATURATED = 16'h1F4;
  localparam [15:0] A_COV_ADAPTED = 16'h1F8;
  localparam [15:0] A_COV_SETS = 16'h1FC;
  localparam [15:0] A_COV_ROUNDS_DROPPED = 16'h2C0;
  localparam [15:0] A_COV_CLAMPED = 16'h2C4;
  localparam [15:0] A_COV_NONPOSITIVE = 16'h2C8;
  localparam [15:0] A_DMA_ERROR = 16'h260;
  localparam [15:0] A_DMA_ERROR_ADDR_LO = 16'h264;
  localparam [15:0] A_DMA_ERROR_ADDR_HI = 16'h268;
  localparam [15:0] A_COUNTERS = 16'h300;
  localparam [15:0] A_LANE_STATS = 16'h400;
  localparam [15:0] A_SLOT_FLOOR = 16'h500;

  // Read-only ring register words
  localparam [2:0] RING_WRITE = 3'd4;
  localparam [2:0] RING_ADMIT = 3'd5;
  localparam [2:0] RING_DROPS = 3'd6;

  // Lane statistic words
  localparam [1:0] LANE_POWER = 2'd0;
  localparam [1:0] LANE_VARIANCE = 2'd1;
  localparam [1:0] LANE_COUNTS = 2'd2;

  // Shadowed fields, widths and positions
  `include "bw_csr_fields.vh"

  // Sweep schedule words, eight slots of 4 bits each
  wire [31:0] sched_word[0:2*STEPS-1];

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
            assign sched_word[WORD][slot_index*4+:4] = {1'b0, shadow[F_SCHED+LSB+:ENTRY_W]};
          end else begin : g_absent
            assign sched_word[WORD][slot_index*4+:4] = 4'd0;
          end
        end
      end
    end
  endgenerate

  // Words of the composite registers
  wire [RINGS-1:0] stopped_word;
  wire [31:0] word_tone_ctrl = {
    20'd0,
    shadow[F_TONE_PERIODS+:W_TONE_PERIODS],
    shadow[F_TONE_GAIN+:W_TONE_GAIN],
    3'd0,
    shadow[F_TONE_ENABLE]
  };
  wire [31:0] word_det_ctrl = {26'd0, shadow[F_DET_TAIL+:W_DET_TAIL], 3'd0, shadow[F_DET_ENABLE]};
  wire [31:0] word_coh_ctrl = {
    22'd0, shadow[F_COH_MODE+:W_COH_MODE], shadow[F_COH_K+:W_COH_K], 3'd0, shadow[F_COH_ENABLE]
  };
  wire [31:0] word_coh_loop = {
    19'd0, shadow[F_COH_KI+:W_COH_SHIFT], 3'd0, shadow[F_COH_KP+:W_COH_SHIFT]
  };
  wire [31:0] word_coh_lock = {
    8'd0, shadow[F_COH_COUNT+:W_COH_COUNT], shadow[F_COH_THRESHOLD+:W_COH_THRESHOLD]
  };
  wire [31:0] word_coh_loop_locked = {
    15'd0,
    shadow[F_COH_LOCKED_ENABLE],
    3'd0,
    shadow[F_COH_LOCKED_KI+:W_COH_SHIFT],
    3'd0,
    shadow[F_COH_LOCKED_KP+:W_COH_SHIFT]
  };
  wire [31:0] word_cov_ctrl = {
    20'd0,
    shadow[F_COV_LOAD+:W_COV_LOAD],
    1'b0,
    shadow[F_COV_M+:W_COV_M],
    shadow[F_COV_MODE],
    shadow[F_COV_HOLD],
    shadow[F_COV_NULL],
    shadow[F_COV_ESTIMATE]
  };
  wire [31:0] word_cov_status = {20'd0, cov_complete, cov_open, 2'd0, set_waiting, null_solving};
  wire [31:0] word_status = {
    17'd0,
    stopped_word[4],
    tone_state,
    stopped_word[3:0],
    1'b0,
    beam_bank_busy,
    pdap_draining,
    ~recip_ready,
    commit_pending,
    table_empty,
    framer_locked
  };
  wire [31:0] word_params = {8'd0, DEPTH[3:0], LOG2N_MAX[3:0], SLOTS[7:0], LANES[7:0]};

  // Ring words and stopped bits of each channel
  wire [31:0] ring_word[0:63];

  genvar channel;
  generate
    for (channel = 0; channel < CH; channel = channel + 1) begin : g_ring
      localparam [2:0] CHANNEL = channel;
      assign ring_word[{CHANNEL, RING_BASE_LO}] = ring_base[channel*64+:32];
      assign ring_word[{CHANNEL, RING_BASE_HI}] = ring_base[channel*64+32+:32];
      assign ring_word[{CHANNEL, RING_SIZE}] = ring_size[channel*32+:32];
      assign ring_word[{CHANNEL, RING_READ}] = ring_read[channel*32+:32];
      assign ring_word[{CHANNEL, RING_WRITE}] = ring_write[channel*32+:32];
      assign ring_word[{CHANNEL, RING_ADMIT}] = ring_admit[channel*32+:32];
      assign ring_word[{CHANNEL, RING_DROPS}] = ring_drops[channel*32+:32];
      assign ring_word[{CHANNEL, 3'd7}] = 32'd0;
      assign stopped_word[channel] = ring_stopped[channel];
    end
    for (channel = CH; channel < 8; channel = channel + 1) begin : g_no_ring
      localparam [2:0] CHANNEL = channel;
      if (channel < RINGS) begin : g_stopped
        assign stopped_word[channel] = 1'b0;
      end
      genvar field;
      for (field = 0; field < 8; field = field + 1) begin : g_field
        localparam [2:0] FIELD = field;
        assign ring_word[{CHANNEL, FIELD}] = 32'd0;
      end
    end
  endgenerate


  // Decode the read
  wire [15:0] read_addr = {reg_read_word, 2'b00};
  wire [13:0] read_sched_offset = reg_read_word - A_SCHED_STEP[15:2];
  wire [2:0] read_channel = ring_channel(read_addr[7:5]);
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
    if (ring_hit(read_addr[15:5], CHANNEL_COUNT)) begin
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
        A_CTRL: reg_read_data = {30'd0, commit_pending, enable};
        A_STATUS: reg_read_data = word_status;
        A_IRQ_STATUS: reg_read_data = {{(32 - IRQ_W) {1'b0}}, irq_status};
        A_IRQ_ENABLE: reg_read_data = {{(32 - IRQ_W) {1'b0}}, irq_enable};
        A_FFT_SIZE: reg_read_data = {28'd0, log2n};
        A_TOLERANCE: reg_read_data = {24'd0, shadow[F_TOLERANCE+:W_TOLERANCE]};
        A_FFT_SCALE: reg_read_data = {20'd0, shadow[F_FFT_SCALE+:W_FFT_SCALE]};
        A_DC_SHIFT: reg_read_data = {28'd0, shadow[F_DC_SHIFT+:W_DC_SHIFT]};
        A_SAT_LIMIT: reg_read_data = {16'd0, shadow[F_SAT_LIMIT+:W_SAT_LIMIT]};
        A_DROP_LIMIT: reg_read_data = {16'd0, shadow[F_DROP_LIMIT+:W_DROP_LIMIT]};
        A_VAR_FLOOR: reg_read_data = shadow[F_VAR_FLOOR+:W_VAR_FLOOR];
        A_TONE_CTRL: reg_read_data = word_tone_ctrl;
        A_TONE_RELEASE: reg_read_data = shadow[F_TONE_LEVEL+:W_TONE_LEVEL];
        A_TONE_STATUS: reg_read_data = {30'd0, tone_state};
        A_TONE_FREQ: reg_read_data = tone_freq;
        A_LANE_MASK: reg_read_data = {{(32 - LANES) {1'b0}}, lane_mask};
        A_LANE_UNMASK: reg_read_data = 32'd0;
        A_EXCISE_CTRL: reg_read_data = {31'd0, shadow[F_EXCISE_ENABLE]};
        A_EXCISE_RATIO: reg_read_data = {16'd0, shadow[F_EXCISE_RATIO+:W_EXCISE_RATIO]};
        A_EXCISE_STAT: begin
          reg_read_data = {{(16 - `BW_INDEX_W) {1'b0}}, excise_over, 11'd0, excise_zeroed};
        end
        A_BEAM_BANK: reg_read_data = {31'd0, shadow[F_BEAM_BANK]};
        A_BEAM_SHIFT: reg_read_data = {28'd0, shadow[F_BEAM_SHIFT+:W_BEAM_SHIFT]};
        A_HOST_BANK: reg_read_data = {30'd0, host_adapted, host_bank};
        A_SCHED_LEN: reg_read_data = {29'd0, shadow[F_SCHED_LEN+:W_SCHED_LEN]};
        A_ZC_ROOT: reg_read_data = {20'd0, shadow[F_ZC_ROOT+:W_ZC]};
        A_ZC_PRIME: reg_read_data = {20'd0, shadow[F_ZC_PRIME+:W_ZC]};
        A_ZC_K0: reg_read_data = {20'd0, shadow[F_ZC_K0+:W_ZC]};
        A_ZC_LEN: reg_read_data = {19'd0, shadow[F_ZC_LEN+:W_ZC_LEN]};
        A_ZC_SHIFT: reg_read_data = {20'd0, shadow[F_ZC_SHIFT+:W_ZC]};
        A_ZC_AMP: reg_read_data = {16'd0, shadow[F_ZC_AMP+:W_ZC_AMP]};
        A_ZC_RECIP: reg_read_data = recip_value;
        A_WIN_START: reg_read_data = {20'd0, shadow[F_WIN_START+:W_WIN_START]};
        A_DET_CTRL: reg_read_data = word_det_ctrl;
        A_DET_THRESH: reg_read_data = {16'd0, shadow[F_DET_THRESH+:W_DET_THRESH]};
        A_SNAP_SEL: reg_read_data = {12'd0, shadow[F_SNAP+:W_SNAP]};
        A_EPOCH_LEN: reg_read_data = {16'd0, shadow[F_EPOCH_LEN+:W_EPOCH_LEN]};
        A_PATH_COUNT: reg_read_data = detect_path_count;
        A_EPOCH_COUNT: reg_read_data = pdap_epoch_count;
        A_PDAP_SAT_COUNT: reg_read_data = pdap_saturation_count;
        A_DMA_ERROR: reg_read_data = {26'd0, dma_error_resp, 1'b0, dma_error_channel};
        A_DMA_ERROR_ADDR_LO: reg_read_data = dma_error_addr[31:0];
        A_DMA_ERROR_ADDR_HI: reg_read_data = dma_error_addr[63:32];
        A_COH_CTRL: reg_read_data = word_coh_ctrl;
        A_COH_SEED: reg_read_data = shadow[F_COH_SEED+:W_COH_SEED];
        A_COH_LOOP: reg_read_data = word_coh_loop;
        A_COH_LOCK: reg_read_data = word_coh_lock;
        A_COH_FREQ: reg_read_data = coh_frequency;
        A_COH_PHASE: reg_read_data = coh_phase;
        A_COH_ERROR: reg_read_data = {{16{coh_error[15]}}, coh_error};
        A_COH_STATUS: reg_read_data = {31'd0, coh_locked};
        A_COH_BLOCKS: reg_read_data = coh_blocks;
        A_COH_OBSERVED: reg_read_data = coh_observed;
        A_COH_SKIPPED: reg_read_data = coh_skipped;
        A_COH_ABORTED: reg_read_data = coh_aborted;
        A_COH_WRITTEN: reg_read_data = coh_written;
        A_COH_GATE: reg_read_data = {12'd0, shadow[F_COH_GATE+:W_COH_GATE]};
        A_COH_LOOP_LOCKED: reg_read_data = word_coh_loop_locked;
        A_COV_CTRL: reg_read_data = word_cov_ctrl;
        A_COV_QUIET: reg_read_data = {31'd0, shadow[F_COV_QUIET]};
        A_COV_SET: reg_read_data = {{(32 - `BW_SET_W) {1'b0}}, set_applied_number};
        A_COV_STATUS: reg_read_data = word_cov_status;
        A_COV_STARTED: reg_read_data = cov_counts[0+:32];
        A_COV_BLOCKS: reg_read_data = cov_counts[32+:32];
        A_COV_ABORTED: reg_read_data = cov_counts[64+:32];
        A_COV_WRITTEN: reg_read_data = cov_written;
        A_COV_TRAINED: reg_read_data = cov_counts[96+:32];
        A_COV_QUIET_PERIODS: reg_read_data = framer_cov_counters[0+:32];
        A_COV_SETS_APPLIED: reg_read_data = framer_cov_counters[32+:32];
        A_COV_SETS_DISCARDED: reg_read_data = framer_cov_counters[64+:32];
        A_COV_FALLBACK: reg_read_data = fallback_count;
        A_COV_SATURATED: reg_read_data = saturated_count;
        A_COV_ADAPTED: reg_read_data = framer_cov_counters[128+:32];
        A_COV_SETS: reg_read_data = framer_cov_counters[96+:32];
        A_COV_ROUNDS_DROPPED: reg_read_data = round_drop_count;
        A_COV_CLAMPED: reg_read_data = clamped_count;
        A_COV_NONPOSITIVE: reg_read_data = nonpositive_count;
        default: reg_read_error = 1'b1;
      endcase
    end
  end

endmodule
