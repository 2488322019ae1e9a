// PDAP checker

module bw_pdap_checker (
    input logic         clk,
    input logic         rst,
    input logic         m_drain_valid,
    input logic         m_drain_ready,
    input logic         m_drain_first,
    input logic         m_drain_last,
    input logic [255:0] m_drain_data,
    input logic         queue_push,
    input logic         queue_ready,
    input logic         adding,
    input logic         bank_busy,
    input logic         bank_drain,
    input logic         clear_all,
    input logic         draining,
    input logic         class_valid,
    input logic         class_paused,
    input logic         done_valid,
    input logic [  2:0] done_tag,
    input logic         done_complete,
    input logic         release_valid,
    input logic [  2:0] release_tag
);

  // Drain handshake: a beat holds until it is taken
  drain_beat_holds :
  assert property (@(posedge clk) disable iff (rst)
      m_drain_valid && !m_drain_ready |=> m_drain_valid && $stable(
      m_drain_data
  ) && $stable(
      m_drain_first
  ) && $stable(
      m_drain_last
  ));

  no_drain_beat_in_reset :
  assert property (@(posedge clk) rst |-> !m_drain_valid);

  // The output queue is never pushed when full
  queue_has_room :
  assert property (@(posedge clk) disable iff (rst) queue_push |-> queue_ready);

  // The banks are never read for the drain or cleared while a window writes
  drain_after_writes :
  assert property (@(posedge clk) disable iff (rst) bank_drain |-> !adding && !bank_busy);

  clear_after_writes :
  assert property (@(posedge clk) disable iff (rst) clear_all |-> !adding && !bank_busy);

  // Beats come only while draining
  beats_while_draining :
  assert property (@(posedge clk) disable iff (rst) m_drain_valid |-> draining);

  // Every done event releases its period in the next clock
  release_follows_done :
  assert property (@(posedge clk) disable iff (rst)
      done_valid |=> release_valid && release_tag == $past(
      done_tag
  ));

  // Coverage
  incomplete_window :
  cover property (@(posedge clk) disable iff (rst) done_valid && !done_complete);

  drain_under_backpressure :
  cover property (@(posedge clk) disable iff (rst) m_drain_valid && !m_drain_ready);

  record_to_record :
  cover property (@(posedge clk) disable iff (rst)
      m_drain_valid && m_drain_ready && m_drain_last ##1 m_drain_valid && m_drain_first);

  paused_period :
  cover property (@(posedge clk) disable iff (rst) class_valid && class_paused);

endmodule

bind bw_pdap bw_pdap_checker u_pdap_checker (
    .clk          (clk),
    .rst          (rst),
    .m_drain_valid(m_drain_valid),
    .m_drain_ready(m_drain_ready),
    .m_drain_first(m_drain_first),
    .m_drain_last (m_drain_last),
    .m_drain_data (m_drain_data),
    .queue_push   (issued1_reg),
    .queue_ready  (fifo_ready),
    .adding       (adding),
    .bank_busy    (|bank_busy),
    .bank_drain   (|drain_en),
    .clear_all    (clear_all_reg),
    .draining     (draining),
    .class_valid  (class_valid),
    .class_paused (class_paused),
    .done_valid   (s_done_valid),
    .done_tag     (s_done_tag),
    .done_complete(s_done_complete),
    .release_valid(release_valid),
    .release_tag  (release_tag)
);
