// FIFO in registers

module bw_fifo_flop #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  reg  [  WIDTH-1:0] mem        [0:DEPTH-1];
  reg  [  PTR_W-1:0] head_reg;
  reg  [  PTR_W-1:0] head_next;
  reg  [  PTR_W-1:0] tail_reg;
  reg  [  PTR_W-1:0] tail_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                ready_reg;

  wire               push;
  wire               pop;

  assign push = s_valid && ready_reg;
  assign pop  = m_valid && m_ready;

  // Pointers and occupancy
  always @(*) begin
    head_next  = head_reg;
    tail_next  = tail_reg;
    count_next = count_reg;
    if (push) begin
      tail_next = (tail_reg == LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
    end
    if (pop) begin
      head_next = (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      ready_reg <= 1'b0;
    end else begin
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
      ready_reg <= (count_next != FULL);
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      mem[tail_reg] <= s_data;
    end
  end

  assign s_ready = ready_reg;
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = mem[head_reg];
  assign count   = count_reg;

endmodule
