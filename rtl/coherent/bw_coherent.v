// Coherent averaging

`include "bw_defs.vh"

module bw_coherent #(
    parameter LANES = 16,
    parameter SLOTS = 16
) (
    input wire clk,
    input wire rst,

    // Period table
    // verilator lint_off UNUSEDSIGNAL
    input wire [   `BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire [       `BW_TABLE_DEPTH*LANES-1:0] table_mask,
    input wire [    `BW_TABLE_DEPTH*`BW_TS_W-1:0] table_timestamp,
    input wire [`BW_TABLE_DEPTH*`BW_PERIOD_W-1:0] table_period,
    input wire [             `BW_TABLE_DEPTH-1:0] table_invalid,
    input wire [             `BW_TABLE_DEPTH-1:0] table_break,

    // Window stream
    input wire                        s_valid,
    input wire                        s_sop,
    input wire [       `BW_TAG_W-1:0] s_tag,
    input wire [ `BW_WIN_INDEX_W-1:0] s_index,
    input wire [SLOTS*`BW_CPLX_W-1:0] s_data,

    // Applied lock settings
    input wire [15:0] cfg_lock_threshold,
    input wire [ 7:0] cfg_lock_count,

    // Coherent records
    output wire                 m_coh_valid,
    input  wire                 m_coh_ready,
    output wire                 m_coh_first,
    output wire                 m_coh_last,
    output wire [`BW_REC_W-1:0] m_coh_data,

    // Tracker and counters
    output wire [31:0] tracker_phase,
    output wire [31:0] tracker_frequency,
    output wire [15:0] tracker_error,
    output wire        tracker_locked,
    output wire        event_unlock,
    output wire [31:0] count_blocks,
    output wire [31:0] count_observed,
    output wire [31:0] count_skipped,
    output wire [31:0] count_aborted
);

  localparam TABLE_DEPTH = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam TS_W = `BW_TS_W;
  localparam PERIOD_W = `BW_PERIOD_W;
  localparam INDEX_W = `BW_WIN_INDEX_W;
  localparam CPLX_W = `BW_CPLX_W;
  localparam REC_W = `BW_REC_W;
  localparam SWEEP_ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam DIRS = `BW_SCHED_STEPS;
  localparam DIR_W = $clog2(DIRS);
  localparam ENTRIES = SLOTS * DIRS;
  localparam ADDR_W = DIR_W + INDEX_W - 3;
  localparam WORD_W = 8 * 50;
  localparam PD_W = 43;
  localparam SUM_W = 48;
  localparam GROUP_SLOTS = 4;
  localparam GROUPS = (SLOTS + GROUP_SLOTS - 1) / GROUP_SLOTS;
  localparam COUNT_STEP_W = $clog2(ENTRIES + 1);
  localparam [3:0] K_MAX = `BW_COH_K_MAX;

  // The tracker shows a window start's phasor this many clocks later. The
  // stream reaches the slots' multipliers one clock after that, behind the
  // registered copies of the phasor.
  localparam PHASOR_LATENCY = 8;
  localparam SLOT_DELAY = PHASOR_LATENCY;

  // Adder tree of the phase detector sums, at least four leaves
  localparam LEVELS = (SLOTS > 4) ? $clog2(SLOTS) : 2;
  localparam LEAVES = 1 << LEVELS;

  // Period table entries
  wire [CFG_W-1:0] cfg_of[0:TABLE_DEPTH-1];
  wire [LANES-1:0] mask_of[0:TABLE_DEPTH-1];
  wire [PERIOD_W-1:0] period_of[0:TABLE_DEPTH-1];
  wire [TS_W-1:0] ts_of[0:TABLE_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < TABLE_DEPTH; entry = entry + 1) begin : g_entry
      assign cfg_of[entry]    = table_cfg[entry*CFG_W+:CFG_W];
      assign mask_of[entry]   = table_mask[entry*LANES+:LANES];
      assign period_of[entry] = table_period[entry*PERIOD_W+:PERIOD_W];
      assign ts_of[entry]     = table_timestamp[entry*TS_W+:TS_W];
    end
  endgenerate

  // Window start decode
  wire                           window_start = s_valid && s_sop;
  // verilator lint_off UNUSEDSIGNAL
  wire [              CFG_W-1:0] cfg_in = cfg_of[s_tag];
  // verilator lint_on UNUSEDSIGNAL
  wire [              LANES-1:0] mask_in = mask_of[s_tag];
  wire [                    1:0] mode_in = cfg_in[`BW_CFG_COH_MODE];
  wire [                    3:0] k_in = cfg_in[`BW_CFG_COH_K];
  wire [SLOTS*SWEEP_ENTRY_W-1:0] sweep_in = cfg_in[`BW_CFG_SWEEP_LSB+:SLOTS*SWEEP_ENTRY_W];
  wire                           coh_on = cfg_in[`BW_CFG_COH_EN] && !table_invalid[s_tag];

  reg  [              LANES-1:0] prev_mask_reg;
  reg                            parity_reg;
  wire                           window_parity = parity_reg ^ window_start;

  always @(posedge clk) begin
    if (rst) begin
      prev_mask_reg <= {LANES{1'b0}};
      parity_reg    <= 1'b0;
    end else if (window_start) begin
      prev_mask_reg <= mask_in;
      parity_reg    <= window_parity;
    end
  end

  // Stage 1: the window start's decisions and the stream
  reg                        valid1_reg;
  reg                        sop1_reg;
  reg                        abort1_reg;
  reg     [       SLOTS-1:0] observe1_reg;
  reg     [ SLOTS*DIR_W-1:0] dir1_reg;
  reg     [             3:0] k1_reg;
  reg     [             1:0] mode1_reg;
  reg     [            15:0] gate1_reg;
  reg                        ref_enable1_reg;
  reg     [             2:0] ref_shift1_reg;
  reg     [    PERIOD_W-1:0] period1_reg;
  reg     [        TS_W-1:0] ts1_reg;
  reg     [     INDEX_W-1:0] index1_reg;
  reg     [SLOTS*CPLX_W-1:0] data1_reg;

  integer                    slot_index;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg   <= 1'b0;
      sop1_reg     <= 1'b0;
      abort1_reg   <= 1'b0;
      observe1_reg <= {SLOTS{1'b0}};
    end else begin
      valid1_reg <= s_valid;
      sop1_reg   <= window_start;
      abort1_reg <= window_start && (table_break[s_tag] || (mask_in != prev_mask_reg));
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        observe1_reg[slot_index] <= window_start && coh_on &&
                                    sweep_in[slot_index*SWEEP_ENTRY_W+`BW_SWEEP_EN];
      end
    end
  end

  always @(posedge clk) begin
    k1_reg          <= (k_in > K_MAX) ? K_MAX : k_in;
    mode1_reg       <= (mode_in == 2'd3) ? `BW_COH_MODE_OFF : mode_in;
    gate1_reg       <= cfg_in[`BW_CFG_COH_GATE];
    ref_enable1_reg <= cfg_in[`BW_CFG_COH_REF_EN];
    ref_shift1_reg  <= cfg_in[`BW_CFG_COH_REF_SHIFT];
    period1_reg     <= period_of[s_tag];
    ts1_reg         <= ts_of[s_tag];
    index1_reg      <= s_index;
    data1_reg       <= s_data;
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      dir1_reg[slot_index*DIR_W+:DIR_W] <= sweep_in[slot_index*SWEEP_ENTRY_W+:DIR_W];
    end
  end

  // Tracker
  reg               end_parity_reg;
  reg  [LEVELS-1:0] tree_valid_reg;
  wire [      15:0] phasor_cos;
  wire [      15:0] phasor_sin;
  wire [      31:0] phase;
  wire [      31:0] frequency;
  wire              locked;
  wire              window_locked;
  wire [ SUM_W-1:0] sum_i;
  wire [ SUM_W-1:0] sum_q;

  bw_coherent_tracker #(
      .PHASOR_LATENCY(PHASOR_LATENCY)
  ) u_tracker (
      .clk               (clk),
      .rst               (rst),
      .window_start      (window_start),
      .window_mode       (mode_in),
      .window_seed       (cfg_in[`BW_CFG_COH_SEED]),
      .window_kp         (cfg_in[`BW_CFG_COH_KP]),
      .window_ki         (cfg_in[`BW_CFG_COH_KI]),
      .window_locked_en  (cfg_in[`BW_CFG_COH_LOCKED_EN]),
      .window_locked_kp  (cfg_in[`BW_CFG_COH_LOCKED_KP]),
      .window_locked_ki  (cfg_in[`BW_CFG_COH_LOCKED_KI]),
      .window_break      (table_break[s_tag]),
      .window_parity     (window_parity),
      .sum_valid         (tree_valid_reg[LEVELS-1]),
      .sum_parity        (end_parity_reg),
      .sum_i             (sum_i),
      .sum_q             (sum_q),
      .cfg_lock_threshold(cfg_lock_threshold),
      .cfg_lock_count    (cfg_lock_count),
      .phasor_cos        (phasor_cos),
      .phasor_sin        (phasor_sin),
      .phase             (phase),
      .frequency         (frequency),
      .error             (tracker_error),
      .locked            (locked),
      .window_locked     (window_locked),
      .event_unlock      (event_unlock)
  );

  // Copy the phasor once per slot, because each copy drives the Booth
  // encoders of two multipliers, and the tracker state once per group of
  // four slots
  reg     [15:0] cos_copy_reg      [ 0:SLOTS-1];
  reg     [15:0] sin_copy_reg      [ 0:SLOTS-1];
  reg     [31:0] frequency_copy_reg[0:GROUPS-1];
  reg            locked_copy_reg   [0:GROUPS-1];

  integer        copy_index;
  integer        group_index;

  always @(posedge clk) begin
    for (copy_index = 0; copy_index < SLOTS; copy_index = copy_index + 1) begin
      cos_copy_reg[copy_index] <= phasor_cos;
      sin_copy_reg[copy_index] <= phasor_sin;
    end
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      frequency_copy_reg[group_index] <= frequency;
      locked_copy_reg[group_index]    <= window_locked;
    end
  end

  // Banks
  wire [        SLOTS-1:0] slot_started;
  wire [        SLOTS-1:0] slot_added;
  wire [        SLOTS-1:0] slot_skipped;
  wire [      SLOTS*3-1:0] slot_aborted;
  wire [        SLOTS-1:0] slot_pd_valid;
  wire [   SLOTS*PD_W-1:0] slot_pd_i;
  wire [   SLOTS*PD_W-1:0] slot_pd_q;
  wire [      ENTRIES-1:0] bank_done;
  wire [ENTRIES*REC_W-1:0] bank_header;
  wire [      ENTRIES-1:0] bank_drained;
  wire [        SLOTS-1:0] bank_free;
  wire [        SLOTS-1:0] bank_read;
  wire [       ADDR_W-1:0] bank_addr;
  wire [ SLOTS*WORD_W-1:0] bank_rdata;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      bw_coherent_slot #(
          .SLOT_ID(slot),
          .DELAY  (SLOT_DELAY),
          .PD_W   (PD_W)
      ) u_slot (
          .clk        (clk),
          .rst        (rst),
          .s_valid    (valid1_reg),
          .s_sop      (sop1_reg),
          .s_index    (index1_reg),
          .s_data     (data1_reg[slot*CPLX_W+:CPLX_W]),
          .abort      (abort1_reg),
          .observe    (observe1_reg[slot]),
          .dir        (dir1_reg[slot*DIR_W+:DIR_W]),
          .k          (k1_reg),
          .mode       (mode1_reg),
          .period     (period1_reg),
          .timestamp  (ts1_reg),
          .gate       (gate1_reg),
          .ref_enable (ref_enable1_reg),
          .ref_shift  (ref_shift1_reg),
          .phasor_cos (cos_copy_reg[slot]),
          .phasor_sin (sin_copy_reg[slot]),
          .frequency  (frequency_copy_reg[slot/GROUP_SLOTS]),
          .locked     (locked_copy_reg[slot/GROUP_SLOTS]),
          .started    (slot_started[slot]),
          .added      (slot_added[slot]),
          .skipped    (slot_skipped[slot]),
          .aborted    (slot_aborted[slot*3+:3]),
          .pd_valid   (slot_pd_valid[slot]),
          .pd_sum_i   (slot_pd_i[slot*PD_W+:PD_W]),
          .pd_sum_q   (slot_pd_q[slot*PD_W+:PD_W]),
          .done       (bank_done[slot*DIRS+:DIRS]),
          .header     (bank_header[slot*DIRS*REC_W+:DIRS*REC_W]),
          .drained    (bank_drained[slot*DIRS+:DIRS]),
          .port_free  (bank_free[slot]),
          .drain_en   (bank_read[slot]),
          .drain_addr (bank_addr),
          .drain_rdata(bank_rdata[slot*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Drain engine
  bw_coherent_drain #(
      .SLOTS(SLOTS)
  ) u_drain (
      .clk        (clk),
      .rst        (rst),
      .done       (bank_done),
      .header     (bank_header),
      .drained    (bank_drained),
      .port_free  (bank_free),
      .read_en    (bank_read),
      .read_addr  (bank_addr),
      .bank_rdata (bank_rdata),
      .m_coh_valid(m_coh_valid),
      .m_coh_ready(m_coh_ready),
      .m_coh_first(m_coh_first),
      .m_coh_last (m_coh_last),
      .m_coh_data (m_coh_data)
  );

  // Counters, summed over the slots one clock after the decisions
  reg [COUNT_STEP_W-1:0] blocks_step;
  reg [COUNT_STEP_W-1:0] observed_step;
  reg [COUNT_STEP_W-1:0] skipped_step;
  reg [COUNT_STEP_W-1:0] aborted_step;
  reg [COUNT_STEP_W-1:0] blocks_step_reg;
  reg [COUNT_STEP_W-1:0] observed_step_reg;
  reg [COUNT_STEP_W-1:0] skipped_step_reg;
  reg [COUNT_STEP_W-1:0] aborted_step_reg;
  reg [            31:0] blocks_reg;
  reg [            31:0] observed_reg;
  reg [            31:0] skipped_reg;
  reg [            31:0] aborted_reg;

  always @(*) begin
    blocks_step   = {COUNT_STEP_W{1'b0}};
    observed_step = {COUNT_STEP_W{1'b0}};
    skipped_step  = {COUNT_STEP_W{1'b0}};
    aborted_step  = {COUNT_STEP_W{1'b0}};
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      blocks_step   = blocks_step + {{(COUNT_STEP_W - 1) {1'b0}}, slot_started[slot_index]};
      observed_step = observed_step + {{(COUNT_STEP_W - 1) {1'b0}}, slot_added[slot_index]};
      skipped_step  = skipped_step + {{(COUNT_STEP_W - 1) {1'b0}}, slot_skipped[slot_index]};
      aborted_step  = aborted_step + {{(COUNT_STEP_W - 3) {1'b0}}, slot_aborted[slot_index*3+:3]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      blocks_step_reg   <= {COUNT_STEP_W{1'b0}};
      observed_step_reg <= {COUNT_STEP_W{1'b0}};
      skipped_step_reg  <= {COUNT_STEP_W{1'b0}};
      aborted_step_reg  <= {COUNT_STEP_W{1'b0}};
      blocks_reg        <= 32'd0;
      observed_reg      <= 32'd0;
      skipped_reg       <= 32'd0;
      aborted_reg       <= 32'd0;
    end else begin
      blocks_step_reg   <= blocks_step;
      observed_step_reg <= observed_step;
      skipped_step_reg  <= skipped_step;
      aborted_step_reg  <= aborted_step;
      blocks_reg        <= blocks_reg + {{(32 - COUNT_STEP_W) {1'b0}}, blocks_step_reg};
      observed_reg      <= observed_reg + {{(32 - COUNT_STEP_W) {1'b0}}, observed_step_reg};
      skipped_reg       <= skipped_reg + {{(32 - COUNT_STEP_W) {1'b0}}, skipped_step_reg};
      aborted_reg       <= aborted_reg + {{(32 - COUNT_STEP_W) {1'b0}}, aborted_step_reg};
    end
  end

  // Keep the parity of the window whose last bin entered the slots, which is
  // the window of the next phase detector sums
  always @(posedge clk) begin
    if (rst) begin
      end_parity_reg <= 1'b0;
    end else if (valid1_reg && index1_reg == {INDEX_W{1'b1}}) begin
      end_parity_reg <= parity_reg;
    end
  end

  // Sum the slots' phase detector sums in a registered tree
  wire [SUM_W-1:0] leaf_i[0:LEAVES-1];
  wire [SUM_W-1:0] leaf_q[0:LEAVES-1];

  genvar leaf;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      if (leaf < SLOTS) begin : g_slot_sum
        wire [PD_W-1:0] slot_i = slot_pd_i[leaf*PD_W+:PD_W];
        wire [PD_W-1:0] slot_q = slot_pd_q[leaf*PD_W+:PD_W];

        assign leaf_i[leaf] = {{(SUM_W - PD_W) {slot_i[PD_W-1]}}, slot_i};
        assign leaf_q[leaf] = {{(SUM_W - PD_W) {slot_q[PD_W-1]}}, slot_q};
      end else begin : g_pad
        assign leaf_i[leaf] = {SUM_W{1'b0}};
        assign leaf_q[leaf] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  // Add each pair with a prefix adder, because synthesis builds these
  // 48-bit adds as carry chains that miss the clock once wires are counted
  reg [SUM_W-1:0] node_i_reg[1:LEAVES-1];
  reg [SUM_W-1:0] node_q_reg[1:LEAVES-1];

  genvar node;
  generate
    for (node = 1; node < LEAVES; node = node + 1) begin : g_node
      wire [SUM_W-1:0] left_i;
      wire [SUM_W-1:0] right_i;
      wire [SUM_W-1:0] left_q;
      wire [SUM_W-1:0] right_q;
      wire [SUM_W-1:0] pair_i;
      wire [SUM_W-1:0] pair_q;

      if (2 * node >= LEAVES) begin : g_leaves
        assign left_i  = leaf_i[2*node-LEAVES];
        assign right_i = leaf_i[2*node+1-LEAVES];
        assign left_q  = leaf_q[2*node-LEAVES];
        assign right_q = leaf_q[2*node+1-LEAVES];
      end else begin : g_nodes
        assign left_i  = node_i_reg[2*node];
        assign right_i = node_i_reg[2*node+1];
        assign left_q  = node_q_reg[2*node];
        assign right_q = node_q_reg[2*node+1];
      end

      bw_sum #(
          .WIDTH(SUM_W),
          .TERMS(2)
      ) u_sum_i (
          .terms({left_i, right_i}),
          .sum  (pair_i)
      );

      bw_sum #(
          .WIDTH(SUM_W),
          .TERMS(2)
      ) u_sum_q (
          .terms({left_q, right_q}),
          .sum  (pair_q)
      );

      always @(posedge clk) begin
        node_i_reg[node] <= pair_i;
        node_q_reg[node] <= pair_q;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      tree_valid_reg <= {LEVELS{1'b0}};
    end else begin
      tree_valid_reg <= {tree_valid_reg[LEVELS-2:0], |slot_pd_valid};
    end
  end

  // Outputs
  assign sum_i             = node_i_reg[1];
  assign sum_q             = node_q_reg[1];
  assign tracker_phase     = phase;
  assign tracker_frequency = frequency;
  assign tracker_locked    = locked;
  assign count_blocks      = blocks_reg;
  assign count_observed    = observed_reg;
  assign count_skipped     = skipped_reg;
  assign count_aborted     = aborted_reg;

endmodule
