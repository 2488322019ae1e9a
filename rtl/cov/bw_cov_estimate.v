// Covariance estimates of two rounds

`include "bw_defs.vh"

module bw_cov_estimate #(
    parameter LANES = 16,

    // Derived
    parameter PRODUCTS   = LANES * (LANES + 1) / 2,
    parameter EST_WORDS  = (PRODUCTS + 3) / 4,
    parameter EST_ADDR_W = $clog2(`BW_SUBBANDS * EST_WORDS)
) (
    input wire clk,
    input wire rst,

    // Normalized blocks
    input wire                  write,
    input wire                  write_slot,
    input wire [EST_ADDR_W-1:0] write_addr,
    input wire [ `BW_REC_W-1:0] write_data,

    // Record reads, in clocks that the other users leave free
    input  wire                  record_read,
    output wire                  record_grant,
    input  wire                  record_slot,
    input  wire [EST_ADDR_W-1:0] record_addr,
    output wire [ `BW_REC_W-1:0] record_data,

    // Solver reads of the slot that it holds
    input  wire        solver_owns,
    input  wire        solver_slot,
    input  wire        est_read,
    input  wire        est_slot,
    input  wire [ 2:0] est_subband,
    input  wire [ 7:0] est_entry,
    output wire [63:0] est_rdata
);

  localparam REC_W = `BW_REC_W;
  localparam ENTRY_W = 2 * `BW_COV_VALUE_W;
  localparam ELEMENTS = 16;
  localparam PAIRS = `BW_COV_PAIRS;
  localparam PLACE_W = 8;
  localparam SLOTS = 2;
  localparam integer EST_WORDS_INDEX = EST_WORDS;
  localparam [EST_ADDR_W-1:0] EST_WORDS_PER_SUBBAND = EST_WORDS_INDEX[EST_ADDR_W-1:0];

  // Place of pair n among the pairs of this build, all ones for a pair with
  // an element that the build does not have
  function [PAIRS*PLACE_W-1:0] pair_places;
    input integer lanes;
    integer row, column, pair, index;
    begin
      pair_places = {PAIRS * PLACE_W{1'b1}};
      pair = 0;
      for (row = 0; row < ELEMENTS; row = row + 1) begin
        for (column = row; column < ELEMENTS; column = column + 1) begin
          if (column < lanes) begin
            index = row * lanes - row * (row - 1) / 2 + column - row;
            pair_places[pair*PLACE_W+:PLACE_W] = index[PLACE_W-1:0];
          end
          pair = pair + 1;
        end
      end
    end
  endfunction

  localparam [PAIRS*PLACE_W-1:0] PAIR_PLACES = pair_places(LANES);
  localparam [PLACE_W-1:0] ABSENT = {PLACE_W{1'b1}};

  wire [PLACE_W-1:0] place_table[0:255];

  genvar pair_index;
  generate
    for (pair_index = 0; pair_index < 256; pair_index = pair_index + 1) begin : g_pair
      if (pair_index < PAIRS) begin : g_present
        assign place_table[pair_index] = PAIR_PLACES[pair_index*PLACE_W+:PLACE_W];
      end else begin : g_beyond
        assign place_table[pair_index] = ABSENT;
      end
    end
  endgenerate

  wire [PLACE_W-1:0] place = place_table[est_entry];
  wire absent = (place == ABSENT);
  wire [EST_ADDR_W-1:0] solver_base = EST_WORDS_PER_SUBBAND * {{(EST_ADDR_W - 3) {1'b0}}, est_subband};
  wire [EST_ADDR_W+PLACE_W-1:0] solver_word = {{(EST_ADDR_W + 2) {1'b0}}, place[PLACE_W-1:2]};
  wire [EST_ADDR_W-1:0] solver_addr = solver_base + solver_word[EST_ADDR_W-1:0];

  // Solver first, then the normalizer, then the record
  wire [REC_W-1:0] slot_rdata[0:SLOTS-1];
  wire [SLOTS-1:0] record_taken;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire solver_read = solver_owns && (solver_slot == slot) && est_read && (est_slot == slot) && !absent;
      wire write_here = write && (write_slot == slot);
      wire record_here = record_read && (record_slot == slot) && !solver_read && !write_here;

      bw_ram_sp #(
          .DEPTH(`BW_SUBBANDS * EST_WORDS),
          .WIDTH(REC_W)
      ) u_ram (
          .clk  (clk),
          .en   (solver_read || write_here || record_here),
          .we   (write_here && !solver_read),
          .addr (solver_read ? solver_addr : write_here ? write_addr : record_addr),
          .wdata(write_data),
          .rdata(slot_rdata[slot])
      );

      assign record_taken[slot] = record_here;
    end
  endgenerate

  assign record_grant = |record_taken;

  // Return a record word in the clock after its read
  reg record_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      record_slot_reg <= 1'b0;
    end else if (record_grant) begin
      record_slot_reg <= record_slot;
    end
  end

  assign record_data = slot_rdata[record_slot_reg];

  // Return a solver pair two clocks after its read
  reg               est_slot_reg;
  reg [        1:0] est_lane_reg;
  reg               est_absent_reg;
  reg [ENTRY_W-1:0] est_rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      est_slot_reg   <= 1'b0;
      est_lane_reg   <= 2'd0;
      est_absent_reg <= 1'b1;
    end else if (est_read) begin
      est_slot_reg   <= est_slot;
      est_lane_reg   <= place[1:0];
      est_absent_reg <= absent;
    end
  end

  wire [REC_W-1:0] est_word = slot_rdata[est_slot_reg];
  wire [ENTRY_W-1:0] est_entries[0:3];

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      assign est_entries[lane] = est_word[lane*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  always @(posedge clk) begin
    est_rdata_reg <= est_absent_reg ? {ENTRY_W{1'b0}} : est_entries[est_lane_reg];
  end

  assign est_rdata = est_rdata_reg;

endmodule
