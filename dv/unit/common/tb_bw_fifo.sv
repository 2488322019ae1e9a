// FIFO testbench

`timescale 1ns / 1ps

module tb_bw_fifo;

  parameter WIDTH = 32;
  parameter DEPTH = 16;
  parameter RANDOM_CYCLES = 4000;

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam WATCHDOG_CYCLES = 20 * RANDOM_CYCLES + 100 * DEPTH;

  logic               clk = 1'b0;
  logic               rst;
  logic               s_valid;
  logic               s_ready;
  logic [  WIDTH-1:0] s_data;
  logic               m_valid;
  logic               m_ready;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] expected      [$];
  int                 valid_percent;
  int                 ready_percent;
  int                 cycle;
  int                 transfers;
  int                 stalls;
  bit                 measure;

  always #1 clk = ~clk;

  bw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int index = 0; index < WIDTH; index += 32) begin
      word[index+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // Check every transfer against the reference queue
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_bw_fifo: watchdog after %0d cycles", cycle);
    end
    if (!rst) begin
      if (count != expected.size()) begin
        $error("tb_bw_fifo: count %0d, expected %0d", count, expected.size());
      end
      if (m_valid && m_ready) begin
        if (expected.size() == 0) begin
          $error("tb_bw_fifo: output from an empty FIFO");
        end else if (m_data !== expected[0]) begin
          $error("tb_bw_fifo: data %h, expected %h", m_data, expected[0]);
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
        end
      end
      if (s_valid && s_ready) begin
        expected.push_back(s_data);
      end
      if (measure) begin
        transfers <= transfers + 1;
        if (!(s_valid && s_ready && m_valid && m_ready)) begin
          stalls <= stalls + 1;
        end
      end
    end
  end

  // Drive both sides, holding an offer until it is taken
  always @(posedge clk) begin
    if (!(s_valid && !s_ready)) begin
      s_valid <= ($urandom_range(99) < valid_percent);
      s_data  <= random_word();
    end
    m_ready <= ($urandom_range(99) < ready_percent);
  end

  task automatic run(input int cycles, input int valid_chance, input int ready_chance);
    valid_percent = valid_chance;
    ready_percent = ready_chance;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    expected.delete();
    rst <= 1'b0;
  endtask

  initial begin
    cycle     = 0;
    transfers = 0;
    stalls    = 0;
    measure   = 1'b0;
    s_valid   = 1'b0;
    m_ready   = 1'b0;
    s_data    = '0;
    $display("tb_bw_fifo: WIDTH %0d, DEPTH %0d", WIDTH, DEPTH);

    // Reset from any state
    valid_percent = 0;
    ready_percent = 0;
    apply_reset(4);

    $display("tb_bw_fifo: random traffic");
    run(RANDOM_CYCLES, 50, 50);
    run(RANDOM_CYCLES, 90, 30);
    run(RANDOM_CYCLES, 30, 90);

    $display("tb_bw_fifo: fill, then full rate on both sides");
    run(2 * DEPTH + 20, 100, 0);
    if (count != DEPTH || s_ready) begin
      $error("tb_bw_fifo: not full after filling, count %0d", count);
    end
    run(16, 100, 100);
    measure = 1'b1;
    run(4 * DEPTH + 64, 100, 100);
    measure = 1'b0;
    if (stalls != 0) begin
      $error("tb_bw_fifo: %0d stalls in %0d cycles at full rate", stalls, transfers);
    end

    $display("tb_bw_fifo: reset in mid-traffic");
    run(DEPTH / 2 + 3, 100, 20);
    apply_reset(3);
    run(RANDOM_CYCLES, 70, 70);

    $display("tb_bw_fifo: drain");
    run(2 * DEPTH + 40, 0, 100);
    if (count != 0 || m_valid || expected.size() != 0) begin
      $error("tb_bw_fifo: not empty after draining, count %0d", count);
    end

    $display("tb_bw_fifo: done after %0d cycles", cycle);
    $finish;
  end

endmodule
