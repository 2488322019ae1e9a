// Detection checker

module bw_detect_checker (
    input logic       clk,
    input logic       rst,
    input logic       freeze,
    input logic       frozen_valid,
    input logic [1:0] close_state,
    input logic       done_valid,
    input logic       done_matches,
    input logic       done_complete,
    input logic       path_valid,
    input logic       emit_now,
    input logic       release_valid,
    input logic [7:0] release_pending
);

  localparam logic [1:0] CLOSE_IDLE = 2'd0;

  // A window freezes only after the previous one was taken
  freeze_into_free_buffer :
  assert property (@(posedge clk) disable iff (rst)
      freeze |-> !frozen_valid && close_state == CLOSE_IDLE);

  // Closing never has to refuse a complete window
  close_never_busy :
  assert property (@(posedge clk) disable iff (rst)
      done_valid && done_matches && done_complete |-> close_state == CLOSE_IDLE);

  // Records follow the walker by one clock
  record_from_walker :
  assert property (@(posedge clk) disable iff (rst) emit_now |=> path_valid);

  record_only_from_walker :
  assert property (@(posedge clk) disable iff (rst) !emit_now |=> !path_valid);

  no_record_in_reset :
  assert property (@(posedge clk) rst |-> !path_valid);

  // A pending release always leaves
  release_progress :
  assert property (@(posedge clk) disable iff (rst) release_pending != 8'd0 |=> release_valid);

  // Coverage
  back_to_back_emission :
  cover property (@(posedge clk) disable iff (rst) emit_now && freeze);

  records_of_several_slots :
  cover property (@(posedge clk) disable iff (rst) emit_now [* 2] ##1 !emit_now ##1 emit_now);

endmodule

bind bw_detect bw_detect_checker u_detect_checker (
    .clk            (clk),
    .rst            (rst),
    .freeze         (freeze5_reg),
    .frozen_valid   (frozen_valid_reg),
    .close_state    (close_state_reg),
    .done_valid     (done_last),
    .done_matches   (done_matches),
    .done_complete  (done_complete_reg[5]),
    .path_valid     (path_valid),
    .emit_now       (emit_now),
    .release_valid  (release_valid),
    .release_pending(release_pending_reg)
);
