// Beamforming weight loader and bank bookkeeping

`include "bw_defs.vh"

module bw_beam_loader #(
    parameter LANES = 16,
    parameter SLOTS = 16
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 cfg_bank,
    input  wire [          `BW_TABLE_DEPTH-1:0] table_open,
    input  wire [`BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input  wire [`BW_TABLE_DEPTH*`BW_SET_W-1:0] table_set,
    input  wire [          `BW_TABLE_DEPTH-1:0] table_set_bank,
    input  wire [          `BW_TABLE_DEPTH-1:0] table_set_ready,
    input  wire                                 set_applied_valid,
    input  wire                                 set_applied_bank,
    input  wire [                          1:0] set_host_active,
    output wire [                          1:0] set_bank_busy,
    output wire                                 load_from_set,
    output wire [             `BW_SUBBANDS-1:0] rdata_from_set,
    input  wire                                 sop_take,
    input  wire [                `BW_TAG_W-1:0] sop_tag,
    output wire                                 sop_ready,
    output wire [                          1:0] bank_busy,
    output wire                                 host_hold,
    input  wire [                          1:0] host_active,
    output wire                                 load_read,
    output wire                                 load_bank,
    output wire [  `BW_DIR_W+$clog2(LANES)-1:0] load_addr,
    input  wire [  `BW_SUBBANDS*`BW_CPLX_W-1:0] load_rdata,
    output wire                                 stage_write,
    output wire [            $clog2(SLOTS)-1:0] stage_slot,
    output wire [            $clog2(LANES)-1:0] stage_lane,
    output wire [  `BW_SUBBANDS*`BW_CPLX_W-1:0] stage_word
);

  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam TAG_W = `BW_TAG_W;
  localparam CFG_W = `BW_CFG_W;
  localparam LANE_W = $clog2(LANES);
  localparam SLOT_W = $clog2(SLOTS);
  localparam COUNT_W = LANE_W + SLOT_W;
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam SWEEP_W = SLOTS * ENTRY_W;
  localparam SUBBANDS = `BW_SUBBANDS;
  localparam WORD_W = SUBBANDS * `BW_CPLX_W;
  localparam [COUNT_W-1:0] LAST_COUNT = {COUNT_W{1'b1}};
  localparam [DEPTH-1:0] ONE_HOT = 1;

  // Split the period table by entry
  wire [CFG_W-1:0] entry_cfg[0:DEPTH-1];
  wire [DEPTH-1:0] entry_bank;
  wire [DEPTH-1:0] entry_adapted;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      assign entry_cfg[entry] = table_cfg[entry*CFG_W+:CFG_W];
      assign entry_bank[entry] = table_cfg[entry*CFG_W+`BW_CFG_BEAM_BANK];
      assign entry_adapted[entry] = table_set_ready[entry] &&
          (table_set[entry*`BW_SET_W+:`BW_SET_W] != {`BW_SET_W{1'b0}});
    end
  endgenerate

  // Find entries that have just opened
  reg  [DEPTH-1:0] open_seen_reg;
  reg  [DEPTH-1:0] settling_reg;
  reg  [DEPTH-1:0] need_reg;
  wire [DEPTH-1:0] rise = table_open & ~open_seen_reg;
  wire [DEPTH-1:0] sop_hit = sop_take ? (ONE_HOT << sop_tag) : {DEPTH{1'b0}};
  wire [DEPTH-1:0] load_finish;

  always @(posedge clk) begin
    if (rst) begin
      open_seen_reg <= {DEPTH{1'b0}};
      settling_reg  <= {DEPTH{1'b0}};
      need_reg      <= {DEPTH{1'b0}};
    end else begin
      open_seen_reg <= table_open;
      settling_reg  <= rise;
      need_reg      <= rise | (need_reg & table_open & ~sop_hit & ~load_finish);
    end
  end

  // Remember the bank of the newest period
  reg              last_valid_reg;
  reg              last_bank_reg;
  reg              applied_bank_reg;

  // The entry that opened last clock is already the newest. Its bank stays in
  // use only while the applied bank of the clock before still selects it,
  // because a commit made while the block is disabled moves the next period
  // to the other bank without opening one.
  wire [DEPTH-1:0] reading = need_reg & table_open;
  wire             settling = |settling_reg;
  wire             newest_bank = settling ? |(settling_reg & entry_bank) : last_bank_reg;
  wire             newest_applied = newest_bank == applied_bank_reg;
  wire             newest_open = (last_valid_reg || settling) && (|table_open) && newest_applied;

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg   <= 1'b0;
      last_bank_reg    <= 1'b0;
      applied_bank_reg <= 1'b0;
    end else begin
      applied_bank_reg <= cfg_bank;
      if (settling) begin
        last_valid_reg <= 1'b1;
        last_bank_reg  <= newest_bank;
      end
    end
  end

  assign bank_busy[0] = (newest_open && !newest_bank) || (|(reading & ~entry_bank));
  assign bank_busy[1] = (newest_open && newest_bank) || (|(reading & entry_bank));
  assign host_hold    = |rise;

  // A set bank is in use while it holds the applied set, while a period
  // still to load has chosen it, and during a host read of it. The busy bits
  // are registered, because they gate bw_null's write queue and through it
  // the set write registers, and so rise and fall a clock late. A load from
  // a set bank therefore starts only once the bank's registered bit is high.
  wire [DEPTH-1:0] reading_set = reading & entry_adapted;
  reg  [      1:0] set_bank_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      set_bank_busy_reg <= 2'b00;
    end else begin
      set_bank_busy_reg[0] <= (set_applied_valid && !set_applied_bank) ||
                              (|(reading_set & ~table_set_bank)) || set_host_active[0];
      set_bank_busy_reg[1] <= (set_applied_valid && set_applied_bank) ||
                              (|(reading_set & table_set_bank)) || set_host_active[1];
    end
  end

  assign set_bank_busy = set_bank_busy_reg;

  // Loader state
  reg [TAG_W-1:0] target_reg;
  reg staged_reg;
  reg [TAG_W-1:0] staged_tag_reg;
  reg loading_reg;
  reg [COUNT_W-1:0] count_reg;
  reg bank_reg;
  reg source_reg;
  (* keep *) reg [SUBBANDS-1:0] source_copy_reg;
  reg [SWEEP_W-1:0] sweep_reg;
  reg [TAG_W-1:0] load_tag_reg;
  reg fetch_valid_reg;
  reg fetch_zero_reg;
  reg fetch_last_reg;
  reg [COUNT_W-1:0] fetch_count_reg;
  reg write_valid_reg;
  reg write_zero_reg;
  reg write_last_reg;
  reg [COUNT_W-1:0] write_count_reg;
  reg [WORD_W-1:0] write_word_reg;

  wire [CFG_W-1:0] target_cfg = entry_cfg[target_reg];
  wire in_flight = loading_reg || fetch_valid_reg || write_valid_reg;
  wire set_claimed = !entry_adapted[target_reg] || set_bank_busy_reg[table_set_bank[target_reg]];
  wire start = !sop_take && !staged_reg && !in_flight && need_reg[target_reg] &&
      table_set_ready[target_reg] && set_claimed;
  wire [SLOT_W-1:0] slot = count_reg[COUNT_W-1:LANE_W];
  wire [ENTRY_W-1:0] sweep_entry[0:SLOTS-1];
  wire [ENTRY_W-1:0] slot_entry = sweep_entry[slot];
  wire slot_enabled = slot_entry[`BW_SWEEP_EN];
  wire issue = loading_reg && !(source_reg ? set_host_active[bank_reg] : host_active[bank_reg]);
  wire finish = write_valid_reg && write_last_reg;

  genvar column;
  generate
    for (column = 0; column < SLOTS; column = column + 1) begin : g_column
      assign sweep_entry[column] = sweep_reg[column*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  assign sop_ready   = staged_reg && (staged_tag_reg == sop_tag);
  assign load_finish = finish ? (ONE_HOT << load_tag_reg) : {DEPTH{1'b0}};

  // Step through every slot and lane of the next period
  always @(posedge clk) begin
    if (rst) begin
      target_reg      <= {TAG_W{1'b0}};
      staged_reg      <= 1'b0;
      staged_tag_reg  <= {TAG_W{1'b0}};
      loading_reg     <= 1'b0;
      count_reg       <= {COUNT_W{1'b0}};
      bank_reg        <= 1'b0;
      source_reg      <= 1'b0;
      source_copy_reg <= {SUBBANDS{1'b0}};
      sweep_reg       <= {SWEEP_W{1'b0}};
      load_tag_reg    <= {TAG_W{1'b0}};
    end else if (sop_take) begin
      target_reg  <= sop_tag + 1'b1;
      staged_reg  <= 1'b0;
      loading_reg <= 1'b0;
    end else if (start) begin
      loading_reg <= 1'b1;
      count_reg <= {COUNT_W{1'b0}};
      bank_reg     <= entry_adapted[target_reg] ? table_set_bank[target_reg] :
                                                  target_cfg[`BW_CFG_BEAM_BANK];
      source_reg <= entry_adapted[target_reg];
      source_copy_reg <= {SUBBANDS{entry_adapted[target_reg]}};
      sweep_reg <= target_cfg[`BW_CFG_SWEEP_LSB+:SWEEP_W];
      load_tag_reg <= target_reg;
    end else begin
      if (issue) begin
        count_reg <= count_reg + 1'b1;
        if (count_reg == LAST_COUNT) begin
          loading_reg <= 1'b0;
        end
      end
      if (finish) begin
        staged_reg     <= 1'b1;
        staged_tag_reg <= load_tag_reg;
      end
    end
  end

  // Carry each read to its staging write
  always @(posedge clk) begin
    if (rst || sop_take) begin
      fetch_valid_reg <= 1'b0;
      write_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= issue;
      write_valid_reg <= fetch_valid_reg;
    end
  end

  always @(posedge clk) begin
    fetch_zero_reg  <= !slot_enabled;
    fetch_last_reg  <= (count_reg == LAST_COUNT);
    fetch_count_reg <= count_reg;
    write_zero_reg  <= fetch_zero_reg;
    write_last_reg  <= fetch_last_reg;
    write_count_reg <= fetch_count_reg;
    write_word_reg  <= load_rdata;
  end

  // Read direction 16 hi + slot, skipping disabled slots
  wire [`BW_DIR_W-1:0] direction = {slot_entry[`BW_SWEEP_DIR_HI], 4'd0} |
      {{(`BW_DIR_W - SLOT_W) {1'b0}}, slot};

  assign load_read = issue && slot_enabled;
  assign load_bank = bank_reg;
  assign load_from_set = source_reg;
  assign rdata_from_set = source_copy_reg;
  assign load_addr = {direction, count_reg[LANE_W-1:0]};
  assign stage_write = write_valid_reg;
  assign stage_slot = write_count_reg[COUNT_W-1:LANE_W];
  assign stage_lane = write_count_reg[LANE_W-1:0];
  assign stage_word = write_zero_reg ? {WORD_W{1'b0}} : write_word_reg;

endmodule
