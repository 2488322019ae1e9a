// Register file of bw_csr

`include "bw_defs.vh"

module bw_csr_regs #(
    parameter SLOTS     = 16,
    parameter LOG2N_MAX = 12,
    parameter SHADOW_W  = 32
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           reg_write,
    input  wire [                   13:0] reg_write_word,
    input  wire [                   31:0] reg_write_data,
    input  wire [                    3:0] reg_write_strb,
    output reg                            reg_write_error,
    input  wire                           period_open,
    input  wire                           table_empty,
    output wire [           SHADOW_W-1:0] shadow,
    output wire [           SHADOW_W-1:0] active,
    output wire [                   31:0] recip_active,
    output wire [                   31:0] recip_value,
    output wire                           recip_ready,
    output wire                           enable,
    output wire                           enable_out,
    output wire [        `BW_LOG2N_W-1:0] log2n,
    output wire [        `BW_LOG2N_W-1:0] log2n_out,
    output wire                           host_bank,
    output wire                           host_adapted,
    output wire [                   12:0] irq_enable,
    output wire                           commit_pending,
    output wire                           commit_apply,
    output wire                           commit_break,
    output wire                           apply,
    output wire                           window_ok,
    output wire [`BW_DMA_CHANNELS*64-1:0] ring_base,
    output wire [`BW_DMA_CHANNELS*32-1:0] ring_size,
    output wire [`BW_DMA_CHANNELS*32-1:0] ring_read
);

  // Register map
  localparam CH = `BW_DMA_CHANNELS;
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam STEPS = `BW_SCHED_STEPS;
  localparam SCHED_W = STEPS * SLOTS * ENTRY_W;
  localparam IRQ_W = 13;
  localparam [2:0] CHANNEL_COUNT = CH[2:0];
  localparam [`BW_LOG2N_W-1:0] LOG2N_LIMIT = LOG2N_MAX[`BW_LOG2N_W-1:0];

  // Writable register addresses and ring words
  `include "bw_csr_write_map.vh"

  // Control bits
  localparam CTRL_ENABLE = 0;
  localparam CTRL_COMMIT = 1;

  // Shadowed fields, widths and positions
  `include "bw_csr_fields.vh"

  // Byte-strobe merge
  function [31:0] blend;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    begin
      blend = (old & ~mask) | (data & mask);
    end
  endfunction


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
      shadow_reset[F_COH_KP+:W_COH_SHIFT] = 5'd2;
      shadow_reset[F_COH_KI+:W_COH_SHIFT] = 5'd3;
      shadow_reset[F_COH_THRESHOLD+:W_COH_THRESHOLD] = 16'd546;
      shadow_reset[F_COH_COUNT+:W_COH_COUNT] = 8'd8;
      shadow_reset[F_COH_LOCKED_KP+:W_COH_SHIFT] = 5'd2;
      shadow_reset[F_COH_LOCKED_KI+:W_COH_SHIFT] = 5'd3;
      for (reset_slot = 0; reset_slot < SLOTS; reset_slot = reset_slot + 1) begin
        shadow_reset[F_SCHED+reset_slot*ENTRY_W+:ENTRY_W] = sweep_entry;
      end
    end
  endfunction

  localparam [SHADOW_W-1:0] SHADOW_RESET = shadow_reset(SWEEP_RESET);

  // Settings whose change breaks coherent blocks
  function [SHADOW_W-1:0] break_fields;
    input [SHADOW_W-1:0] base;
    begin
      break_fields = base;
      break_fields[F_FFT_SCALE+:W_FFT_SCALE] = {W_FFT_SCALE{1'b1}};
      break_fields[F_EXCISE_ENABLE] = 1'b1;
      break_fields[F_EXCISE_RATIO+:W_EXCISE_RATIO] = {W_EXCISE_RATIO{1'b1}};
      break_fields[F_BEAM_BANK] = 1'b1;
      break_fields[F_BEAM_SHIFT+:W_BEAM_SHIFT] = {W_BEAM_SHIFT{1'b1}};
      break_fields[F_SCHED_LEN+:W_SCHED_LEN] = {W_SCHED_LEN{1'b1}};
      break_fields[F_SCHED+:SCHED_W] = {SCHED_W{1'b1}};
      break_fields[F_ZC_ROOT+:W_ZC] = {W_ZC{1'b1}};
      break_fields[F_ZC_PRIME+:W_ZC] = {W_ZC{1'b1}};
      break_fields[F_ZC_K0+:W_ZC] = {W_ZC{1'b1}};
      break_fields[F_ZC_LEN+:W_ZC_LEN] = {W_ZC_LEN{1'b1}};
      break_fields[F_ZC_SHIFT+:W_ZC] = {W_ZC{1'b1}};
      break_fields[F_ZC_AMP+:W_ZC_AMP] = {W_ZC_AMP{1'b1}};
      break_fields[F_WIN_START+:W_WIN_START] = {W_WIN_START{1'b1}};
      break_fields[F_COH_ENABLE] = 1'b1;
      break_fields[F_COH_K+:W_COH_K] = {W_COH_K{1'b1}};
      break_fields[F_COH_MODE+:W_COH_MODE] = {W_COH_MODE{1'b1}};
      break_fields[F_COH_SEED+:W_COH_SEED] = {W_COH_SEED{1'b1}};
    end
  endfunction

  localparam [SHADOW_W-1:0] BREAK_FIELDS = break_fields({SHADOW_W{1'b0}});


  // Storage
  reg  [   SHADOW_W-1:0] shadow_reg;
  reg  [   SHADOW_W-1:0] active_reg;
  reg  [           31:0] recip_active_reg;
  reg                    enable_reg;
  reg                    enable_out_reg;
  reg                    commit_pending_reg;
  reg                    commit_apply_reg;
  reg                    commit_break_reg;
  reg  [`BW_LOG2N_W-1:0] log2n_reg;
  reg  [`BW_LOG2N_W-1:0] log2n_out_reg;
  reg                    host_bank_reg;
  reg                    host_adapted_reg;
  reg  [      IRQ_W-1:0] irq_enable_reg;
  reg                    recip_start_reg;

  // Reciprocal of the prime length
  wire                   recip_busy;

  bw_zc_recip u_recip (
      .clk  (clk),
      .rst  (rst),
      .start(recip_start_reg),
      .nzc  (shadow_reg[F_ZC_PRIME+:W_ZC]),
      .busy (recip_busy),
      .recip(recip_value)
  );

  assign recip_ready = ~recip_start_reg & ~recip_busy;

  // Decode the write
  wire [15:0] write_addr = {reg_write_word, 2'b00};
  wire [31:0] write_mask = {
    {8{reg_write_strb[3]}}, {8{reg_write_strb[2]}}, {8{reg_write_strb[1]}}, {8{reg_write_strb[0]}}
  };
  wire [13:0] sched_offset = reg_write_word - A_SCHED_STEP[15:2];
  wire write_sched = sched_offset < 14'd8;
  wire [2:0] write_channel = ring_channel(write_addr[7:5]);
  wire [2:0] write_ring_field = write_addr[4:2];
  wire write_ring = ring_hit(write_addr[15:5], CHANNEL_COUNT) && (write_ring_field <= RING_READ);

  // Merge the schedule write, eight slots of 4 bits a word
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
            wire [ENTRY_W-1:0] strobe = write_mask[slot_index*4+:ENTRY_W];
            wire [ENTRY_W-1:0] old = shadow_reg[F_SCHED+LSB+:ENTRY_W];
            assign sched_written[LSB+:ENTRY_W] = (write_sched_word == WORD) ?
                ((old & ~strobe) | (reg_write_data[slot_index*4+:ENTRY_W] & strobe)) : old;
          end
        end
      end
    end
  endgenerate

  // Old words of the composite registers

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
  wire [31:0] word_coh_ctrl = {
    22'd0,
    shadow_reg[F_COH_MODE+:W_COH_MODE],
    shadow_reg[F_COH_K+:W_COH_K],
    3'd0,
    shadow_reg[F_COH_ENABLE]
  };
  wire [31:0] word_coh_loop = {
    19'd0, shadow_reg[F_COH_KI+:W_COH_SHIFT], 3'd0, shadow_reg[F_COH_KP+:W_COH_SHIFT]
  };
  wire [31:0] word_coh_lock = {
    8'd0, shadow_reg[F_COH_COUNT+:W_COH_COUNT], shadow_reg[F_COH_THRESHOLD+:W_COH_THRESHOLD]
  };
  wire [31:0] word_coh_loop_locked = {
    15'd0,
    shadow_reg[F_COH_LOCKED_ENABLE],
    3'd0,
    shadow_reg[F_COH_LOCKED_KI+:W_COH_SHIFT],
    3'd0,
    shadow_reg[F_COH_LOCKED_KP+:W_COH_SHIFT]
  };
  wire [31:0] word_cov_ctrl = {
    20'd0,
    shadow_reg[F_COV_LOAD+:W_COV_LOAD],
    1'b0,
    shadow_reg[F_COV_M+:W_COV_M],
    shadow_reg[F_COV_MODE],
    shadow_reg[F_COV_HOLD],
    shadow_reg[F_COV_NULL],
    shadow_reg[F_COV_ESTIMATE]
  };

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
        A_DET_THRESH, A_SNAP_SEL, A_EPOCH_LEN, A_COH_CTRL, A_COH_SEED, A_COH_LOOP,
        A_COH_LOCK, A_COH_GATE, A_COH_LOOP_LOCKED, A_COV_CTRL, A_COV_QUIET: begin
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

  // Only FFT_SIZE can refuse its data, so every other write takes effect
  // without waiting for the size check
  wire write_ok = reg_write & ~reg_write_error;
  wire write_size = write_ok && (write_addr == A_FFT_SIZE);
  wire commit_request = reg_write && (write_addr == A_CTRL) && reg_write_strb[0] &&
                        reg_write_data[CTRL_COMMIT];

  // Apply the commit at the period opening
  wire [12:0] window_limit = (13'd1 << log2n_reg) - 13'd1024;
  assign window_ok = {1'b0, shadow_reg[F_WIN_START+:W_WIN_START]} <= window_limit;
  assign apply = commit_pending_reg & recip_ready & (period_open | ~enable_reg);

  wire [SHADOW_W-1:0] window_keep_mask = {
    {(SHADOW_W - F_WIN_START - W_WIN_START) {1'b0}}, {W_WIN_START{~window_ok}}, {F_WIN_START{1'b0}}
  };
  wire [SHADOW_W-1:0] active_next = (shadow_reg & ~window_keep_mask) |
                                    (active_reg & window_keep_mask);

  // Compare what the commit would apply with what is applied
  wire breaking = |((active_next ^ active_reg) & BREAK_FIELDS);

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= SHADOW_RESET;
      recip_active_reg <= 32'd0;
      commit_pending_reg <= 1'b0;
      commit_apply_reg <= 1'b0;
      commit_break_reg <= 1'b0;
    end else begin
      if (apply) begin
        active_reg <= active_next;
        recip_active_reg <= recip_value;
      end
      commit_pending_reg <= commit_request | (commit_pending_reg & ~apply);
      commit_apply_reg   <= apply;
      commit_break_reg   <= apply & breaking;
    end
  end

  // Write the shadow registers
  always @(posedge clk) begin
    if (rst) begin
      shadow_reg <= SHADOW_RESET;
      recip_start_reg <= 1'b0;
    end else begin
      recip_start_reg <= reg_write && (write_addr == A_ZC_PRIME) && (reg_write_strb[1:0] != 2'b00);
      if (reg_write) begin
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
          A_COH_CTRL: begin
            shadow_reg[F_COH_ENABLE] <= blend(word_coh_ctrl, reg_write_data, write_mask) [0];
            shadow_reg[F_COH_K+:W_COH_K] <= blend(word_coh_ctrl, reg_write_data, write_mask) [7:4];
            shadow_reg[F_COH_MODE+:W_COH_MODE] <= blend(
                word_coh_ctrl, reg_write_data, write_mask
            ) [9:8];
          end
          A_COH_SEED: begin
            shadow_reg[F_COH_SEED+:W_COH_SEED] <=
                blend(shadow_reg[F_COH_SEED+:W_COH_SEED], reg_write_data, write_mask);
          end
          A_COH_LOOP: begin
            shadow_reg[F_COH_KP+:W_COH_SHIFT] <= blend(
                word_coh_loop, reg_write_data, write_mask
            ) [4:0];
            shadow_reg[F_COH_KI+:W_COH_SHIFT] <= blend(
                word_coh_loop, reg_write_data, write_mask
            ) [12:8];
          end
          A_COH_LOCK: begin
            shadow_reg[F_COH_THRESHOLD+:W_COH_THRESHOLD] <= blend(
                word_coh_lock, reg_write_data, write_mask
            ) [15:0];
            shadow_reg[F_COH_COUNT+:W_COH_COUNT] <= blend(
                word_coh_lock, reg_write_data, write_mask
            ) [23:16];
          end
          A_COH_GATE: begin
            shadow_reg[F_COH_GATE+:W_COH_GATE] <=
                blend({12'd0, shadow_reg[F_COH_GATE+:W_COH_GATE]}, reg_write_data,
                      write_mask) [W_COH_GATE-1:0];
          end
          A_COH_LOOP_LOCKED: begin
            shadow_reg[F_COH_LOCKED_KP+:W_COH_SHIFT] <= blend(
                word_coh_loop_locked, reg_write_data, write_mask
            ) [4:0];
            shadow_reg[F_COH_LOCKED_KI+:W_COH_SHIFT] <= blend(
                word_coh_loop_locked, reg_write_data, write_mask
            ) [12:8];
            shadow_reg[F_COH_LOCKED_ENABLE] <= blend(
                word_coh_loop_locked, reg_write_data, write_mask
            ) [16];
          end
          A_COV_CTRL: begin
            shadow_reg[F_COV_ESTIMATE] <= blend(word_cov_ctrl, reg_write_data, write_mask) [0];
            shadow_reg[F_COV_NULL] <= blend(word_cov_ctrl, reg_write_data, write_mask) [1];
            shadow_reg[F_COV_HOLD] <= blend(word_cov_ctrl, reg_write_data, write_mask) [2];
            shadow_reg[F_COV_MODE] <= blend(word_cov_ctrl, reg_write_data, write_mask) [3];
            shadow_reg[F_COV_M+:W_COV_M] <= blend(word_cov_ctrl, reg_write_data, write_mask) [6:4];
            shadow_reg[F_COV_LOAD+:W_COV_LOAD] <= blend(
                word_cov_ctrl, reg_write_data, write_mask
            ) [11:8];
          end
          A_COV_QUIET: begin
            shadow_reg[F_COV_QUIET] <=
                blend({31'd0, shadow_reg[F_COV_QUIET]}, reg_write_data, write_mask) [0];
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

  // Write the direct registers, with a copy of each applied setting for the ports
  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= 1'b0;
      enable_out_reg <= 1'b0;
      log2n_reg <= LOG2N_LIMIT;
      log2n_out_reg <= LOG2N_LIMIT;
      host_bank_reg <= 1'b1;
      host_adapted_reg <= 1'b0;
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      if (reg_write && write_addr == A_CTRL) begin
        enable_reg <= blend({31'd0, enable_reg}, reg_write_data, write_mask) [CTRL_ENABLE];
        enable_out_reg <= blend({31'd0, enable_reg}, reg_write_data, write_mask) [CTRL_ENABLE];
      end
      if (write_size) begin
        log2n_reg <= size_new;
        log2n_out_reg <= size_new;
      end
      if (reg_write && write_addr == A_HOST_BANK) begin
        host_bank_reg <= blend({31'd0, host_bank_reg}, reg_write_data, write_mask) [0];
        host_adapted_reg <= blend({30'd0, host_adapted_reg, 1'b0}, reg_write_data, write_mask) [1];
      end
      if (reg_write && write_addr == A_IRQ_ENABLE) begin
        irq_enable_reg <=
            blend({{(32 - IRQ_W) {1'b0}}, irq_enable_reg}, reg_write_data, write_mask) [IRQ_W-1:0];
      end
    end
  end


  // Ring registers of each channel
  genvar channel;
  generate
    for (channel = 0; channel < CH; channel = channel + 1) begin : g_ring
      localparam [2:0] CHANNEL = channel;
      reg  [31:0] base_lo_reg;
      reg  [31:0] base_hi_reg;
      reg  [31:0] size_reg;
      reg  [31:0] read_reg;
      wire        hit = reg_write && write_ring && (write_channel == CHANNEL);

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

      assign ring_base[channel*64+:64] = {base_hi_reg, base_lo_reg};
      assign ring_size[channel*32+:32] = size_reg;
      assign ring_read[channel*32+:32] = read_reg;
    end
  endgenerate

  assign shadow = shadow_reg;
  assign active = active_reg;
  assign recip_active = recip_active_reg;
  assign enable = enable_reg;
  assign enable_out = enable_out_reg;
  assign log2n = log2n_reg;
  assign log2n_out = log2n_out_reg;
  assign host_bank = host_bank_reg;
  assign host_adapted = host_adapted_reg;
  assign irq_enable = irq_enable_reg;
  assign commit_pending = commit_pending_reg;
  assign commit_apply = commit_apply_reg;
  assign commit_break = commit_break_reg;

endmodule
