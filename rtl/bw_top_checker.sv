// Top-level checker of the covariance handshakes

`include "bw_defs.vh"

module bw_top_checker (
    input logic clk,
    input logic rst,
    input logic round_valid,
    input logic null_solving,
    input logic cov_valid,
    input logic cov_first,
    input logic cov_last,
    input logic set_done,
    input logic set_waiting,
    input logic set_discard
);

  localparam int BEATS = `BW_COV_RECORD_BEATS;

  // Count the beats of the covariance record in flight
  int beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat <= 0;
    end else if (cov_valid) begin
      beat <= cov_last ? 0 : beat + 1;
    end
  end

  // A round is handed over only to an idle solver
  round_to_idle_solver :
  assert property (@(posedge clk) disable iff (rst) round_valid |-> !null_solving);

  // A set completes only when none waits, and never with a discard
  done_without_waiting :
  assert property (@(posedge clk) disable iff (rst) set_done |-> !set_waiting);

  done_not_discarded :
  assert property (@(posedge clk) disable iff (rst) set_done |-> !set_discard);

  // A covariance record is 35 beats on consecutive clocks, first to last
  record_starts_first :
  assert property (@(posedge clk) disable iff (rst) cov_valid && beat == 0 |-> cov_first);

  record_first_once :
  assert property (@(posedge clk) disable iff (rst) cov_valid && beat != 0 |-> !cov_first);

  record_beats_consecutive :
  assert property (@(posedge clk) disable iff (rst) cov_valid && !cov_last |=> cov_valid);

  record_ends_last :
  assert property (@(posedge clk) disable iff (rst) cov_valid |-> cov_last == (beat == BEATS - 1));

  // Coverage
  round_handed_over :
  cover property (@(posedge clk) disable iff (rst) round_valid);

  record_sent :
  cover property (@(posedge clk) disable iff (rst) cov_valid && cov_last);

endmodule

bind bw_top bw_top_checker u_top_checker (
    .clk         (clk),
    .rst         (rst_null),
    .round_valid (round_valid),
    .null_solving(null_solving),
    .cov_valid   (cov_valid),
    .cov_first   (cov_first),
    .cov_last    (cov_last),
    .set_done    (set_done),
    .set_waiting (set_waiting),
    .set_discard (set_discard)
);
