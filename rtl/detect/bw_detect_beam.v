// Power, peaks and floor of one beam

`include "bw_defs.vh"

module bw_detect_beam #(
    parameter RANKS   = 8,
    parameter POWER_W = `BW_POWER_W,
    parameter BIN_W   = `BW_WIN_INDEX_W,
    parameter SUM_W   = POWER_W + 9,
    parameter ENTRY_W = POWER_W + BIN_W
) (
    input wire clk,
    input wire rst,

    // Window bin, {Q, I}
    input  wire [`BW_CPLX_W-1:0] s_data,
    output wire [   POWER_W-1:0] power,

    // Peak stage, aligned with power
    input wire             peak_valid,
    input wire             peak_first,
    input wire             peak_last,
    input wire [BIN_W-1:0] peak_bin,

    // List stage
    input wire list_clear,
    input wire tail_add,

    // Frozen result
    input  wire                     freeze,
    input  wire [              1:0] tail_code,
    output wire [RANKS*ENTRY_W-1:0] frozen_list,
    output wire [      POWER_W-1:0] frozen_floor
);

  localparam HALF_W = `BW_SAMPLE_W;
  localparam LOW_W = POWER_W / 2;
  localparam MIDDLE_W = POWER_W - LOW_W;
  localparam HIGH_W = SUM_W - POWER_W;
  localparam MIN_SHIFT = 6;

  // Square both parts over two clocks, then add
  wire [POWER_W-1:0] square_i;
  wire [POWER_W-1:0] square_q;
  reg  [POWER_W-1:0] power_reg;

  bw_square #(
      .WIDTH(HALF_W)
  ) u_square_i (
      .clk   (clk),
      .value (s_data[HALF_W-1:0]),
      .square(square_i)
  );

  bw_square #(
      .WIDTH(HALF_W)
  ) u_square_q (
      .clk   (clk),
      .value (s_data[2*HALF_W-1:HALF_W]),
      .square(square_q)
  );

  // Add the upper halves for both carries and pick one with the carry of the
  // lower halves. This keeps a 32-bit carry chain out of the clock.
  wire [LOW_W:0] power_low = {1'b0, square_i[LOW_W-1:0]} + {1'b0, square_q[LOW_W-1:0]};
  wire [MIDDLE_W-1:0] power_high = square_i[POWER_W-1:LOW_W] + square_q[POWER_W-1:LOW_W];
  wire [MIDDLE_W-1:0] power_high_carry = square_i[POWER_W-1:LOW_W] + square_q[POWER_W-1:LOW_W] +
                                         {{(MIDDLE_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    power_reg <= {power_low[LOW_W] ? power_high_carry : power_high, power_low[LOW_W-1:0]};
  end

  // Decide the peak one bin late, when its right neighbour is known
  reg [POWER_W-1:0] left_reg;
  reg [POWER_W-1:0] left2_reg;
  reg candidate_reg;
  reg [POWER_W-1:0] candidate_power_reg;
  reg [BIN_W-1:0] candidate_bin_reg;
  reg [POWER_W-1:0] power3_reg;

  wire               left_is_peak = peak_valid && !peak_first && (left_reg > left2_reg) &&
                                    (left_reg >= power_reg);
  wire last_is_peak = peak_valid && peak_last && (power_reg > left_reg);

  always @(posedge clk) begin
    if (peak_valid) begin
      left_reg  <= power_reg;
      left2_reg <= peak_first ? {POWER_W{1'b0}} : left_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      candidate_reg <= 1'b0;
    end else begin
      candidate_reg <= left_is_peak || last_is_peak;
    end
  end

  always @(posedge clk) begin
    candidate_power_reg <= last_is_peak ? power_reg : left_reg;
    candidate_bin_reg   <= last_is_peak ? peak_bin : peak_bin - 1'b1;
    power3_reg          <= power_reg;
  end

  // Sorted list, strongest first, an empty entry has power 0
  reg  [POWER_W-1:0] list_power_reg[0:RANKS-1];
  reg  [  BIN_W-1:0] list_bin_reg  [0:RANKS-1];
  wire [  RANKS-1:0] beaten;

  genvar rank;
  generate
    for (rank = 0; rank < RANKS; rank = rank + 1) begin : g_rank
      assign beaten[rank] = candidate_power_reg > list_power_reg[rank];

      // Keep, take the candidate, or move down one place
      always @(posedge clk) begin
        if (rst || list_clear) begin
          list_power_reg[rank] <= {POWER_W{1'b0}};
          list_bin_reg[rank]   <= {BIN_W{1'b0}};
        end else if (candidate_reg && beaten[rank]) begin
          if (rank == 0) begin
            list_power_reg[rank] <= candidate_power_reg;
            list_bin_reg[rank]   <= candidate_bin_reg;
          end else if (!beaten[rank-1]) begin
            list_power_reg[rank] <= candidate_power_reg;
            list_bin_reg[rank]   <= candidate_bin_reg;
          end else begin
            list_power_reg[rank] <= list_power_reg[rank-1];
            list_bin_reg[rank]   <= list_bin_reg[rank-1];
          end
        end
      end
    end
  endgenerate

  // Tail sum in two halves and a high part, each carry one clock late
  reg [LOW_W-1:0] tail_low_reg;
  reg tail_low_carry_reg;
  reg [MIDDLE_W-1:0] tail_middle_reg;
  reg tail_carry_reg;
  reg [HIGH_W-1:0] tail_high_reg;

  wire [MIDDLE_W-1:0] tail_middle_power = tail_add ? power3_reg[POWER_W-1:LOW_W] : {MIDDLE_W{1'b0}};
  wire [LOW_W:0] tail_low_sum = {1'b0, tail_low_reg} + {1'b0, power3_reg[LOW_W-1:0]};
  wire [  MIDDLE_W:0] tail_middle_sum = {1'b0, tail_middle_reg} + {1'b0, tail_middle_power} +
                                        {{MIDDLE_W{1'b0}}, tail_low_carry_reg};

  always @(posedge clk) begin
    if (rst || list_clear) begin
      tail_low_reg       <= {LOW_W{1'b0}};
      tail_low_carry_reg <= 1'b0;
      tail_middle_reg    <= {MIDDLE_W{1'b0}};
      tail_carry_reg     <= 1'b0;
      tail_high_reg      <= {HIGH_W{1'b0}};
    end else begin
      if (tail_add) begin
        tail_low_reg <= tail_low_sum[LOW_W-1:0];
      end
      tail_low_carry_reg <= tail_add && tail_low_sum[LOW_W];
      tail_middle_reg    <= tail_middle_sum[MIDDLE_W-1:0];
      tail_carry_reg     <= tail_middle_sum[MIDDLE_W];
      tail_high_reg      <= tail_high_reg + {{(HIGH_W - 1) {1'b0}}, tail_carry_reg};
    end
  end

  // Freeze the list and the sum, then divide by the tail length
  reg [RANKS*ENTRY_W-1:0] frozen_list_reg;
  reg [SUM_W-MIN_SHIFT-1:0] frozen_sum_reg;
  reg [POWER_W-1:0] frozen_floor_reg;

  integer entry;

  // The freeze comes one clock after the last tail add, so both pending
  // carries are added here. The shortest tail is 64 bins, so the low 6 bits
  // never reach the floor.
  wire [MIDDLE_W:0] tail_middle_total = {1'b0, tail_middle_reg} + {{MIDDLE_W{1'b0}}, tail_low_carry_reg};
  wire [HIGH_W-1:0] tail_high_total = tail_high_reg + {{(HIGH_W - 1) {1'b0}}, tail_carry_reg} +
                                      {{(HIGH_W - 1) {1'b0}}, tail_middle_total[MIDDLE_W]};
  wire [SUM_W-MIN_SHIFT-1:0] tail_sum = {
    tail_high_total, tail_middle_total[MIDDLE_W-1:0], tail_low_reg[LOW_W-1:MIN_SHIFT]
  };

  always @(posedge clk) begin
    if (freeze) begin
      for (entry = 0; entry < RANKS; entry = entry + 1) begin
        frozen_list_reg[entry*ENTRY_W+:ENTRY_W] <= {list_power_reg[entry], list_bin_reg[entry]};
      end
      frozen_sum_reg <= tail_sum;
    end
  end

  reg [POWER_W-1:0] floor_shifted;

  always @(*) begin
    case (tail_code)
      2'd0: floor_shifted = frozen_sum_reg[POWER_W-1:0];
      2'd1: floor_shifted = frozen_sum_reg[POWER_W:1];
      2'd2: floor_shifted = frozen_sum_reg[POWER_W+1:2];
      default: floor_shifted = frozen_sum_reg[POWER_W+2:3];
    endcase
  end

  always @(posedge clk) begin
    frozen_floor_reg <= floor_shifted;
  end

  assign power        = power_reg;
  assign frozen_list  = frozen_list_reg;
  assign frozen_floor = frozen_floor_reg;

endmodule
