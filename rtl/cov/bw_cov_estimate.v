// Covariance estimates of two rounds and the record buffer

`include "bw_defs.vh"

module bw_cov_estimate #(
    parameter LANES = 16,

    // Derived
    parameter PRODUCTS  = LANES * (LANES + 1) / 2,
    parameter EST_WORDS = (PRODUCTS + 3) / 4,
    parameter PAIR_W    = $clog2(PRODUCTS),
    parameter RECORD_W  = $clog2(EST_WORDS)
) (
    input wire clk,
    input wire rst,

    // Scaled pairs of the half being built
    input wire              write,
    input wire              write_half,
    input wire [       2:0] write_subband,
    input wire [PAIR_W-1:0] write_pair,
    input wire [      63:0] write_data,

    // Record buffer
    input  wire                 record_write,
    input  wire [ RECORD_W-1:0] record_write_addr,
    input  wire [`BW_REC_W-1:0] record_write_data,
    input  wire                 record_read,
    input  wire [ RECORD_W-1:0] record_read_addr,
    output wire [`BW_REC_W-1:0] record_read_data,

    // Solver reads of one pair of every subband
    input  wire                                      est_rd_valid,
    input  wire                                      est_rd_half,
    input  wire [                               7:0] est_rd_pair,
    output wire [`BW_SUBBANDS*2*`BW_COV_VALUE_W-1:0] est_rd_data
);

  localparam REC_W = `BW_REC_W;
  localparam SUBBANDS = `BW_SUBBANDS;
  localparam ENTRY_W = 2 * `BW_COV_VALUE_W;
  localparam ELEMENTS = 16;
  localparam PAIRS = `BW_COV_PAIRS;
  localparam PLACE_W = 8;
  localparam HALVES = 2;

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

  wire [PLACE_W-1:0] place = place_table[est_rd_pair];
  wire               absent = (place == ABSENT);

  // One RAM per half and subband, so that writing one subband never touches
  // the others and the solver reads all eight at once
  wire [ENTRY_W-1:0] pair_rdata                       [0:HALVES*SUBBANDS-1];

  genvar half, subband;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      for (subband = 0; subband < SUBBANDS; subband = subband + 1) begin : g_subband
        wire solver_read = !rst && est_rd_valid && (est_rd_half == half) && !absent;
        wire write_here = !rst && write && (write_half == half) && (write_subband == subband) &&
            !solver_read;

        bw_ram_sp #(
            .DEPTH(PRODUCTS),
            .WIDTH(ENTRY_W)
        ) u_ram (
            .clk  (clk),
            .en   (solver_read || write_here),
            .we   (write_here),
            .addr (solver_read ? place[PAIR_W-1:0] : write_pair),
            .wdata(write_data),
            .rdata(pair_rdata[half*SUBBANDS+subband])
        );
      end
    end
  endgenerate

  // Return every subband's pair two clocks after the read
  reg                        read_half_reg;
  reg                        read_absent_reg;
  reg [SUBBANDS*ENTRY_W-1:0] est_rd_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_half_reg   <= 1'b0;
      read_absent_reg <= 1'b1;
    end else if (est_rd_valid) begin
      read_half_reg   <= est_rd_half;
      read_absent_reg <= absent;
    end
  end

  integer band;

  always @(posedge clk) begin
    for (band = 0; band < SUBBANDS; band = band + 1) begin
      est_rd_data_reg[band*ENTRY_W+:ENTRY_W] <= read_absent_reg ? {ENTRY_W{1'b0}} :
          pair_rdata[{read_half_reg, band[2:0]}];
    end
  end

  assign est_rd_data = est_rd_data_reg;

  // Record buffer, written before the block completes and read while its
  // record leaves
  bw_ram_sp #(
      .DEPTH(EST_WORDS),
      .WIDTH(REC_W)
  ) u_record (
      .clk  (clk),
      .en   (!rst && (record_write || record_read)),
      .we   (record_write),
      .addr (record_write ? record_write_addr : record_read_addr),
      .wdata(record_write_data),
      .rdata(record_read_data)
  );

endmodule
