// Excision budget checker

module bw_excise_budget_checker (
    input logic       clk,
    input logic       rst,
    input logic [4:0] zeroed_reg,
    input logic [4:0] reserve_reg,
    input logic [4:0] prior_count_reg
);

  budget_committed :
  assert property (@(posedge clk) disable iff (rst) {1'b0, zeroed_reg} + {1'b0, reserve_reg} <= 6'd16);

  prior_bounded :
  assert property (@(posedge clk) disable iff (rst) prior_count_reg <= 5'd16);

endmodule

bind bw_excise_budget bw_excise_budget_checker u_budget_checker (
    .clk            (clk),
    .rst            (rst),
    .zeroed_reg     (zeroed_reg),
    .reserve_reg    (reserve_reg),
    .prior_count_reg(prior_count_reg)
);
