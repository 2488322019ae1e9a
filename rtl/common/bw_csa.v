// Carry-save reduction

module bw_csa #(
    parameter TERMS = 3,
    parameter WIDTH = 8
) (
    input  wire [TERMS*WIDTH-1:0] terms,
    output wire [    2*WIDTH-1:0] pair
);

  // Number of terms left after a given count of levels
  function integer terms_after;
    input integer depth;
    integer count;
    integer step;
    begin
      count = TERMS;
      for (step = 0; step < depth; step = step + 1) begin
        count = 2 * (count / 3) + count % 3;
      end
      terms_after = count;
    end
  endfunction

  // Number of levels that leave two terms
  function integer levels_to_two;
    input integer start;
    integer count;
    integer depth;
    begin
      count = start;
      depth = 0;
      while (count > 2) begin
        count = 2 * (count / 3) + count % 3;
        depth = depth + 1;
      end
      levels_to_two = depth;
    end
  endfunction

  localparam LEVELS = levels_to_two(TERMS);

  // Add three terms into a sum and a carry word per full adder, modulo
  // 2^WIDTH like the exact sum, and pass the rest on
  genvar level, group;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = terms_after(level);
      wire [COUNT*WIDTH-1:0] words;

      if (level == 0) begin : g_first
        assign words = terms;
      end else begin : g_next
        localparam PREVIOUS = terms_after(level - 1);
        localparam TRIPLES = PREVIOUS / 3;
        wire [PREVIOUS*WIDTH-1:0] below = g_level[level-1].words;

        for (group = 0; group < TRIPLES; group = group + 1) begin : g_group
          wire [WIDTH-1:0] first = below[(3*group)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] second = below[(3*group+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] third = below[(3*group+2)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] majority = (first & second) | (first & third) | (second & third);

          assign words[(2*group)*WIDTH+:WIDTH]   = first ^ second ^ third;
          assign words[(2*group+1)*WIDTH+:WIDTH] = {majority[WIDTH-2:0], 1'b0};
        end

        if (PREVIOUS > 3 * TRIPLES) begin : g_pass
          assign words[COUNT*WIDTH-1:2*TRIPLES*WIDTH] = below[PREVIOUS*WIDTH-1:3*TRIPLES*WIDTH];
        end
      end
    end
  endgenerate

  generate
    if (TERMS == 1) begin : g_single
      assign pair = {{WIDTH{1'b0}}, terms};
    end else begin : g_pair
      assign pair = g_level[LEVELS].words;
    end
  endgenerate

endmodule
