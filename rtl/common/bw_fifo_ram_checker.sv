// RAM FIFO checker

module bw_fifo_ram_checker #(
    parameter DEPTH     = 256,
    parameter PAIRS     = 128,
    parameter OUT_DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       half_valid,
    input logic                       pair_valid,
    input logic                       read_pending,
    input logic                       ram_read,
    input logic [$clog2(PAIRS+1)-1:0] stored,
    input logic [                3:0] out_count,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // Every entry is in exactly one place
  entries_accounted :
  assert property (@(posedge clk) disable iff (rst)
      32'(count) == 32'(half_valid) + 2 * (32'(pair_valid) + 32'(stored) + 32'(read_pending)) +
                    32'(out_count));

  ram_in_bounds :
  assert property (@(posedge clk) disable iff (rst) int'(stored) <= PAIRS);

  queue_in_bounds :
  assert property (@(posedge clk) disable iff (rst) int'(out_count) <= OUT_DEPTH);

  one_port_access :
  assert property (@(posedge clk) disable iff (rst) !(pair_valid && ram_read));

endmodule

bind bw_fifo_ram bw_fifo_ram_checker #(
    .DEPTH    (DEPTH),
    .PAIRS    (PAIRS),
    .OUT_DEPTH(OUT_DEPTH)
) u_fifo_ram_checker (
    .clk         (clk),
    .rst         (rst),
    .half_valid  (half_valid_reg),
    .pair_valid  (pair_valid_reg),
    .read_pending(read_pending_reg),
    .ram_read    (ram_read),
    .stored      (stored_reg),
    .out_count   (out_count_reg),
    .count       (count_reg)
);
