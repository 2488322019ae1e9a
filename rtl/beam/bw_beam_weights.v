// Beamforming staging and active weights

`include "bw_defs.vh"

module bw_beam_weights #(
    parameter LANES = 16,
    parameter SLOTS = 16
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               stage_write,
    input  wire [          $clog2(SLOTS)-1:0] stage_slot,
    input  wire [          $clog2(LANES)-1:0] stage_lane,
    input  wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] stage_word,
    input  wire                               switch,
    input  wire                               switch_ready,
    input  wire [                  SLOTS*3-1:0] subband,
    output wire [ SLOTS*LANES*`BW_CPLX_W-1:0] weights
);

  localparam WORD_W = `BW_SUBBANDS * `BW_CPLX_W;
  localparam WEIGHT_W = `BW_CPLX_W;

  // Weights of the running period are usable, one copy per slot kept apart
  // in synthesis
  wire [SLOTS-1:0] ready;

  genvar copy;
  generate
    for (copy = 0; copy < SLOTS; copy = copy + 1) begin : g_ready
      (* keep *) reg ready_reg;

      always @(posedge clk) begin
        if (rst) begin
          ready_reg <= 1'b0;
        end else if (switch) begin
          ready_reg <= switch_ready;
        end
      end

      assign ready[copy] = ready_reg;
    end
  endgenerate

  // Keep both weight sets in flops, 131,072 bits in the shipped build, because
  // every clock reads one subband of all 256 weights at once.
  genvar slot, lane;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        reg  [  WORD_W-1:0] staging_reg;
        reg  [  WORD_W-1:0] active_reg;
        reg  [WEIGHT_W-1:0] select_reg;
        wire [WEIGHT_W-1:0] subband_weight[0:`BW_SUBBANDS-1];
        genvar band;

        for (band = 0; band < `BW_SUBBANDS; band = band + 1) begin : g_band
          assign subband_weight[band] = active_reg[band*WEIGHT_W+:WEIGHT_W];
        end

        // Load the staging word, then hand it over at the period start
        always @(posedge clk) begin
          if (stage_write && (stage_slot == slot) && (stage_lane == lane)) begin
            staging_reg <= stage_word;
          end
        end

        always @(posedge clk) begin
          if (switch) begin
            active_reg <= staging_reg;
          end
        end

        // Pick the bin's subband
        always @(posedge clk) begin
          select_reg <= ready[slot] ? subband_weight[subband[slot*3+:3]] : {WEIGHT_W{1'b0}};
        end

        assign weights[(slot*LANES+lane)*WEIGHT_W+:WEIGHT_W] = select_reg;
      end
    end
  endgenerate

endmodule
