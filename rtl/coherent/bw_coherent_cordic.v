// Phase error CORDIC

module bw_coherent_cordic (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire [47:0] sum_i,
    input  wire [47:0] sum_q,
    output wire        done,
    output wire [15:0] angle
);

  localparam SUM_W = 48;
  localparam FIT_W = 23;
  localparam AXIS_W = 26;

  // Schedule: 25 normalization steps, the quadrant fold, then 16 iterations
  localparam [5:0] LOAD_STEP = 6'd25;
  localparam [5:0] FIRST_ITERATION = LOAD_STEP + 6'd1;
  localparam [5:0] LAST_STEP = FIRST_ITERATION + 6'd15;

  // Iteration index while the step is 0
  localparam [3:0] START_ITERATION = 4'd0 - FIRST_ITERATION[3:0];

  // Angle of atan(2^-i) in 2^-16 turn
  function [15:0] arctan;
    input [3:0] step;
    begin
      case (step)
        4'd0: arctan = 16'd8192;
        4'd1: arctan = 16'd4836;
        4'd2: arctan = 16'd2555;
        4'd3: arctan = 16'd1297;
        4'd4: arctan = 16'd651;
        4'd5: arctan = 16'd326;
        4'd6: arctan = 16'd163;
        4'd7: arctan = 16'd81;
        4'd8: arctan = 16'd41;
        4'd9: arctan = 16'd20;
        4'd10: arctan = 16'd10;
        4'd11: arctan = 16'd5;
        4'd12: arctan = 16'd3;
        4'd13: arctan = 16'd1;
        4'd14: arctan = 16'd1;
        default: arctan = 16'd0;
      endcase
    end
  endfunction

  reg busy_reg;
  reg done_reg;
  reg [5:0] step_reg;
  reg signed [SUM_W-1:0] norm_i_reg;
  reg signed [SUM_W-1:0] norm_q_reg;
  reg signed [AXIS_W-1:0] x_reg;
  reg signed [AXIS_W-1:0] y_reg;
  reg [15:0] z_reg;
  reg [3:0] iteration_x_reg;
  reg [3:0] iteration_y_reg;

  // Both sums fit once every bit above the 23-bit range repeats the sign,
  // and they would still fit doubled when the 22-bit range does
  wire fit_i = (&norm_i_reg[SUM_W-1:FIT_W-1]) | ~(|norm_i_reg[SUM_W-1:FIT_W-1]);
  wire fit_q = (&norm_q_reg[SUM_W-1:FIT_W-1]) | ~(|norm_q_reg[SUM_W-1:FIT_W-1]);
  wire small_i = (&norm_i_reg[SUM_W-1:FIT_W-2]) | ~(|norm_i_reg[SUM_W-1:FIT_W-2]);
  wire small_q = (&norm_q_reg[SUM_W-1:FIT_W-2]) | ~(|norm_q_reg[SUM_W-1:FIT_W-2]);
  wire normalizing = busy_reg & (step_reg < LOAD_STEP);

  // Fold into the right half plane
  wire signed [AXIS_W-1:0] fit_x = $signed(
      {{(AXIS_W - FIT_W) {norm_i_reg[FIT_W-1]}}, norm_i_reg[FIT_W-1:0]}
  );
  wire signed [AXIS_W-1:0] fit_y = $signed(
      {{(AXIS_W - FIT_W) {norm_q_reg[FIT_W-1]}}, norm_q_reg[FIT_W-1:0]}
  );
  wire fold = fit_x[AXIS_W-1];

  // One micro-rotation towards the real axis
  wire signed [AXIS_W-1:0] x_shifted = x_reg >>> iteration_x_reg;
  wire signed [AXIS_W-1:0] y_shifted = y_reg >>> iteration_y_reg;
  wire y_negative = y_reg[AXIS_W-1];
  wire [15:0] step_angle = arctan(iteration_x_reg);

  // Add or subtract through prefix adders, as the complement plus one when
  // y is negative, because a plain add after the shifter misses the clock
  wire [AXIS_W-1:0] x_next;
  wire [AXIS_W-1:0] y_next;
  wire [15:0] z_next;

  bw_sum #(
      .WIDTH(AXIS_W),
      .TERMS(3)
  ) u_x_next (
      .terms({x_reg, y_negative ? ~y_shifted : y_shifted, {{(AXIS_W - 1) {1'b0}}, y_negative}}),
      .sum  (x_next)
  );

  bw_sum #(
      .WIDTH(AXIS_W),
      .TERMS(3)
  ) u_y_next (
      .terms({y_reg, y_negative ? x_shifted : ~x_shifted, {{(AXIS_W - 1) {1'b0}}, ~y_negative}}),
      .sum  (y_next)
  );

  bw_sum #(
      .WIDTH(16),
      .TERMS(3)
  ) u_z_next (
      .terms({z_reg, y_negative ? ~step_angle : step_angle, {15'd0, y_negative}}),
      .sum  (z_next)
  );

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= 6'd0;
    end else begin
      done_reg <= busy_reg & (step_reg == LAST_STEP) & ~start;
      if (start) begin
        busy_reg <= 1'b1;
        step_reg <= 6'd0;
      end else if (busy_reg) begin
        busy_reg <= step_reg != LAST_STEP;
        step_reg <= step_reg + 6'd1;
      end
    end
  end

  // Count the iteration index beside the step, one copy for each shifter.
  // The flops hold the low step bits less the first iteration, so no
  // subtract sits before the shifters.
  always @(posedge clk) begin
    if (rst | start) begin
      iteration_x_reg <= START_ITERATION;
      iteration_y_reg <= START_ITERATION;
    end else if (busy_reg) begin
      iteration_x_reg <= iteration_x_reg + 4'd1;
      iteration_y_reg <= iteration_y_reg + 4'd1;
    end
  end

  // Normalize one bit per step, down for large sums and up for small ones.
  // A zero sum keeps doubling, which leaves it zero.
  always @(posedge clk) begin
    if (start) begin
      norm_i_reg <= $signed(sum_i);
      norm_q_reg <= $signed(sum_q);
    end else if (normalizing & ~(fit_i & fit_q)) begin
      norm_i_reg <= norm_i_reg >>> 1;
      norm_q_reg <= norm_q_reg >>> 1;
    end else if (normalizing & small_i & small_q) begin
      norm_i_reg <= norm_i_reg <<< 1;
      norm_q_reg <= norm_q_reg <<< 1;
    end
  end

  // Load the vector and iterate
  always @(posedge clk) begin
    if (busy_reg & (step_reg == LOAD_STEP)) begin
      x_reg <= fold ? -fit_x : fit_x;
      y_reg <= fold ? -fit_y : fit_y;
      z_reg <= fold ? 16'h8000 : 16'h0000;
    end else if (busy_reg & (step_reg >= FIRST_ITERATION)) begin
      x_reg <= $signed(x_next);
      y_reg <= $signed(y_next);
      z_reg <= z_next;
    end
  end

  assign done  = done_reg;
  assign angle = z_reg;

endmodule
