// Coherent averaging checker

`include "bw_defs.vh"

module bw_coherent_checker (
    input logic         clk,
    input logic         rst,
    input logic         m_coh_valid,
    input logic         m_coh_ready,
    input logic         m_coh_first,
    input logic         m_coh_last,
    input logic [255:0] m_coh_data
);

  localparam int BEATS = 129;

  // Position of the next beat within its record
  int beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat <= 0;
    end else if (m_coh_valid && m_coh_ready) begin
      beat <= m_coh_last ? 0 : beat + 1;
    end
  end

  // A beat holds until it is taken
  coh_beat_holds :
  assert property (@(posedge clk) disable iff (rst)
      m_coh_valid && !m_coh_ready |=> m_coh_valid && $stable(
      m_coh_data
  ) && $stable(
      m_coh_first
  ) && $stable(
      m_coh_last
  ));

  no_coh_beat_in_reset :
  assert property (@(posedge clk) rst |-> !m_coh_valid);

  // A record is a header of type 4 and 128 body beats
  coh_first_is_header :
  assert property (@(posedge clk) disable iff (rst)
      m_coh_valid |-> m_coh_first == (beat == 0) &&
      (!m_coh_first || m_coh_data[3:0] == `BW_REC_TYPE_COH));

  coh_last_beat :
  assert property (@(posedge clk) disable iff (rst)
      m_coh_valid |-> m_coh_last == (beat == BEATS - 1));

  // Coverage
  coh_backpressure :
  cover property (@(posedge clk) disable iff (rst) m_coh_valid && !m_coh_ready);

  coh_record_to_record :
  cover property (@(posedge clk) disable iff (rst)
      m_coh_valid && m_coh_ready && m_coh_last ##[1:8] m_coh_valid && m_coh_first);

endmodule

bind bw_coherent bw_coherent_checker u_coherent_checker (
    .clk        (clk),
    .rst        (rst),
    .m_coh_valid(m_coh_valid),
    .m_coh_ready(m_coh_ready),
    .m_coh_first(m_coh_first),
    .m_coh_last (m_coh_last),
    .m_coh_data (m_coh_data)
);
