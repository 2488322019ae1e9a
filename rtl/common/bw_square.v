// Pipelined square

module bw_square #(
    parameter WIDTH = 16
) (
    input  wire               clk,
    input  wire [  WIDTH-1:0] value,
    output wire [2*WIDTH-1:0] square
);

  localparam LOW_W = WIDTH / 2;
  localparam HIGH_W = WIDTH - LOW_W;
  localparam NIBBLE_W = LOW_W / 2;
  localparam CROSS_W = HIGH_W + NIBBLE_W + 2;

  // Split the signed value into a signed high part and two unsigned low parts
  wire signed [  LOW_W:0] high_wide = $signed({{(LOW_W + 1 - HIGH_W) {value[WIDTH-1]}}, value[WIDTH-1:LOW_W]});
  wire signed [HIGH_W-1:0] high = $signed(value[WIDTH-1:LOW_W]);
  wire signed [  LOW_W:0] low_upper = $signed({{(NIBBLE_W + 1) {1'b0}}, value[LOW_W-1:NIBBLE_W]});
  wire signed [  LOW_W:0] low_lower = $signed({{(LOW_W - NIBBLE_W + 1) {1'b0}}, value[NIBBLE_W-1:0]});

  // Form the partial products
  reg [2*HIGH_W-1:0] high_square_reg;
  reg [ 2*LOW_W-1:0] low_square_reg;
  reg [ CROSS_W-1:0] cross_upper_reg;
  reg [ CROSS_W-1:0] cross_lower_reg;

  wire signed [2*HIGH_W-1:0] high_square = high * high;
  wire signed [ CROSS_W-1:0] cross_upper = high_wide * low_upper;
  wire signed [ CROSS_W-1:0] cross_lower = high_wide * low_lower;

  always @(posedge clk) begin
    high_square_reg <= $unsigned(high_square);
    low_square_reg  <= value[LOW_W-1:0] * value[LOW_W-1:0];
    cross_upper_reg <= $unsigned(cross_upper);
    cross_lower_reg <= $unsigned(cross_lower);
  end

  // Add the doubled cross products. The high and low squares don't overlap,
  // and the sum wraps to the exact square because it is below 2^(2*WIDTH).
  reg  [2*WIDTH-1:0] square_reg;

  wire [2*WIDTH-1:0] cross_upper_shifted = {
    {(2 * WIDTH - CROSS_W - LOW_W - NIBBLE_W - 1) {cross_upper_reg[CROSS_W-1]}},
    cross_upper_reg,
    {(LOW_W + NIBBLE_W + 1) {1'b0}}
  };
  wire [2*WIDTH-1:0] cross_lower_shifted = {
    {(2 * WIDTH - CROSS_W - LOW_W - 1) {cross_lower_reg[CROSS_W-1]}},
    cross_lower_reg,
    {(LOW_W + 1) {1'b0}}
  };

  always @(posedge clk) begin
    square_reg <= {high_square_reg, low_square_reg} + cross_upper_shifted + cross_lower_shifted;
  end

  assign square = square_reg;

endmodule
