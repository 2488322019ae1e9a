// Solver events for the transaction model

module bw_tb_solver_monitor (
    input logic clk,
    input logic rst,
    input logic round_valid,
    input logic set_wr_valid,
    input logic set_discard,
    input logic set_done
);

  import "DPI-C" function void bw_note_solver(
    input longint cycle,
    input int kind
  );

  // Clocks counted as the testbench counts them
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst !== 1'b0) begin
      // Nothing leaves the solver in reset
    end else begin
      if (round_valid === 1'b1) bw_note_solver(cycle, 0);
      if (set_wr_valid === 1'b1) bw_note_solver(cycle, 1);
      if (set_discard === 1'b1) bw_note_solver(cycle, 2);
      if (set_done === 1'b1) bw_note_solver(cycle, 3);
    end
  end

endmodule

bind bw_null bw_tb_solver_monitor u_tb_solver_monitor (
    .clk         (clk),
    .rst         (rst),
    .round_valid (round_valid),
    .set_wr_valid(set_wr_valid),
    .set_discard (set_discard),
    .set_done    (set_done)
);
