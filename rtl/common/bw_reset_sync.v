// Reset synchronizer

module bw_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_out
);

  localparam STAGES = 2;

  reg [STAGES-1:0] stage_reg;

  // Assert at once, release through the stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_reg <= {STAGES{1'b1}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], 1'b0};
    end
  end

  assign rst_out = stage_reg[STAGES-1];

endmodule
