// Phase detector checker

module bw_coherent_detector_checker (
    input logic        clk,
    input logic        rst,
    input logic        pd2_valid,
    input logic        pd2_sop,
    input logic        pd3_valid,
    input logic        pd3_pass,
    input logic        pd4_done,
    input logic        passed,
    input logic        pass,
    input logic [15:0] threshold,
    input logic        pd_valid
);

  // The threshold changes only in front of a window's first bin, so every
  // bin of a window meets the same one
  threshold_per_window :
  assert property (@(posedge clk) disable iff (rst) pd2_valid && !pd2_sop |-> $stable(threshold));

  // A threshold of zero lets every bin through, as before the gate
  zero_threshold_passes :
  assert property (@(posedge clk) disable iff (rst) pd2_valid && threshold == 16'd0 |-> pass);

  // A window sum leaves only when one of its bins passed
  sum_needs_pass :
  assert property (@(posedge clk) disable iff (rst) pd_valid |-> $past(pd4_done && passed));

  // Coverage
  bin_gated :
  cover property (@(posedge clk) disable iff (rst) pd3_valid && !pd3_pass);

  bin_passed_gate :
  cover property (@(posedge clk) disable iff (rst) pd3_valid && pd3_pass && threshold != 16'd0);

  window_without_pass :
  cover property (@(posedge clk) disable iff (rst) pd4_done && !passed);

endmodule

bind bw_coherent_detector bw_coherent_detector_checker u_detector_checker (
    .clk      (clk),
    .rst      (rst),
    .pd2_valid(pd2_valid_reg),
    .pd2_sop  (pd2_sop_reg),
    .pd3_valid(pd3_valid_reg),
    .pd3_pass (pd3_pass_reg),
    .pd4_done (pd4_done_reg),
    .passed   (passed_reg),
    .pass     (pass),
    .threshold(threshold_reg),
    .pd_valid (pd_valid_reg)
);
