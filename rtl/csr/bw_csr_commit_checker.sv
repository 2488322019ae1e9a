// Commit checker

module bw_csr_commit_checker #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             apply,
    input logic             commit_apply,
    input logic             recip_busy,
    input logic [WIDTH-1:0] active
);

  // Applied values change only at a commit
  active_only_at_commit :
  assert property (@(posedge clk) disable iff (rst) !apply |=> $stable(active));

  apply_pulses_after :
  assert property (@(posedge clk) disable iff (rst) apply |=> commit_apply);

  apply_waits_for_recip :
  assert property (@(posedge clk) disable iff (rst) apply |-> !recip_busy);

endmodule

bind bw_csr bw_csr_commit_checker #(
    .WIDTH(SHADOW_W)
) u_commit_checker (
    .clk         (clk),
    .rst         (rst),
    .apply       (apply),
    .commit_apply(cfg_commit_apply),
    .recip_busy  (recip_busy),
    .active      (active_reg)
);
