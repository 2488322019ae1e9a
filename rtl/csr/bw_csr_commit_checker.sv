// Commit checker

module bw_csr_commit_checker #(
    parameter             WIDTH        = 32,
    parameter [WIDTH-1:0] BREAK_FIELDS = '0
) (
    input logic             clk,
    input logic             rst,
    input logic             apply,
    input logic             commit_apply,
    input logic             commit_break,
    input logic             recip_busy,
    input logic [WIDTH-1:0] active,
    input logic             enable,
    input logic             enable_out,
    input logic [      3:0] log2n,
    input logic [      3:0] log2n_out
);

  // Applied values change only at a commit
  active_only_at_commit :
  assert property (@(posedge clk) disable iff (rst) !apply |=> $stable(active));

  apply_pulses_after :
  assert property (@(posedge clk) disable iff (rst) apply |=> commit_apply);

  break_only_with_apply :
  assert property (@(posedge clk) disable iff (rst) commit_break |-> commit_apply);

  // A commit breaks exactly when it changes a break setting
  break_with_change :
  assert property (@(posedge clk) disable iff (rst)
      commit_apply |-> commit_break == (((active ^ $past(
      active
  )) & BREAK_FIELDS) != '0));

  apply_waits_for_recip :
  assert property (@(posedge clk) disable iff (rst) apply |-> !recip_busy);

  // The port copies follow their registers
  enable_copy_equal :
  assert property (@(posedge clk) disable iff (rst) enable_out == enable);

  log2n_copy_equal :
  assert property (@(posedge clk) disable iff (rst) log2n_out == log2n);

endmodule

bind bw_csr_regs bw_csr_commit_checker #(
    .WIDTH       (SHADOW_W),
    .BREAK_FIELDS(BREAK_FIELDS)
) u_commit_checker (
    .clk         (clk),
    .rst         (rst),
    .apply       (apply),
    .commit_apply(commit_apply),
    .commit_break(commit_break),
    .recip_busy  (recip_busy),
    .active      (active_reg),
    .enable      (enable_reg),
    .enable_out  (enable_out_reg),
    .log2n       (log2n_reg),
    .log2n_out   (log2n_out_reg)
);
