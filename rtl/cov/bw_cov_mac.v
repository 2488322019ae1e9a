// Covariance products of the trained bins

`include "bw_defs.vh"

module bw_cov_mac #(
    parameter LANES     = 16,
    parameter LOG2N_MAX = 12,

    // Derived
    parameter PRODUCTS = LANES * (LANES + 1) / 2,
    parameter MACS     = (PRODUCTS + 7) / 8,
    parameter SUM_W    = 2 * `BW_SAMPLE_W + 1 + LOG2N_MAX - 3
) (
    input wire clk,
    input wire rst,

    // Trained bins, masked lanes already zero
    input  wire                        bin_valid,
    input  wire                        bin_first,
    input  wire                        bin_last,
    input  wire [       `BW_TAG_W-1:0] bin_tag,
    input  wire [LANES*`BW_CPLX_W-1:0] bin_data,
    output wire                        bin_lost,

    // Period sums, four entries per drain step
    output wire                 capture_done,
    output wire [`BW_TAG_W-1:0] capture_tag,
    input  wire                 drain,
    output wire [  8*SUM_W-1:0] drain_data
);

  localparam CPLX_W = `BW_CPLX_W;
  localparam TAG_W = `BW_TAG_W;
  localparam ENTRY_W = 2 * SUM_W;
  localparam PHASES = 8;
  localparam CHAIN = 4 * ((PRODUCTS + 3) / 4);
  localparam GROUP = 8;
  localparam GROUPS = (CHAIN + GROUP - 1) / GROUP;

  // Row and column of upper-triangle entry q, row by row
  function integer row_of;
    input integer q;
    integer row, base;
    begin
      row_of = 0;
      base   = 0;
      for (row = 0; row < LANES; row = row + 1) begin
        if (q >= base) begin
          row_of = row;
        end
        base = base + LANES - row;
      end
    end
  endfunction

  function integer column_of;
    input integer q;
    integer row, base;
    begin
      column_of = 0;
      base      = 0;
      for (row = 0; row < LANES; row = row + 1) begin
        if (q >= base && q < base + LANES - row) begin
          column_of = row + q - base;
        end
        base = base + LANES - row;
      end
    end
  endfunction

  // Hold the bin in service and one waiting bin. The last trained bin of a
  // period can come one clock before the first of the next, so a bin waits
  // up to seven clocks. A third bin is lost and reported.
  reg run_valid_reg;
  reg [2:0] phase_reg;
  reg run_first_reg;
  reg run_last_reg;
  reg [TAG_W-1:0] run_tag_reg;
  reg [LANES*CPLX_W-1:0] run_data_reg;
  reg wait_valid_reg;
  reg wait_first_reg;
  reg wait_last_reg;
  reg [TAG_W-1:0] wait_tag_reg;
  reg [LANES*CPLX_W-1:0] wait_data_reg;

  wire run_end = run_valid_reg && (phase_reg == 3'd7);
  wire run_free = !run_valid_reg || run_end;
  wire take_wait = run_free && wait_valid_reg;
  wire take_new = run_free && !wait_valid_reg && bin_valid;
  wire park_new = bin_valid && !take_new && (!wait_valid_reg || take_wait);
  wire run_valid_next = take_wait || take_new || (run_valid_reg && !run_end);
  wire [            2:0] phase_next = (take_wait || take_new) ? 3'd0 :
                                      run_valid_reg ? phase_reg + 3'd1 : phase_reg;
  wire run_first_next = take_wait ? wait_first_reg : take_new ? bin_first : run_first_reg;
  wire run_last_next = take_wait ? wait_last_reg : take_new ? bin_last : run_last_reg;

  assign bin_lost = bin_valid && !take_new && !park_new;

  always @(posedge clk) begin
    if (rst) begin
      run_valid_reg  <= 1'b0;
      phase_reg      <= 3'd0;
      run_first_reg  <= 1'b0;
      run_last_reg   <= 1'b0;
      run_tag_reg    <= {TAG_W{1'b0}};
      wait_valid_reg <= 1'b0;
      wait_first_reg <= 1'b0;
      wait_last_reg  <= 1'b0;
      wait_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      run_valid_reg  <= run_valid_next;
      phase_reg      <= phase_next;
      run_first_reg  <= run_first_next;
      run_last_reg   <= run_last_next;
      wait_valid_reg <= park_new || (wait_valid_reg && !take_wait);
      if (take_wait) begin
        run_tag_reg <= wait_tag_reg;
      end else if (take_new) begin
        run_tag_reg <= bin_tag;
      end
      if (park_new) begin
        wait_first_reg <= bin_first;
        wait_last_reg  <= bin_last;
        wait_tag_reg   <= bin_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (take_wait) begin
      run_data_reg <= wait_data_reg;
    end else if (take_new) begin
      run_data_reg <= bin_data;
    end
    if (park_new) begin
      wait_data_reg <= bin_data;
    end
  end

  // Report the last phase of a period's last bin as the sums leave
  localparam DONE_DELAY = 4;

  reg [DONE_DELAY-1:0] done_pipe_reg;
  reg [   TAG_W-1:0] tag_pipe_reg [0:DONE_DELAY-1];

  integer stage;

  always @(posedge clk) begin
    if (rst) begin
      done_pipe_reg <= {DONE_DELAY{1'b0}};
    end else begin
      done_pipe_reg <= {done_pipe_reg[DONE_DELAY-2:0], run_end && run_last_reg};
    end
  end

  always @(posedge clk) begin
    tag_pipe_reg[0] <= run_tag_reg;
    for (stage = 1; stage < DONE_DELAY; stage = stage + 1) begin
      tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
    end
  end

  assign capture_done = done_pipe_reg[DONE_DELAY-1];
  assign capture_tag  = tag_pipe_reg[DONE_DELAY-1];

  // Every multiply-accumulator keeps its own copy of the sequence, to bound
  // the fan-out of the phase and the flags
  wire [MACS*2*SUM_W-1:0] lane_sum;
  wire [      MACS*8-1:0] lane_capture;

  genvar mac, step;
  generate
    for (mac = 0; mac < MACS; mac = mac + 1) begin : g_mac
      (* keep *)reg               valid_copy_reg;
      (* keep *)reg               first_copy_reg;
      (* keep *)reg               last_copy_reg;
      (* keep *)reg  [       2:0] phase_copy_reg;
      wire [CPLX_W-1:0] row_option     [0:PHASES-1];
      wire [CPLX_W-1:0] column_option  [0:PHASES-1];

      always @(posedge clk) begin
        if (rst) begin
          valid_copy_reg <= 1'b0;
          first_copy_reg <= 1'b0;
          last_copy_reg  <= 1'b0;
          phase_copy_reg <= 3'd0;
        end else begin
          valid_copy_reg <= run_valid_next;
          first_copy_reg <= run_first_next;
          last_copy_reg  <= run_last_next;
          phase_copy_reg <= phase_next;
        end
      end

      // Phase p forms entries p x MACS to p x MACS + MACS - 1
      for (step = 0; step < PHASES; step = step + 1) begin : g_step
        localparam integer Q = step * MACS + mac;
        localparam integer ROW = (Q < PRODUCTS) ? row_of(Q) : 0;
        localparam integer COLUMN = (Q < PRODUCTS) ? column_of(Q) : 0;

        assign row_option[step]    = run_data_reg[ROW*CPLX_W+:CPLX_W];
        assign column_option[step] = run_data_reg[COLUMN*CPLX_W+:CPLX_W];
      end

      // Register the operands of the next phase, the first one of a bin
      // being taken or the one after the current phase, so that the lane's
      // multiply stage starts from registers
      localparam integer FIRST_ROW = row_of(mac);
      localparam integer FIRST_COLUMN = column_of(mac);

      wire [LANES*CPLX_W-1:0] taken_data = take_wait ? wait_data_reg : bin_data;
      wire [             2:0] phase_after = phase_copy_reg + 3'd1;
      reg  [      CPLX_W-1:0] row_operand_reg;
      reg  [      CPLX_W-1:0] column_operand_reg;

      always @(posedge clk) begin
        if (take_wait || take_new) begin
          row_operand_reg    <= taken_data[FIRST_ROW*CPLX_W+:CPLX_W];
          column_operand_reg <= taken_data[FIRST_COLUMN*CPLX_W+:CPLX_W];
        end else begin
          row_operand_reg    <= row_option[phase_after];
          column_operand_reg <= column_option[phase_after];
        end
      end

      bw_cov_mac_lane #(
          .SUM_W(SUM_W)
      ) u_lane (
          .clk        (clk),
          .rst        (rst),
          .valid      (valid_copy_reg),
          .first      (first_copy_reg),
          .last       (last_copy_reg),
          .phase      (phase_copy_reg),
          .row_lane   (row_operand_reg),
          .column_lane(column_operand_reg),
          .sum        (lane_sum[mac*2*SUM_W+:2*SUM_W]),
          .capture    (lane_capture[mac*8+:8])
      );
    end
  endgenerate

  // Stage the period sums in a chain in entry order, and shift it four entries
  // at a time into the block accumulators. The shift enable is copied per
  // group of eight entries and acts one clock after drain.
  reg  [       GROUPS-1:0] drain_copy_reg;
  wire [CHAIN*ENTRY_W-1:0] chain;

  always @(posedge clk) begin
    if (rst) begin
      drain_copy_reg <= {GROUPS{1'b0}};
    end else begin
      drain_copy_reg <= {GROUPS{drain}};
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < CHAIN; entry = entry + 1) begin : g_chain
      localparam integer MAC = entry % MACS;
      localparam integer PHASE = entry / MACS;

      if (entry < PRODUCTS) begin : g_product
        reg  [ENTRY_W-1:0] entry_reg;
        wire [ENTRY_W-1:0] shifted;

        if (entry + 4 < CHAIN) begin : g_inner
          assign shifted = chain[(entry+4)*ENTRY_W+:ENTRY_W];
        end else begin : g_tail
          assign shifted = {ENTRY_W{1'b0}};
        end

        always @(posedge clk) begin
          if (lane_capture[MAC*8+PHASE]) begin
            entry_reg <= lane_sum[MAC*2*SUM_W+:2*SUM_W];
          end else if (drain_copy_reg[entry/GROUP]) begin
            entry_reg <= shifted;
          end
        end

        assign chain[entry*ENTRY_W+:ENTRY_W] = entry_reg;
      end else begin : g_pad
        assign chain[entry*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end
    end
  endgenerate

  assign drain_data = chain[4*ENTRY_W-1:0];

endmodule
