// RAM wrapper checker

module bw_ram_sp_checker #(
    parameter DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  address_in_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH);

endmodule

bind bw_ram_sp bw_ram_sp_checker #(
    .DEPTH(DEPTH)
) u_ram_sp_checker (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
