// Carrier-offset tracker checker

`include "bw_defs.vh"

module bw_coherent_tracker_checker #(
    parameter PHASOR_LATENCY = 8
) (
    input logic        clk,
    input logic        rst,
    input logic        window_start,
    input logic [ 1:0] window_mode,
    input logic        window_break,
    input logic [ 9:0] window_shifts,
    input logic        window_locked_en,
    input logic [ 9:0] window_locked_shifts,
    input logic [ 9:0] shifts_1,
    input logic        sum_valid,
    input logic [15:0] phasor_cos,
    input logic [15:0] phasor_sin,
    input logic [31:0] phase,
    input logic [31:0] frequency,
    input logic        locked,
    input logic        event_unlock,
    input logic        cordic_done,
    input logic        apply_1_reg,
    input logic        locked_reg
);

  localparam CORDIC_CLOCKS = 43;

  // The phasor and the tracker state move only at their window start's
  // latency, apart from the reset values in the clock after a reset
  phasor_stable :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      window_start, PHASOR_LATENCY
  ) |-> $stable(
      {phasor_cos, phasor_sin, phase, frequency}
  ));

  // Sums come no faster than the CORDIC takes them
  logic sum_pending;

  always_ff @(posedge clk) begin
    if (rst) begin
      sum_pending <= 1'b0;
    end else if (sum_valid) begin
      sum_pending <= 1'b1;
    end else if (cordic_done) begin
      sum_pending <= 1'b0;
    end
  end

  sum_spacing :
  assert property (@(posedge clk) disable iff (rst) sum_valid |=> (!sum_valid) [* CORDIC_CLOCKS - 1]);

  // Every sum gives exactly one error, and none comes without a sum
  error_per_sum :
  assert property (@(posedge clk) disable iff (rst)
      sum_valid ##1 (!sum_valid) [* CORDIC_CLOCKS - 1] |=> cordic_done);

  error_from_sum :
  assert property (@(posedge clk) disable iff (rst) cordic_done |-> sum_pending);

  // Errors correct only tracking windows without a break
  apply_in_tracking :
  assert property (@(posedge clk) disable iff (rst)
      window_start && (window_mode != `BW_COH_MODE_TRACK || window_break) |=> !apply_1_reg);

  // A window start outside tracking unlocks without an event
  unlock_outside_tracking :
  assert property (@(posedge clk) disable iff (rst)
      window_start && window_mode != `BW_COH_MODE_TRACK |=> !locked_reg);

  unlock_event :
  assert property (@(posedge clk) disable iff (rst) event_unlock |-> $fell(locked));

  // The locked pair of shifts applies only while locked and enabled
  loop_shifts :
  assert property (@(posedge clk) disable iff (rst)
      window_start |=> shifts_1 == ($past(window_locked_en && locked_reg) ?
                                    $past(window_locked_shifts) : $past(window_shifts)));

  // Coverage
  locked_shifts_applied :
  cover property (@(posedge clk) disable iff (rst)
      window_start && window_mode == `BW_COH_MODE_TRACK && window_locked_en && locked_reg ##1
      apply_1_reg);

endmodule

bind bw_coherent_tracker bw_coherent_tracker_checker #(
    .PHASOR_LATENCY(PHASOR_LATENCY)
) u_tracker_checker (
    .clk         (clk),
    .rst         (rst),
    .window_start(window_start),
    .window_mode (window_mode),
    .window_break(window_break),
    .window_shifts({window_kp, window_ki}),
    .window_locked_en(window_locked_en),
    .window_locked_shifts({window_locked_kp, window_locked_ki}),
    .shifts_1({kp_1_reg, ki_1_reg}),
    .sum_valid   (sum_valid),
    .phasor_cos  (phasor_cos),
    .phasor_sin  (phasor_sin),
    .phase       (phase),
    .frequency   (frequency),
    .locked      (locked),
    .event_unlock(event_unlock),
    .cordic_done (cordic_done),
    .apply_1_reg (apply_1_reg),
    .locked_reg  (locked_reg)
);
