// Pipelined square testbench

module tb_bw_square;

  localparam int WIDTH = 16;
  localparam int LATENCY = 2;

  logic                 clk = 1'b0;
  logic [  WIDTH-1:0] value;
  logic [2*WIDTH-1:0] square;

  always #1 clk = ~clk;

  bw_square #(
      .WIDTH(WIDTH)
  ) dut (
      .clk   (clk),
      .value (value),
      .square(square)
  );

  // Feed every value once and compare each square two clocks later
  int errors = 0;
  int checked = 0;
  logic signed [WIDTH-1:0] sent[$];

  initial begin
    $display("[tb] square of every %0d-bit value", WIDTH);
    value = '0;
    for (int step = 0; step < (1 << WIDTH) + LATENCY; step++) begin
      if (step < (1 << WIDTH)) begin
        value = WIDTH'(step);
        sent.push_back($signed(value));
      end
      @(posedge clk);
      #0.1;
      if (step >= LATENCY - 1 && sent.size() > 0 && step - (LATENCY - 1) < (1 << WIDTH)) begin
        logic signed [WIDTH-1:0] input_value;
        logic [2*WIDTH-1:0] expected;
        input_value = sent.pop_front();
        expected = (2 * WIDTH)'($unsigned(64'(input_value) * 64'(input_value)));
        if (square !== expected) begin
          errors++;
          if (errors <= 10) $error("square of %0d is %0d, expected %0d", input_value, square, expected);
        end
        checked++;
      end
    end
    $display("[tb] %0d squares checked, %0d errors", checked, errors);
    if (errors != 0 || checked != (1 << WIDTH)) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
