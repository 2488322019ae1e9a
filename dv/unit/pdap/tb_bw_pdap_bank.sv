// PDAP bank testbench

`timescale 1ns / 1ps

module tb_bw_pdap_bank;

  parameter DIRS = 2;
  parameter WINDOW_BINS = 4;
  parameter WORD_BINS = 2;
  parameter POWER_W = 4;
  parameter SEED = 1;
  parameter WINDOWS = 4000;

  localparam INDEX_W = $clog2(WINDOW_BINS);
  localparam DIR_W = $clog2(DIRS);
  localparam ADDR_W = DIR_W + INDEX_W - $clog2(WORD_BINS);
  localparam longint WATCHDOG_CYCLES = 64'(WINDOWS) * (WINDOW_BINS + 8) + 10000;

  logic               clk = 1'b0;
  logic               rst;
  logic               s_valid;
  logic               s_sop;
  logic [INDEX_W-1:0] s_index;
  logic [POWER_W-1:0] s_power;
  logic               s_add;
  logic [  DIR_W-1:0] s_dir;
  logic               clear_all;
  logic               drain_en;
  logic [ ADDR_W-1:0] drain_addr;
  logic               busy;

  always #1 clk = ~clk;

  bw_pdap_bank #(
      .DIRS       (DIRS),
      .WINDOW_BINS(WINDOW_BINS),
      .WORD_BINS  (WORD_BINS),
      .POWER_W    (POWER_W),
      .PERIOD_W   (4),
      .TS_W       (4)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .s_valid         (s_valid),
      .s_sop           (s_sop),
      .s_index         (s_index),
      .s_power         (s_power),
      .s_add           (s_add),
      .s_dir           (s_dir),
      .s_period        (4'd0),
      .s_timestamp     (4'd0),
      .clear_all       (clear_all),
      .drain_en        (drain_en),
      .drain_addr      (drain_addr),
      .drain_rdata     (),
      .busy            (busy),
      .adding          (),
      .empty           (),
      .meta_periods    (),
      .meta_last_period(),
      .meta_timestamp  (),
      .saturated       ()
  );

  longint cycle;
  longint writes_checked;
  int     windows_added;
  int     back_to_back;
  int     drains;
  int     clears;

  // Count the RAM writes that the bound checker compares with its own sums
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && dut.u_bank_checker.written) writes_checked <= writes_checked + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic idle_inputs();
    s_valid = 1'b0;
    s_sop = 1'b0;
    s_index = '0;
    s_power = '0;
    s_add = 1'b0;
    s_dir = '0;
    clear_all = 1'b0;
    drain_en = 1'b0;
    drain_addr = '0;
  endtask

  // One clock with nothing on the stream, and a drain read or a clear when
  // the bank is quiet, as bw_pdap does between epochs
  task automatic quiet_clock(int action);
    @(negedge clk);
    idle_inputs();
    if (!busy && action == 1) begin
      drain_en = 1'b1;
      drain_addr = ADDR_W'($urandom());
      drains++;
    end else if (!busy && action == 2) begin
      clear_all = 1'b1;
      clears++;
    end
  endtask

  // One whole window on consecutive clocks
  task automatic window(int direction, bit add, int power_max);
    for (int bin = 0; bin < WINDOW_BINS; bin++) begin
      @(negedge clk);
      idle_inputs();
      s_valid = 1'b1;
      s_sop = (bin == 0);
      s_index = INDEX_W'(bin);
      s_power = POWER_W'($urandom_range(power_max, 0));
      s_add = add;
      s_dir = DIR_W'(direction);
    end
    if (add) windows_added++;
  endtask

  initial begin
    int direction;
    int previous;
    int gap;
    void'($urandom(SEED));
    cycle = 0;
    writes_checked = 0;
    windows_added = 0;
    back_to_back = 0;
    drains = 0;
    clears = 0;
    idle_inputs();
    rst = 1'b1;
    $display("tb_bw_pdap_bank: %0d directions, windows of %0d bins, words of %0d bins, seed %0d", DIRS,
             WINDOW_BINS, WORD_BINS, SEED);
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Windows in random directions, most of them back to back, with drain
    // reads and clears in some of the gaps
    previous = -1;
    for (int w = 0; w < WINDOWS; w++) begin
      direction = $urandom_range(DIRS - 1, 0);
      gap = ($urandom_range(99, 0) < 60) ? 0 : $urandom_range(12, 1);
      if (gap == 0 && direction == previous) back_to_back++;
      for (int c = 0; c < gap; c++) quiet_clock($urandom_range(7, 0) == 0 ? 1 : ($urandom_range(40, 0) == 0 ? 2 : 0));
      window(direction, $urandom_range(9, 0) != 0, ($urandom_range(3, 0) == 0) ? (1 << POWER_W) - 1 : 3);
      previous = direction;
      if (w % 1000 == 999) $display("  %0d windows, %0d RAM writes checked", w + 1, writes_checked);
    end
    for (int c = 0; c < 20; c++) quiet_clock(0);

    $display("tb_bw_pdap_bank: %0d windows added, %0d of one direction back to back, %0d drain reads, %0d clears",
             windows_added, back_to_back, drains, clears);
    $display("tb_bw_pdap_bank: %0d RAM writes checked against the sums of the bound checker", writes_checked);
    if (writes_checked == 0) begin
      $display("FAIL: no RAM write was checked");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
