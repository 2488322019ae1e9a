// RAM wrapper testbench

`timescale 1ns / 1ps

module tb_bw_ram_sp;

  parameter DEPTH = 256;
  parameter WIDTH = 32;
  parameter RANDOM_CYCLES = 20000;

  localparam ADDR_W = $clog2(DEPTH);

  logic              clk = 1'b0;
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] reference  [DEPTH];
  logic [ WIDTH-1:0] expected;

  always #1 clk = ~clk;

  bw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int index = 0; index < WIDTH; index += 32) begin
      word[index+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // One access, checked one clock later
  task automatic access (input logic enable, input logic write, input int address, input bit check);
    en    <= enable;
    we    <= write;
    addr  <= ADDR_W'(address);
    wdata <= random_word();
    @(posedge clk);
    if (enable) begin
      expected = reference[address];
      if (write) begin
        reference[address] = wdata;
      end
    end
    #0.1;
    if (check && rdata !== expected) begin
      $error("tb_bw_ram_sp: address %0d read %h, expected %h", address, rdata, expected);
    end
  endtask

  initial begin
    $display("tb_bw_ram_sp: DEPTH %0d, WIDTH %0d", DEPTH, WIDTH);
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(posedge clk);

    $display("tb_bw_ram_sp: write every word");
    for (int address = 0; address < DEPTH; address++) begin
      access (1'b1, 1'b1, address, 1'b0);
    end

    $display("tb_bw_ram_sp: read every word");
    for (int address = DEPTH - 1; address >= 0; address--) begin
      access (1'b1, 1'b0, address, 1'b1);
    end

    $display("tb_bw_ram_sp: random accesses");
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      access ($urandom_range(3) != 0, $urandom_range(1), $urandom_range(DEPTH - 1), 1'b1);
    end

    $display("tb_bw_ram_sp: done");
    $finish;
  end

endmodule
