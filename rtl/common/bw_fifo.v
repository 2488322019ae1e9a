// Synchronous FIFO

module bw_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam REG_MAX_BITS = 4096;

  generate
    if (DEPTH * WIDTH > REG_MAX_BITS) begin : g_ram
      bw_fifo_ram #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_fifo (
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
    end else begin : g_flop
      bw_fifo_flop #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_fifo (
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
    end
  endgenerate

endmodule
