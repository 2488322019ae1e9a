// Record writer open records

module bw_dma_open #(
    parameter OPEN_W = 8
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              admit,
    input  wire              commit,
    input  wire              stop,
    input  wire              flush,
    output wire [OPEN_W-1:0] open,
    output wire              counted,
    output wire [OPEN_W-1:0] lost,
    output wire [      31:0] written
);

  reg [OPEN_W-1:0] open_reg;
  reg              counted_reg;
  reg [      31:0] written_reg;

  // Lose the open records at a stop, or at the end of a restart unless a stop
  // has counted them already
  assign lost = (stop || (flush && !counted_reg)) ? open_reg : {OPEN_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      open_reg    <= {OPEN_W{1'b0}};
      counted_reg <= 1'b0;
      written_reg <= 32'd0;
    end else begin
      if (flush) begin
        open_reg    <= {OPEN_W{1'b0}};
        counted_reg <= 1'b0;
      end else begin
        open_reg <= open_reg + {{(OPEN_W - 1) {1'b0}}, admit} - {{(OPEN_W - 1) {1'b0}}, commit};
        if (stop) begin
          counted_reg <= 1'b1;
        end
      end
      if (commit) begin
        written_reg <= written_reg + 32'd1;
      end
    end
  end

  assign open    = open_reg;
  assign counted = counted_reg;
  assign written = written_reg;

endmodule
