// Excision budget and prior list

`include "bw_defs.vh"

module bw_excise_budget #(
    parameter POWER_W = 28
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   bin_valid,
    input  wire                   bin_sop,
    input  wire                   bin_final,
    input  wire                   bin_candidate,
    input  wire [    POWER_W-1:0] bin_power,
    input  wire [`BW_INDEX_W-1:0] bin_index,
    output wire                   zero,
    output wire                   stat_valid,
    output wire [            4:0] stat_zeroed,
    output wire [`BW_INDEX_W-1:0] stat_over,
    output wire                   tone_hint_valid,
    output wire [`BW_INDEX_W-1:0] tone_hint_bin
);

  localparam IDX_W = `BW_INDEX_W;
  localparam BUDGET = 16;
  localparam COUNT_W = 5;

  localparam [COUNT_W-1:0] BUDGET_COUNT = BUDGET;

  // Frame state
  reg     [        BUDGET-1:0] prior_valid_reg;
  reg     [  BUDGET*IDX_W-1:0] prior_bin_reg;
  reg     [       COUNT_W-1:0] prior_count_reg;
  reg     [       COUNT_W-1:0] zeroed_reg;
  reg     [       COUNT_W-1:0] reserve_reg;
  reg     [         IDX_W-1:0] over_reg;
  reg     [        BUDGET-1:0] top_valid_reg;
  reg     [BUDGET*POWER_W-1:0] top_power_reg;
  reg     [  BUDGET*IDX_W-1:0] top_bin_reg;
  reg     [       COUNT_W-1:0] top_count_reg;
  reg                          best_valid_reg;
  reg     [       POWER_W-1:0] best_power_reg;
  reg     [         IDX_W-1:0] best_bin_reg;

  // Restart the frame state at sop
  wire    [       COUNT_W-1:0] base_zeroed = bin_sop ? {COUNT_W{1'b0}} : zeroed_reg;
  wire    [       COUNT_W-1:0] base_reserve = bin_sop ? prior_count_reg : reserve_reg;
  wire    [         IDX_W-1:0] base_over = bin_sop ? {IDX_W{1'b0}} : over_reg;
  wire    [        BUDGET-1:0] base_top_valid = bin_sop ? {BUDGET{1'b0}} : top_valid_reg;
  wire    [       COUNT_W-1:0] base_top_count = bin_sop ? {COUNT_W{1'b0}} : top_count_reg;
  wire                         base_best_valid = bin_sop ? 1'b0 : best_valid_reg;

  // Look the bin up in the prior list
  reg                          is_prior;
  integer                      entry;

  always @(*) begin
    is_prior = 1'b0;
    for (entry = 0; entry < BUDGET; entry = entry + 1) begin
      if (prior_valid_reg[entry] && prior_bin_reg[entry*IDX_W+:IDX_W] == bin_index) begin
        is_prior = 1'b1;
      end
    end
  end

  // Decide within the budget
  wire [COUNT_W:0] committed = {1'b0, base_zeroed} + {1'b0, base_reserve};
  wire room_prior = base_zeroed < BUDGET_COUNT;
  wire room_new = committed < {1'b0, BUDGET_COUNT};
  wire candidate = bin_valid && bin_candidate;
  wire zero_bin = candidate && (is_prior ? room_prior : room_new);
  wire prior_passes = bin_valid && is_prior && base_reserve != {COUNT_W{1'b0}};

  wire [COUNT_W-1:0] zeroed_next = base_zeroed + {{(COUNT_W - 1) {1'b0}}, zero_bin};
  wire [COUNT_W-1:0] reserve_next = base_reserve - {{(COUNT_W - 1) {1'b0}}, prior_passes};
  wire [IDX_W-1:0] over_next = base_over + {{(IDX_W - 1) {1'b0}}, candidate && !zero_bin};

  // Insert the candidate into the ranked list
  reg [BUDGET-1:0] rank_keep;
  reg [BUDGET-1:0] top_valid_next;
  reg [BUDGET*POWER_W-1:0] top_power_next;
  reg [BUDGET*IDX_W-1:0] top_bin_next;

  always @(*) begin
    for (entry = 0; entry < BUDGET; entry = entry + 1) begin
      rank_keep[entry] = base_top_valid[entry] &&
          top_power_reg[entry*POWER_W+:POWER_W] >= bin_power;
    end
    top_valid_next = base_top_valid;
    top_power_next = top_power_reg;
    top_bin_next   = top_bin_reg;
    if (candidate) begin
      for (entry = 0; entry < BUDGET; entry = entry + 1) begin
        if (!rank_keep[entry]) begin
          if (entry == 0 || rank_keep[entry-1]) begin
            top_valid_next[entry] = 1'b1;
            top_power_next[entry*POWER_W+:POWER_W] = bin_power;
            top_bin_next[entry*IDX_W+:IDX_W] = bin_index;
          end else begin
            top_valid_next[entry] = base_top_valid[entry-1];
            top_power_next[entry*POWER_W+:POWER_W] = top_power_reg[(entry-1)*POWER_W+:POWER_W];
            top_bin_next[entry*IDX_W+:IDX_W] = top_bin_reg[(entry-1)*IDX_W+:IDX_W];
          end
        end
      end
    end
  end

  wire [COUNT_W-1:0] top_count_next = (candidate && base_top_count != BUDGET_COUNT) ?
      base_top_count + 1'b1 : base_top_count;

  // Strongest zeroed bin
  wire best_take = zero_bin && (!base_best_valid || bin_power > best_power_reg);
  wire [IDX_W-1:0] best_bin_next = best_take ? bin_index : best_bin_reg;

  always @(posedge clk) begin
    if (rst) begin
      prior_valid_reg <= {BUDGET{1'b0}};
      prior_count_reg <= {COUNT_W{1'b0}};
      zeroed_reg      <= {COUNT_W{1'b0}};
      reserve_reg     <= {COUNT_W{1'b0}};
      over_reg        <= {IDX_W{1'b0}};
      top_valid_reg   <= {BUDGET{1'b0}};
      top_count_reg   <= {COUNT_W{1'b0}};
      best_valid_reg  <= 1'b0;
    end else if (bin_valid) begin
      zeroed_reg     <= zeroed_next;
      reserve_reg    <= reserve_next;
      over_reg       <= over_next;
      top_valid_reg  <= top_valid_next;
      top_count_reg  <= top_count_next;
      best_valid_reg <= base_best_valid || best_take;
      if (bin_final) begin
        prior_valid_reg <= top_valid_next;
        prior_count_reg <= top_count_next;
      end
    end
  end

  always @(posedge clk) begin
    if (bin_valid) begin
      top_power_reg <= top_power_next;
      top_bin_reg   <= top_bin_next;
      if (best_take) begin
        best_power_reg <= bin_power;
        best_bin_reg   <= bin_index;
      end
      if (bin_final) begin
        prior_bin_reg <= top_bin_next;
      end
    end
  end

  // Counts and hint of a complete frame
  reg              stat_valid_reg;
  reg  [      4:0] stat_zeroed_reg;
  reg  [IDX_W-1:0] stat_over_reg;
  reg              hint_valid_reg;
  reg  [IDX_W-1:0] hint_bin_reg;

  wire             frame_done = bin_valid && bin_final;

  always @(posedge clk) begin
    if (rst) begin
      stat_valid_reg <= 1'b0;
      hint_valid_reg <= 1'b0;
    end else begin
      stat_valid_reg <= frame_done;
      hint_valid_reg <= frame_done && zeroed_next != {COUNT_W{1'b0}};
    end
    if (frame_done) begin
      stat_zeroed_reg <= zeroed_next;
      stat_over_reg   <= over_next;
      hint_bin_reg    <= best_bin_next;
    end
  end

  assign zero            = zero_bin;
  assign stat_valid      = stat_valid_reg;
  assign stat_zeroed     = stat_zeroed_reg;
  assign stat_over       = stat_over_reg;
  assign tone_hint_valid = hint_valid_reg;
  assign tone_hint_bin   = hint_bin_reg;

endmodule
