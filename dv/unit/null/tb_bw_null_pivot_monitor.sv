// Pivot activity of the solver engines

package tb_bw_null_pivot_pkg;
  // Engines with a reciprocal square root started and not yet done
  int pending;
  // Clocks in which any engine started one, and failed results
  int start_clocks;
  int failures;
  longint last_start;
  // Clocks from a start to its result, as last seen
  int latency;
endpackage

module tb_bw_null_pivot_monitor (
    input logic clk,
    input logic rst,
    input logic start_rsqrt,
    input logic done,
    input logic fail
);
  import tb_bw_null_pivot_pkg::*;

  longint clock = 0;
  bit waiting = 1'b0;
  longint started;

  always @(posedge clk) begin
    clock <= clock + 1;
    if (rst) begin
      if (waiting) pending--;
      waiting = 1'b0;
    end else begin
      // Count a result before a start in the same clock
      if (done && waiting) begin
        waiting = 1'b0;
        pending--;
        latency = int'(clock - started);
        if (fail) failures++;
      end
      if (start_rsqrt) begin
        if (last_start != clock) start_clocks++;
        last_start = clock;
        started = clock;
        if (!waiting) pending++;
        waiting = 1'b1;
      end
    end
  end
endmodule

bind bw_null_pivot tb_bw_null_pivot_monitor u_pivot_monitor (
    .clk        (clk),
    .rst        (rst),
    .start_rsqrt(start_rsqrt),
    .done       (done),
    .fail       (fail)
);
