// Ingress coarse tone frequency

`include "bw_defs.vh"

module bw_ingress_coarse #(
    parameter LANES = 16
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             period_estimate,
    input  wire                             period_update,
    input  wire [            `BW_TAG_W-1:0] period_tag,
    input  wire [                LANES-1:0] period_mask,
    input  wire [             LANES*37-1:0] lane_lag_i,
    input  wire [             LANES*37-1:0] lane_lag_q,
    input  wire [             LANES*37-1:0] lane_lag16_i,
    input  wire [             LANES*37-1:0] lane_lag16_q,
    input  wire [`BW_TABLE_DEPTH*LANES-1:0] table_mask,
    input  wire                             fft_flag_valid,
    input  wire [            `BW_TAG_W-1:0] fft_flag_tag,
    input  wire [                LANES-1:0] fft_flag_overflow,
    input  wire [            `BW_TAG_W-1:0] tone_hint_tag,
    output wire                             hint_overflow,
    output wire [                     31:0] hint_freq
);

  localparam TAG_W = `BW_TAG_W;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam LAG_W = 37;
  localparam SUM_W = 48;
  localparam CORDIC_W = 24;
  localparam COUNT_W = 7;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam [COUNT_W-1:0] LAST_FEED = LANES[COUNT_W-1:0];

  // Sequence points, in clocks after the update
  localparam [COUNT_W-1:0] AT_NORMALIZE = 7'd22;
  localparam [COUNT_W-1:0] AT_CORDIC = 7'd24;
  localparam [COUNT_W-1:0] AT_COMBINE = 7'd40;
  localparam [COUNT_W-1:0] AT_STORE = 7'd66;

  // Lane masks by tag
  wire [LANES-1:0] entry_mask[0:DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      assign entry_mask[entry] = table_mask[entry*LANES+:LANES];
    end
  endgenerate

  // Overflow bit of every tag
  reg [DEPTH-1:0] overflow_reg;

  wire post_overflow = |(fft_flag_overflow & ~entry_mask[fft_flag_tag]);

  always @(posedge clk) begin
    if (rst) begin
      overflow_reg <= {DEPTH{1'b0}};
    end else if (fft_flag_valid) begin
      overflow_reg[fft_flag_tag] <= post_overflow;
    end
  end

  // Sequence after each complete period
  reg  [COUNT_W-1:0] count_reg;
  reg                run_reg;
  reg  [  LANES-1:0] use_reg;
  reg  [  TAG_W-1:0] tag_reg;

  wire               store = run_reg && count_reg == AT_STORE;

  always @(posedge clk) begin
    if (rst) begin
      run_reg   <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else if (period_update) begin
      run_reg   <= 1'b1;
      count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (run_reg) begin
      count_reg <= count_reg + 1'b1;
      if (store) begin
        run_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (period_estimate) begin
      use_reg <= ~period_mask;
      tag_reg <= period_tag;
    end
  end

  // Select one lane per clock
  wire               lane_feed = run_reg && count_reg >= 7'd1 && count_reg <= LAST_FEED;
  wire [COUNT_W-1:0] lane_number = count_reg - 7'd1;
  wire [ LANE_W-1:0] lane_select = lane_number[LANE_W-1:0];

  // Unpack the lane sums
  wire [LAG_W-1:0] unpack_lag_i[0:LANES-1];
  wire [LAG_W-1:0] unpack_lag_q[0:LANES-1];
  wire [LAG_W-1:0] unpack_lag16_i[0:LANES-1];
  wire [LAG_W-1:0] unpack_lag16_q[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_unpack
      assign unpack_lag_i[lane] = lane_lag_i[lane*LAG_W+:LAG_W];
      assign unpack_lag_q[lane] = lane_lag_q[lane*LAG_W+:LAG_W];
      assign unpack_lag16_i[lane] = lane_lag16_i[lane*LAG_W+:LAG_W];
      assign unpack_lag16_q[lane] = lane_lag16_q[lane*LAG_W+:LAG_W];
    end
  endgenerate

  reg [LAG_W-1:0] feed_i_reg;
  reg [LAG_W-1:0] feed_q_reg;
  reg [LAG_W-1:0] feed16_i_reg;
  reg [LAG_W-1:0] feed16_q_reg;
  reg             feed_valid_reg;

  always @(posedge clk) begin
    feed_i_reg   <= unpack_lag_i[lane_select];
    feed_q_reg   <= unpack_lag_q[lane_select];
    feed16_i_reg <= unpack_lag16_i[lane_select];
    feed16_q_reg <= unpack_lag16_q[lane_select];
  end

  always @(posedge clk) begin
    if (rst) begin
      feed_valid_reg <= 1'b0;
    end else begin
      feed_valid_reg <= lane_feed && use_reg[lane_select];
    end
  end

  // Sum over the unmasked lanes
  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;
  reg signed [SUM_W-1:0] sum_lag16_i_reg;
  reg signed [SUM_W-1:0] sum_lag16_q_reg;

  wire [SUM_W-1:0] feed_i_wide = {{(SUM_W - LAG_W) {feed_i_reg[LAG_W-1]}}, feed_i_reg};
  wire [SUM_W-1:0] feed_q_wide = {{(SUM_W - LAG_W) {feed_q_reg[LAG_W-1]}}, feed_q_reg};
  wire [SUM_W-1:0] feed16_i_wide = {{(SUM_W - LAG_W) {feed16_i_reg[LAG_W-1]}}, feed16_i_reg};
  wire [SUM_W-1:0] feed16_q_wide = {{(SUM_W - LAG_W) {feed16_q_reg[LAG_W-1]}}, feed16_q_reg};
  wire [SUM_W-1:0] sum_i_next;
  wire [SUM_W-1:0] sum_q_next;
  wire [SUM_W-1:0] sum_lag16_i_next;
  wire [SUM_W-1:0] sum_lag16_q_next;

  bw_sum #(
      .WIDTH(SUM_W),
      .TERMS(2)
  ) u_sum_i (
      .terms({sum_i_reg, feed_i_wide}),
      .sum  (sum_i_next)
  );

  bw_sum #(
      .WIDTH(SUM_W),
      .TERMS(2)
  ) u_sum_q (
      .terms({sum_q_reg, feed_q_wide}),
      .sum  (sum_q_next)
  );

  bw_sum #(
      .WIDTH(SUM_W),
      .TERMS(2)
  ) u_sum_lag16_i (
      .terms({sum_lag16_i_reg, feed16_i_wide}),
      .sum  (sum_lag16_i_next)
  );

  bw_sum #(
      .WIDTH(SUM_W),
      .TERMS(2)
  ) u_sum_lag16_q (
      .terms({sum_lag16_q_reg, feed16_q_wide}),
      .sum  (sum_lag16_q_next)
  );

  always @(posedge clk) begin
    if (period_update) begin
      sum_i_reg       <= {SUM_W{1'b0}};
      sum_q_reg       <= {SUM_W{1'b0}};
      sum_lag16_i_reg <= {SUM_W{1'b0}};
      sum_lag16_q_reg <= {SUM_W{1'b0}};
    end else if (feed_valid_reg) begin
      sum_i_reg       <= $signed(sum_i_next);
      sum_q_reg       <= $signed(sum_q_next);
      sum_lag16_i_reg <= $signed(sum_lag16_i_next);
      sum_lag16_q_reg <= $signed(sum_lag16_q_next);
    end
  end

  // Shift that brings a sum within the CORDIC's input width
  function [5:0] normal_shift;
    input [SUM_W-1:0] value_i;
    input [SUM_W-1:0] value_q;
    reg [SUM_W-2:0] magnitude;
    integer bit_index;
    begin
      magnitude = (value_i[SUM_W-2:0] ^ {(SUM_W - 1) {value_i[SUM_W-1]}}) |
          (value_q[SUM_W-2:0] ^ {(SUM_W - 1) {value_q[SUM_W-1]}});
      normal_shift = 6'd0;
      for (bit_index = CORDIC_W - 2; bit_index < SUM_W - 1; bit_index = bit_index + 1) begin
        if (magnitude[bit_index]) begin
          normal_shift = bit_index[5:0] - 6'd21;
        end
      end
    end
  endfunction

  // Normalize both sums
  reg         [         5:0] sum_shift_reg;
  reg                        sum_zero_reg;
  reg signed  [CORDIC_W-1:0] cordic_x_reg;
  reg signed  [CORDIC_W-1:0] cordic_y_reg;
  reg         [         5:0] sum_lag16_shift_reg;
  reg                        sum_lag16_zero_reg;
  reg signed  [CORDIC_W-1:0] cordic16_x_reg;
  reg signed  [CORDIC_W-1:0] cordic16_y_reg;

  wire signed [   SUM_W-1:0] sum_i_scaled = sum_i_reg >>> sum_shift_reg;
  wire signed [   SUM_W-1:0] sum_q_scaled = sum_q_reg >>> sum_shift_reg;
  wire signed [   SUM_W-1:0] sum_lag16_i_scaled = sum_lag16_i_reg >>> sum_lag16_shift_reg;
  wire signed [   SUM_W-1:0] sum_lag16_q_scaled = sum_lag16_q_reg >>> sum_lag16_shift_reg;

  always @(posedge clk) begin
    if (count_reg == AT_NORMALIZE) begin
      sum_shift_reg       <= normal_shift($unsigned(sum_i_reg), $unsigned(sum_q_reg));
      sum_zero_reg        <= !(|sum_i_reg) && !(|sum_q_reg);
      sum_lag16_shift_reg <= normal_shift($unsigned(sum_lag16_i_reg), $unsigned(sum_lag16_q_reg));
      sum_lag16_zero_reg  <= !(|sum_lag16_i_reg) && !(|sum_lag16_q_reg);
    end
    if (count_reg == AT_NORMALIZE + 7'd1) begin
      cordic_x_reg   <= $signed(sum_i_scaled[CORDIC_W-1:0]);
      cordic_y_reg   <= $signed(sum_q_scaled[CORDIC_W-1:0]);
      cordic16_x_reg <= $signed(sum_lag16_i_scaled[CORDIC_W-1:0]);
      cordic16_y_reg <= $signed(sum_lag16_q_scaled[CORDIC_W-1:0]);
    end
  end

  // Angles of the sums
  wire signed [15:0] sum_angle;
  wire signed [15:0] sum_lag16_angle;

  bw_ingress_cordic #(
      .IN_W(CORDIC_W)
  ) u_cordic (
      .clk  (clk),
      .rst  (rst),
      .start(run_reg && count_reg == AT_CORDIC),
      .x_in (cordic_x_reg),
      .y_in (cordic_y_reg),
      .angle(sum_angle)
  );

  bw_ingress_cordic #(
      .IN_W(CORDIC_W)
  ) u_cordic_lag16 (
      .clk  (clk),
      .rst  (rst),
      .start(run_reg && count_reg == AT_CORDIC),
      .x_in (cordic16_x_reg),
      .y_in (cordic16_y_reg),
      .angle(sum_lag16_angle)
  );

  // Combine the angles in units of 2^-20 cycles per sample, as 16 theta1 plus
  // the wrapped 16-bit difference theta16 - 16 theta1. This is f1 + (e >> 4)
  // without its 12 zero bits, and takes one add per clock.
  reg [15:0] difference_reg;
  reg [19:0] base_reg;
  reg [19:0] coarse_reg;

  always @(posedge clk) begin
    if (count_reg == AT_COMBINE) begin
      difference_reg <= $unsigned(sum_lag16_angle) - {sum_angle[11:0], 4'd0};
      base_reg       <= {sum_angle, 4'd0};
    end
    if (count_reg == AT_COMBINE + 7'd1) begin
      if (sum_zero_reg) begin
        coarse_reg <= 20'd0;
      end else if (sum_lag16_zero_reg) begin
        coarse_reg <= base_reg;
      end else begin
        coarse_reg <= base_reg + {{4{difference_reg[15]}}, difference_reg};
      end
    end
  end

  // Coarse frequency of every tag
  reg [31:0] freq_reg[0:DEPTH-1];
  integer    slot;

  always @(posedge clk) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (rst) begin
        freq_reg[slot] <= 32'd0;
      end else if (store && tag_reg == slot[TAG_W-1:0]) begin
        freq_reg[slot] <= {coarse_reg, 12'd0};
      end
    end
  end

  assign hint_overflow = overflow_reg[tone_hint_tag];
  assign hint_freq     = freq_reg[tone_hint_tag];

endmodule
