// Covariance estimation

`include "bw_defs.vh"

module bw_cov #(
    parameter LANES     = 16,
    parameter LOG2N_MAX = 12
) (
    input wire clk,
    input wire rst,

    // Period table
    input wire [                 `BW_LOG2N_W-1:0] cfg_log2n,
    // verilator lint_off UNUSEDSIGNAL
    input wire [   `BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire [       `BW_TABLE_DEPTH*LANES-1:0] table_mask,
    input wire [    `BW_TABLE_DEPTH*`BW_TS_W-1:0] table_timestamp,
    input wire [`BW_TABLE_DEPTH*`BW_PERIOD_W-1:0] table_period,
    input wire [             `BW_TABLE_DEPTH-1:0] table_element_fault,
    input wire [             `BW_TABLE_DEPTH-1:0] table_cov_abort,

    // Excised element bins
    input wire                        s_valid,
    input wire                        s_sop,
    input wire [       `BW_TAG_W-1:0] s_tag,
    input wire [     `BW_INDEX_W-1:0] s_index,
    input wire [LANES*`BW_CPLX_W-1:0] s_data,

    // Covariance records, 35 beats on consecutive clocks
    output wire                 m_cov_valid,
    output wire                 m_cov_first,
    output wire                 m_cov_last,
    output wire [`BW_REC_W-1:0] m_cov_data,

    // Rounds to the solver
    output wire                                      round_valid,
    output wire                                      round_half,
    output wire [                         LANES-1:0] round_mask,
    output wire [    `BW_SUBBANDS*`BW_COV_EXP_W-1:0] round_exponent,
    input  wire                                      round_ready,
    input  wire                                      est_rd_valid,
    input  wire                                      est_rd_half,
    input  wire [                               7:0] est_rd_pair,
    output wire [`BW_SUBBANDS*2*`BW_COV_VALUE_W-1:0] est_rd_data,

    // Counter events and status
    output wire       event_started,
    output wire       event_completed,
    output wire       event_trained,
    output wire       event_round_dropped,
    output wire [3:0] event_aborted,
    output wire [3:0] status_open,
    output wire [3:0] status_complete
);

  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam TAG_W = `BW_TAG_W;
  localparam TS_W = `BW_TS_W;
  localparam PERIOD_W = `BW_PERIOD_W;
  localparam CPLX_W = `BW_CPLX_W;
  localparam REC_W = `BW_REC_W;
  localparam SUBBANDS = `BW_SUBBANDS;
  localparam M_W = `BW_COV_M_W;
  localparam COUNT_W = 8;
  localparam DELAY = `BW_COV_DONE_DELAY;
  localparam DELAY_W = $clog2(DELAY + 1);
  localparam PRODUCTS = LANES * (LANES + 1) / 2;
  localparam SUM_W = 2 * `BW_SAMPLE_W + 1 + LOG2N_MAX - 3;
  localparam EST_WORDS = (PRODUCTS + 3) / 4;
  localparam PAIR_W = $clog2(PRODUCTS);
  localparam RECORD_W = $clog2(EST_WORDS);
  localparam EXP_W = `BW_COV_EXP_W;
  localparam [DELAY_W-1:0] DELAY_START = DELAY - 1;

  // Block states
  localparam [1:0] BLOCK_EMPTY = 2'd0;
  localparam [1:0] BLOCK_OPEN = 2'd1;
  localparam [1:0] BLOCK_COMPLETE = 2'd2;

  // Split the period table by entry
  wire [   CFG_W-1:0] entry_cfg      [0:DEPTH-1];
  wire [   LANES-1:0] entry_mask     [0:DEPTH-1];
  wire [    TS_W-1:0] entry_timestamp[0:DEPTH-1];
  wire [PERIOD_W-1:0] entry_period   [0:DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      assign entry_cfg[entry]       = table_cfg[entry*CFG_W+:CFG_W];
      assign entry_mask[entry]      = table_mask[entry*LANES+:LANES];
      assign entry_timestamp[entry] = table_timestamp[entry*TS_W+:TS_W];
      assign entry_period[entry]    = table_period[entry*PERIOD_W+:PERIOD_W];
    end
  endgenerate

  // Settings of a period at its start
  wire take = s_valid && s_sop;
  wire [CFG_W-1:0] sop_cfg = entry_cfg[s_tag];
  wire sop_abort = table_cov_abort[s_tag];
  wire             sop_training = sop_cfg[`BW_CFG_COV_EST] &&
                                  (!sop_cfg[`BW_CFG_COV_MODE] || sop_cfg[`BW_CFG_COV_QUIET]);

  // Frame in progress at the tap
  reg live_reg;
  reg training_reg;
  reg [2:0] subband_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [M_W-1:0] m_reg;
  reg mode_reg;
  reg [LANES-1:0] mask_reg;
  reg [LOG2N_MAX-1:0] position_reg;
  reg seen_reg;
  reg [2:0] order_reg;

  wire [2:0] sop_subband = sop_abort ? 3'd0 : order_reg;
  wire in_frame = s_valid && (take || live_reg);
  wire frame_training = take ? sop_training : training_reg;
  wire [2:0] frame_subband = take ? sop_subband : subband_reg;
  wire [TAG_W-1:0] frame_tag = take ? s_tag : tag_reg;
  wire [LANES-1:0] frame_mask = take ? entry_mask[s_tag] : mask_reg;
  wire [LOG2N_MAX-1:0] position = take ? {LOG2N_MAX{1'b0}} : position_reg + 1'b1;

  // Subband of the bin from the top three bits of k
  localparam [`BW_LOG2N_W-1:0] SUBBAND_BITS = 3;

  wire [LOG2N_MAX-1:0] bin = s_index[LOG2N_MAX-1:0];
  wire [LOG2N_MAX-1:0] bin_subband = bin >> (cfg_log2n - SUBBAND_BITS);
  wire [LOG2N_MAX-1:0] last_position = ({{(LOG2N_MAX - 1) {1'b0}}, 1'b1} << cfg_log2n[3:0]) - 1'b1;
  wire                 trained = in_frame && frame_training && (bin_subband[2:0] == frame_subband);
  wire                 frame_end = in_frame && (position == last_position);

  always @(posedge clk) begin
    if (rst) begin
      live_reg     <= 1'b0;
      training_reg <= 1'b0;
      subband_reg  <= 3'd0;
      tag_reg      <= {TAG_W{1'b0}};
      m_reg        <= {M_W{1'b0}};
      mode_reg     <= 1'b0;
      mask_reg     <= {LANES{1'b0}};
      position_reg <= {LOG2N_MAX{1'b0}};
      seen_reg     <= 1'b0;
      order_reg    <= 3'd0;
    end else begin
      if (take) begin
        live_reg     <= 1'b1;
        training_reg <= sop_training;
        subband_reg  <= sop_subband;
        tag_reg      <= s_tag;
        m_reg        <= sop_cfg[`BW_CFG_COV_M];
        mode_reg     <= sop_cfg[`BW_CFG_COV_MODE];
        mask_reg     <= entry_mask[s_tag];
        order_reg    <= sop_subband + {2'd0, sop_training};
      end else if (!s_valid || frame_end) begin
        live_reg <= 1'b0;
      end
      if (in_frame) begin
        position_reg <= position;
        seen_reg     <= trained || (seen_reg && !take);
      end
    end
  end

  // Register the trained bins with the masked lanes zeroed
  reg                     bin_valid_reg;
  reg                     bin_first_reg;
  reg                     bin_last_reg;
  reg  [       TAG_W-1:0] bin_tag_reg;
  reg  [LANES*CPLX_W-1:0] bin_data_reg;
  wire                    bin_lost;

  always @(posedge clk) begin
    if (rst) begin
      bin_valid_reg <= 1'b0;
    end else begin
      bin_valid_reg <= trained;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      always @(posedge clk) begin
        bin_data_reg[lane*CPLX_W+:CPLX_W] <= frame_mask[lane] ? {CPLX_W{1'b0}} :
                                                                s_data[lane*CPLX_W+:CPLX_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    bin_first_reg <= take || !seen_reg;
    bin_last_reg  <= (position >= last_position - {{(LOG2N_MAX - 3) {1'b0}}, 3'd7});
    bin_tag_reg   <= frame_tag;
  end

  // Products of the trained bins
  wire               capture_done;
  wire [  TAG_W-1:0] capture_tag;
  wire               drain;
  wire [8*SUM_W-1:0] drain_data;

  bw_cov_mac #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_mac (
      .clk         (clk),
      .rst         (rst),
      .bin_valid   (bin_valid_reg),
      .bin_first   (bin_first_reg),
      .bin_last    (bin_last_reg),
      .bin_tag     (bin_tag_reg),
      .bin_data    (bin_data_reg),
      .bin_lost    (bin_lost),
      .capture_done(capture_done),
      .capture_tag (capture_tag),
      .drain       (drain),
      .drain_data  (drain_data)
  );

  // Remember a lost bin of the frame until its end is judged
  reg lost_reg;

  always @(posedge clk) begin
    if (rst) begin
      lost_reg <= 1'b0;
    end else if (take) begin
      lost_reg <= 1'b0;
    end else if (bin_lost) begin
      lost_reg <= 1'b1;
    end
  end

  // Judge the frame in the clock after its last bin
  reg             end_reg;
  reg             end_training_reg;
  reg [      2:0] end_subband_reg;
  reg [TAG_W-1:0] end_tag_reg;
  reg [  M_W-1:0] end_m_reg;
  reg             end_mode_reg;
  reg [LANES-1:0] end_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_reg <= 1'b0;
    end else begin
      end_reg <= frame_end;
    end
  end

  always @(posedge clk) begin
    if (frame_end) begin
      end_training_reg <= frame_training;
      end_subband_reg  <= frame_subband;
      end_tag_reg      <= frame_tag;
      end_m_reg        <= take ? sop_cfg[`BW_CFG_COV_M] : m_reg;
      end_mode_reg     <= take ? sop_cfg[`BW_CFG_COV_MODE] : mode_reg;
      end_mask_reg     <= frame_mask;
    end
  end

  // A bin of the ending frame may be lost in the judging clock itself
  wire end_lost = lost_reg || bin_lost;
  wire end_clean = !table_element_fault[end_tag_reg] && !end_lost;

  // Block of every subband
  reg [1:0] block_state_reg[0:SUBBANDS-1];
  reg [COUNT_W-1:0] block_count_reg[0:SUBBANDS-1];
  reg [M_W-1:0] block_m_reg[0:SUBBANDS-1];
  reg block_mode_reg[0:SUBBANDS-1];
  reg [PERIOD_W-1:0] block_period_reg[0:SUBBANDS-1];
  reg [TS_W-1:0] block_ts_reg[0:SUBBANDS-1];

  wire [1:0] end_state = block_state_reg[end_subband_reg];
  wire end_empty = (end_state == BLOCK_EMPTY);
  wire add = end_reg && end_training_reg && end_clean && (end_state != BLOCK_COMPLETE);
  wire [M_W-1:0] add_m = end_empty ? end_m_reg : block_m_reg[end_subband_reg];
  wire add_mode = end_empty ? end_mode_reg : block_mode_reg[end_subband_reg];
  wire [ COUNT_W-1:0] add_count = end_empty ? {{(COUNT_W - 1) {1'b0}}, 1'b1} :
                                              block_count_reg[end_subband_reg] + 1'b1;
  wire [COUNT_W-1:0] add_target = {{(COUNT_W - 1) {1'b0}}, 1'b1} << add_m;
  wire add_complete = add && (add_count == add_target);
  wire [PERIOD_W-1:0] end_period = entry_period[end_tag_reg];
  wire [TS_W-1:0] end_ts = entry_timestamp[end_tag_reg];

  // Abort in the clock after the start of a period that asks for it
  reg abort_reg;

  always @(posedge clk) begin
    if (rst) begin
      abort_reg <= 1'b0;
    end else begin
      abort_reg <= take && sop_abort;
    end
  end

  // The round ends with the block that leaves no other block incomplete
  wire [SUBBANDS-1:0] complete_others;
  wire [SUBBANDS-1:0] open_blocks;
  wire [SUBBANDS-1:0] complete_blocks;

  genvar subband;
  generate
    for (subband = 0; subband < SUBBANDS; subband = subband + 1) begin : g_complete
      assign complete_others[subband] = (block_state_reg[subband] == BLOCK_COMPLETE) ||
                                        (end_subband_reg == subband);
      assign open_blocks[subband] = (block_state_reg[subband] == BLOCK_OPEN);
      assign complete_blocks[subband] = (block_state_reg[subband] == BLOCK_COMPLETE);
    end
  endgenerate

  wire round_end = add_complete && (&complete_others);

  integer band;

  always @(posedge clk) begin
    if (rst) begin
      for (band = 0; band < SUBBANDS; band = band + 1) begin
        block_state_reg[band]  <= BLOCK_EMPTY;
        block_count_reg[band]  <= {COUNT_W{1'b0}};
        block_m_reg[band]      <= {M_W{1'b0}};
        block_mode_reg[band]   <= 1'b0;
        block_period_reg[band] <= {PERIOD_W{1'b0}};
        block_ts_reg[band]     <= {TS_W{1'b0}};
      end
    end else if (abort_reg || round_end) begin
      for (band = 0; band < SUBBANDS; band = band + 1) begin
        block_state_reg[band] <= BLOCK_EMPTY;
      end
    end else if (add) begin
      block_state_reg[end_subband_reg] <= add_complete ? BLOCK_COMPLETE : BLOCK_OPEN;
      block_count_reg[end_subband_reg] <= add_count;
      if (end_empty) begin
        block_m_reg[end_subband_reg]      <= end_m_reg;
        block_mode_reg[end_subband_reg]   <= end_mode_reg;
        block_period_reg[end_subband_reg] <= end_period;
        block_ts_reg[end_subband_reg]     <= end_ts;
      end
    end
  end

  // Header of a completing block, with the exponent still to come
  reg [REC_W-1:0] header;

  always @(*) begin
    header                       = {REC_W{1'b0}};
    header[`BW_REC_TYPE]         = `BW_REC_TYPE_COV;
    header[`BW_COV_SUBBAND]      = end_subband_reg;
    header[`BW_COV_M]            = add_m;
    header[`BW_COV_MODE]         = add_mode;
    header[`BW_COV_LOG2N]        = cfg_log2n;
    header[`BW_COV_FIRST_PERIOD] = end_empty ? end_period : block_period_reg[end_subband_reg];
    header[`BW_COV_LAST_PERIOD]  = end_period;
    header[`BW_COV_MASK]         = {{(16 - LANES) {1'b0}}, end_mask_reg};
    header[`BW_COV_FIRST_TS]     = end_empty ? end_ts : block_ts_reg[end_subband_reg];
    header[`BW_COV_LAST_TS]      = end_ts;
  end

  // Build each round in the half that was not handed over last. A dropped
  // round leaves the half in place, so the next round overwrites it.
  reg  build_half_reg;
  wire handover;

  always @(posedge clk) begin
    if (rst) begin
      build_half_reg <= 1'b0;
    end else if (handover) begin
      build_half_reg <= !build_half_reg;
    end
  end

  // Accumulate, and scale a completed block
  wire                est_write;
  wire                est_write_half;
  wire [         2:0] est_write_subband;
  wire [  PAIR_W-1:0] est_write_pair;
  wire [        63:0] est_write_data;
  wire                record_write;
  wire [RECORD_W-1:0] record_write_addr;
  wire [   REC_W-1:0] record_write_data;
  wire [   EXP_W-1:0] exponent;

  bw_cov_block #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_block (
      .clk              (clk),
      .rst              (rst),
      .job_valid        (add),
      .job_subband      (end_subband_reg),
      .job_first        (end_empty),
      .job_complete     (add_complete),
      .job_half         (build_half_reg),
      .job_tag          (end_tag_reg),
      .capture_done     (capture_done),
      .capture_tag      (capture_tag),
      .drain            (drain),
      .drain_data       (drain_data),
      .est_write        (est_write),
      .est_write_half   (est_write_half),
      .est_write_subband(est_write_subband),
      .est_write_pair   (est_write_pair),
      .est_write_data   (est_write_data),
      .record_write     (record_write),
      .record_write_addr(record_write_addr),
      .record_write_data(record_write_data),
      .exponent         (exponent)
  );

  // Complete the block a fixed delay after its last period's end
  reg  [DELAY_W-1:0] delay_reg;
  reg                pending_reg;
  reg                pending_round_reg;
  reg                pending_half_reg;
  reg  [        2:0] pending_subband_reg;
  reg  [  LANES-1:0] pending_mask_reg;
  reg  [  REC_W-1:0] pending_header_reg;
  wire               complete_now = pending_reg && (delay_reg == {DELAY_W{1'b0}});
  wire               record_start = pending_reg && (delay_reg == {{(DELAY_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (rst) begin
      pending_reg         <= 1'b0;
      delay_reg           <= {DELAY_W{1'b0}};
      pending_round_reg   <= 1'b0;
      pending_half_reg    <= 1'b0;
      pending_subband_reg <= 3'd0;
      pending_mask_reg    <= {LANES{1'b0}};
    end else if (add_complete) begin
      pending_reg         <= 1'b1;
      delay_reg           <= DELAY_START - 1'b1;
      pending_round_reg   <= round_end;
      pending_half_reg    <= build_half_reg;
      pending_subband_reg <= end_subband_reg;
      pending_mask_reg    <= end_mask_reg;
    end else if (complete_now) begin
      pending_reg <= 1'b0;
    end else if (pending_reg) begin
      delay_reg <= delay_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (add_complete) begin
      pending_header_reg <= header;
    end
  end

  // Hand the round over only if the solver is ready for it, else drop it
  wire round_done = complete_now && pending_round_reg;
  wire round_dropped = round_done && !round_ready;

  assign handover = round_done && round_ready;

  // Keep the exponent of every block of the round
  reg [SUBBANDS*EXP_W-1:0] exponents_reg;
  reg [SUBBANDS*EXP_W-1:0] round_exponent_reg;
  reg                      round_half_reg;
  reg [         LANES-1:0] round_mask_reg;
  reg [SUBBANDS*EXP_W-1:0] exponents_now;

  genvar exponent_band;
  generate
    for (
        exponent_band = 0; exponent_band < SUBBANDS; exponent_band = exponent_band + 1
    ) begin : g_exponent
      always @(*) begin
        exponents_now[exponent_band*EXP_W+:EXP_W] = (pending_subband_reg == exponent_band) ? exponent :
            exponents_reg[exponent_band*EXP_W+:EXP_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      exponents_reg      <= {SUBBANDS * EXP_W{1'b0}};
      round_exponent_reg <= {SUBBANDS * EXP_W{1'b0}};
      round_half_reg     <= 1'b0;
      round_mask_reg     <= {LANES{1'b0}};
    end else if (complete_now) begin
      exponents_reg <= exponents_now;
      if (handover) begin
        round_exponent_reg <= exponents_now;
        round_half_reg     <= pending_half_reg;
        round_mask_reg     <= pending_mask_reg;
      end
    end
  end

  assign round_valid    = handover;
  assign round_half     = handover ? pending_half_reg : round_half_reg;
  assign round_mask     = handover ? pending_mask_reg : round_mask_reg;
  assign round_exponent = handover ? exponents_now : round_exponent_reg;

  // Send the record from its buffer, header first
  reg [REC_W-1:0] record_header;

  always @(*) begin
    record_header = pending_header_reg;
    record_header[`BW_COV_EXPONENT] = exponent;
  end

  wire                record_read;
  wire [RECORD_W-1:0] record_read_addr;
  wire [   REC_W-1:0] record_read_data;

  bw_cov_record #(
      .LANES(LANES)
  ) u_record (
      .clk         (clk),
      .rst         (rst),
      .start       (record_start),
      .start_header(record_header),
      .read        (record_read),
      .read_addr   (record_read_addr),
      .read_data   (record_read_data),
      .m_cov_valid (m_cov_valid),
      .m_cov_first (m_cov_first),
      .m_cov_last  (m_cov_last),
      .m_cov_data  (m_cov_data)
  );

  bw_cov_estimate #(
      .LANES(LANES)
  ) u_estimate (
      .clk              (clk),
      .rst              (rst),
      .write            (est_write),
      .write_half       (est_write_half),
      .write_subband    (est_write_subband),
      .write_pair       (est_write_pair),
      .write_data       (est_write_data),
      .record_write     (record_write),
      .record_write_addr(record_write_addr),
      .record_write_data(record_write_data),
      .record_read      (record_read),
      .record_read_addr (record_read_addr),
      .record_read_data (record_read_data),
      .est_rd_valid     (est_rd_valid),
      .est_rd_half      (est_rd_half),
      .est_rd_pair      (est_rd_pair),
      .est_rd_data      (est_rd_data)
  );

  // Count the blocks
  integer open_index;
  reg [3:0] open_now;
  reg [3:0] complete_count;

  always @(*) begin
    open_now       = 4'd0;
    complete_count = 4'd0;
    for (open_index = 0; open_index < SUBBANDS; open_index = open_index + 1) begin
      open_now       = open_now + {3'd0, open_blocks[open_index]};
      complete_count = complete_count + {3'd0, complete_blocks[open_index]};
    end
  end

  assign event_started       = add && end_empty;
  assign event_completed     = complete_now;
  assign event_trained       = add;
  assign event_round_dropped = round_dropped;
  assign event_aborted       = abort_reg ? open_now : 4'd0;
  assign status_open         = open_now;
  assign status_complete     = complete_count;

endmodule
