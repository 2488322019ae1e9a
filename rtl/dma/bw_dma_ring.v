// Record writer ring pointers

module bw_dma_ring #(
    parameter RECORD_BEATS = 1
) (
    input  wire        clk,
    input  wire        rst,
    input  wire [31:0] cfg_size,
    input  wire [31:0] cfg_read,
    input  wire        admit,
    output wire        room,
    input  wire        commit_valid,
    input  wire [ 4:0] commit_records,
    input  wire        restart_load,
    output wire [31:0] admit_ptr,
    output wire [31:0] write_ptr
);

  localparam OFFSET_W = 31;
  localparam SUM_W = 32;
  localparam [SUM_W-1:0] RECORD_BYTES = RECORD_BEATS * 32;
  localparam BEAT_SHIFT = 5;

  reg  [SUM_W-1:0] size_reg;
  reg              read_wrap_reg;
  reg              usable_reg;

  reg  [SUM_W-1:0] admit_offset_reg;
  reg  [SUM_W-1:0] admit_plus_reg;
  reg              admit_wrap_reg;

  reg  [SUM_W-1:0] write_offset_reg;
  reg              write_wrap_reg;
  reg  [SUM_W-1:0] write_offset_next;
  reg              write_wrap_next;

  reg              read_ahead_reg;

  wire             admit_at_end;
  wire [SUM_W-1:0] restart_plus;
  wire [SUM_W-1:0] admit_step;
  wire [SUM_W-1:0] read_next;

  // Register the host side. These copies load in reset too, so that they are
  // current in the first clock after it.
  always @(posedge clk) begin
    size_reg        <= {1'b0, cfg_size[30:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
    read_wrap_reg   <= cfg_read[OFFSET_W];
    usable_reg      <= (cfg_size[30:0] >= RECORD_BYTES[30:0]) && !cfg_size[31];
  end

  // Room from the admit pointer to the read pointer. The offset compare is
  // made a clock ahead against each value that the admit pointer can take,
  // because the admission that picks one comes late in the clock.
  assign room = usable_reg && ((admit_wrap_reg == read_wrap_reg) || read_ahead_reg);

  // Advance the admit pointer one record
  assign admit_at_end = (admit_plus_reg >= size_reg);
  assign restart_plus = write_offset_reg + RECORD_BYTES;
  assign admit_step = admit_at_end ? RECORD_BYTES : admit_plus_reg + RECORD_BYTES;
  assign read_next = {1'b0, cfg_read[OFFSET_W-1:0]};

  always @(posedge clk) begin
    if (rst) begin
      read_ahead_reg <= (read_next >= RECORD_BYTES);
    end else if (restart_load) begin
      read_ahead_reg <= (read_next >= restart_plus);
    end else if (admit) begin
      read_ahead_reg <= (read_next >= admit_step);
    end else begin
      read_ahead_reg <= (read_next >= admit_plus_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      admit_offset_reg <= {SUM_W{1'b0}};
      admit_plus_reg   <= RECORD_BYTES;
      admit_wrap_reg   <= 1'b0;
    end else if (restart_load) begin
      admit_offset_reg <= write_offset_reg;
      admit_plus_reg   <= restart_plus;
      admit_wrap_reg   <= write_wrap_reg;
    end else if (admit) begin
      admit_offset_reg <= admit_at_end ? {SUM_W{1'b0}} : admit_plus_reg;
      admit_plus_reg   <= admit_step;
      admit_wrap_reg   <= admit_wrap_reg ^ admit_at_end;
    end
  end

  // Advance the write pointer over committed records
  generate
    if (RECORD_BEATS == 1) begin : g_stream
      localparam HIGH_LSB = BEAT_SHIFT + 5;

      wire [           5:0] write_low;
      wire [SUM_W-HIGH_LSB-1:0] write_high;
      wire [SUM_W-HIGH_LSB-1:0] write_high_next;
      wire [     SUM_W-1:0] write_sum;
      wire                  write_at_end;

      // Add the records in a carry select. The response path reaches only the
      // five-bit sum, and both upper halves and their compares wait for it.
      assign write_low = {1'b0, write_offset_reg[HIGH_LSB-1:BEAT_SHIFT]} + {1'b0, commit_records};
      assign write_high = write_offset_reg[SUM_W-1:HIGH_LSB];
      assign write_high_next = write_high + 1'b1;
      assign write_sum = {write_low[5] ? write_high_next : write_high, write_low[4:0],
                          write_offset_reg[BEAT_SHIFT-1:0]};
      assign write_at_end = (write_low[4:0] == size_reg[HIGH_LSB-1:BEAT_SHIFT]) &&
          (write_offset_reg[BEAT_SHIFT-1:0] == size_reg[BEAT_SHIFT-1:0]) &&
          (write_low[5] ? (write_high_next == size_reg[SUM_W-1:HIGH_LSB]) :
                          (write_high == size_reg[SUM_W-1:HIGH_LSB]));

      // Bursts stop at the ring end, so the sum reaches the size exactly
      always @(*) begin
        write_offset_next = write_offset_reg;
        write_wrap_next   = write_wrap_reg;
        if (commit_valid && (commit_records != 5'd0)) begin
          write_offset_next = write_at_end ? {SUM_W{1'b0}} : write_sum;
          write_wrap_next   = write_wrap_reg ^ write_at_end;
        end
      end
    end else begin : g_block
      reg  [SUM_W-1:0] write_plus_reg;
      wire             write_at_end;

      assign write_at_end = (write_plus_reg >= size_reg);

      always @(*) begin
        write_offset_next = write_offset_reg;
        write_wrap_next   = write_wrap_reg;
        if (commit_valid && (commit_records != 5'd0)) begin
          write_offset_next = write_at_end ? {SUM_W{1'b0}} : write_plus_reg;
          write_wrap_next   = write_wrap_reg ^ write_at_end;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          write_plus_reg <= RECORD_BYTES;
        end else if (commit_valid && (commit_records != 5'd0)) begin
          write_plus_reg <= write_at_end ? RECORD_BYTES : write_plus_reg + RECORD_BYTES;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      write_offset_reg <= {SUM_W{1'b0}};
      write_wrap_reg   <= 1'b0;
    end else begin
      write_offset_reg <= write_offset_next;
      write_wrap_reg   <= write_wrap_next;
    end
  end

  assign admit_ptr = {admit_wrap_reg, admit_offset_reg[OFFSET_W-1:0]};
  assign write_ptr = {write_wrap_reg, write_offset_reg[OFFSET_W-1:0]};

endmodule
