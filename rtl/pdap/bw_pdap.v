// PDAP accumulation and epoch drain

`include "bw_defs.vh"

module bw_pdap #(
    parameter SLOTS = 16
) (
    input wire clk,
    input wire rst,

    // Epoch control
    input wire [15:0] cfg_epoch_len,
    input wire        cmd_epoch_end,

    // Period table
    // verilator lint_off UNUSEDSIGNAL
    input wire [   `BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire [    `BW_TABLE_DEPTH*`BW_TS_W-1:0] table_timestamp,
    input wire [`BW_TABLE_DEPTH*`BW_PERIOD_W-1:0] table_period,
    input wire [             `BW_TABLE_DEPTH-1:0] table_invalid,

    // Power stream
    input wire                         s_valid,
    input wire                         s_sop,
    input wire [        `BW_TAG_W-1:0] s_tag,
    input wire [  `BW_WIN_INDEX_W-1:0] s_index,
    input wire [SLOTS*`BW_POWER_W-1:0] s_data,
    input wire                         s_done_valid,
    input wire [        `BW_TAG_W-1:0] s_done_tag,
    input wire                         s_done_complete,

    // Period class and release
    output wire                 class_valid,
    output wire [`BW_TAG_W-1:0] class_tag,
    output wire                 class_paused,
    output wire                 release_valid,
    output wire [`BW_TAG_W-1:0] release_tag,

    // Drain records
    output wire                 m_drain_valid,
    input  wire                 m_drain_ready,
    output wire                 m_drain_first,
    output wire                 m_drain_last,
    output wire [`BW_REC_W-1:0] m_drain_data,

    // Status
    output wire [31:0] epoch_count,
    output wire        draining,
    output wire [31:0] saturation_count,
    output wire        event_drained
);

  localparam TAG_W = `BW_TAG_W;
  localparam TABLE_DEPTH = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam TS_W = `BW_TS_W;
  localparam PERIOD_W = `BW_PERIOD_W;
  localparam POWER_W = `BW_POWER_W;
  localparam INDEX_W = `BW_WIN_INDEX_W;
  localparam REC_W = `BW_REC_W;
  localparam SWEEP_ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam DIRS = `BW_SCHED_STEPS;
  localparam DIR_W = 2;
  localparam WORD_BINS = 8;
  localparam WORD_INDEX_W = INDEX_W - $clog2(WORD_BINS);
  localparam BANK_ADDR_W = DIR_W + WORD_INDEX_W;
  localparam WORD_W = WORD_BINS * POWER_W;
  localparam SLOT_W = $clog2(SLOTS);
  localparam ENTRIES = DIRS * SLOTS;
  localparam ENTRY_W = $clog2(ENTRIES);
  localparam BODY_BEATS = `BW_BODY_BEATS;
  localparam BEAT_W = 8;
  localparam [BEAT_W-1:0] BEAT_LAST = BODY_BEATS;
  localparam SAT_COUNT_W = $clog2(SLOTS + 1);
  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam FIFO_W = REC_W + 2;
  localparam [FIFO_COUNT_W-1:0] FIFO_LIMIT = FIFO_DEPTH;

  // Epoch states
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_ARMED = 2'd1;
  localparam [1:0] STATE_DRAIN = 2'd2;

  reg  [                    1:0] state_reg;
  reg  [                   15:0] valid_count_reg;
  reg  [                   31:0] epoch_count_reg;
  reg                            event_drained_reg;
  wire                           draining_now = (state_reg != STATE_IDLE);

  // Period table entries
  wire [SLOTS*SWEEP_ENTRY_W-1:0] table_sweep                              [0:TABLE_DEPTH-1];
  wire [           PERIOD_W-1:0] table_period_of                          [0:TABLE_DEPTH-1];
  wire [               TS_W-1:0] table_time_of                            [0:TABLE_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < TABLE_DEPTH; entry = entry + 1) begin : g_entry
      assign table_sweep[entry] = table_cfg[entry*CFG_W+`BW_CFG_SWEEP_LSB+:SLOTS*SWEEP_ENTRY_W];
      assign table_period_of[entry] = table_period[entry*PERIOD_W+:PERIOD_W];
      assign table_time_of[entry] = table_timestamp[entry*TS_W+:TS_W];
    end
  endgenerate

  // Period setup at the first window bin
  wire                              first_bin = s_valid && s_sop;
  wire                              invalid_in = table_invalid[s_tag];
  wire                              period_add = first_bin && !invalid_in && !draining_now;
  wire    [SLOTS*SWEEP_ENTRY_W-1:0] sweep_in = table_sweep[s_tag];

  // Stage 1 registers
  reg                               valid1_reg;
  reg                               sop1_reg;
  reg     [            INDEX_W-1:0] index1_reg;
  reg     [      SLOTS*POWER_W-1:0] data1_reg;
  reg     [              SLOTS-1:0] add1_reg;
  reg     [        SLOTS*DIR_W-1:0] dir1_reg;
  reg     [           PERIOD_W-1:0] period1_reg;
  reg     [               TS_W-1:0] timestamp1_reg;

  integer                           slot_index;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg <= 1'b0;
      sop1_reg   <= 1'b0;
      add1_reg   <= {SLOTS{1'b0}};
    end else begin
      valid1_reg <= s_valid;
      sop1_reg   <= first_bin;
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        add1_reg[slot_index] <= period_add && sweep_in[slot_index*SWEEP_ENTRY_W+`BW_SWEEP_EN];
      end
    end
  end

  always @(posedge clk) begin
    index1_reg     <= s_index;
    data1_reg      <= s_data;
    period1_reg    <= table_period_of[s_tag];
    timestamp1_reg <= table_time_of[s_tag];
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      dir1_reg[slot_index*DIR_W+:DIR_W] <= sweep_in[slot_index*SWEEP_ENTRY_W+:DIR_W];
    end
  end

  // Class and release
  reg             class_valid_reg;
  reg [TAG_W-1:0] class_tag_reg;
  reg             class_paused_reg;
  reg             release_valid_reg;
  reg [TAG_W-1:0] release_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      class_valid_reg   <= 1'b0;
      release_valid_reg <= 1'b0;
    end else begin
      class_valid_reg   <= first_bin;
      release_valid_reg <= s_done_valid;
    end
  end

  always @(posedge clk) begin
    class_tag_reg    <= s_tag;
    class_paused_reg <= !invalid_in && draining_now;
    release_tag_reg  <= s_done_tag;
  end

  // Banks
  wire [              SLOTS-1:0] bank_busy;
  wire [              SLOTS-1:0] bank_adding;
  wire [         SLOTS*DIRS-1:0] bank_empty;
  wire [              SLOTS-1:0] bank_saturated;
  wire [       SLOTS*WORD_W-1:0] bank_rdata;
  wire [SLOTS*DIRS*PERIOD_W-1:0] bank_periods;
  wire [SLOTS*DIRS*PERIOD_W-1:0] bank_last_period;
  wire [    SLOTS*DIRS*TS_W-1:0] bank_timestamp;
  reg  [              SLOTS-1:0] drain_en;
  reg  [        BANK_ADDR_W-1:0] drain_addr;
  reg                            clear_all_reg;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_bank
      bw_pdap_bank #(
          .DIRS       (DIRS),
          .WINDOW_BINS(`BW_WIN_BINS),
          .WORD_BINS  (WORD_BINS),
          .POWER_W    (POWER_W),
          .PERIOD_W   (PERIOD_W),
          .TS_W       (TS_W)
      ) u_bank (
          .clk             (clk),
          .rst             (rst),
          .s_valid         (valid1_reg),
          .s_sop           (sop1_reg),
          .s_index         (index1_reg),
          .s_power         (data1_reg[slot*POWER_W+:POWER_W]),
          .s_add           (add1_reg[slot]),
          .s_dir           (dir1_reg[slot*DIR_W+:DIR_W]),
          .s_period        (period1_reg),
          .s_timestamp     (timestamp1_reg),
          .clear_all       (clear_all_reg),
          .drain_en        (drain_en[slot]),
          .drain_addr      (drain_addr),
          .drain_rdata     (bank_rdata[slot*WORD_W+:WORD_W]),
          .busy            (bank_busy[slot]),
          .adding          (bank_adding[slot]),
          .empty           (bank_empty[slot*DIRS+:DIRS]),
          .meta_periods    (bank_periods[slot*DIRS*PERIOD_W+:DIRS*PERIOD_W]),
          .meta_last_period(bank_last_period[slot*DIRS*PERIOD_W+:DIRS*PERIOD_W]),
          .meta_timestamp  (bank_timestamp[slot*DIRS*TS_W+:DIRS*TS_W]),
          .saturated       (bank_saturated[slot])
      );
    end
  endgenerate

  // Nothing may be drained while a window still writes. The epoch end waits
  // for the add pipelines only, because the last word is written in the clock
  // in which they empty and the first bank read comes at least four clocks later.
  wire adding = (|bank_adding) || (sop1_reg && (|add1_reg));

  // Count added periods towards the epoch length
  wire [15:0] valid_count_next = (valid_count_reg == 16'hffff) ? valid_count_reg :
                                                                valid_count_reg + 1'b1;
  wire end_by_count = period_add && (cfg_epoch_len != 16'd0) && (valid_count_next >= cfg_epoch_len);
  wire end_by_command = cmd_epoch_end && !draining_now;

  // Drain sequencer
  reg [ENTRIES-1:0] pending_reg;
  reg [ENTRY_W-1:0] first_entry_reg;
  reg first_valid_reg;
  reg record_active_reg;
  reg [ENTRY_W-1:0] record_entry_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg issued1_reg;
  reg first1_reg;
  reg last1_reg;
  reg [SLOT_W-1:0] bank1_reg;
  reg [REC_W-1:0] header_reg;

  wire [FIFO_COUNT_W-1:0] fifo_count;
  wire fifo_ready;
  wire [FIFO_W-1:0] fifo_out;
  wire fifo_valid;
  wire [FIFO_COUNT_W-1:0] fifo_claimed = fifo_count + {{(FIFO_COUNT_W - 1) {1'b0}}, issued1_reg};
  wire credit = fifo_ready && (fifo_claimed < FIFO_LIMIT);

  wire next_ready = first_valid_reg && pending_reg[first_entry_reg];
  wire record_issue = (state_reg == STATE_DRAIN) && record_active_reg && credit;
  wire record_end = record_issue && (beat_reg == BEAT_LAST);
  wire                     record_start = (state_reg == STATE_DRAIN) && next_ready &&
                                          (!record_active_reg || record_end);
  wire [SLOT_W-1:0] record_slot = record_entry_reg[SLOT_W-1:0];
  wire [DIR_W-1:0] record_dir = record_entry_reg[ENTRY_W-1:SLOT_W];
  wire                     drain_done = (state_reg == STATE_DRAIN) && !clear_all_reg &&
                                        !record_active_reg && (pending_reg == {ENTRIES{1'b0}}) &&
                                        !issued1_reg && (fifo_count == {FIFO_COUNT_W{1'b0}});

  // Order the empty bits by direction number, slot fastest
  wire [ENTRIES-1:0] nonempty;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_order
      genvar dir;
      for (dir = 0; dir < DIRS; dir = dir + 1) begin : g_dir
        assign nonempty[dir*SLOTS+slot] = !bank_empty[slot*DIRS+dir];
      end
    end
  endgenerate

  // Epoch state
  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= STATE_IDLE;
      valid_count_reg   <= 16'd0;
      epoch_count_reg   <= 32'd0;
      event_drained_reg <= 1'b0;
      clear_all_reg     <= 1'b0;
    end else begin
      event_drained_reg <= 1'b0;
      clear_all_reg     <= 1'b0;

      if (end_by_count || end_by_command) begin
        valid_count_reg <= 16'd0;
      end else if (period_add) begin
        valid_count_reg <= valid_count_next;
      end

      case (state_reg)
        STATE_IDLE: begin
          if (end_by_count || end_by_command) begin
            state_reg <= STATE_ARMED;
          end
        end
        STATE_ARMED: begin
          if (!adding) begin
            state_reg     <= STATE_DRAIN;
            clear_all_reg <= 1'b1;
          end
        end
        default: begin
          if (drain_done) begin
            state_reg         <= STATE_IDLE;
            epoch_count_reg   <= epoch_count_reg + 1'b1;
            event_drained_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  // Pick the lowest pending direction
  integer               entry_index;
  reg     [ENTRY_W-1:0] first_entry_next;
  reg                   first_valid_next;

  always @(*) begin
    first_entry_next = {ENTRY_W{1'b0}};
    first_valid_next = 1'b0;
    for (entry_index = ENTRIES - 1; entry_index >= 0; entry_index = entry_index - 1) begin
      if (pending_reg[entry_index]) begin
        first_entry_next = entry_index[ENTRY_W-1:0];
        first_valid_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg       <= {ENTRIES{1'b0}};
      first_entry_reg   <= {ENTRY_W{1'b0}};
      first_valid_reg   <= 1'b0;
      record_active_reg <= 1'b0;
      record_entry_reg  <= {ENTRY_W{1'b0}};
      beat_reg          <= {BEAT_W{1'b0}};
    end else begin
      first_entry_reg <= first_entry_next;
      first_valid_reg <= first_valid_next;

      if (state_reg == STATE_ARMED && !adding) begin
        pending_reg <= nonempty;
      end else if (record_start) begin
        pending_reg[first_entry_reg] <= 1'b0;
      end

      if (record_start) begin
        record_active_reg <= 1'b1;
        record_entry_reg  <= first_entry_reg;
        beat_reg          <= {BEAT_W{1'b0}};
      end else if (record_end) begin
        record_active_reg <= 1'b0;
      end else if (record_issue) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  // Issue one beat: the header, or a word read from the bank
  wire [WORD_INDEX_W-1:0] body_word = beat_reg[WORD_INDEX_W-1:0] - 1'b1;

  always @(*) begin
    drain_en   = {SLOTS{1'b0}};
    drain_addr = {record_dir, body_word};
    if (record_issue && beat_reg != {BEAT_W{1'b0}}) begin
      drain_en[record_slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      issued1_reg <= 1'b0;
    end else begin
      issued1_reg <= record_issue;
    end
  end

  // Header fields of every direction, by drain order
  wire [PERIOD_W-1:0] entry_periods    [0:ENTRIES-1];
  wire [PERIOD_W-1:0] entry_last_period[0:ENTRIES-1];
  wire [    TS_W-1:0] entry_timestamp  [0:ENTRIES-1];
  wire [  WORD_W-1:0] bank_word        [  0:SLOTS-1];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_header
      genvar dir;
      for (dir = 0; dir < DIRS; dir = dir + 1) begin : g_dir
        assign entry_periods[dir*SLOTS+slot] = bank_periods[(slot*DIRS+dir)*PERIOD_W+:PERIOD_W];
        assign entry_last_period[dir*SLOTS+slot] =
            bank_last_period[(slot*DIRS+dir)*PERIOD_W+:PERIOD_W];
        assign entry_timestamp[dir*SLOTS+slot] = bank_timestamp[(slot*DIRS+dir)*TS_W+:TS_W];
      end
      assign bank_word[slot] = bank_rdata[slot*WORD_W+:WORD_W];
    end
  endgenerate

  wire [`BW_DIR_W-1:0] record_direction = {record_dir, {(`BW_DIR_W - DIR_W) {1'b0}}} +
                                          {{(`BW_DIR_W - SLOT_W) {1'b0}}, record_slot};
  reg [REC_W-1:0] header;

  always @(*) begin
    header                        = {REC_W{1'b0}};
    header[`BW_REC_TYPE]          = `BW_REC_TYPE_DRAIN;
    header[`BW_REC_SLOT]          = {{(4 - SLOT_W) {1'b0}}, record_slot};
    header[`BW_REC_DIR]           = record_direction;
    header[`BW_DRAIN_EPOCH]       = epoch_count_reg;
    header[`BW_DRAIN_PERIODS]     = entry_periods[record_entry_reg];
    header[`BW_DRAIN_LAST_PERIOD] = entry_last_period[record_entry_reg];
    header[`BW_DRAIN_TIMESTAMP]   = entry_timestamp[record_entry_reg];
  end

  always @(posedge clk) begin
    first1_reg <= (beat_reg == {BEAT_W{1'b0}});
    last1_reg  <= (beat_reg == BEAT_LAST);
    bank1_reg  <= record_slot;
    header_reg <= header;
  end

  // Output queue
  wire [REC_W-1:0] beat_data = first1_reg ? header_reg : bank_word[bank1_reg];

  bw_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issued1_reg),
      .s_ready(fifo_ready),
      .s_data ({first1_reg, last1_reg, beat_data}),
      .m_valid(fifo_valid),
      .m_ready(m_drain_ready),
      .m_data (fifo_out),
      .count  (fifo_count)
  );

  // Saturated additions, counted in two steps
  reg [SAT_COUNT_W-1:0] saturated_sum_reg;
  reg [31:0] saturation_count_reg;
  reg [SAT_COUNT_W-1:0] saturated_sum;
  wire [          32:0] saturation_total = {1'b0, saturation_count_reg} +
                                           {{(33 - SAT_COUNT_W) {1'b0}}, saturated_sum_reg};

  always @(*) begin
    saturated_sum = {SAT_COUNT_W{1'b0}};
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      saturated_sum = saturated_sum + {{(SAT_COUNT_W - 1) {1'b0}}, bank_saturated[slot_index]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      saturated_sum_reg    <= {SAT_COUNT_W{1'b0}};
      saturation_count_reg <= 32'd0;
    end else begin
      saturated_sum_reg    <= saturated_sum;
      saturation_count_reg <= saturation_total[32] ? 32'hffff_ffff : saturation_total[31:0];
    end
  end

  // Outputs
  assign class_valid      = class_valid_reg;
  assign class_tag        = class_tag_reg;
  assign class_paused     = class_paused_reg;
  assign release_valid    = release_valid_reg;
  assign release_tag      = release_tag_reg;
  assign m_drain_valid    = fifo_valid && !rst;
  assign m_drain_first    = fifo_out[REC_W+1];
  assign m_drain_last     = fifo_out[REC_W];
  assign m_drain_data     = fifo_out[REC_W-1:0];
  assign epoch_count      = epoch_count_reg;
  assign draining         = draining_now;
  assign saturation_count = saturation_count_reg;
  assign event_drained    = event_drained_reg;

endmodule
