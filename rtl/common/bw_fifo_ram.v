// FIFO in single-port RAM

module bw_fifo_ram #(
    parameter WIDTH = 256,
    parameter DEPTH = 256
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

  // The RAM word holds two entries, so one write and one read every two
  // clocks keep both sides at full rate on a single port.
  localparam PAIRS = (DEPTH + 1) / 2;
  localparam PAIR_W = 2 * WIDTH;
  localparam ADDR_W = $clog2(PAIRS);
  localparam STORED_W = $clog2(PAIRS + 1);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = PAIRS - 1;
  localparam [ADDR_W-1:0] LAST_PAIR = LAST_INDEX[ADDR_W-1:0];
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  // Prefetch queue ahead of the output
  localparam OUT_DEPTH = 8;
  localparam OUT_PTR_W = 3;
  localparam OUT_COUNT_W = 4;
  localparam [OUT_COUNT_W-1:0] OUT_FULL = OUT_DEPTH;
  localparam [OUT_COUNT_W-1:0] READ_ROOM = OUT_DEPTH - 2;
  localparam [OUT_COUNT_W-1:0] PAIR_ENTRIES = 2;

  reg [WIDTH-1:0] half_data_reg;
  reg half_valid_reg;
  reg half_valid_next;
  reg [PAIR_W-1:0] pair_data_reg;
  reg pair_valid_reg;
  reg pair_valid_next;
  reg [ADDR_W-1:0] write_addr_reg;
  reg [ADDR_W-1:0] read_addr_reg;
  reg [STORED_W-1:0] stored_reg;
  reg [STORED_W-1:0] stored_next;
  reg read_pending_reg;
  reg [WIDTH-1:0] out_mem[0:OUT_DEPTH-1];
  reg [OUT_PTR_W-1:0] out_head_reg;
  reg [OUT_PTR_W-1:0] out_tail_reg;
  reg [OUT_COUNT_W-1:0] out_count_reg;
  reg [OUT_COUNT_W-1:0] out_count_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg ready_reg;

  wire [PAIR_W-1:0] ram_rdata;
  wire push;
  wire pop;
  wire ram_write;
  wire ram_read;
  wire half_flush;
  wire pair_form;

  assign push = s_valid && ready_reg;
  assign pop = m_valid && m_ready;

  // Schedule the port, writes first
  assign ram_write = pair_valid_reg;
  assign ram_read = !pair_valid_reg && (stored_reg != {STORED_W{1'b0}}) &&
      (out_count_reg + (read_pending_reg ? PAIR_ENTRIES : {OUT_COUNT_W{1'b0}}) <= READ_ROOM);

  // A lone entry goes straight to the queue once everything older is there
  assign half_flush = half_valid_reg && !pair_valid_reg && !read_pending_reg &&
      (stored_reg == {STORED_W{1'b0}}) && (out_count_reg != OUT_FULL);
  assign pair_form = push && half_valid_reg && !half_flush;

  // Occupancy
  always @(*) begin
    half_valid_next = half_valid_reg;
    if (push) begin
      half_valid_next = !pair_form;
    end else if (half_flush) begin
      half_valid_next = 1'b0;
    end

    pair_valid_next = pair_form;

    stored_next = stored_reg;
    if (ram_write) begin
      stored_next = stored_reg + 1'b1;
    end else if (ram_read) begin
      stored_next = stored_reg - 1'b1;
    end

    out_count_next = out_count_reg;
    if (half_flush) begin
      out_count_next = out_count_next + 1'b1;
    end
    if (read_pending_reg) begin
      out_count_next = out_count_next + PAIR_ENTRIES;
    end
    if (pop) begin
      out_count_next = out_count_next - 1'b1;
    end

    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // Control
  always @(posedge clk) begin
    if (rst) begin
      half_valid_reg   <= 1'b0;
      pair_valid_reg   <= 1'b0;
      write_addr_reg   <= {ADDR_W{1'b0}};
      read_addr_reg    <= {ADDR_W{1'b0}};
      stored_reg       <= {STORED_W{1'b0}};
      read_pending_reg <= 1'b0;
      out_head_reg     <= {OUT_PTR_W{1'b0}};
      out_tail_reg     <= {OUT_PTR_W{1'b0}};
      out_count_reg    <= {OUT_COUNT_W{1'b0}};
      count_reg        <= {COUNT_W{1'b0}};
      ready_reg        <= 1'b0;
    end else begin
      half_valid_reg   <= half_valid_next;
      pair_valid_reg   <= pair_valid_next;
      stored_reg       <= stored_next;
      read_pending_reg <= ram_read;
      out_count_reg    <= out_count_next;
      count_reg        <= count_next;
      ready_reg        <= (count_next != FULL);
      if (ram_write) begin
        write_addr_reg <= (write_addr_reg == LAST_PAIR) ? {ADDR_W{1'b0}} : write_addr_reg + 1'b1;
      end
      if (ram_read) begin
        read_addr_reg <= (read_addr_reg == LAST_PAIR) ? {ADDR_W{1'b0}} : read_addr_reg + 1'b1;
      end
      if (half_flush) begin
        out_tail_reg <= out_tail_reg + 1'b1;
      end
      if (read_pending_reg) begin
        out_tail_reg <= out_tail_reg + PAIR_ENTRIES[OUT_PTR_W-1:0];
      end
      if (pop) begin
        out_head_reg <= out_head_reg + 1'b1;
      end
    end
  end

  // Input pairing
  always @(posedge clk) begin
    if (push && !pair_form) begin
      half_data_reg <= s_data;
    end
    if (pair_form) begin
      pair_data_reg <= {s_data, half_data_reg};
    end
  end

  bw_ram_sp #(
      .DEPTH(PAIRS),
      .WIDTH(PAIR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_write || ram_read),
      .we   (ram_write),
      .addr (ram_write ? write_addr_reg : read_addr_reg),
      .wdata(pair_data_reg),
      .rdata(ram_rdata)
  );

  // Prefetch queue
  always @(posedge clk) begin
    if (half_flush) begin
      out_mem[out_tail_reg] <= half_data_reg;
    end
    if (read_pending_reg) begin
      out_mem[out_tail_reg]      <= ram_rdata[WIDTH-1:0];
      out_mem[out_tail_reg+1'b1] <= ram_rdata[PAIR_W-1:WIDTH];
    end
  end

  assign s_ready = ready_reg;
  assign m_valid = (out_count_reg != {OUT_COUNT_W{1'b0}});
  assign m_data  = out_mem[out_head_reg];
  assign count   = count_reg;

endmodule
