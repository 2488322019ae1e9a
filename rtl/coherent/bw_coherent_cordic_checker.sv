// Phase error CORDIC checker

module bw_coherent_cordic_checker (
    input logic       clk,
    input logic       rst,
    input logic       busy,
    input logic [5:0] step,
    input logic [3:0] iteration_x,
    input logic [3:0] iteration_y,
    input logic       start,
    input logic       fit,
    input logic       below_range,
    input logic       zero,
    input logic       normalizing
);

  localparam [5:0] LOAD_STEP = 6'd25;
  localparam [3:0] FIRST_ITERATION = 4'(LOAD_STEP + 6'd1);

  // The vector is loaded inside the 23-bit range, and no smaller than the
  // 22-bit range unless the sum is zero
  normalized_at_load :
  assert property (@(posedge clk) disable iff (rst)
      busy && step == LOAD_STEP && !start |-> fit && (!below_range || zero));

  // Both index copies follow the step
  iteration_follows_step :
  assert property (@(posedge clk) disable iff (rst)
      iteration_x == step[3:0] - FIRST_ITERATION && iteration_y == iteration_x);

  // Coverage
  normalized_up :
  cover property (@(posedge clk) disable iff (rst) normalizing && below_range && !zero);

  zero_sum :
  cover property (@(posedge clk) disable iff (rst) busy && step == LOAD_STEP && zero);

endmodule

bind bw_coherent_cordic bw_coherent_cordic_checker u_cordic_checker (
    .clk        (clk),
    .rst        (rst),
    .busy       (busy_reg),
    .step       (step_reg),
    .iteration_x(iteration_x_reg),
    .iteration_y(iteration_y_reg),
    .start      (start),
    .fit        (fit_i & fit_q),
    .below_range(small_i & small_q),
    .zero       (~(|norm_i_reg) & ~(|norm_q_reg)),
    .normalizing(normalizing)
);
