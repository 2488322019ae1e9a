// Multi-operand sum

module bw_sum #(
    parameter WIDTH = 32,
    parameter TERMS = 3
) (
    input  wire [TERMS*WIDTH-1:0] terms,
    output wire [      WIDTH-1:0] sum
);

  // Reduce the terms to two rows in carry-save form
  reg     [WIDTH-1:0] rows           [0:TERMS-1];
  reg     [WIDTH-1:0] first_row;
  reg     [WIDTH-1:0] second_row;
  reg     [WIDTH-1:0] third_row;
  integer             row;
  integer             count;

  always @(*) begin
    for (row = 0; row < TERMS; row = row + 1) begin
      rows[row] = terms[row*WIDTH+:WIDTH];
    end
    for (count = TERMS; count > 2; count = count - 1) begin
      first_row = rows[count-3];
      second_row = rows[count-2];
      third_row = rows[count-1];
      rows[count-3] = first_row ^ second_row ^ third_row;
      rows[count-2] = {
        (first_row[WIDTH-2:0] & second_row[WIDTH-2:0]) |
            (first_row[WIDTH-2:0] & third_row[WIDTH-2:0]) |
            (second_row[WIDTH-2:0] & third_row[WIDTH-2:0]),
        1'b0
      };
    end
  end

  // Add the two rows with a prefix carry network, because synthesis builds
  // a plain add as a carry chain that is too slow where this sum is used
  reg     [WIDTH-1:0] propagate;
  reg     [WIDTH-1:0] group_generate;
  reg     [WIDTH-1:0] group_propagate;
  integer             span;
  integer             position;

  always @(*) begin
    propagate       = rows[0] ^ rows[1];
    group_generate  = rows[0] & rows[1];
    group_propagate = propagate;
    for (span = 1; span < WIDTH; span = span * 2) begin
      for (position = WIDTH - 1; position >= span; position = position - 1) begin
        group_generate[position] = group_generate[position] |
            (group_propagate[position] & group_generate[position-span]);
        group_propagate[position] = group_propagate[position] & group_propagate[position-span];
      end
    end
  end

  assign sum = propagate ^ {group_generate[WIDTH-2:0], 1'b0};

endmodule
