// Reciprocal divider checker

module bw_zc_recip_checker (
    input logic        clk,
    input logic        rst,
    input logic        start,
    input logic        busy,
    input logic [31:0] recip
);

  localparam STEPS = 26;

  // Nothing runs in reset
  idle_after_reset :
  assert property (@(posedge clk) rst |=> !busy && recip == 32'd0);

  // A division takes exactly its steps unless restarted
  stays_busy :
  assert property (@(posedge clk) disable iff (rst) start |=> busy [* STEPS]);

  busy_for_steps :
  assert property (@(posedge clk) disable iff (rst) start ##1 (!start) [* STEPS] |=> !busy);

  // The result moves only when a division ends
  result_only_at_end :
  assert property (@(posedge clk) disable iff (rst) !$stable(recip) |-> $fell(busy));

  result_fits :
  assert property (@(posedge clk) disable iff (rst) recip[31:26] == 6'd0);

endmodule

bind bw_zc_recip bw_zc_recip_checker u_bw_zc_recip_checker (
    .clk  (clk),
    .rst  (rst),
    .start(start),
    .busy (busy),
    .recip(recip)
);
