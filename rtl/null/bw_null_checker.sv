// Nulling solver checker

module bw_null_checker (
    input logic       clk,
    input logic       rst,
    input logic       cfg_null,
    input logic       round_valid,
    input logic       round_ready,
    input logic       est_rd_valid,
    input logic       null_cb_valid,
    input logic       null_cb_ready,
    input logic       null_cb_rvalid,
    input logic       null_cb_bank,
    input logic [9:0] null_cb_addr,
    input logic       set_wr_valid,
    input logic       set_wr_bank,
    input logic [5:0] set_wr_direction,
    input logic [3:0] event_saturated,
    input logic [3:0] event_clamped,
    input logic [9:0] event_nonpositive,
    input logic [1:0] set_bank_busy,
    input logic       set_applied_valid,
    input logic       set_applied_bank,
    input logic       set_waiting,
    input logic       set_discard,
    input logic       set_done,
    input logic       set_done_bank,
    input logic       status_solving,
    input logic       write_push,
    input logic       write_ready,
    input logic [3:0] write_count,
    input logic       round_clear,
    input logic       trace_valid,
    input logic       exponent_valid,
    input logic       entry_valid,
    input logic       load_valid,
    input logic [3:0] entry_row,
    input logic [3:0] entry_col
);

  localparam int unsigned SOLVE_CLOCKS = 7000;

  // Clocks since the handover of the round being solved
  int unsigned clocks;
  logic [5:0] last_direction;
  logic wrote;

  always_ff @(posedge clk) begin
    if (rst || (round_valid && cfg_null && !status_solving && !set_waiting)) begin
      clocks <= 1;
      wrote  <= 1'b0;
    end else begin
      clocks <= clocks + 1;
      if (set_wr_valid) begin
        last_direction <= set_wr_direction;
        wrote          <= 1'b1;
      end
    end
  end

  // Nothing leaves the unit in the clock after a reset clock. The first clock
  // is skipped, because $past has no sampled value before it.
  quiet_after_reset :
  assert property (@(posedge clk) ##1 $past(
      rst
  ) |-> !est_rd_valid && !null_cb_valid && !set_wr_valid && !set_done && !status_solving);

  // A codebook read is held until it is taken, and none is made in a discard clock
  codebook_read_held :
  assert property (@(posedge clk) disable iff (rst)
      null_cb_valid && !null_cb_ready |=> set_discard ||
      (null_cb_valid && $stable(
      null_cb_addr
  ) && $stable(
      null_cb_bank
  )));

  // Reads accepted in or just before a reset get no data
  codebook_data_after_accept :
  assert property (@(posedge clk) disable iff (rst) null_cb_rvalid == ($past(
      null_cb_valid && null_cb_ready, 3
  ) && !$past(
      rst, 1
  ) && !$past(
      rst, 2
  ) && !$past(
      rst, 3
  )));

  no_codebook_read_on_discard :
  assert property (@(posedge clk) disable iff (rst) set_discard |-> !null_cb_valid);

  // Reads and writes belong to a solve
  reads_while_solving :
  assert property (@(posedge clk) disable iff (rst)
      est_rd_valid || null_cb_valid |-> status_solving);

  writes_while_solving :
  assert property (@(posedge clk) disable iff (rst) set_wr_valid |-> status_solving);

  // A solve starts only from an accepted handover
  solve_starts_on_handover :
  assert property (@(posedge clk) disable iff (rst) !status_solving ##1 status_solving |-> $past(
      round_valid && cfg_null && !set_waiting
  ));

  solve_ends_on_done_or_discard :
  assert property (@(posedge clk) disable iff (rst)
      status_solving ##1 !status_solving |-> set_done || set_discard || $past(
      set_discard
  ));

  // The set is reported no earlier than the fixed solve time, after its writes
  done_after_solve_time :
  assert property (@(posedge clk) disable iff (rst) set_done |-> clocks >= SOLVE_CLOCKS);

  done_with_queue_empty :
  assert property (@(posedge clk) disable iff (rst) set_done |-> write_count == 4'd0);

  done_after_last_write :
  assert property (@(posedge clk) disable iff (rst)
      set_done |-> wrote && last_direction == 6'd63 && !set_wr_valid);

  // A round is offered only to an idle solver with nulling on and no set
  // complete, and a round handed over while offered is solved
  ready_after_reset :
  assert property (@(posedge clk) rst |=> !round_ready);

  ready_when_idle :
  assert property (@(posedge clk) disable iff (rst)
      round_ready |-> !status_solving && !set_done && $past(
      cfg_null && !set_waiting
  ));

  ready_round_solved :
  assert property (@(posedge clk) disable iff (rst)
      round_valid && round_ready && cfg_null && !set_waiting |=> status_solving);

  ready_offered_when_free :
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst && cfg_null && !set_waiting && !set_done && !set_discard && !status_solving
  ) && !status_solving |-> round_ready);

  // Clamp and nonpositive counts go with a completed set
  events_with_done :
  assert property (@(posedge clk) disable iff (rst)
      !set_done |-> event_clamped == 4'd0 && event_nonpositive == 10'd0);

  clamped_at_most_eight :
  assert property (@(posedge clk) disable iff (rst) event_clamped <= 4'd8);

  nonpositive_bound :
  assert property (@(posedge clk) disable iff (rst) event_nonpositive <= 10'd512);

  // Set bank ownership
  write_bank_not_busy :
  assert property (@(posedge clk) disable iff (rst) set_wr_valid |-> !set_bank_busy[set_wr_bank]);

  write_bank_not_applied :
  assert property (@(posedge clk) disable iff (rst)
      set_wr_valid && set_applied_valid |-> set_wr_bank != set_applied_bank);

  write_bank_stable :
  assert property (@(posedge clk) disable iff (rst) set_wr_valid ##1 set_wr_valid |-> $stable(
      set_wr_bank
  ));

  done_names_written_bank :
  assert property (@(posedge clk) disable iff (rst) set_done |-> set_done_bank == set_wr_bank);

  // Counts go with the writes, and the write queue never overflows
  saturation_with_write :
  assert property (@(posedge clk) disable iff (rst) !set_wr_valid |-> event_saturated == 4'd0);

  saturation_at_most_eight :
  assert property (@(posedge clk) disable iff (rst) event_saturated <= 4'd8);

  write_queue_room :
  assert property (@(posedge clk) disable iff (rst) write_push |-> write_ready);

  write_queue_bound :
  assert property (@(posedge clk) disable iff (rst) write_count <= 4'd8);

  // Trace of the diagonal reads only, closed from its exponent until the
  // next handover clears it
  logic exponent_taken;

  always_ff @(posedge clk) begin
    if (rst || round_clear) begin
      exponent_taken <= 1'b0;
    end else if (exponent_valid) begin
      exponent_taken <= 1'b1;
    end
  end

  trace_on_diagonal :
  assert property (@(posedge clk) disable iff (rst) trace_valid |-> entry_row == entry_col);

  trace_closed_after_exponent :
  assert property (@(posedge clk) disable iff (rst) exponent_taken |-> !trace_valid);

  // Diagonal load three clocks after the read data of the last entry (15, 15)
  load_after_last_entry :
  assert property (@(posedge clk) disable iff (rst) load_valid |-> $past(
      entry_valid && entry_row == 4'd15 && entry_col == 4'd15, 3
  ));

  // Coverage
  write_held_by_busy :
  cover property (@(posedge clk) disable iff (rst)
      status_solving && set_bank_busy[set_wr_bank] ##1 set_wr_valid);

  codebook_read_waits :
  cover property (@(posedge clk) disable iff (rst) null_cb_valid && !null_cb_ready);

  discard_in_solve :
  cover property (@(posedge clk) disable iff (rst) status_solving && set_discard);

  set_reported :
  cover property (@(posedge clk) disable iff (rst) set_done);

endmodule

bind bw_null bw_null_checker u_null_checker (
    .clk              (clk),
    .rst              (rst),
    .cfg_null         (cfg_null),
    .round_valid      (round_valid),
    .round_ready      (round_ready),
    .est_rd_valid     (est_rd_valid),
    .null_cb_valid    (null_cb_valid),
    .null_cb_ready    (null_cb_ready),
    .null_cb_rvalid   (null_cb_rvalid),
    .null_cb_bank     (null_cb_bank),
    .null_cb_addr     (null_cb_addr),
    .set_wr_valid     (set_wr_valid),
    .set_wr_bank      (set_wr_bank),
    .set_wr_direction (set_wr_addr[9:4]),
    .event_saturated  (event_saturated),
    .event_clamped    (event_clamped),
    .event_nonpositive(event_nonpositive),
    .set_bank_busy    (set_bank_busy),
    .set_applied_valid(set_applied_valid),
    .set_applied_bank (set_applied_bank),
    .set_waiting      (set_waiting),
    .set_discard      (set_discard),
    .set_done         (set_done),
    .set_done_bank    (set_done_bank),
    .status_solving   (status_solving),
    .write_push       (write_push),
    .write_ready      (write_ready),
    .write_count      (write_count),
    .round_clear      (round_clear),
    .trace_valid      (trace_valid),
    .exponent_valid   (exponent_valid),
    .entry_valid      (entry_valid),
    .load_valid       (load_valid),
    .entry_row        (entry_row),
    .entry_col        (entry_col)
);
