// Solver set write queue

module bw_null_write #(
    parameter DATA_W = 256
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              set_discard,
    input  wire              push,
    input  wire [       9:0] push_addr,
    input  wire [       3:0] push_saturated,
    input  wire [DATA_W-1:0] push_data,
    output wire              push_ready,
    output wire              pop,
    output wire [       3:0] count,
    input  wire [       1:0] set_bank_busy,
    input  wire              set_wr_bank,
    output wire              set_wr_valid,
    output wire [       9:0] set_wr_addr,
    output wire [DATA_W-1:0] set_wr_data,
    output wire [       3:0] event_saturated
);

  localparam WRITE_W = 10 + 4 + DATA_W;

  wire waiting;
  wire [WRITE_W-1:0] head;

  // Release a write only in a clock in which its bank is free
  wire allowed = !set_bank_busy[set_wr_bank];

  bw_fifo_flop #(
      .WIDTH(WRITE_W),
      .DEPTH(8)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst || set_discard),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data ({push_addr, push_saturated, push_data}),
      .m_valid(waiting),
      .m_ready(allowed),
      .m_data (head),
      .count  (count)
  );

  assign pop             = waiting && allowed;
  assign set_wr_valid    = pop;
  assign set_wr_addr     = head[WRITE_W-1-:10];
  assign set_wr_data     = head[DATA_W-1:0];
  assign event_saturated = pop ? head[WRITE_W-11-:4] : 4'd0;

endmodule
