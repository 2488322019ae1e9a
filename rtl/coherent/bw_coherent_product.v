// Carry-save sum of two products

module bw_coherent_product #(
    parameter             WIDTH    = 33,
    parameter             SUBTRACT = 0,
    parameter [WIDTH-1:0] OFFSET   = 0
) (
    input  wire [       15:0] first_x,
    input  wire [       15:0] first_y,
    input  wire [       15:0] second_x,
    input  wire [       15:0] second_y,
    output wire [2*WIDTH-1:0] pair
);

  localparam DIGITS = 8;
  localparam ROW_W = 17;
  localparam ROWS = 2 * DIGITS + 3;

  // Each row is a signed 17-bit word added with its top bit complemented,
  // and -2^16 of every row of both products goes into the constant row
  function [WIDTH-1:0] row_constant;
    input integer count;
    reg [63:0] total;
    integer step;
    begin
      total = {{(64 - WIDTH) {1'b0}}, OFFSET};
      for (step = 0; step < count; step = step + 1) begin
        total = total - (64'd2 << (ROW_W - 1 + 2 * step));
      end
      row_constant = total[WIDTH-1:0];
    end
  endfunction

  localparam [WIDTH-1:0] CONSTANT = row_constant(DIGITS);

  // Form the radix-4 rows of first_x * first_y and of second_x * second_y,
  // the second negated for SUBTRACT, with each negation carried as a one in
  // a row of its own, so that no row needs a carry chain
  wire [ROWS*WIDTH-1:0] rows;
  wire [     WIDTH-1:0] first_negate;
  wire [     WIDTH-1:0] second_negate;

  wire [     ROW_W-1:0] first_single = {first_x[15], first_x};
  wire [     ROW_W-1:0] first_double = {first_x, 1'b0};
  wire [     ROW_W-1:0] second_single = {second_x[15], second_x};
  wire [     ROW_W-1:0] second_double = {second_x, 1'b0};
  wire [          16:0] first_code_bits = {first_y, 1'b0};
  wire [          16:0] second_code_bits = {second_y, 1'b0};

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [2:0] first_code = first_code_bits[2*digit+:3];
      wire [2:0] second_code = second_code_bits[2*digit+:3];
      wire first_one = first_code[1] ^ first_code[0];
      wire first_two = (first_code == 3'b100) || (first_code == 3'b011);
      wire first_neg = first_code[2];
      wire second_one = second_code[1] ^ second_code[0];
      wire second_two = (second_code == 3'b100) || (second_code == 3'b011);
      wire second_neg = second_code[2] ^ (SUBTRACT != 0);

      wire [ROW_W-1:0] first_bits = ((first_single & {ROW_W{first_one}}) |
          (first_double & {ROW_W{first_two}})) ^ {ROW_W{first_neg}};
      wire [ROW_W-1:0] second_bits = ((second_single & {ROW_W{second_one}}) |
          (second_double & {ROW_W{second_two}})) ^ {ROW_W{second_neg}};

      assign rows[digit*WIDTH+:WIDTH] = {
        {(WIDTH - ROW_W) {1'b0}}, !first_bits[ROW_W-1], first_bits[ROW_W-2:0]
      } << (2 * digit);
      assign rows[(DIGITS+digit)*WIDTH+:WIDTH] = {
        {(WIDTH - ROW_W) {1'b0}}, !second_bits[ROW_W-1], second_bits[ROW_W-2:0]
      } << (2 * digit);

      assign first_negate[2*digit+:2] = {1'b0, first_neg};
      assign second_negate[2*digit+:2] = {1'b0, second_neg};
    end
  endgenerate

  assign first_negate[WIDTH-1:2*DIGITS]  = {(WIDTH - 2 * DIGITS) {1'b0}};
  assign second_negate[WIDTH-1:2*DIGITS] = {(WIDTH - 2 * DIGITS) {1'b0}};
  assign rows[2*DIGITS*WIDTH+:3*WIDTH]   = {CONSTANT, second_negate, first_negate};

  bw_csa #(
      .TERMS(ROWS),
      .WIDTH(WIDTH)
  ) u_csa (
      .terms(rows),
      .pair (pair)
  );

endmodule
