// Record writer snapshot builder

`include "bw_defs.vh"

module bw_dma_snap #(
    parameter SLOTS      = 16,
    parameter BODY_BEATS = 128,
    parameter FIFO_DEPTH = 512
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire [   `BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input  wire [    `BW_TABLE_DEPTH*`BW_TS_W-1:0] table_timestamp,
    input  wire [`BW_TABLE_DEPTH*`BW_PERIOD_W-1:0] table_period,
    input  wire [   `BW_TABLE_DEPTH*`BW_SET_W-1:0] table_set,
    input  wire [             `BW_TABLE_DEPTH-1:0] table_invalid,
    input  wire [             `BW_TABLE_DEPTH-1:0] table_paused,
    input  wire                                    s_win_valid,
    input  wire                                    s_win_sop,
    input  wire [                   `BW_TAG_W-1:0] s_win_tag,
    input  wire [             `BW_WIN_INDEX_W-1:0] s_win_index,
    input  wire [            SLOTS*`BW_CPLX_W-1:0] s_win_data,
    input  wire                                    s_win_done_valid,
    input  wire [                   `BW_TAG_W-1:0] s_win_done_tag,
    output wire                                    release_valid,
    output wire [                   `BW_TAG_W-1:0] release_tag,
    input  wire                                    running,
    input  wire                                    abandon,
    input  wire                                    flush,
    input  wire                                    room,
    input  wire                                    order_room,
    output wire                                    admit,
    output wire                                    drop,
    output wire [                             1:0] admit_entry,
    input  wire [                `BW_SNAP_MAX-1:0] fifo_pop,
    output wire [                `BW_SNAP_MAX-1:0] fifo_write,
    output wire [      `BW_SNAP_MAX*`BW_REC_W-1:0] fifo_data,
    input  wire                                    order_pop,
    input  wire [                             1:0] order_entry,
    output wire [                `BW_SNAP_MAX-1:0] record_final,
    output wire [                `BW_SNAP_MAX-1:0] header_short
);

  localparam ENTRIES = `BW_SNAP_MAX;
  localparam TAG_W = `BW_TAG_W;
  localparam CFG_W = `BW_CFG_W;
  localparam CPLX_W = `BW_CPLX_W;
  localparam REC_W = `BW_REC_W;
  localparam INDEX_W = `BW_WIN_INDEX_W;
  localparam ENTRY_W = `BW_SNAP_ENTRY_W;
  localparam SLOT_W = 4;
  localparam HI_W = 2;
  localparam RES_W = 11;
  localparam BODY_W = 8;
  localparam [INDEX_W-1:0] LAST_BIN = BODY_BEATS * 8 - 1;
  localparam [INDEX_W-1:0] HEADER_BIN = 15;
  localparam [RES_W-1:0] RECORD_BEATS = BODY_BEATS + 1;
  localparam [RES_W-1:0] ADMIT_LIMIT = FIFO_DEPTH - BODY_BEATS - 1;
  localparam [BODY_W-1:0] BODY_TOTAL = BODY_BEATS;
  localparam [2:0] STEP_DONE = 3'd4;
  localparam [SLOT_W:0] SLOT_LIMIT = SLOTS[SLOT_W:0];
  localparam FINAL_W = 3;
  localparam [BODY_W-1:0] LAST_BEAT = BODY_BEATS;

  integer                       entry;
  integer                       position;

  // Input stage
  reg                           in_valid_reg;
  reg                           in_sop_reg;
  reg     [          TAG_W-1:0] in_tag_reg;
  reg     [        INDEX_W-1:0] in_index_reg;
  reg     [   SLOTS*CPLX_W-1:0] in_data_reg;
  reg                           in_done_valid_reg;
  reg     [          TAG_W-1:0] in_done_tag_reg;

  // Window being received
  reg     [          TAG_W-1:0] cur_tag_reg;
  reg                           in_window_reg;
  reg                           header_done_reg;
  reg     [        ENTRIES-1:0] taken_reg;
  reg     [        ENTRIES-1:0] admitted_reg;
  reg     [ ENTRIES*SLOT_W-1:0] slot_reg;
  reg     [   ENTRIES*HI_W-1:0] hi_reg;
  reg     [   `BW_PERIOD_W-1:0] period_reg;
  reg     [      `BW_SET_W-1:0] set_reg;
  reg     [       `BW_TS_W-1:0] timestamp_reg;
  reg     [               11:0] w0_reg;
  reg     [                2:0] step_reg;
  reg     [         BODY_W-1:0] written_reg;

  // Gather and hold
  reg     [          REC_W-1:0] gather_reg           [        0:ENTRIES-1];
  reg     [          REC_W-1:0] hold_reg             [        0:ENTRIES-1];
  reg                           capture_reg;
  reg                           hold_valid_reg;
  reg                           hold_current_reg;
  reg     [                2:0] hold_age_reg;
  reg     [        ENTRIES-1:0] hold_mask_reg;

  // Padding of a cut window
  reg                           pad_active_reg;
  reg                           pad_header_reg;
  reg     [        ENTRIES-1:0] pad_mask_reg;
  reg     [         BODY_W-1:0] pad_left_reg;
  reg     [ ENTRIES*SLOT_W-1:0] pad_slot_reg;
  reg     [   ENTRIES*HI_W-1:0] pad_hi_reg;
  reg     [   `BW_PERIOD_W-1:0] pad_period_reg;
  reg     [      `BW_SET_W-1:0] pad_set_reg;
  reg     [       `BW_TS_W-1:0] pad_timestamp_reg;
  reg     [               11:0] pad_w0_reg;
  reg                           pad_paused_reg;

  // Reservations in the entry FIFOs
  reg     [          RES_W-1:0] reserved_reg         [        0:ENTRIES-1];

  // Ended records and their short bits
  reg     [        FINAL_W-1:0] final_count_reg      [        0:ENTRIES-1];
  reg     [                3:0] short_reg            [        0:ENTRIES-1];
  reg     [                1:0] short_head_reg       [        0:ENTRIES-1];
  reg     [                1:0] short_tail_reg       [        0:ENTRIES-1];
  reg     [         BODY_W-1:0] read_beat_reg        [        0:ENTRIES-1];

  wire    [          CFG_W-1:0] new_cfg;
  wire    [ENTRIES*ENTRY_W-1:0] new_snap;
  wire                          new_window;
  wire                          window_bin;
  wire                          cut;
  wire                          hold_write;
  wire                          pad_step;
  wire                          header_now;
  wire                          paused_now;
  wire    [         BODY_W-1:0] written_now;
  wire    [                1:0] step_entry;
  wire                          step_taken;
  wire                          step_admit;
  wire                          window_end;
  wire    [        ENTRIES-1:0] end_mask;
  reg     [ ENTRIES*SLOT_W-1:0] new_slot;
  reg     [   ENTRIES*HI_W-1:0] new_hi;
  reg     [        ENTRIES-1:0] new_taken;
  reg     [ ENTRIES*SLOT_W-1:0] gather_slot;
  reg     [        ENTRIES-1:0] entry_room;
  wire    [         CPLX_W-1:0] slot_data            [               0:15];
  wire    [           HI_W-1:0] sweep_hi             [               0:15];
  wire    [          CFG_W-1:0] table_cfg_entry      [0:`BW_TABLE_DEPTH-1];
  wire    [   `BW_PERIOD_W-1:0] table_period_entry   [0:`BW_TABLE_DEPTH-1];
  wire    [      `BW_SET_W-1:0] table_set_entry      [0:`BW_TABLE_DEPTH-1];
  wire    [       `BW_TS_W-1:0] table_timestamp_entry[0:`BW_TABLE_DEPTH-1];

  genvar index;

  // Register the window stream
  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg      <= 1'b0;
      in_sop_reg        <= 1'b0;
      in_done_valid_reg <= 1'b0;
    end else begin
      in_valid_reg      <= s_win_valid;
      in_sop_reg        <= s_win_valid && s_win_sop;
      in_done_valid_reg <= s_win_done_valid;
    end
  end

  always @(posedge clk) begin
    in_tag_reg      <= s_win_tag;
    in_index_reg    <= s_win_index;
    in_data_reg     <= s_win_data;
    in_done_tag_reg <= s_win_done_tag;
  end

  assign release_valid = in_done_valid_reg;
  assign release_tag = in_done_tag_reg;

  // Look up the selection of a new window
  assign new_cfg = table_cfg_entry[in_tag_reg];
  assign new_snap = new_cfg[`BW_CFG_SNAP];

  generate
    for (index = 0; index < `BW_TABLE_DEPTH; index = index + 1) begin : g_table
      assign table_cfg_entry[index]       = table_cfg[index*CFG_W+:CFG_W];
      assign table_period_entry[index]    = table_period[index*`BW_PERIOD_W+:`BW_PERIOD_W];
      assign table_set_entry[index]       = table_set[index*`BW_SET_W+:`BW_SET_W];
      assign table_timestamp_entry[index] = table_timestamp[index*`BW_TS_W+:`BW_TS_W];
    end
    for (index = 0; index < 16; index = index + 1) begin : g_sweep
      assign sweep_hi[index] = new_cfg[`BW_CFG_SWEEP_LSB+index*`BW_SWEEP_ENTRY_W+:HI_W];
    end
    for (index = 0; index < 16; index = index + 1) begin : g_slot
      if (index < SLOTS) begin : g_present
        assign slot_data[index] = in_data_reg[index*CPLX_W+:CPLX_W];
      end else begin : g_absent
        assign slot_data[index] = {CPLX_W{1'b0}};
      end
    end
  endgenerate

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      new_slot[entry*SLOT_W+:SLOT_W] = new_snap[entry*ENTRY_W+:SLOT_W];
      new_taken[entry] = new_snap[entry*ENTRY_W+`BW_SNAP_EN] &&
          ({1'b0, new_snap[entry*ENTRY_W+:SLOT_W]} < SLOT_LIMIT) && !table_invalid[in_tag_reg];
      new_hi[entry*HI_W+:HI_W] = sweep_hi[new_snap[entry*ENTRY_W+:SLOT_W]];
    end
  end

  assign new_window = in_valid_reg && in_sop_reg;
  assign window_bin = in_valid_reg && !in_sop_reg && in_window_reg;

  // A window ends early on the next first bin or on its own done event
  assign cut = in_window_reg && (new_window ||
                                 (in_done_valid_reg && (in_done_tag_reg == cur_tag_reg)));

  // Hold writes keep their slot in time, and pad steps fill the gaps. A beat of
  // a window that never reached its header bin waits for the cut that drops it.
  assign hold_write = hold_valid_reg && (hold_age_reg == 3'd7) &&
      (header_done_reg || !hold_current_reg);
  assign pad_step = pad_active_reg && !hold_valid_reg;
  assign header_now = window_bin && (in_index_reg == HEADER_BIN) && !header_done_reg;
  assign paused_now = table_paused[cur_tag_reg];
  assign written_now = written_reg + {{(BODY_W - 1) {1'b0}}, hold_write && hold_current_reg};

  // Decide one entry per clock after the first bin
  assign step_entry = step_reg[1:0];
  assign step_taken = (step_reg != STEP_DONE) && taken_reg[step_entry] && !new_window && !cut;
  assign step_admit = step_taken && running && room && order_room && entry_room[step_entry] &&
      !pad_active_reg;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      entry_room[entry] = (reserved_reg[entry] <= ADMIT_LIMIT);
    end
  end

  // A window ends at its last bin or at the cut
  assign window_end = cut || (window_bin && (in_index_reg == LAST_BIN));
  assign end_mask = (window_end && !abandon) ? admitted_reg : {ENTRIES{1'b0}};

  assign admit       = step_admit;
  assign drop        = step_taken && !step_admit;
  assign admit_entry = step_entry;

  // Window control
  always @(posedge clk) begin
    if (rst) begin
      cur_tag_reg     <= {TAG_W{1'b0}};
      in_window_reg   <= 1'b0;
      header_done_reg <= 1'b0;
      taken_reg       <= {ENTRIES{1'b0}};
      admitted_reg    <= {ENTRIES{1'b0}};
      step_reg        <= STEP_DONE;
      written_reg     <= {BODY_W{1'b0}};
    end else begin
      if (new_window) begin
        cur_tag_reg     <= in_tag_reg;
        in_window_reg   <= (in_index_reg != LAST_BIN);
        header_done_reg <= 1'b0;
        taken_reg       <= new_taken;
        admitted_reg    <= {ENTRIES{1'b0}};
        step_reg        <= 3'd0;
        written_reg     <= {BODY_W{1'b0}};
      end else begin
        if (cut) begin
          in_window_reg <= 1'b0;
        end else if (window_bin && (in_index_reg == LAST_BIN)) begin
          in_window_reg <= 1'b0;
        end
        if (header_now || cut) begin
          header_done_reg <= 1'b1;
        end
        if (cut) begin
          step_reg <= STEP_DONE;
        end else if (step_reg != STEP_DONE) begin
          step_reg <= step_reg + 3'd1;
        end
        if (step_admit) begin
          admitted_reg[step_entry] <= 1'b1;
        end
        written_reg <= written_now;
      end
      if (abandon) begin
        admitted_reg <= {ENTRIES{1'b0}};
      end
    end
  end

  // Period fields of the window
  always @(posedge clk) begin
    if (new_window) begin
      slot_reg      <= new_slot;
      hi_reg        <= new_hi;
      period_reg    <= table_period_entry[in_tag_reg];
      set_reg       <= table_set_entry[in_tag_reg];
      timestamp_reg <= table_timestamp_entry[in_tag_reg];
      w0_reg        <= new_cfg[`BW_CFG_WIN_START];
    end
  end

  // Gather eight bins of each entry into a beat
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      gather_slot[entry*SLOT_W+:SLOT_W] = new_window ? new_slot[entry*SLOT_W+:SLOT_W] :
          slot_reg[entry*SLOT_W+:SLOT_W];
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      for (position = 0; position < 8; position = position + 1) begin
        if ((new_window || window_bin) && (in_index_reg[2:0] == position[2:0])) begin
          gather_reg[entry][position*CPLX_W+:CPLX_W] <=
              slot_data[gather_slot[entry*SLOT_W+:SLOT_W]];
        end
      end
    end
  end

  // Move a full beat into the hold register
  always @(posedge clk) begin
    if (rst) begin
      capture_reg      <= 1'b0;
      hold_valid_reg   <= 1'b0;
      hold_current_reg <= 1'b0;
      hold_age_reg     <= 3'd0;
      hold_mask_reg    <= {ENTRIES{1'b0}};
    end else begin
      // A done event that comes with bin 8k+7 of its own window cuts the
      // window, so that beat is padded and must not be captured as well.
      capture_reg <= (new_window || (window_bin && !cut)) && (in_index_reg[2:0] == 3'd7) &&
          (admitted_reg != {ENTRIES{1'b0}} || step_admit);

      if (capture_reg && !cut) begin
        hold_valid_reg   <= 1'b1;
        hold_current_reg <= !new_window;
        hold_age_reg     <= 3'd0;
        hold_mask_reg    <= admitted_reg;
      end else begin
        if (hold_write) begin
          hold_valid_reg <= 1'b0;
        end else if (cut && hold_current_reg) begin
          hold_valid_reg <= 1'b0;
        end
        if (hold_valid_reg && (hold_age_reg != 3'd7)) begin
          hold_age_reg <= hold_age_reg + 3'd1;
        end
        if (new_window) begin
          hold_current_reg <= 1'b0;
        end
      end

      if (abandon) begin
        hold_valid_reg <= 1'b0;
        hold_mask_reg  <= {ENTRIES{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (capture_reg) begin
        hold_reg[entry] <= gather_reg[entry];
      end
    end
  end

  // Start padding when a window with admitted records is cut
  always @(posedge clk) begin
    if (rst) begin
      pad_active_reg <= 1'b0;
      pad_header_reg <= 1'b0;
      pad_mask_reg   <= {ENTRIES{1'b0}};
      pad_left_reg   <= {BODY_W{1'b0}};
    end else begin
      if (cut && (admitted_reg != {ENTRIES{1'b0}})) begin
        pad_active_reg <= 1'b1;
        pad_header_reg <= !header_done_reg && !header_now;
        pad_mask_reg   <= admitted_reg;
        pad_left_reg   <= BODY_TOTAL - written_now;
      end else if (pad_step) begin
        if (pad_header_reg) begin
          pad_header_reg <= 1'b0;
        end else begin
          pad_left_reg <= pad_left_reg - 1'b1;
          if (pad_left_reg == {{(BODY_W - 1) {1'b0}}, 1'b1}) begin
            pad_active_reg <= 1'b0;
          end
        end
      end
      if (abandon) begin
        pad_active_reg <= 1'b0;
        pad_header_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cut) begin
      pad_slot_reg      <= slot_reg;
      pad_hi_reg        <= hi_reg;
      pad_period_reg    <= period_reg;
      pad_set_reg       <= set_reg;
      pad_timestamp_reg <= timestamp_reg;
      pad_w0_reg        <= w0_reg;
      pad_paused_reg    <= paused_now;
    end
  end

  // Reserve a whole record at admission
  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (rst || flush) begin
        reserved_reg[entry] <= {RES_W{1'b0}};
      end else begin
        reserved_reg[entry] <= reserved_reg[entry] +
            ((step_admit && (step_entry == entry[1:0])) ? RECORD_BEATS : {RES_W{1'b0}}) -
            {{(RES_W - 1) {1'b0}}, fifo_pop[entry]};
      end
    end
  end

  // Count ended records until their last burst is granted
  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (rst || flush) begin
        final_count_reg[entry] <= {FINAL_W{1'b0}};
      end else if (end_mask[entry] &&
                   !(order_pop && (order_entry == entry[1:0]) && (final_count_reg[entry] != 0))) begin
        final_count_reg[entry] <= final_count_reg[entry] + 1'b1;
      end else if (!end_mask[entry] && order_pop && (order_entry == entry[1:0]) &&
                   (final_count_reg[entry] != 0)) begin
        final_count_reg[entry] <= final_count_reg[entry] - 1'b1;
      end
    end
  end

  // Queue the short bit of each ended record until its header is read
  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (rst || flush) begin
        short_head_reg[entry] <= 2'd0;
        short_tail_reg[entry] <= 2'd0;
        read_beat_reg[entry]  <= {BODY_W{1'b0}};
      end else begin
        if (end_mask[entry]) begin
          short_reg[entry][short_tail_reg[entry]] <= cut;
          short_tail_reg[entry] <= short_tail_reg[entry] + 2'd1;
        end
        if (fifo_pop[entry]) begin
          read_beat_reg[entry] <= (read_beat_reg[entry] == LAST_BEAT) ? {BODY_W{1'b0}} :
              read_beat_reg[entry] + 1'b1;
          if (read_beat_reg[entry] == {BODY_W{1'b0}}) begin
            short_head_reg[entry] <= short_head_reg[entry] + 2'd1;
          end
        end
      end
    end
  end

  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_final
      assign record_final[index] = (final_count_reg[index] != {FINAL_W{1'b0}});
      assign header_short[index] = (read_beat_reg[index] == {BODY_W{1'b0}}) &&
          short_reg[index][short_head_reg[index]];
    end
  endgenerate

  // Build the FIFO writes
  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_entry
      reg [REC_W-1:0] header;
      reg [REC_W-1:0] pad_header;
      reg [REC_W-1:0] data;
      reg             write;

      always @(*) begin
        header = {REC_W{1'b0}};
        header[`BW_REC_TYPE] = `BW_REC_TYPE_SNAP;
        header[`BW_REC_SLOT] = slot_reg[index*SLOT_W+:SLOT_W];
        header[`BW_REC_DIR] = {hi_reg[index*HI_W+:HI_W], slot_reg[index*SLOT_W+:SLOT_W]};
        header[`BW_SNAP_PAUSED] = paused_now;
        header[`BW_SNAP_PERIOD] = period_reg;
        header[`BW_SNAP_SET] = set_reg;
        header[`BW_SNAP_TIMESTAMP] = timestamp_reg;
        header[`BW_SNAP_WIN_START] = w0_reg;

        pad_header = {REC_W{1'b0}};
        pad_header[`BW_REC_TYPE] = `BW_REC_TYPE_SNAP;
        pad_header[`BW_REC_SLOT] = pad_slot_reg[index*SLOT_W+:SLOT_W];
        pad_header[`BW_REC_DIR] = {
          pad_hi_reg[index*HI_W+:HI_W], pad_slot_reg[index*SLOT_W+:SLOT_W]
        };
        pad_header[`BW_SNAP_PAUSED] = pad_paused_reg;
        pad_header[`BW_SNAP_PERIOD] = pad_period_reg;
        pad_header[`BW_SNAP_SET] = pad_set_reg;
        pad_header[`BW_SNAP_TIMESTAMP] = pad_timestamp_reg;
        pad_header[`BW_SNAP_WIN_START] = pad_w0_reg;

        write = 1'b0;
        data = {REC_W{1'b0}};
        if (header_now && admitted_reg[index]) begin
          write = 1'b1;
          data  = header;
        end else if (hold_write && hold_mask_reg[index]) begin
          write = 1'b1;
          data  = hold_reg[index];
        end else if (pad_step && pad_mask_reg[index]) begin
          write = 1'b1;
          data  = pad_header_reg ? pad_header : {REC_W{1'b0}};
        end
      end

      assign fifo_write[index] = write && !abandon;
      assign fifo_data[index*REC_W+:REC_W] = data;
    end
  endgenerate

endmodule
