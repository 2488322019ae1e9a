// Reset synchronizer

module bw_reset_sync #(
    parameter COPIES = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    output wire [COPIES-1:0] rst_out
);

  reg              first_reg;
  reg [COPIES-1:0] last_reg;

  // Assert at once, release through two stages. The last stage is built as
  // COPIES equal registers so that each group of loads has its own driver,
  // and every copy leaves reset in the same clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_reg <= 1'b1;
      last_reg  <= {COPIES{1'b1}};
    end else begin
      first_reg <= 1'b0;
      last_reg  <= {COPIES{first_reg}};
    end
  end

  assign rst_out = last_reg;

endmodule
