// Covariance estimation checker

`include "bw_defs.vh"

module bw_cov_checker (
    input logic         clk,
    input logic         rst,
    input logic         m_cov_valid,
    input logic         m_cov_first,
    input logic         m_cov_last,
    input logic [  3:0] m_cov_type,
    input logic         add,
    input logic         add_complete,
    input logic         abort,
    input logic         round_end,
    input logic         complete_now,
    input logic         record_start,
    input logic         pending,
    input logic         round_pending,
    input logic [ 15:0] block_states,
    input logic [  3:0] open_count,
    input logic         round_valid,
    input logic         round_half,
    input logic         round_ready,
    input logic         round_dropped,
    input logic         build_half,
    input logic         est_rd_valid,
    input logic         est_rd_half,
    input logic         est_write,
    input logic         est_write_half,
    input logic         record_write,
    input logic         record_read,
    input logic [  3:0] engine_state,
    input logic         capture_done,
    input logic         bin_lost,
    input logic         judge,
    input logic         judge_lost,
    input logic         judge_fault,
    input logic         normalized_valid,
    input logic [127:0] normalized
);

  localparam int BEATS = `BW_COV_RECORD_BEATS;
  localparam logic [3:0] ENGINE_IDLE = 4'd0;
  localparam logic [3:0] ENGINE_WAIT = 4'd1;

  // Position of the next beat within its record
  int beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat <= 0;
    end else if (m_cov_valid) begin
      beat <= m_cov_last ? 0 : beat + 1;
    end
  end

  // A record is a header of type 5 and 34 body beats on consecutive clocks
  no_cov_beat_in_reset :
  assert property (@(posedge clk) rst |=> !m_cov_valid);

  cov_first_is_header :
  assert property (@(posedge clk) disable iff (rst)
      m_cov_valid |-> m_cov_first == (beat == 0) &&
      (!m_cov_first || m_cov_type == `BW_REC_TYPE_COV));

  cov_last_beat :
  assert property (@(posedge clk) disable iff (rst)
      m_cov_valid |-> m_cov_last == (beat == BEATS - 1));

  cov_no_gap_in_record :
  assert property (@(posedge clk) disable iff (rst) beat != 0 |-> m_cov_valid);

  // Every block state is empty, open or complete
  for (genvar band = 0; band < 8; band++) begin : g_band
    cov_block_state_known :
    assert property (@(posedge clk) disable iff (rst) block_states[2*band+:2] != 2'd3);
  end

  cov_open_count :
  assert property (@(posedge clk) disable iff (rst) open_count <= 4'd8);

  // An abort and a period's judgment never meet, so their order is fixed
  cov_abort_apart_from_add :
  assert property (@(posedge clk) disable iff (rst) !(abort && add));

  // The engine has finished the previous period before the next is judged,
  // and has scaled a block before its record starts
  cov_engine_idle_at_add :
  assert property (@(posedge clk) disable iff (rst) add |-> engine_state == ENGINE_IDLE);

  cov_engine_idle_at_record :
  assert property (@(posedge clk) disable iff (rst) record_start |-> engine_state == ENGINE_IDLE);

  // Sums are captured only while the engine does not drain them
  cov_capture_while_free :
  assert property (@(posedge clk) disable iff (rst)
      capture_done |-> engine_state == ENGINE_IDLE || engine_state == ENGINE_WAIT);

  // One completion at a time, so records never overlap
  cov_one_completion :
  assert property (@(posedge clk) disable iff (rst) add_complete |-> !pending || complete_now);

  cov_record_after_record :
  assert property (@(posedge clk) disable iff (rst) record_start |-> beat == 0);

  // The record buffer is never written while a record reads it
  cov_record_buffer_apart :
  assert property (@(posedge clk) disable iff (rst) !(record_write && record_read));

  // The half that was handed over last is never written until the next
  // handover, so the round being built never overwrites the round being
  // solved, and the solver reads only that half
  logic handed_valid;
  logic handed_half;

  always_ff @(posedge clk) begin
    if (rst) begin
      handed_valid <= 1'b0;
      handed_half  <= 1'b0;
    end else if (round_valid) begin
      handed_valid <= 1'b1;
      handed_half  <= round_half;
    end
  end

  cov_no_write_to_handed_half :
  assert property (@(posedge clk) disable iff (rst)
      est_write && handed_valid |-> est_write_half != handed_half);

  cov_solver_reads_handed_half :
  assert property (@(posedge clk) disable iff (rst)
      est_rd_valid |-> (round_valid && est_rd_half == round_half) ||
      (handed_valid && est_rd_half == handed_half));

  cov_build_half_apart :
  assert property (@(posedge clk) disable iff (rst) handed_valid |-> build_half != handed_half);

  // A round is handed over only to a ready solver, and dropped otherwise
  cov_handover_when_ready :
  assert property (@(posedge clk) disable iff (rst) round_valid |-> round_ready && !round_dropped);

  cov_drop_when_busy :
  assert property (@(posedge clk) disable iff (rst) round_dropped |-> !round_ready);

  // No block of the next round is judged before the last one is handed over
  // or dropped, so its half is chosen after the decision
  cov_add_after_round_decision :
  assert property (@(posedge clk) disable iff (rst) add |-> !pending || !round_pending);

  cov_handover_with_round_end :
  assert property (@(posedge clk) disable iff (rst) round_end |-> add_complete);

  // The bin queue only overflows after a cut period, and the period after
  // a cut is opened by a slip, so a bin is never lost in a clean period
  cov_no_loss_in_clean_period :
  assert property (@(posedge clk) disable iff (rst) judge && judge_lost |-> judge_fault);

  // Every scaled value lies within -2^30 to 2^30
  for (genvar part = 0; part < 4; part++) begin : g_part
    cov_value_in_range :
    assert property (@(posedge clk) disable iff (rst) normalized_valid |-> $signed(
        normalized[part*32+:32]
    ) <= (32'sd1 <<< 30) && $signed(
        normalized[part*32+:32]
    ) >= -(32'sd1 <<< 30));
  end

  // Coverage
  cov_round_handed_over :
  cover property (@(posedge clk) disable iff (rst) round_valid);

  cov_abort_with_open_block :
  cover property (@(posedge clk) disable iff (rst) abort && open_count != 4'd0);

  cov_solver_meets_record :
  cover property (@(posedge clk) disable iff (rst) est_rd_valid && m_cov_valid);

  cov_solver_meets_write :
  cover property (@(posedge clk) disable iff (rst) est_rd_valid && est_write);

  cov_bin_lost :
  cover property (@(posedge clk) disable iff (rst) bin_lost);

  cov_round_dropped :
  cover property (@(posedge clk) disable iff (rst) round_dropped);

endmodule

bind bw_cov bw_cov_checker u_cov_checker (
    .clk(clk),
    .rst(rst),
    .m_cov_valid(m_cov_valid),
    .m_cov_first(m_cov_first),
    .m_cov_last(m_cov_last),
    .m_cov_type(m_cov_data[3:0]),
    .add(add),
    .add_complete(add_complete),
    .abort(abort_reg),
    .round_end(round_end),
    .complete_now(complete_now),
    .record_start(record_start),
    .pending(pending_reg),
    .round_pending(pending_round_reg),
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
    .round_valid(round_valid),
    .round_half(round_half),
    .round_ready(round_ready),
    .round_dropped(round_dropped),
    .build_half(build_half_reg),
    .est_rd_valid(est_rd_valid),
    .est_rd_half(est_rd_half),
    .est_write(est_write),
    .est_write_half(est_write_half),
    .record_write(record_write),
    .record_read(record_read),
    .engine_state(u_block.state_reg),
    .capture_done(capture_done),
    .bin_lost(bin_lost),
    .judge(end_reg),
    .judge_lost(end_lost),
    .judge_fault(table_element_fault[end_tag_reg]),
    .normalized_valid(u_block.gather),
    .normalized(u_block.shifted_reg)
);
