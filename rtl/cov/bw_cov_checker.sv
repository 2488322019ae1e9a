// Covariance estimation checker

`include "bw_defs.vh"

module bw_cov_checker (
    input logic         clk,
    input logic         rst,
    input logic         m_cov_valid,
    input logic         m_cov_ready,
    input logic         m_cov_first,
    input logic         m_cov_last,
    input logic [255:0] m_cov_data,
    input logic         add,
    input logic         add_complete,
    input logic         abort,
    input logic         round_end,
    input logic         other_held,
    input logic         complete_now,
    input logic         pending,
    input logic [ 15:0] block_states,
    input logic [  3:0] open_count,
    input logic         owner_valid,
    input logic         owner_slot,
    input logic         round_valid,
    input logic         round_ready,
    input logic         round_release,
    input logic         est_read,
    input logic         est_slot,
    input logic         est_write,
    input logic         est_write_slot,
    input logic [  2:0] engine_state,
    input logic         capture_done,
    input logic [  1:0] record_state,
    input logic         bin_lost,
    input logic         normalized_valid,
    input logic [127:0] normalized
);

  localparam int BEATS = `BW_COV_RECORD_BEATS;
  localparam logic [2:0] ENGINE_IDLE = 3'd0;
  localparam logic [2:0] ENGINE_WAIT = 3'd1;

  // Position of the next beat within its record
  int beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat <= 0;
    end else if (m_cov_valid && m_cov_ready) begin
      beat <= m_cov_last ? 0 : beat + 1;
    end
  end

  // A beat holds until it is taken
  cov_beat_holds :
  assert property (@(posedge clk) disable iff (rst)
      m_cov_valid && !m_cov_ready |=> m_cov_valid && $stable(
      m_cov_data
  ) && $stable(
      m_cov_first
  ) && $stable(
      m_cov_last
  ));

  no_cov_beat_in_reset :
  assert property (@(posedge clk) rst |=> !m_cov_valid);

  // A record is a header of type 5 and 34 body beats
  cov_first_is_header :
  assert property (@(posedge clk) disable iff (rst)
      m_cov_valid |-> m_cov_first == (beat == 0) &&
      (!m_cov_first || m_cov_data[3:0] == `BW_REC_TYPE_COV));

  cov_last_beat :
  assert property (@(posedge clk) disable iff (rst)
      m_cov_valid |-> m_cov_last == (beat == BEATS - 1));

  // Every block state is empty, open or complete
  for (genvar band = 0; band < 8; band++) begin : g_band
    cov_block_state_known :
    assert property (@(posedge clk) disable iff (rst) block_states[2*band+:2] != 2'd3);
  end

  // An abort and a period's judgment never meet, so their order is fixed
  cov_abort_apart_from_add :
  assert property (@(posedge clk) disable iff (rst) !(abort && add));

  // The engine has finished the previous period before the next is judged,
  // and has normalized a block before it completes
  cov_engine_idle_at_add :
  assert property (@(posedge clk) disable iff (rst) add |-> engine_state == ENGINE_IDLE);

  cov_engine_idle_at_completion :
  assert property (@(posedge clk) disable iff (rst) complete_now |-> engine_state == ENGINE_IDLE);

  // Sums are captured only while the engine does not drain them
  cov_capture_while_free :
  assert property (@(posedge clk) disable iff (rst)
      capture_done |-> engine_state == ENGINE_IDLE || engine_state == ENGINE_WAIT);

  // One completion at a time, and one record at a time
  cov_one_completion :
  assert property (@(posedge clk) disable iff (rst) add_complete |-> !pending || complete_now);

  cov_record_source_free :
  assert property (@(posedge clk) disable iff (rst) complete_now |-> record_state == 2'd0);

  // A round never ends while the solver holds the other slot
  cov_round_slot_free :
  assert property (@(posedge clk) disable iff (rst) round_end |-> !other_held);

  // Nothing writes the slot that the solver reads, and the solver reads
  // only the slot that it holds
  cov_no_write_to_held_slot :
  assert property (@(posedge clk) disable iff (rst)
      est_write |-> !(owner_valid && owner_slot == est_write_slot));

  cov_solver_reads_held_slot :
  assert property (@(posedge clk) disable iff (rst)
      est_read |-> owner_valid && est_slot == owner_slot);

  cov_handover_is_pulse :
  assert property (@(posedge clk) disable iff (rst) round_valid |=> !round_valid);

  cov_release_only_when_held :
  assert property (@(posedge clk) disable iff (rst) round_release |-> owner_valid);

  // Every normalized value lies within -2^30 to 2^30
  for (genvar part = 0; part < 4; part++) begin : g_part
    cov_value_in_range :
    assert property (@(posedge clk) disable iff (rst) normalized_valid |-> $signed(
        normalized[part*32+:32]
    ) <= (32'sd1 <<< 30) && $signed(
        normalized[part*32+:32]
    ) >= -(32'sd1 <<< 30));
  end

  cov_open_count :
  assert property (@(posedge clk) disable iff (rst) open_count <= 4'd8);

  // Coverage
  cov_record_backpressure :
  cover property (@(posedge clk) disable iff (rst) m_cov_valid && !m_cov_ready);

  cov_round_taken :
  cover property (@(posedge clk) disable iff (rst) round_valid && round_ready);

  cov_round_refused :
  cover property (@(posedge clk) disable iff (rst) round_valid && !round_ready);

  cov_abort_with_open_block :
  cover property (@(posedge clk) disable iff (rst) abort && open_count != 4'd0);

  cov_solver_meets_record :
  cover property (@(posedge clk) disable iff (rst) est_read && record_state != 2'd0);

  cov_bin_lost :
  cover property (@(posedge clk) disable iff (rst) bin_lost);

endmodule

bind bw_cov bw_cov_checker u_cov_checker (
    .clk(clk),
    .rst(rst),
    .m_cov_valid(m_cov_valid),
    .m_cov_ready(m_cov_ready),
    .m_cov_first(m_cov_first),
    .m_cov_last(m_cov_last),
    .m_cov_data(m_cov_data),
    .add(add),
    .add_complete(add_complete),
    .abort(abort_reg),
    .round_end(round_end),
    .other_held(other_held),
    .complete_now(complete_now),
    .pending(pending_reg),
    .block_states({
      block_state_reg[7],
      block_state_reg[6],
      block_state_reg[5],
      block_state_reg[4],
      block_state_reg[3],
      block_state_reg[2],
      block_state_reg[1],
      block_state_reg[0]
    }),
    .open_count(open_now),
    .owner_valid(owner_valid_reg),
    .owner_slot(owner_slot_reg),
    .round_valid(round_valid),
    .round_ready(round_ready),
    .round_release(round_release),
    .est_read(est_read),
    .est_slot(est_slot),
    .est_write(est_write),
    .est_write_slot(est_write_slot),
    .engine_state(u_block.state_reg),
    .capture_done(capture_done),
    .record_state(u_record.state_reg),
    .bin_lost(bin_lost),
    .normalized_valid(u_block.gather),
    .normalized(u_block.shifted_reg)
);
