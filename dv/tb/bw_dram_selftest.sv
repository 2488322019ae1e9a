// Host memory model self-test

`timescale 1ns / 1ps

module bw_dram_selftest;

  import "DPI-C" function int bw_world_init(
    input string scenario_path,
    input int lanes,
    input int slots,
    input int log2n_max,
    input string output_dir
  );
  import "DPI-C" function void bw_dram_step(
    input longint cycle,
    input bit reset,
    input bit awvalid,
    input bit [3:0] awid,
    input bit [63:0] awaddr,
    input bit [7:0] awlen,
    input bit [2:0] awsize,
    input bit [1:0] awburst,
    input bit wvalid,
    input bit [255:0] wdata,
    input bit [31:0] wstrb,
    input bit wlast,
    input bit bready,
    output bit awready,
    output bit wready,
    output bit bvalid,
    output bit [3:0] bid,
    output bit [1:0] bresp
  );
  import "DPI-C" function int bw_dram_violations(input int rule);
  import "DPI-C" function int bw_dram_read32(input longint address);

  localparam int RuleLength = 0;
  localparam int RuleBoundary = 1;
  localparam int RuleAlignment = 2;
  localparam int RuleSizeBurst = 3;
  localparam int RuleLast = 4;
  localparam int RuleResetValid = 5;
  localparam int RuleStable = 6;

  bit clk;
  bit in_reset;
  longint cycle;
  int failures;

  bit awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  bit [3:0] awid, bid;
  bit [63:0] awaddr;
  bit [7:0] awlen;
  bit [2:0] awsize;
  bit [1:0] awburst, bresp;
  bit [255:0] wdata;
  bit [31:0] wstrb;

  always #1 clk = ~clk;

  // Step the memory model on every edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    bw_dram_step(cycle, in_reset, awvalid, awid, awaddr, awlen, awsize, awburst, wvalid, wdata, wstrb,
                 wlast, bready, awready, wready, bvalid, bid, bresp);
  end

  function automatic bit [255:0] pattern(bit [63:0] address, int beat);
    bit [255:0] value;
    for (int word = 0; word < 8; word++) value[32*word+:32] = address[31:0] ^ (beat << 8) ^ word;
    return value;
  endfunction

  // Issue one burst, with an optional fault, and return its response
  task automatic burst(input bit [63:0] address, input int beats, input int early_last, input bit wobble,
                       output bit [1:0] response);
    @(posedge clk);
    awvalid <= 1'b1;
    awid <= 4'(address[9:6]);
    awaddr <= address;
    awlen <= 8'(beats - 1);
    awsize <= 3'd5;
    awburst <= 2'd1;
    @(posedge clk);
    while (!awready) begin
      if (wobble) awaddr <= awaddr ^ 64'h20;
      @(posedge clk);
    end
    awvalid <= 1'b0;
    for (int beat = 0; beat < beats; beat++) begin
      wvalid <= 1'b1;
      wdata <= pattern(address, beat);
      wstrb <= '1;
      wlast <= (early_last >= 0) ? (beat == early_last) : (beat == beats - 1);
      @(posedge clk);
      while (!wready) @(posedge clk);
    end
    wvalid <= 1'b0;
    wlast <= 1'b0;
    bready <= 1'b1;
    @(posedge clk);
    while (!bvalid) @(posedge clk);
    response = bresp;
    bready <= 1'b0;
  endtask

  task automatic expect_count(input int rule, input int count, input string what);
    if (bw_dram_violations(rule) != count) begin
      $error("%s: rule %0d counted %0d, expected %0d", what, rule, bw_dram_violations(rule), count);
      failures++;
    end else begin
      $display("[selftest] %s flagged as expected", what);
    end
  endtask

  task automatic expect_response(input bit [1:0] seen, input bit [1:0] expected, input string what);
    if (seen !== expected) begin
      $error("%s: response %0d, expected %0d", what, seen, expected);
      failures++;
    end
  endtask

  initial begin
    string scenario;
    bit [1:0] response;
    int errors_before;
    if (!$value$plusargs("SCN=%s", scenario)) scenario = "dv/tests/cases/dram_selftest.scn";
    if (bw_world_init(scenario, 4, 4, 10, ".") != 0) $fatal(1, "scenario not loaded");

    // Check quiet reset and legal bursts
    in_reset = 1'b1;
    repeat (4) @(posedge clk);
    in_reset <= 1'b0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      burst(64'h8000 + 64'(i) * 512, (i % 16) + 1, -1, 1'b0, response);
      expect_response(response, 2'b00, "legal burst");
    end
    for (int i = 0; i < 40; i++) begin
      for (int beat = 0; beat < (i % 16) + 1; beat++) begin
        bit [63:0] address;
        bit [255:0] expected;
        address = 64'h8000 + 64'(i) * 512 + 64'(beat) * 32;
        expected = pattern(64'h8000 + 64'(i) * 512, beat);
        if (bw_dram_read32(address + 12) != expected[127:96]) begin
          $error("read back 0x%0h: 0x%0h, expected 0x%0h", address, bw_dram_read32(address + 12),
                 expected[127:96]);
          failures++;
        end
      end
    end
    if (bw_dram_violations(-1) != 0) begin
      $error("legal traffic flagged %0d times", bw_dram_violations(-1));
      failures++;
    end
    $display("[selftest] 40 legal bursts written and read back");

    // Check that each broken rule is flagged
    burst(64'h20000, 17, -1, 1'b0, response);
    expect_count(RuleLength, 1, "17-beat burst");
    burst(64'h20f80, 8, -1, 1'b0, response);
    expect_count(RuleBoundary, 1, "4 KB crossing");
    burst(64'h21010, 2, -1, 1'b0, response);
    expect_count(RuleAlignment, 1, "unaligned address");
    burst(64'h22000, 4, 1, 1'b0, response);
    expect_count(RuleLast, 2, "early wlast");
    errors_before = bw_dram_violations(RuleStable);
    for (int i = 0; i < 20 && bw_dram_violations(RuleStable) == errors_before; i++)
      burst(64'h23000, 1, -1, 1'b1, response);
    expect_count(RuleStable, errors_before + 1, "address changed while waiting");
    in_reset <= 1'b1;
    awvalid <= 1'b1;
    @(posedge clk);
    awvalid <= 1'b0;
    @(posedge clk);
    in_reset <= 1'b0;
    @(posedge clk);
    expect_count(RuleResetValid, 1, "valid during reset");

    // Check injected error responses
    burst(64'h10100, 4, -1, 1'b0, response);
    expect_response(response, 2'b10, "SLVERR window");
    burst(64'h30000, 4, -1, 1'b0, response);
    expect_response(response, 2'b00, "outside the window");

    if (failures == 0) $display("PASS: bw_dram_selftest");
    else $fatal(1, "FAIL: bw_dram_selftest, %0d failures", failures);
    $finish;
  end

  // Watchdog
  initial begin
    #200000;
    $fatal(1, "FAIL: watchdog expired");
  end

endmodule
