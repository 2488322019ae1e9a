// Noise floor, peaks and path records

`include "bw_defs.vh"

module bw_detect #(
    parameter SLOTS = 16
) (
    input wire clk,
    input wire rst,

    // Period table
    input wire [   `BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input wire [    `BW_TABLE_DEPTH*`BW_TS_W-1:0] table_timestamp,
    input wire [`BW_TABLE_DEPTH*`BW_PERIOD_W-1:0] table_period,
    input wire [             `BW_TABLE_DEPTH-1:0] table_invalid,
    input wire [             `BW_TABLE_DEPTH-1:0] table_paused,
    input wire [   `BW_TABLE_DEPTH*`BW_SET_W-1:0] table_set,

    // Window stream
    input wire                        s_valid,
    input wire                        s_sop,
    input wire [       `BW_TAG_W-1:0] s_tag,
    input wire [ `BW_WIN_INDEX_W-1:0] s_index,
    input wire [SLOTS*`BW_CPLX_W-1:0] s_data,
    input wire                        s_done_valid,
    input wire [       `BW_TAG_W-1:0] s_done_tag,
    input wire                        s_done_complete,

    // Power stream
    output wire                         m_pwr_valid,
    output wire                         m_pwr_sop,
    output wire [        `BW_TAG_W-1:0] m_pwr_tag,
    output wire [  `BW_WIN_INDEX_W-1:0] m_pwr_index,
    output wire [SLOTS*`BW_POWER_W-1:0] m_pwr_data,
    output wire                         m_pwr_done_valid,
    output wire [        `BW_TAG_W-1:0] m_pwr_done_tag,
    output wire                         m_pwr_done_complete,

    // Path records
    output wire                 path_valid,
    output wire [`BW_REC_W-1:0] path_data,

    // Release and status
    output wire                 release_valid,
    output wire [`BW_TAG_W-1:0] release_tag,
    output wire [ SLOTS*32-1:0] floor,
    output wire [         31:0] path_count
);

  localparam TAG_W = `BW_TAG_W;
  localparam TABLE_DEPTH = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam TS_W = `BW_TS_W;
  localparam PERIOD_W = `BW_PERIOD_W;
  localparam POWER_W = `BW_POWER_W;
  localparam CPLX_W = `BW_CPLX_W;
  localparam BIN_W = `BW_WIN_INDEX_W;
  localparam REC_W = `BW_REC_W;
  localparam SWEEP_ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam THRESH_W = 16;
  localparam START_W = 12;
  localparam RANKS = 8;
  localparam RANK_W = 3;
  localparam COUNT_W = 4;
  localparam ENTRY_W = POWER_W + BIN_W;
  localparam LIMIT_W = POWER_W + THRESH_W;
  localparam SLOT_W = $clog2(SLOTS);
  localparam [BIN_W-1:0] BIN_LAST = {BIN_W{1'b1}};
  localparam integer SLOT_LAST_VALUE = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_VALUE[SLOT_W-1:0];

  // Closing states
  localparam [1:0] CLOSE_IDLE = 2'd0;
  localparam [1:0] CLOSE_SETUP = 2'd1;
  localparam [1:0] CLOSE_LIMIT = 2'd2;
  localparam [1:0] CLOSE_EMIT = 2'd3;

  // Period table entries
  wire [SLOTS*SWEEP_ENTRY_W-1:0] entry_sweep    [0:TABLE_DEPTH-1];
  wire [                    1:0] entry_tail     [0:TABLE_DEPTH-1];
  wire [           THRESH_W-1:0] entry_thresh   [0:TABLE_DEPTH-1];
  wire [            START_W-1:0] entry_start    [0:TABLE_DEPTH-1];
  wire                           entry_enable   [0:TABLE_DEPTH-1];
  wire [           PERIOD_W-1:0] entry_period   [0:TABLE_DEPTH-1];
  wire [               TS_W-1:0] entry_timestamp[0:TABLE_DEPTH-1];
  wire [          `BW_SET_W-1:0] entry_set      [0:TABLE_DEPTH-1];

  genvar table_entry;
  generate
    for (table_entry = 0; table_entry < TABLE_DEPTH; table_entry = table_entry + 1) begin : g_entry
      // verilator lint_off UNUSEDSIGNAL
      wire [CFG_W-1:0] cfg = table_cfg[table_entry*CFG_W+:CFG_W];
      // verilator lint_on UNUSEDSIGNAL

      assign entry_sweep[table_entry]     = cfg[`BW_CFG_SWEEP_LSB+:SLOTS*SWEEP_ENTRY_W];
      assign entry_tail[table_entry]      = cfg[`BW_CFG_DET_TAIL];
      assign entry_thresh[table_entry]    = cfg[`BW_CFG_DET_THRESH];
      assign entry_start[table_entry]     = cfg[`BW_CFG_WIN_START];
      assign entry_enable[table_entry]    = cfg[`BW_CFG_DET_EN];
      assign entry_period[table_entry]    = table_period[table_entry*PERIOD_W+:PERIOD_W];
      assign entry_timestamp[table_entry] = table_timestamp[table_entry*TS_W+:TS_W];
      assign entry_set[table_entry]       = table_set[table_entry*`BW_SET_W+:`BW_SET_W];
    end
  endgenerate

  // Stream sideband: input, squares, power
  reg                 valid1_reg;
  reg                 sop1_reg;
  reg     [TAG_W-1:0] tag1_reg;
  reg     [BIN_W-1:0] index1_reg;
  reg                 valid2_reg;
  reg                 sop2_reg;
  reg     [TAG_W-1:0] tag2_reg;
  reg     [BIN_W-1:0] index2_reg;
  reg                 valid3_reg;
  reg                 sop3_reg;
  reg     [TAG_W-1:0] tag3_reg;
  reg     [BIN_W-1:0] index3_reg;

  // Done events, delayed to stage 3 for the power stream and to stage 6 for closing
  reg     [      5:0] done_valid_reg;
  reg     [TAG_W-1:0] done_tag_reg      [0:5];
  reg     [      5:0] done_complete_reg;

  integer             stage;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg     <= 1'b0;
      sop1_reg       <= 1'b0;
      valid2_reg     <= 1'b0;
      sop2_reg       <= 1'b0;
      valid3_reg     <= 1'b0;
      sop3_reg       <= 1'b0;
      done_valid_reg <= 6'd0;
    end else begin
      valid1_reg     <= s_valid;
      sop1_reg       <= s_valid && s_sop;
      valid2_reg     <= valid1_reg;
      sop2_reg       <= sop1_reg;
      valid3_reg     <= valid2_reg;
      sop3_reg       <= sop2_reg;
      done_valid_reg <= {done_valid_reg[4:0], s_done_valid};
    end
  end

  always @(posedge clk) begin
    tag1_reg          <= s_tag;
    index1_reg        <= s_index;
    tag2_reg          <= tag1_reg;
    index2_reg        <= index1_reg;
    tag3_reg          <= tag2_reg;
    index3_reg        <= index2_reg;
    done_tag_reg[0]   <= s_done_tag;
    done_complete_reg <= {done_complete_reg[4:0], s_done_complete};
    for (stage = 1; stage < 6; stage = stage + 1) begin
      done_tag_reg[stage] <= done_tag_reg[stage-1];
    end
  end

  // Window at stage 3: tail length and whether it began after reset
  reg        window_open_reg;
  reg  [1:0] tail_code_reg;
  wire       first3 = valid3_reg && sop3_reg;
  wire       last3 = valid3_reg && (index3_reg == BIN_LAST) && (window_open_reg || first3);
  reg        in_tail;

  always @(*) begin
    case (tail_code_reg)
      2'd0: in_tail = (index3_reg[BIN_W-1:6] == 4'hf);
      2'd1: in_tail = (index3_reg[BIN_W-1:7] == 3'h7);
      2'd2: in_tail = (index3_reg[BIN_W-1:8] == 2'h3);
      default: in_tail = index3_reg[BIN_W-1];
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      window_open_reg <= 1'b0;
      tail_code_reg   <= 2'd0;
    end else begin
      if (first3) begin
        window_open_reg <= 1'b1;
        tail_code_reg   <= entry_tail[tag3_reg];
      end else if (last3) begin
        window_open_reg <= 1'b0;
      end
    end
  end

  // Stages 4 and 5: list update, then freeze
  reg             clear4_reg;
  reg             tail4_reg;
  reg             last4_reg;
  reg [TAG_W-1:0] tag4_reg;
  reg [      1:0] code4_reg;
  reg             freeze5_reg;
  reg [TAG_W-1:0] tag5_reg;
  reg [      1:0] code5_reg;

  always @(posedge clk) begin
    if (rst) begin
      clear4_reg  <= 1'b0;
      tail4_reg   <= 1'b0;
      last4_reg   <= 1'b0;
      freeze5_reg <= 1'b0;
    end else begin
      clear4_reg  <= first3;
      tail4_reg   <= valid3_reg && !first3 && in_tail;
      last4_reg   <= last3;
      freeze5_reg <= last4_reg;
    end
  end

  always @(posedge clk) begin
    tag4_reg  <= tag3_reg;
    code4_reg <= tail_code_reg;
    if (last4_reg) begin
      tag5_reg  <= tag4_reg;
      code5_reg <= code4_reg;
    end
  end

  // Beams
  wire [SLOTS*POWER_W-1:0] beam_power;
  wire [SLOTS*RANKS*ENTRY_W-1:0] beam_list;
  wire [SLOTS*POWER_W-1:0] beam_floor;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_beam
      bw_detect_beam #(
          .RANKS  (RANKS),
          .POWER_W(POWER_W),
          .BIN_W  (BIN_W)
      ) u_beam (
          .clk         (clk),
          .rst         (rst),
          .s_data      (s_data[slot*CPLX_W+:CPLX_W]),
          .power       (beam_power[slot*POWER_W+:POWER_W]),
          .peak_valid  (valid3_reg),
          .peak_first  (first3),
          .peak_last   (last3),
          .peak_bin    (index3_reg),
          .list_clear  (clear4_reg),
          .tail_add    (tail4_reg),
          .freeze      (freeze5_reg),
          .tail_code   (code5_reg),
          .frozen_list (beam_list[slot*RANKS*ENTRY_W+:RANKS*ENTRY_W]),
          .frozen_floor(beam_floor[slot*POWER_W+:POWER_W])
      );
    end
  endgenerate

  // Frozen results by slot and rank
  wire [POWER_W-1:0] frozen_power[0:SLOTS*RANKS-1];
  wire [BIN_W-1:0] frozen_bin[0:SLOTS*RANKS-1];
  wire [POWER_W-1:0] slot_floor[0:SLOTS-1];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_frozen
      genvar rank;
      for (rank = 0; rank < RANKS; rank = rank + 1) begin : g_rank
        localparam BASE = (slot * RANKS + rank) * ENTRY_W;

        assign frozen_power[slot*RANKS+rank] = beam_list[BASE+BIN_W+:POWER_W];
        assign frozen_bin[slot*RANKS+rank]   = beam_list[BASE+:BIN_W];
      end
      assign slot_floor[slot] = beam_floor[slot*POWER_W+:POWER_W];
    end
  endgenerate

  // A frozen window waits for its done event
  reg frozen_valid_reg;
  reg [TAG_W-1:0] frozen_tag_reg;
  reg [1:0] close_state_reg;
  reg [TAG_W-1:0] close_tag_reg;

  wire done_last = done_valid_reg[5];
  wire [TAG_W-1:0] done_last_tag = done_tag_reg[5];
  wire done_matches = frozen_valid_reg && (frozen_tag_reg == done_last_tag);
  wire             close_start = done_last && done_matches && done_complete_reg[5] &&
                                 (close_state_reg == CLOSE_IDLE);

  always @(posedge clk) begin
    if (rst) begin
      frozen_valid_reg <= 1'b0;
      frozen_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      if (freeze5_reg) begin
        frozen_valid_reg <= 1'b1;
        frozen_tag_reg   <= tag5_reg;
      end else if (done_last && done_matches) begin
        frozen_valid_reg <= 1'b0;
      end
    end
  end

  // Period settings for closing
  reg                               emit_enable_reg;
  reg                               floor_enable_reg;
  reg                               paused_reg;
  reg     [              SLOTS-1:0] slot_enable_reg;
  reg     [            2*SLOTS-1:0] slot_hi_reg;
  reg     [           THRESH_W-1:0] thresh_reg;
  reg     [            START_W-1:0] start_reg;
  reg     [           PERIOD_W-1:0] period_reg;
  reg     [               TS_W-1:0] timestamp_reg;
  reg     [          `BW_SET_W-1:0] set_reg;

  wire    [SLOTS*SWEEP_ENTRY_W-1:0] close_sweep = entry_sweep[close_tag_reg];
  integer                           slot_index;

  always @(posedge clk) begin
    if (close_state_reg == CLOSE_SETUP) begin
      floor_enable_reg <= !table_invalid[close_tag_reg];
      emit_enable_reg  <= !table_invalid[close_tag_reg] && entry_enable[close_tag_reg];
      paused_reg       <= table_paused[close_tag_reg];
      thresh_reg       <= entry_thresh[close_tag_reg];
      start_reg        <= entry_start[close_tag_reg];
      period_reg       <= entry_period[close_tag_reg];
      timestamp_reg    <= entry_timestamp[close_tag_reg];
      set_reg          <= entry_set[close_tag_reg];
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        slot_enable_reg[slot_index]  <= close_sweep[slot_index*SWEEP_ENTRY_W+`BW_SWEEP_EN];
        slot_hi_reg[slot_index*2+:2] <= close_sweep[slot_index*SWEEP_ENTRY_W+:2];
      end
    end
  end

  // Threshold of each slot in turn: pick the floor, multiply by bytes, then
  // add the four products in two steps. Each half of the product and the
  // whole fit their widths, because the factor has 16 bits.
  reg                   limit_active_reg;
  reg     [ SLOT_W-1:0] limit_slot_reg;
  reg                   limit0_reg;
  reg     [ SLOT_W-1:0] limit0_slot_reg;
  reg     [POWER_W-1:0] limit_floor_reg;
  reg                   limit1_reg;
  reg     [ SLOT_W-1:0] limit1_slot_reg;
  reg     [       23:0] limit_part_reg                                             [      0:3];
  reg                   limit2_reg;
  reg     [ SLOT_W-1:0] limit2_slot_reg;
  reg     [       31:0] limit_low_reg;
  reg     [       31:0] limit_high_reg;
  reg                   limit3_reg;
  reg     [ SLOT_W-1:0] limit3_slot_reg;
  reg     [LIMIT_W-1:0] limit_reg;
  reg     [COUNT_W-1:0] count_reg                                                  [0:SLOTS-1];
  reg     [POWER_W-1:0] floor_reg                                                  [0:SLOTS-1];

  wire    [POWER_W-1:0] limit_floor = slot_floor[limit_slot_reg];
  wire    [       31:0] limit_sum = {16'd0, limit_low_reg[31:16]} + limit_high_reg;
  integer               part;

  always @(posedge clk) begin
    limit_floor_reg <= limit_floor;
    limit0_slot_reg <= limit_slot_reg;
    for (part = 0; part < 4; part = part + 1) begin
      limit_part_reg[part] <= thresh_reg * {8'd0, limit_floor_reg[part*8+:8]};
    end
    limit1_slot_reg <= limit0_slot_reg;
    limit_low_reg   <= {8'd0, limit_part_reg[0]} + {limit_part_reg[1], 8'd0};
    limit_high_reg  <= {8'd0, limit_part_reg[2]} + {limit_part_reg[3], 8'd0};
    limit2_slot_reg <= limit1_slot_reg;
    limit_reg       <= {limit_sum, limit_low_reg[15:0]};
    limit3_slot_reg <= limit2_slot_reg;
  end

  // Pick the slot's ranks a clock ahead of the compare. The frozen list
  // holds still from the freeze until closing ends, so the copy matches.
  reg     [POWER_W-1:0] limit_power_reg[0:RANKS-1];
  integer               rank_index;

  always @(posedge clk) begin
    for (rank_index = 0; rank_index < RANKS; rank_index = rank_index + 1) begin
      limit_power_reg[rank_index] <= frozen_power[{limit2_slot_reg, rank_index[RANK_W-1:0]}];
    end
  end

  // Compare the frozen list with the threshold
  reg [  RANKS-1:0] above;
  reg [COUNT_W-1:0] above_count;

  always @(*) begin
    above_count = {COUNT_W{1'b0}};
    for (rank_index = 0; rank_index < RANKS; rank_index = rank_index + 1) begin
      above[rank_index] = {8'd0, limit_power_reg[rank_index], 8'd0} > limit_reg;
      if (above[rank_index]) begin
        above_count = rank_index[COUNT_W-1:0] + 1'b1;
      end
    end
  end

  // Emission walker
  reg [SLOT_W-1:0] emit_slot_reg;
  reg [COUNT_W-1:0] emit_rank_reg;
  wire [COUNT_W-1:0] emit_count = count_reg[emit_slot_reg];
  wire emit_now = (close_state_reg == CLOSE_EMIT) && (emit_rank_reg < emit_count);
  wire emit_done = (close_state_reg == CLOSE_EMIT) && !emit_now && (emit_slot_reg == SLOT_LAST);

  always @(posedge clk) begin
    if (rst) begin
      close_state_reg  <= CLOSE_IDLE;
      close_tag_reg    <= {TAG_W{1'b0}};
      limit_active_reg <= 1'b0;
      limit_slot_reg   <= {SLOT_W{1'b0}};
      limit0_reg       <= 1'b0;
      limit1_reg       <= 1'b0;
      limit2_reg       <= 1'b0;
      limit3_reg       <= 1'b0;
      emit_slot_reg    <= {SLOT_W{1'b0}};
      emit_rank_reg    <= {COUNT_W{1'b0}};
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        count_reg[slot_index] <= {COUNT_W{1'b0}};
        floor_reg[slot_index] <= {POWER_W{1'b0}};
      end
    end else begin
      limit0_reg <= limit_active_reg;
      limit1_reg <= limit0_reg;
      limit2_reg <= limit1_reg;
      limit3_reg <= limit2_reg;

      case (close_state_reg)
        CLOSE_IDLE: begin
          if (close_start) begin
            close_state_reg <= CLOSE_SETUP;
            close_tag_reg   <= done_last_tag;
          end
        end
        CLOSE_SETUP: begin
          close_state_reg  <= CLOSE_LIMIT;
          limit_active_reg <= 1'b1;
          limit_slot_reg   <= {SLOT_W{1'b0}};
        end
        CLOSE_LIMIT: begin
          if (limit_active_reg) begin
            limit_slot_reg   <= limit_slot_reg + 1'b1;
            limit_active_reg <= (limit_slot_reg != SLOT_LAST);
          end
          if (limit3_reg && limit3_slot_reg == SLOT_LAST) begin
            close_state_reg <= CLOSE_EMIT;
            emit_slot_reg   <= {SLOT_W{1'b0}};
            emit_rank_reg   <= {COUNT_W{1'b0}};
          end
        end
        default: begin
          if (emit_now) begin
            emit_rank_reg <= emit_rank_reg + 1'b1;
          end else if (emit_done) begin
            close_state_reg <= CLOSE_IDLE;
          end else begin
            emit_slot_reg <= emit_slot_reg + 1'b1;
            emit_rank_reg <= {COUNT_W{1'b0}};
          end
        end
      endcase

      // Keep each slot's count, and its floor when the period counts
      if (limit3_reg) begin
        count_reg[limit3_slot_reg] <= (emit_enable_reg && slot_enable_reg[limit3_slot_reg]) ?
                                       above_count : {COUNT_W{1'b0}};
      end
      if (limit_active_reg && floor_enable_reg && slot_enable_reg[limit_slot_reg]) begin
        floor_reg[limit_slot_reg] <= limit_floor;
      end
    end
  end

  // Build the record
  wire [RANK_W-1:0] emit_rank = emit_rank_reg[RANK_W-1:0];
  wire [BIN_W-1:0] emit_bin = frozen_bin[{emit_slot_reg, emit_rank}];
  wire [POWER_W-1:0] emit_power = frozen_power[{emit_slot_reg, emit_rank}];
  wire [1:0] emit_hi = slot_hi_reg[{emit_slot_reg, 1'b0}+:2];
  wire [`BW_DIR_W-1:0] emit_direction = {emit_hi, 4'd0} + {{(`BW_DIR_W - SLOT_W) {1'b0}}, emit_slot_reg};
  reg [REC_W-1:0] record;

  always @(*) begin
    record                     = {REC_W{1'b0}};
    record[`BW_REC_TYPE]       = `BW_REC_TYPE_PATH;
    record[`BW_REC_SLOT]       = {{(4 - SLOT_W) {1'b0}}, emit_slot_reg};
    record[`BW_REC_DIR]        = emit_direction;
    record[`BW_PATH_RANK]      = emit_rank;
    record[`BW_PATH_PAUSED]    = paused_reg;
    record[`BW_PATH_PERIOD]    = period_reg;
    record[`BW_PATH_TIMESTAMP] = timestamp_reg;
    record[`BW_PATH_BIN]       = emit_bin;
    record[`BW_PATH_WIN_START] = start_reg;
    record[`BW_PATH_POWER]     = emit_power;
    record[`BW_PATH_FLOOR]     = slot_floor[emit_slot_reg];
    record[`BW_PATH_COUNT]     = emit_count;
    record[`BW_PATH_SET]       = set_reg;
  end

  reg             path_valid_reg;
  reg [REC_W-1:0] path_data_reg;
  reg [     31:0] path_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      path_valid_reg <= 1'b0;
      path_count_reg <= 32'd0;
    end else begin
      path_valid_reg <= emit_now;
      if (emit_now) begin
        path_count_reg <= path_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    path_data_reg <= record;
  end

  // Releases wait in a set, one leaves per clock
  reg     [TABLE_DEPTH-1:0] release_pending_reg;
  reg                       release_valid_reg;
  reg     [      TAG_W-1:0] release_tag_reg;
  reg     [TABLE_DEPTH-1:0] release_set;
  reg     [      TAG_W-1:0] release_first;
  integer                   tag_index;

  always @(*) begin
    release_set = {TABLE_DEPTH{1'b0}};
    if (done_last && !close_start) begin
      release_set[done_last_tag] = 1'b1;
    end
    if (emit_done) begin
      release_set[close_tag_reg] = 1'b1;
    end
    release_first = {TAG_W{1'b0}};
    for (tag_index = TABLE_DEPTH - 1; tag_index >= 0; tag_index = tag_index - 1) begin
      if (release_pending_reg[tag_index]) begin
        release_first = tag_index[TAG_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      release_pending_reg <= {TABLE_DEPTH{1'b0}};
      release_valid_reg   <= 1'b0;
      release_tag_reg     <= {TAG_W{1'b0}};
    end else begin
      release_valid_reg <= (release_pending_reg != {TABLE_DEPTH{1'b0}});
      release_tag_reg <= release_first;
      release_pending_reg <= release_set |
          (release_pending_reg & ~({{(TABLE_DEPTH - 1) {1'b0}}, 1'b1} << release_first));
    end
  end

  // Outputs
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_floor
      assign floor[slot*32+:32] = floor_reg[slot];
    end
  endgenerate

  assign m_pwr_valid         = valid3_reg;
  assign m_pwr_sop           = sop3_reg;
  assign m_pwr_tag           = tag3_reg;
  assign m_pwr_index         = index3_reg;
  assign m_pwr_data          = beam_power;
  assign m_pwr_done_valid    = done_valid_reg[2];
  assign m_pwr_done_tag      = done_tag_reg[2];
  assign m_pwr_done_complete = done_complete_reg[2];
  assign path_valid          = path_valid_reg && !rst;
  assign path_data           = path_data_reg;
  assign release_valid       = release_valid_reg;
  assign release_tag         = release_tag_reg;
  assign path_count          = path_count_reg;

endmodule
