// Set decisions of bw_framer

`include "bw_defs.vh"

module bw_framer_sets #(
    parameter LANES = 16
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 open_valid,
    input  wire [                `BW_TAG_W-1:0] open_tag,
    input  wire                                 open_restart,
    input  wire                                 cfg_valid,
    input  wire [                `BW_TAG_W-1:0] cfg_tag,
    input  wire                                 cfg_estimate,
    input  wire                                 cfg_mode,
    input  wire                                 cfg_null,
    input  wire                                 cfg_bank,
    input  wire                                 applied_null,
    input  wire                                 applied_bank,
    input  wire                                 applied_hold,
    input  wire                                 mask_valid,
    input  wire [                `BW_TAG_W-1:0] mask_tag,
    input  wire [                    LANES-1:0] mask_lanes,
    input  wire [    `BW_TABLE_DEPTH*LANES-1:0] entry_mask,
    input  wire                                 set_done,
    input  wire                                 set_done_bank,
    input  wire                                 set_done_host_bank,
    input  wire [                    LANES-1:0] set_done_mask,
    output wire                                 set_discard,
    output wire                                 set_applied_valid,
    output wire                                 set_applied_bank,
    output wire [                `BW_SET_W-1:0] set_applied_number,
    output wire                                 set_waiting,
    output wire [`BW_TABLE_DEPTH*`BW_SET_W-1:0] table_set,
    output wire [          `BW_TABLE_DEPTH-1:0] table_set_bank,
    output wire [          `BW_TABLE_DEPTH-1:0] table_set_ready,
    output wire [          `BW_TABLE_DEPTH-1:0] table_set_break,
    output wire [          `BW_TABLE_DEPTH-1:0] table_cov_abort,
    output wire                                 event_set_applied,
    output wire [                     32*4-1:0] counters
);

  localparam TAG_W = `BW_TAG_W;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam SET_W = `BW_SET_W;
  localparam [SET_W-1:0] SET_LAST = {SET_W{1'b1}};

  // Applied and waiting sets
  reg                    applied_valid_reg;
  reg                    applied_bank_reg;
  reg                    applied_host_reg;
  reg  [      LANES-1:0] applied_mask_reg;
  reg  [      SET_W-1:0] applied_number_reg;
  reg                    waiting_reg;
  reg                    waiting_bank_reg;
  reg                    waiting_host_reg;
  reg  [      LANES-1:0] waiting_mask_reg;
  reg  [      SET_W-1:0] waiting_number_reg;
  reg  [      SET_W-1:0] next_number_reg;

  // History for the comparisons
  reg  [      LANES-1:0] last_mask_reg;
  reg                    last_estimate_reg;
  reg                    last_mode_reg;
  reg                    seen_null_reg;
  reg                    seen_bank_reg;
  reg                    discard_pulse_reg;

  // Entry state
  reg  [DEPTH*SET_W-1:0] candidate_reg;
  reg  [      DEPTH-1:0] posted_reg;
  reg  [      DEPTH-1:0] awaiting_reg;
  reg  [DEPTH*SET_W-1:0] set_reg;
  reg  [      DEPTH-1:0] set_bank_reg;
  reg  [      DEPTH-1:0] ready_reg;
  reg  [      DEPTH-1:0] break_reg;
  reg  [      DEPTH-1:0] abort_reg;

  // Event pulses and counters
  reg                    completed_reg;
  reg                    applied_event_reg;
  reg  [            1:0] discarded_reg;
  reg  [            1:0] adapted_reg;
  reg  [           31:0] applied_count_reg;
  reg  [           31:0] discarded_count_reg;
  reg  [           31:0] completed_count_reg;
  reg  [           31:0] adapted_count_reg;

  // Split the entries
  wire [      SET_W-1:0] candidate_of        [0:DEPTH-1];
  wire [      SET_W-1:0] previous_of         [0:DEPTH-1];
  wire [      LANES-1:0] mask_of             [0:DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_split
      assign candidate_of[entry] = candidate_reg[entry*SET_W+:SET_W];
      assign previous_of[entry] = set_reg[((entry+DEPTH-1)%DEPTH)*SET_W+:SET_W];
      assign mask_of[entry] = entry_mask[entry*LANES+:LANES];
    end
  endgenerate

  // Discard on a swap, a clear of nulling enable or a lane mask change
  wire bank_swap = applied_bank != seen_bank_reg;
  wire null_clear = seen_null_reg & ~applied_null;
  wire mask_change = mask_valid & (mask_lanes != last_mask_reg);
  wire mask_mismatch = mask_valid & applied_valid_reg & (mask_lanes != applied_mask_reg);
  wire discard_all = bank_swap | null_clear | mask_change;
  wire discard_applied = discard_all | mask_mismatch;

  // Keep or drop a completed set
  wire done_refused = applied_hold | ~applied_null | (applied_bank != set_done_host_bank) |
                      (last_mask_reg != set_done_mask) | discard_all;
  wire done_keep = set_done & ~done_refused;
  wire waiting_dropped = waiting_reg & (discard_all | set_done);
  wire promote = open_valid & waiting_reg & ~discard_all;

  // Decide at the mask post of an entry that waits for it
  wire post_awaiting = mask_valid & awaiting_reg[mask_tag];
  wire post_uses = post_awaiting & applied_valid_reg & ~discard_all &
                   (applied_number_reg == candidate_of[mask_tag]) &
                   (mask_lanes == applied_mask_reg);
  wire [SET_W-1:0] post_set = post_uses ? applied_number_reg : {SET_W{1'b0}};

  // Decide with the settings, at once unless the mask must be matched
  wire [SET_W-1:0] cfg_candidate = candidate_of[cfg_tag];
  wire cfg_matching = cfg_valid & applied_valid_reg & (cfg_candidate == applied_number_reg) &
                      (cfg_candidate != {SET_W{1'b0}}) & cfg_null &
                      (cfg_bank == applied_host_reg);
  wire cfg_posted = posted_reg[cfg_tag];
  wire cfg_uses = cfg_matching & cfg_posted & ~discard_all & (mask_of[cfg_tag] == applied_mask_reg);
  wire cfg_decides = cfg_valid & (~cfg_matching | cfg_posted);
  wire [SET_W-1:0] cfg_set = cfg_uses ? applied_number_reg : {SET_W{1'b0}};

  // Compare with the period opened before. Only a period that opens with a
  // lock or a slip can be decided before that one, and it breaks anyway.
  wire [SET_W-1:0] post_previous = previous_of[mask_tag];
  wire [SET_W-1:0] cfg_previous = previous_of[cfg_tag];

  // Choose the set of an opening
  wire [SET_W-1:0] open_candidate = discard_all ? {SET_W{1'b0}} :
                                    promote ? waiting_number_reg :
                                    (applied_valid_reg & ~mask_mismatch) ? applied_number_reg :
                                    {SET_W{1'b0}};

  // Track the sets
  always @(posedge clk) begin
    if (rst) begin
      applied_valid_reg <= 1'b0;
      applied_bank_reg <= 1'b0;
      applied_host_reg <= 1'b0;
      applied_mask_reg <= {LANES{1'b0}};
      applied_number_reg <= {SET_W{1'b0}};
      waiting_reg <= 1'b0;
      waiting_bank_reg <= 1'b0;
      waiting_host_reg <= 1'b0;
      waiting_mask_reg <= {LANES{1'b0}};
      waiting_number_reg <= {SET_W{1'b0}};
      next_number_reg <= {{(SET_W - 1) {1'b0}}, 1'b1};
      seen_null_reg <= 1'b0;
      seen_bank_reg <= 1'b0;
      discard_pulse_reg <= 1'b0;
    end else begin
      seen_null_reg <= applied_null;
      seen_bank_reg <= applied_bank;
      discard_pulse_reg <= discard_all;

      if (set_done) begin
        next_number_reg <= (next_number_reg == SET_LAST) ? {{(SET_W - 1) {1'b0}}, 1'b1} :
                           next_number_reg + 1'b1;
      end

      if (done_keep) begin
        waiting_reg <= 1'b1;
        waiting_bank_reg <= set_done_bank;
        waiting_host_reg <= set_done_host_bank;
        waiting_mask_reg <= set_done_mask;
        waiting_number_reg <= next_number_reg;
      end else if (promote | waiting_dropped) begin
        waiting_reg <= 1'b0;
      end

      if (promote) begin
        applied_valid_reg  <= 1'b1;
        applied_bank_reg   <= waiting_bank_reg;
        applied_host_reg   <= waiting_host_reg;
        applied_mask_reg   <= waiting_mask_reg;
        applied_number_reg <= waiting_number_reg;
      end else if (discard_applied) begin
        applied_valid_reg  <= 1'b0;
        applied_number_reg <= {SET_W{1'b0}};
      end
    end
  end

  // Keep the history of settings, masks and decisions
  always @(posedge clk) begin
    if (rst) begin
      last_mask_reg <= {LANES{1'b0}};
      last_estimate_reg <= 1'b0;
      last_mode_reg <= 1'b0;
    end else begin
      if (mask_valid) begin
        last_mask_reg <= mask_lanes;
      end
      if (cfg_valid) begin
        last_estimate_reg <= cfg_estimate;
        last_mode_reg <= cfg_mode;
      end
    end
  end

  // Update the entries
  integer i;
  always @(posedge clk) begin
    if (rst) begin
      candidate_reg <= {(DEPTH * SET_W) {1'b0}};
      posted_reg <= {DEPTH{1'b0}};
      awaiting_reg <= {DEPTH{1'b0}};
      set_reg <= {(DEPTH * SET_W) {1'b0}};
      set_bank_reg <= {DEPTH{1'b0}};
      ready_reg <= {DEPTH{1'b0}};
      break_reg <= {DEPTH{1'b0}};
      abort_reg <= {DEPTH{1'b0}};
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (open_valid && open_tag == i[TAG_W-1:0]) begin
          candidate_reg[i*SET_W+:SET_W] <= open_candidate;
          posted_reg[i] <= 1'b0;
          awaiting_reg[i] <= 1'b0;
          set_reg[i*SET_W+:SET_W] <= {SET_W{1'b0}};
          set_bank_reg[i] <= 1'b0;
          ready_reg[i] <= 1'b0;
          break_reg[i] <= 1'b0;
          abort_reg[i] <= open_restart;
        end else begin
          if (mask_valid && mask_tag == i[TAG_W-1:0]) begin
            posted_reg[i] <= 1'b1;
            if (mask_change) begin
              abort_reg[i] <= 1'b1;
            end
            if (awaiting_reg[i]) begin
              awaiting_reg[i] <= 1'b0;
              set_reg[i*SET_W+:SET_W] <= post_set;
              set_bank_reg[i] <= post_uses & applied_bank_reg;
              ready_reg[i] <= 1'b1;
              break_reg[i] <= post_set != post_previous;
            end
          end
          if (cfg_valid && cfg_tag == i[TAG_W-1:0]) begin
            if ((cfg_estimate != last_estimate_reg) || (cfg_mode != last_mode_reg)) begin
              abort_reg[i] <= 1'b1;
            end
            if (cfg_decides) begin
              set_reg[i*SET_W+:SET_W] <= cfg_set;
              set_bank_reg[i] <= cfg_uses & applied_bank_reg;
              ready_reg[i] <= 1'b1;
              break_reg[i] <= cfg_set != cfg_previous;
            end else begin
              awaiting_reg[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Count the events
  always @(posedge clk) begin
    if (rst) begin
      completed_reg <= 1'b0;
      applied_event_reg <= 1'b0;
      discarded_reg <= 2'd0;
      adapted_reg <= 2'd0;
      applied_count_reg <= 32'd0;
      discarded_count_reg <= 32'd0;
      completed_count_reg <= 32'd0;
      adapted_count_reg <= 32'd0;
    end else begin
      completed_reg <= set_done;
      applied_event_reg <= promote;
      discarded_reg <= {1'b0, set_done & done_refused} + {1'b0, waiting_dropped};
      adapted_reg <= {1'b0, post_uses} + {1'b0, cfg_uses};
      applied_count_reg <= applied_count_reg + {31'd0, applied_event_reg};
      discarded_count_reg <= discarded_count_reg + {30'd0, discarded_reg};
      completed_count_reg <= completed_count_reg + {31'd0, completed_reg};
      adapted_count_reg <= adapted_count_reg + {30'd0, adapted_reg};
    end
  end

  assign set_discard = discard_pulse_reg;
  assign set_applied_valid = applied_valid_reg;
  assign set_applied_bank = applied_bank_reg;
  assign set_applied_number = applied_number_reg;
  assign set_waiting = waiting_reg;
  assign table_set = set_reg;
  assign table_set_bank = set_bank_reg;
  assign table_set_ready = ready_reg;
  assign table_set_break = break_reg;
  assign table_cov_abort = abort_reg;
  assign event_set_applied = applied_event_reg;
  assign counters = {
    adapted_count_reg, completed_count_reg, discarded_count_reg, applied_count_reg
  };

endmodule
