// Zadoff-Chu data delay

module bw_zc_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in,
    output wire [WIDTH-1:0] out
);

  reg [WIDTH*DEPTH-1:0] stage_reg;

  // Shift one stage per clock
  generate
    if (DEPTH == 1) begin : g_single
      always @(posedge clk) begin
        stage_reg <= in;
      end
    end else begin : g_chain
      always @(posedge clk) begin
        stage_reg <= {stage_reg[WIDTH*(DEPTH-1)-1:0], in};
      end
    end
  endgenerate

  assign out = stage_reg[WIDTH*DEPTH-1-:WIDTH];

endmodule
