// Interrupts and commands of bw_csr

`include "bw_defs.vh"

module bw_csr_events #(
    parameter LANES = 16
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        reg_write,
    input  wire [                13:0] reg_write_word,
    input  wire [                31:0] reg_write_data,
    input  wire [                 3:0] reg_write_strb,
    input  wire                        apply,
    input  wire                        window_ok,
    input  wire [                12:0] irq_enable,
    input  wire                        event_slip,
    input  wire                        event_cancel,
    input  wire                        event_table_full,
    input  wire                        event_lane_masked,
    input  wire                        event_ifft_saturation,
    input  wire                        event_epoch_drained,
    input  wire                        event_dma_error,
    input  wire                        event_coh_unlock,
    input  wire                        event_set_applied,
    input  wire                        event_fallback,
    input  wire [                 3:0] event_saturated,
    input  wire [                 3:0] event_clamped,
    input  wire [                 9:0] event_nonpositive,
    input  wire                        set_done,
    input  wire                        set_discard,
    input  wire                        cov_event_started,
    input  wire                        cov_event_completed,
    input  wire                        cov_event_trained,
    input  wire [                 3:0] cov_event_aborted,
    input  wire                        cov_event_dropped,
    input  wire                        excise_stat_valid,
    input  wire [                 4:0] excise_stat_zeroed,
    input  wire [     `BW_INDEX_W-1:0] excise_stat_over,
    output wire [                12:0] irq_status,
    output wire [                31:0] fallback_count,
    output wire [                31:0] saturated_count,
    output wire [            32*4-1:0] cov_counts,
    output wire [                31:0] round_drop_count,
    output wire [                31:0] clamped_count,
    output wire [                31:0] nonpositive_count,
    output wire [                 4:0] excise_zeroed,
    output wire [     `BW_INDEX_W-1:0] excise_over,
    output wire                        irq,
    output wire                        cmd_epoch_end,
    output wire [`BW_DMA_CHANNELS-1:0] cmd_ring_restart,
    output wire [           LANES-1:0] cmd_unmask
);

  // Addresses and bits of the commands
  localparam CH = `BW_DMA_CHANNELS;
  localparam IRQ_W = 13;
  localparam [15:0] A_CTRL = 16'h008;
  localparam [15:0] A_IRQ_STATUS = 16'h010;
  localparam [15:0] A_LANE_UNMASK = 16'h064;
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
  localparam IRQ_COH_UNLOCK = 10;
  localparam IRQ_SET_APPLIED = 11;
  localparam IRQ_FALLBACK = 12;

  reg [IRQ_W-1:0] irq_status_reg;
  reg [4:0] excise_zeroed_reg;
  reg [`BW_INDEX_W-1:0] excise_over_reg;
  reg epoch_end_reg;
  reg [CH-1:0] restart_reg;
  reg [LANES-1:0] unmask_reg;
  reg [31:0] fallback_count_reg;
  reg [31:0] saturated_count_reg;
  reg [31:0] started_count_reg;
  reg [31:0] completed_count_reg;
  reg [31:0] aborted_count_reg;
  reg [31:0] trained_count_reg;
  reg [31:0] dropped_count_reg;
  reg [31:0] clamped_count_reg;
  reg [31:0] nonpositive_count_reg;
  reg [3:0] pending_fallback_reg;
  reg [13:0] pending_saturated_reg;

  // Decode the command writes, which are never refused
  wire [15:0] write_addr = {reg_write_word, 2'b00};
  wire [31:0] write_mask = {
    {8{reg_write_strb[3]}}, {8{reg_write_strb[2]}}, {8{reg_write_strb[1]}}, {8{reg_write_strb[0]}}
  };
  wire [31:0] write_bits = reg_write_data & write_mask;
  wire [31:0] ctrl_bits = (reg_write && write_addr == A_CTRL) ? write_bits : 32'd0;

  // Pulse the commands
  always @(posedge clk) begin
    if (rst) begin
      epoch_end_reg <= 1'b0;
      restart_reg <= {CH{1'b0}};
      unmask_reg <= {LANES{1'b0}};
    end else begin
      epoch_end_reg <= ctrl_bits[CTRL_EPOCH_END];
      restart_reg <= ctrl_bits[CTRL_RESTART+:CH];
      unmask_reg <= (reg_write && write_addr == A_LANE_UNMASK) ? write_bits[LANES-1:0] :
                    {LANES{1'b0}};
    end
  end

  // Hold the solver's counts until its set completes, so that an abandoned
  // solve counts nothing
  wire [ 3:0] fallback_total = pending_fallback_reg + {3'd0, event_fallback};
  wire [13:0] saturated_total = pending_saturated_reg + {10'd0, event_saturated};
  wire [ 3:0] fallback_flush = set_done ? fallback_total : 4'd0;
  wire [13:0] saturated_flush = set_done ? saturated_total : 14'd0;

  always @(posedge clk) begin
    if (rst || set_done || set_discard) begin
      pending_fallback_reg  <= 4'd0;
      pending_saturated_reg <= 14'd0;
    end else begin
      pending_fallback_reg  <= fallback_total;
      pending_saturated_reg <= saturated_total;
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
  assign irq_events[IRQ_COH_UNLOCK] = event_coh_unlock;
  assign irq_events[IRQ_SET_APPLIED] = event_set_applied;
  assign irq_events[IRQ_FALLBACK] = fallback_flush != 4'd0;

  wire [IRQ_W-1:0] irq_clear =
      (reg_write && write_addr == A_IRQ_STATUS) ? write_bits[IRQ_W-1:0] : {IRQ_W{1'b0}};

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

  // Count the estimator's and the solver's events
  always @(posedge clk) begin
    if (rst) begin
      fallback_count_reg  <= 32'd0;
      saturated_count_reg <= 32'd0;
      started_count_reg   <= 32'd0;
      completed_count_reg <= 32'd0;
      aborted_count_reg   <= 32'd0;
      trained_count_reg   <= 32'd0;
      dropped_count_reg   <= 32'd0;
    end else begin
      fallback_count_reg  <= fallback_count_reg + {28'd0, fallback_flush};
      saturated_count_reg <= saturated_count_reg + {18'd0, saturated_flush};
      started_count_reg   <= started_count_reg + {31'd0, cov_event_started};
      completed_count_reg <= completed_count_reg + {31'd0, cov_event_completed};
      aborted_count_reg   <= aborted_count_reg + {28'd0, cov_event_aborted};
      trained_count_reg   <= trained_count_reg + {31'd0, cov_event_trained};
      dropped_count_reg   <= dropped_count_reg + {31'd0, cov_event_dropped};
    end
  end

  // Count the solver's clamps and nonpositive directions, which it reports
  // only in the clock of a completed set
  always @(posedge clk) begin
    if (rst) begin
      clamped_count_reg     <= 32'd0;
      nonpositive_count_reg <= 32'd0;
    end else begin
      clamped_count_reg     <= clamped_count_reg + {28'd0, event_clamped};
      nonpositive_count_reg <= nonpositive_count_reg + {22'd0, event_nonpositive};
    end
  end

  assign irq_status = irq_status_reg;
  assign fallback_count = fallback_count_reg;
  assign saturated_count = saturated_count_reg;
  assign cov_counts = {
    trained_count_reg, aborted_count_reg, completed_count_reg, started_count_reg
  };
  assign round_drop_count = dropped_count_reg;
  assign clamped_count = clamped_count_reg;
  assign nonpositive_count = nonpositive_count_reg;
  assign excise_zeroed = excise_zeroed_reg;
  assign excise_over = excise_over_reg;
  assign irq = |(irq_status_reg & irq_enable);
  assign cmd_epoch_end = epoch_end_reg;
  assign cmd_ring_restart = restart_reg;
  assign cmd_unmask = unmask_reg;

endmodule
