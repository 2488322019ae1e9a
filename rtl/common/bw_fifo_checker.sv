// FIFO checker

module bw_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Nothing moves in reset
  reset_closes_ports :
  assert property (@(posedge clk) rst |=> !s_ready && !m_valid);

  // Occupancy bounds
  no_overflow :
  assert property (@(posedge clk) disable iff (rst) count <= FULL);

  full_refuses_push :
  assert property (@(posedge clk) disable iff (rst) (count == FULL) |-> !s_ready);

  empty_offers_nothing :
  assert property (@(posedge clk) disable iff (rst) (count == '0) |-> !m_valid);

  count_follows_transfers :
  assert property (@(posedge clk) disable iff (rst) ##1 count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // Handshake stability
  output_holds :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  input_holds :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));

  // Coverage
  reaches_full :
  cover property (@(posedge clk) disable iff (rst) count == FULL);

  full_rate_both_sides :
  cover property (@(posedge clk) disable iff (rst) push && pop [* 8]);

endmodule

bind bw_fifo bw_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
