// Ingress lane health

`include "bw_defs.vh"

module bw_ingress_health #(
    parameter LANES     = 16,
    parameter LOG2N_MAX = 12
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [         `BW_LOG2N_W-1:0] cfg_log2n,
    input  wire [                    15:0] cfg_sat_limit,
    input  wire [                    15:0] cfg_drop_limit,
    input  wire [                    31:0] cfg_var_floor,
    input  wire [               LANES-1:0] cmd_unmask,
    input  wire                            start,
    input  wire [LANES*(LOG2N_MAX+12)-1:0] hold_sum_i,
    input  wire [LANES*(LOG2N_MAX+12)-1:0] hold_sum_q,
    input  wire [LANES*(LOG2N_MAX+24)-1:0] hold_power,
    input  wire [ LANES*(LOG2N_MAX+1)-1:0] hold_sat,
    input  wire [ LANES*(LOG2N_MAX+1)-1:0] hold_drop,
    output wire [               LANES-1:0] lane_mask,
    output wire [            LANES*32-1:0] lane_power,
    output wire [            LANES*32-1:0] lane_variance,
    output wire [            LANES*16-1:0] lane_sat_count,
    output wire [            LANES*16-1:0] lane_drop_count,
    output wire                            event_lane_masked
);

  localparam SUM_W = LOG2N_MAX + 12;
  localparam POW_W = LOG2N_MAX + 24;
  localparam COUNT_W = LOG2N_MAX + 1;
  localparam HIGH_W = SUM_W - 12;
  localparam PART_W = 13;
  localparam SQ_W = 2 * SUM_W;
  localparam COUNT_SEQ_W = 6;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam [COUNT_SEQ_W-1:0] LAST_FEED = LANES[COUNT_SEQ_W-1:0];

  // Mask update point, in clocks after the start
  localparam [COUNT_SEQ_W-1:0] AT_MASK = 6'd25;

  reg [COUNT_SEQ_W-1:0] count_reg;
  reg                   run_reg;

  always @(posedge clk) begin
    if (rst) begin
      run_reg   <= 1'b0;
      count_reg <= {COUNT_SEQ_W{1'b0}};
    end else if (start) begin
      run_reg   <= 1'b1;
      count_reg <= {{(COUNT_SEQ_W - 1) {1'b0}}, 1'b1};
    end else if (run_reg) begin
      count_reg <= count_reg + 1'b1;
      if (count_reg == AT_MASK) begin
        run_reg <= 1'b0;
      end
    end
  end

  // Select one lane per clock
  wire feed = run_reg && count_reg >= 6'd1 && count_reg <= LAST_FEED;
  wire [COUNT_SEQ_W-1:0] feed_number = count_reg - 6'd1;
  wire [LANE_W-1:0] feed_lane = feed_number[LANE_W-1:0];

  wire [SUM_W-1:0] lane_sum_i[0:LANES-1];
  wire [SUM_W-1:0] lane_sum_q[0:LANES-1];
  wire [POW_W-1:0] lane_power_sum[0:LANES-1];
  wire [COUNT_W-1:0] lane_sat[0:LANES-1];
  wire [COUNT_W-1:0] lane_drop[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_unpack
      assign lane_sum_i[lane]     = hold_sum_i[lane*SUM_W+:SUM_W];
      assign lane_sum_q[lane]     = hold_sum_q[lane*SUM_W+:SUM_W];
      assign lane_power_sum[lane] = hold_power[lane*POW_W+:POW_W];
      assign lane_sat[lane]       = hold_sat[lane*COUNT_W+:COUNT_W];
      assign lane_drop[lane]      = hold_drop[lane*COUNT_W+:COUNT_W];
    end
  endgenerate

  // Keep one copy of each sum for every product that reads it, because a
  // single copy drives too many loads of the multipliers
  reg signed [  SUM_W-1:0] s1_sum_i_reg [0:4];
  reg signed [  SUM_W-1:0] s1_sum_q_reg [0:4];
  reg        [  POW_W-1:0] s1_power_reg;
  reg        [COUNT_W-1:0] s1_sat_reg;
  reg        [COUNT_W-1:0] s1_drop_reg;
  integer                  copy;

  always @(posedge clk) begin
    for (copy = 0; copy < 5; copy = copy + 1) begin
      s1_sum_i_reg[copy] <= $signed(lane_sum_i[feed_lane]);
      s1_sum_q_reg[copy] <= $signed(lane_sum_q[feed_lane]);
    end
    s1_power_reg <= lane_power_sum[feed_lane];
    s1_sat_reg   <= lane_sat[feed_lane];
    s1_drop_reg  <= lane_drop[feed_lane];
  end

  // Square the sums from 13-bit parts, with the cross product split at bit 6
  // of the low part
  reg signed [SQ_W-1:0] s2_hh_i_reg;
  reg signed [SQ_W-1:0] s2_hl_i_reg;
  reg signed [SQ_W-1:0] s2_hl_late_i_reg;
  reg signed [SQ_W-1:0] s2_ll_i_reg;
  reg signed [SQ_W-1:0] s2_hh_q_reg;
  reg signed [SQ_W-1:0] s2_hl_q_reg;
  reg signed [SQ_W-1:0] s2_hl_late_q_reg;
  reg signed [SQ_W-1:0] s2_ll_q_reg;
  reg [POW_W-1:0] s2_power_reg;
  reg [COUNT_W-1:0] s2_sat_reg;
  reg [COUNT_W-1:0] s2_drop_reg;

  wire signed [PART_W-1:0] high_i_square = $signed(
      {{(PART_W - HIGH_W) {s1_sum_i_reg[0][SUM_W-1]}}, s1_sum_i_reg[0][SUM_W-1:12]}
  );
  wire signed [PART_W-1:0] high_i_cross = $signed(
      {{(PART_W - HIGH_W) {s1_sum_i_reg[1][SUM_W-1]}}, s1_sum_i_reg[1][SUM_W-1:12]}
  );
  wire signed [PART_W-1:0] high_q_square = $signed(
      {{(PART_W - HIGH_W) {s1_sum_q_reg[0][SUM_W-1]}}, s1_sum_q_reg[0][SUM_W-1:12]}
  );
  wire signed [PART_W-1:0] high_q_cross = $signed(
      {{(PART_W - HIGH_W) {s1_sum_q_reg[1][SUM_W-1]}}, s1_sum_q_reg[1][SUM_W-1:12]}
  );
  wire signed [PART_W-1:0] high_i_late = $signed(
      {{(PART_W - HIGH_W) {s1_sum_i_reg[4][SUM_W-1]}}, s1_sum_i_reg[4][SUM_W-1:12]}
  );
  wire signed [PART_W-1:0] high_q_late = $signed(
      {{(PART_W - HIGH_W) {s1_sum_q_reg[4][SUM_W-1]}}, s1_sum_q_reg[4][SUM_W-1:12]}
  );
  wire signed [PART_W-1:0] low_i_early = $signed({7'd0, s1_sum_i_reg[3][11:6]});
  wire signed [PART_W-1:0] low_q_early = $signed({7'd0, s1_sum_q_reg[3][11:6]});
  wire signed [PART_W-1:0] low_i_late = $signed({7'd0, s1_sum_i_reg[3][5:0]});
  wire signed [PART_W-1:0] low_q_late = $signed({7'd0, s1_sum_q_reg[3][5:0]});
  wire signed [PART_W-1:0] low_i_square = $signed({1'b0, s1_sum_i_reg[2][11:0]});
  wire signed [PART_W-1:0] low_q_square = $signed({1'b0, s1_sum_q_reg[2][11:0]});

  always @(posedge clk) begin
    s2_hh_i_reg  <= high_i_square * high_i_square;
    s2_hl_i_reg  <= high_i_cross * low_i_early;
    s2_hl_late_i_reg <= high_i_late * low_i_late;
    s2_ll_i_reg  <= low_i_square * low_i_square;
    s2_hh_q_reg  <= high_q_square * high_q_square;
    s2_hl_q_reg  <= high_q_cross * low_q_early;
    s2_hl_late_q_reg <= high_q_late * low_q_late;
    s2_ll_q_reg  <= low_q_square * low_q_square;
    s2_power_reg <= s1_power_reg;
    s2_sat_reg   <= s1_sat_reg;
    s2_drop_reg  <= s1_drop_reg;
  end

  reg [SQ_W-1:0] s3_square_i_reg;
  reg [SQ_W-1:0] s3_square_q_reg;
  reg [POW_W-1:0] s3_power_reg;
  reg [COUNT_W-1:0] s3_sat_reg;
  reg [COUNT_W-1:0] s3_drop_reg;

  wire [SQ_W-1:0] square_i;
  wire [SQ_W-1:0] square_q;

  bw_sum #(
      .WIDTH(SQ_W),
      .TERMS(4)
  ) u_square_i (
      .terms({s2_hh_i_reg <<< 24, s2_hl_i_reg <<< 19, s2_hl_late_i_reg <<< 13, s2_ll_i_reg}),
      .sum  (square_i)
  );

  bw_sum #(
      .WIDTH(SQ_W),
      .TERMS(4)
  ) u_square_q (
      .terms({s2_hh_q_reg <<< 24, s2_hl_q_reg <<< 19, s2_hl_late_q_reg <<< 13, s2_ll_q_reg}),
      .sum  (square_q)
  );

  always @(posedge clk) begin
    s3_square_i_reg <= square_i;
    s3_square_q_reg <= square_q;
    s3_power_reg    <= s2_power_reg;
    s3_sat_reg      <= s2_sat_reg;
    s3_drop_reg     <= s2_drop_reg;
  end

  // Divide by N
  reg [SQ_W:0] s4_mean_square_reg;
  reg [POW_W-1:0] s4_power_reg;
  reg [POW_W-1:0] s4_power_mean_reg;
  reg [COUNT_W-1:0] s4_sat_reg;
  reg [COUNT_W-1:0] s4_drop_reg;

  wire [SQ_W:0] square_sum;

  bw_sum #(
      .WIDTH(SQ_W + 1),
      .TERMS(2)
  ) u_square_sum (
      .terms({1'b0, s3_square_i_reg, 1'b0, s3_square_q_reg}),
      .sum  (square_sum)
  );

  always @(posedge clk) begin
    s4_mean_square_reg <= square_sum >> cfg_log2n;
    s4_power_reg       <= s3_power_reg;
    s4_power_mean_reg  <= s3_power_reg >> cfg_log2n;
    s4_sat_reg         <= s3_sat_reg;
    s4_drop_reg        <= s3_drop_reg;
  end

  reg [POW_W-1:0] s5_spread_reg;
  reg [POW_W-1:0] s5_power_mean_reg;
  reg [COUNT_W-1:0] s5_sat_reg;
  reg [COUNT_W-1:0] s5_drop_reg;

  // Subtract with a prefix adder, because synthesis builds a carry chain
  // that misses the clock. The spread is never negative and fits POW_W bits.
  wire [POW_W-1:0] spread;

  bw_sum #(
      .WIDTH(POW_W),
      .TERMS(3)
  ) u_spread_sum (
      .terms({s4_power_reg, ~s4_mean_square_reg[POW_W-1:0], {{(POW_W - 1) {1'b0}}, 1'b1}}),
      .sum  (spread)
  );

  always @(posedge clk) begin
    s5_spread_reg     <= spread;
    s5_power_mean_reg <= s4_power_mean_reg;
    s5_sat_reg        <= s4_sat_reg;
    s5_drop_reg       <= s4_drop_reg;
  end

  // Write the lane results
  reg [COUNT_SEQ_W-1:0] write_count_reg[0:4];
  reg [4:0] write_valid_reg;
  integer stage;

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 5'd0;
    end else begin
      write_valid_reg <= {write_valid_reg[3:0], feed};
    end
    write_count_reg[0] <= feed_number;
    for (stage = 1; stage < 5; stage = stage + 1) begin
      write_count_reg[stage] <= write_count_reg[stage-1];
    end
  end

  wire write_valid = write_valid_reg[4];
  wire [LANE_W-1:0] write_lane = write_count_reg[4][LANE_W-1:0];
  wire [POW_W-1:0] variance_full = s5_spread_reg >> cfg_log2n;
  wire [31:0] variance = variance_full[31:0];
  wire breach = ({{(16 - COUNT_W) {1'b0}}, s5_sat_reg} > cfg_sat_limit) ||
      ({{(16 - COUNT_W) {1'b0}}, s5_drop_reg} > cfg_drop_limit) || (variance < cfg_var_floor);

  wire [LANES-1:0] write_select = write_valid ? {{(LANES - 1) {1'b0}}, 1'b1} << write_lane : {LANES{1'b0}};

  reg [LANES*32-1:0] power_out_reg;
  reg [LANES*32-1:0] variance_out_reg;
  reg [LANES*16-1:0] sat_out_reg;
  reg [LANES*16-1:0] drop_out_reg;
  reg [LANES-1:0] history_reg;
  reg [LANES-1:0] newly_reg;
  integer index;

  always @(posedge clk) begin
    if (rst) begin
      power_out_reg    <= {LANES * 32{1'b0}};
      variance_out_reg <= {LANES * 32{1'b0}};
      sat_out_reg      <= {LANES * 16{1'b0}};
      drop_out_reg     <= {LANES * 16{1'b0}};
      history_reg      <= {LANES{1'b0}};
      newly_reg        <= {LANES{1'b0}};
    end else begin
      if (start) begin
        newly_reg <= {LANES{1'b0}};
      end
      for (index = 0; index < LANES; index = index + 1) begin
        if (write_select[index]) begin
          power_out_reg[index*32+:32]    <= s5_power_mean_reg[31:0];
          variance_out_reg[index*32+:32] <= variance;
          sat_out_reg[index*16+:16]      <= {{(16 - COUNT_W) {1'b0}}, s5_sat_reg};
          drop_out_reg[index*16+:16]     <= {{(16 - COUNT_W) {1'b0}}, s5_drop_reg};
          history_reg[index]             <= breach;
          newly_reg[index]               <= breach && history_reg[index];
        end
      end
    end
  end

  // Mask, set by the hardware and cleared by the host
  reg  [LANES-1:0] mask_reg;
  reg              event_reg;

  wire             mask_point = run_reg && count_reg == AT_MASK;
  wire [LANES-1:0] hardware_set = mask_point ? newly_reg : {LANES{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      mask_reg  <= {LANES{1'b0}};
      event_reg <= 1'b0;
    end else begin
      mask_reg  <= (mask_reg & ~cmd_unmask) | hardware_set;
      event_reg <= (hardware_set & ~mask_reg) != {LANES{1'b0}};
    end
  end

  assign lane_mask         = mask_reg;
  assign lane_power        = power_out_reg;
  assign lane_variance     = variance_out_reg;
  assign lane_sat_count    = sat_out_reg;
  assign lane_drop_count   = drop_out_reg;
  assign event_lane_masked = event_reg;

endmodule
