// Solver schedule

`include "bw_null_defs.vh"

module bw_null_control #(
    parameter LANES = 16,
    parameter MACS  = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       cfg_null,
    input  wire [                3:0] cfg_load,
    input  wire                       cfg_bank,
    // Round handover
    input  wire                       round_valid,
    input  wire                       round_half,
    input  wire [          LANES-1:0] round_mask,
    // Estimate reads
    output wire                       est_rd_valid,
    output wire                       est_rd_half,
    output wire [                7:0] est_rd_pair,
    // Codebook reads
    output wire                       null_cb_valid,
    input  wire                       null_cb_ready,
    output wire                       null_cb_bank,
    output wire [                9:0] null_cb_addr,
    // Set writes and ownership
    output wire                       set_wr_valid,
    output wire                       set_wr_bank,
    output wire [                9:0] set_wr_addr,
    input  wire [                1:0] set_bank_busy,
    input  wire                       set_applied_valid,
    input  wire                       set_applied_bank,
    input  wire                       set_waiting,
    input  wire                       set_discard,
    output wire                       set_done,
    output wire                       set_done_bank,
    output wire                       set_done_host_bank,
    output wire [          LANES-1:0] set_done_mask,
    output wire                       status_solving,
    output wire [                3:0] load_shift,
    // Engine controls
    output wire [               15:0] element_active,
    output wire                       round_clear,
    output wire                       trace_valid,
    output wire                       exponent_valid,
    output wire                       entry_valid,
    output wire                       load_valid,
    output wire [                3:0] entry_row,
    output wire [                3:0] entry_col,
    output wire                       word_valid,
    output wire [   $clog2(MACS)-1:0] word_mac,
    output wire [                3:0] word_element,
    output wire                       op_valid,
    output wire                       op_first,
    output wire                       op_last,
    output wire                       op_zero,
    output wire [`BW_NULL_KIND_W-1:0] op_kind,
    output wire [                3:0] op_row,
    output wire [                3:0] op_col,
    output wire [                3:0] op_base,
    output wire [   $clog2(MACS)-1:0] op_mac,
    output wire                       sum_event,
    output wire [`BW_NULL_KIND_W-1:0] sum_kind,
    output wire [                3:0] sum_row,
    output wire [                3:0] sum_col,
    output wire [   $clog2(MACS)-1:0] sum_mac,
    output wire                       scaled_event,
    output wire [`BW_NULL_KIND_W-1:0] scaled_kind,
    output wire [                3:0] scaled_row,
    output wire [                3:0] scaled_base,
    output wire                       recip_start,
    output wire [   $clog2(MACS)-1:0] recip_mac
);

  localparam MAC_W = $clog2(MACS);
  localparam KIND_W = `BW_NULL_KIND_W;
  localparam GROUPS = 64 / MACS;
  localparam GROUP_W = $clog2(GROUPS);
  localparam [MAC_W-1:0] LAST_MAC = MAC_W'(MACS - 1);
  localparam [3:0] LAST_ELEMENT = 4'(LANES - 1);
  localparam [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  // Clocks from an operation to its sum and to its scaled result
  localparam SUM_DELAY = 4;
  localparam SCALED_DELAY = 8;
  localparam WRITE_DELAY = 5;
  localparam READ_DELAY = 2;
  localparam WORD_DELAY = 3;
  localparam [12:0] SOLVE_CLOCKS = 13'd7000;

  // Waits between phases, in clocks less two
  localparam [4:0] WAIT_EXPONENT = 5'd0;
  localparam [4:0] WAIT_LOAD = 5'd2;
  localparam [4:0] WAIT_PIVOT = 5'd20;
  localparam [4:0] WAIT_COLUMN = 5'd7;
  localparam [4:0] WAIT_FETCH = 5'd1;
  localparam [4:0] WAIT_FORM = 5'd3;
  localparam [4:0] WAIT_RECIP = 5'd15;
  localparam [4:0] WAIT_SCALE = 5'd16;
  localparam [4:0] WAIT_OUTPUT = 5'd2;
  localparam [4:0] WAIT_FINISH = 5'd3;
  localparam [3:0] RESULT_READY = 4'd8;

  // Phases
  localparam [3:0] PHASE_IDLE = 4'd0;
  localparam [3:0] PHASE_TRACE = 4'd1;
  localparam [3:0] PHASE_ENTRIES = 4'd2;
  localparam [3:0] PHASE_PIVOT = 4'd3;
  localparam [3:0] PHASE_COLUMN = 4'd4;
  localparam [3:0] PHASE_FETCH = 4'd5;
  localparam [3:0] PHASE_QFORM = 4'd6;
  localparam [3:0] PHASE_FORWARD = 4'd7;
  localparam [3:0] PHASE_BACKWARD = 4'd8;
  localparam [3:0] PHASE_PFORM = 4'd9;
  localparam [3:0] PHASE_RECIP = 4'd10;
  localparam [3:0] PHASE_OUTPUT = 4'd11;
  localparam [3:0] PHASE_FINISH = 4'd12;
  localparam [3:0] PHASE_WAIT = 4'd13;

  reg [3:0] phase_reg;
  reg [3:0] phase_next;
  reg [3:0] after_reg;
  reg [3:0] after_next;
  reg [4:0] wait_reg;
  reg [4:0] wait_next;
  reg [3:0] row_reg;
  reg [3:0] row_next;
  reg [3:0] col_reg;
  reg [3:0] col_next;
  reg [4:0] base_reg;
  reg [4:0] base_next;
  reg [7:0] entry_reg;
  reg [7:0] entry_next;
  reg [MAC_W-1:0] mac_reg;
  reg [MAC_W-1:0] mac_next;
  reg [GROUP_W-1:0] group_reg;
  reg [GROUP_W-1:0] group_next;
  reg [3:0] ready_reg;
  reg [3:0] ready_next;
  reg half_reg;
  reg host_bank_reg;
  reg set_bank_reg;
  reg [3:0] load_reg;
  reg [LANES-1:0] mask_reg;
  reg [15:0] active_reg;

  wire idle = phase_reg == PHASE_IDLE;
  wire accept = round_valid && cfg_null && idle && !set_waiting;
  wire [15:0] built = (16'd1 << LANES) - 16'd1;
  wire [15:0] mask_wide = {{(16 - LANES) {1'b0}}, round_mask};
  wire fetch_here = active_reg[col_reg];
  wire bank_ready = !set_bank_busy[set_bank_reg];

  // Index of the upper-triangle entry (row, row)
  function [7:0] diagonal_entry;
    input [3:0] row;
    reg [7:0] wide;
    begin
      wide = {4'd0, row};
      diagonal_entry = (wide << 4) - ((wide * (wide - 8'd1)) >> 1);
    end
  endfunction

  // Operation of the current clock
  reg issue;
  reg issue_first;
  reg issue_last;
  reg issue_zero;
  reg [KIND_W-1:0] issue_kind;
  reg est_issue;
  reg est_trace;
  reg word_issue;
  reg word_read;
  reg recip_issue;
  reg finish;

  always @(*) begin
    phase_next  = phase_reg;
    after_next  = after_reg;
    wait_next   = wait_reg;
    row_next    = row_reg;
    col_next    = col_reg;
    base_next   = base_reg;
    entry_next  = entry_reg;
    mac_next    = mac_reg;
    group_next  = group_reg;
    ready_next  = (ready_reg != 4'd0) ? ready_reg - 4'd1 : 4'd0;
    issue       = 1'b0;
    issue_first = 1'b0;
    issue_last  = 1'b0;
    issue_zero  = 1'b0;
    issue_kind  = `BW_NULL_PIVOT;
    est_issue   = 1'b0;
    est_trace   = 1'b0;
    word_issue  = 1'b0;
    word_read   = 1'b0;
    recip_issue = 1'b0;
    finish      = 1'b0;

    case (phase_reg)
      PHASE_IDLE: begin
        if (accept) begin
          phase_next = PHASE_TRACE;
          row_next   = 4'd0;
        end
      end

      // Read the diagonal for the trace
      PHASE_TRACE: begin
        est_issue = 1'b1;
        est_trace = 1'b1;
        row_next  = row_reg + 4'd1;
        if (row_reg == 4'd15) begin
          phase_next = PHASE_WAIT;
          wait_next  = WAIT_EXPONENT;
          after_next = PHASE_ENTRIES;
          row_next   = 4'd0;
          col_next   = 4'd0;
          entry_next = 8'd0;
        end
      end

      // Read every entry, row by row
      PHASE_ENTRIES: begin
        est_issue  = 1'b1;
        entry_next = entry_reg + 8'd1;
        col_next   = col_reg + 4'd1;
        if (col_reg == 4'd15) begin
          row_next = row_reg + 4'd1;
          col_next = row_reg + 4'd1;
        end
        if (entry_reg == 8'd135) begin
          phase_next = PHASE_WAIT;
          wait_next  = WAIT_LOAD;
          after_next = PHASE_PIVOT;
          row_next   = 4'd0;
          col_next   = 4'd0;
        end
      end

      // Pivot of column row_reg on lane 0
      PHASE_PIVOT: begin
        issue       = 1'b1;
        issue_kind  = `BW_NULL_PIVOT;
        issue_first = col_reg == 4'd0;
        issue_zero  = row_reg == 4'd0;
        issue_last  = issue_zero || (col_reg == row_reg - 4'd1);
        col_next    = col_reg + 4'd1;
        if (issue_last) begin
          phase_next = PHASE_WAIT;
          wait_next  = WAIT_PIVOT;
          after_next = PHASE_COLUMN;
          col_next   = 4'd0;
          base_next  = {1'b0, row_reg} + 5'd1;
          if (row_reg == 4'd15) begin
            after_next = PHASE_FETCH;
            group_next = {GROUP_W{1'b0}};
            mac_next   = {MAC_W{1'b0}};
          end
        end
      end

      // One pass of rows below the pivot
      PHASE_COLUMN: begin
        issue       = 1'b1;
        issue_kind  = `BW_NULL_COLUMN;
        issue_first = col_reg == 4'd0;
        issue_zero  = row_reg == 4'd0;
        issue_last  = issue_zero || (col_reg == row_reg - 4'd1);
        col_next    = col_reg + 4'd1;
        if (issue_last) begin
          col_next  = 4'd0;
          base_next = base_reg + MACS;
          if (base_reg + MACS > 5'd15) begin
            phase_next = PHASE_WAIT;
            wait_next  = WAIT_COLUMN;
            after_next = PHASE_PIVOT;
            row_next   = row_reg + 4'd1;
          end
        end
      end

      // Quiescent weights of the group, element by element
      PHASE_FETCH: begin
        word_read  = fetch_here;
        word_issue = !fetch_here || null_cb_ready;
        if (word_issue) begin
          col_next = col_reg + 4'd1;
          if (col_reg == 4'd15) begin
            mac_next = mac_reg + 1'b1;
            if (mac_reg == LAST_MAC) begin
              phase_next = PHASE_WAIT;
              wait_next  = WAIT_FETCH;
              after_next = PHASE_QFORM;
              mac_next   = {MAC_W{1'b0}};
            end
          end
        end
      end

      // Power of the quiescent weights
      PHASE_QFORM: begin
        issue       = 1'b1;
        issue_kind  = `BW_NULL_QFORM;
        issue_first = col_reg == 4'd0;
        issue_last  = col_reg == 4'd15;
        col_next    = col_reg + 4'd1;
        if (issue_last) begin
          phase_next = PHASE_FORWARD;
          row_next   = 4'd0;
          col_next   = 4'd0;
        end
      end

      // Forward substitution; the last product of a row waits for the row above
      PHASE_FORWARD: begin
        issue_kind  = `BW_NULL_FORWARD;
        issue_first = col_reg == 4'd0;
        issue_zero  = row_reg == 4'd0;
        issue_last  = issue_zero || (col_reg == row_reg - 4'd1);
        issue       = !issue_last || (ready_reg == 4'd0);
        if (issue) begin
          col_next = col_reg + 4'd1;
          if (issue_last) begin
            ready_next = RESULT_READY;
            col_next   = 4'd0;
            row_next   = row_reg + 4'd1;
            if (row_reg == 4'd15) begin
              phase_next = PHASE_BACKWARD;
              row_next   = 4'd15;
              col_next   = 4'd15;
            end
          end
        end
      end

      // Backward substitution from the last row
      PHASE_BACKWARD: begin
        issue_kind  = `BW_NULL_BACKWARD;
        issue_first = col_reg == 4'd15;
        issue_zero  = row_reg == 4'd15;
        issue_last  = issue_zero || (col_reg == row_reg + 4'd1);
        issue       = !issue_last || (ready_reg == 4'd0);
        if (issue) begin
          col_next = col_reg - 4'd1;
          if (issue_last) begin
            ready_next = RESULT_READY;
            row_next   = row_reg - 4'd1;
            col_next   = 4'd15;
            if (row_reg == 4'd0) begin
              phase_next = PHASE_PFORM;
            end
          end
        end
      end

      // Distortionless form, element 0 last because it is solved last
      PHASE_PFORM: begin
        issue_kind  = `BW_NULL_PFORM;
        issue_first = col_reg == 4'd15;
        issue_last  = col_reg == 4'd0;
        issue       = !issue_last || (ready_reg == 4'd0);
        if (issue) begin
          col_next = col_reg - 4'd1;
          if (issue_last) begin
            phase_next = PHASE_WAIT;
            wait_next  = WAIT_FORM;
            after_next = PHASE_RECIP;
            mac_next   = {MAC_W{1'b0}};
          end
        end
      end

      // Scale of each lane's direction, one at a time
      PHASE_RECIP: begin
        recip_issue = 1'b1;
        phase_next  = PHASE_WAIT;
        wait_next   = WAIT_RECIP;
        after_next  = PHASE_RECIP;
        mac_next    = mac_reg + 1'b1;
        if (mac_reg == LAST_MAC) begin
          wait_next  = WAIT_SCALE;
          after_next = PHASE_OUTPUT;
          mac_next   = {MAC_W{1'b0}};
          col_next   = 4'd0;
        end
      end

      // Adapted weights, one element of one direction per clock
      PHASE_OUTPUT: begin
        issue       = bank_ready;
        issue_kind  = `BW_NULL_OUTPUT;
        issue_first = 1'b1;
        issue_last  = 1'b1;
        if (issue) begin
          col_next = col_reg + 4'd1;
        end
        if (issue && col_reg == LAST_ELEMENT) begin
          col_next = 4'd0;
          mac_next = mac_reg + 1'b1;
          if (mac_reg == LAST_MAC) begin
            mac_next   = {MAC_W{1'b0}};
            phase_next = PHASE_WAIT;
            wait_next  = WAIT_OUTPUT;
            after_next = PHASE_FETCH;
            group_next = group_reg + 1'b1;
            if (group_reg == LAST_GROUP) begin
              wait_next  = WAIT_FINISH;
              after_next = PHASE_FINISH;
            end
          end
        end
      end

      // Report the set no earlier than the fixed solve time
      PHASE_FINISH: begin
        if (clock_reg >= SOLVE_CLOCKS - 13'd2) begin
          finish     = 1'b1;
          phase_next = PHASE_IDLE;
        end
      end

      PHASE_WAIT: begin
        wait_next = wait_reg - 5'd1;
        if (wait_reg == 5'd0) begin
          phase_next = after_reg;
        end
      end

      default: begin
        phase_next = PHASE_IDLE;
      end
    endcase

    if (set_discard) begin
      phase_next = PHASE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_IDLE;
      after_reg <= PHASE_IDLE;
      wait_reg  <= 5'd0;
      row_reg   <= 4'd0;
      col_reg   <= 4'd0;
      base_reg  <= 5'd0;
      entry_reg <= 8'd0;
      mac_reg   <= {MAC_W{1'b0}};
      group_reg <= {GROUP_W{1'b0}};
      ready_reg <= 4'd0;
    end else begin
      phase_reg <= phase_next;
      after_reg <= after_next;
      wait_reg  <= wait_next;
      row_reg   <= row_next;
      col_reg   <= col_next;
      base_reg  <= base_next;
      entry_reg <= entry_next;
      mac_reg   <= mac_next;
      group_reg <= group_next;
      ready_reg <= ready_next;
    end
  end

  // Latch the round and pick the set bank that holds no applied set
  always @(posedge clk) begin
    if (rst) begin
      half_reg      <= 1'b0;
      host_bank_reg <= 1'b0;
      set_bank_reg  <= 1'b0;
      load_reg      <= 4'd0;
      mask_reg      <= {LANES{1'b0}};
      active_reg    <= 16'd0;
    end else if (accept) begin
      half_reg      <= round_half;
      host_bank_reg <= cfg_bank;
      set_bank_reg  <= set_applied_valid ? !set_applied_bank : set_bank_busy[0];
      load_reg      <= cfg_load;
      mask_reg      <= round_mask;
      active_reg    <= built & ~mask_wide;
    end
  end

  // Delay the reads to their data
  localparam EST_LINE_W = 12;
  localparam WORD_LINE_W = 1 + MAC_W + 4;
  reg [EST_LINE_W-1:0] est_line_reg[0:READ_DELAY-1];
  reg [WORD_LINE_W-1:0] word_line_reg[0:WORD_DELAY-1];
  reg exponent_reg;
  reg loaded_reg;
  integer stage;

  wire est_last_trace = est_trace && (row_reg == 4'd15);
  wire est_last_entry = !est_trace && (entry_reg == 8'd135);

  always @(posedge clk) begin
    if (rst || set_discard) begin
      for (stage = 0; stage < READ_DELAY; stage = stage + 1) begin
        est_line_reg[stage] <= {EST_LINE_W{1'b0}};
      end
      for (stage = 0; stage < WORD_DELAY; stage = stage + 1) begin
        word_line_reg[stage] <= {WORD_LINE_W{1'b0}};
      end
      exponent_reg <= 1'b0;
      loaded_reg   <= 1'b0;
    end else begin
      est_line_reg[0] <= {
        est_issue, est_trace, est_last_trace, est_last_entry, row_reg, est_trace ? row_reg : col_reg
      };
      word_line_reg[0] <= {word_issue && word_read && !set_discard, mac_reg, col_reg};
      for (stage = 1; stage < READ_DELAY; stage = stage + 1) begin
        est_line_reg[stage] <= est_line_reg[stage-1];
      end
      for (stage = 1; stage < WORD_DELAY; stage = stage + 1) begin
        word_line_reg[stage] <= word_line_reg[stage-1];
      end
      exponent_reg <= est_line_reg[READ_DELAY-1][11] && est_line_reg[READ_DELAY-1][9];
      loaded_reg   <= est_line_reg[READ_DELAY-1][11] && est_line_reg[READ_DELAY-1][8];
    end
  end

  wire [EST_LINE_W-1:0] est_data_line = est_line_reg[READ_DELAY-1];
  wire [WORD_LINE_W-1:0] word_data_line = word_line_reg[WORD_DELAY-1];

  // Delay the operations to their sums, scaled results and writes
  localparam SUM_LINE_W = 1 + KIND_W + 4 + 4 + MAC_W;
  localparam SCALED_LINE_W = 1 + KIND_W + 4 + 4;
  localparam WRITE_LINE_W = 1 + 6 + 4;
  reg [SUM_LINE_W-1:0] sum_line_reg[0:SUM_DELAY-1];
  reg [SCALED_LINE_W-1:0] scaled_line_reg[0:SCALED_DELAY-1];
  reg [WRITE_LINE_W-1:0] write_line_reg[0:WRITE_DELAY-1];
  reg finish_reg;

  wire [MAC_W-1:0] issue_mac = mac_reg;
  wire [5:0] issue_direction = {group_reg, mac_reg};
  wire issue_write = issue && issue_kind == `BW_NULL_OUTPUT;

  always @(posedge clk) begin
    if (rst || set_discard) begin
      for (stage = 0; stage < SCALED_DELAY; stage = stage + 1) begin
        scaled_line_reg[stage] <= {SCALED_LINE_W{1'b0}};
      end
      for (stage = 0; stage < SUM_DELAY; stage = stage + 1) begin
        sum_line_reg[stage] <= {SUM_LINE_W{1'b0}};
      end
      for (stage = 0; stage < WRITE_DELAY; stage = stage + 1) begin
        write_line_reg[stage] <= {WRITE_LINE_W{1'b0}};
      end
    end else begin
      sum_line_reg[0] <= {issue && issue_last, issue_kind, row_reg, col_reg, issue_mac};
      scaled_line_reg[0] <= {issue && issue_last, issue_kind, row_reg, base_reg[3:0]};
      write_line_reg[0] <= {issue_write, issue_direction, col_reg};
      for (stage = 1; stage < SUM_DELAY; stage = stage + 1) begin
        sum_line_reg[stage] <= sum_line_reg[stage-1];
      end
      for (stage = 1; stage < SCALED_DELAY; stage = stage + 1) begin
        scaled_line_reg[stage] <= scaled_line_reg[stage-1];
      end
      for (stage = 1; stage < WRITE_DELAY; stage = stage + 1) begin
        write_line_reg[stage] <= write_line_reg[stage-1];
      end
    end
  end

  // Count the clocks since the handover
  reg [12:0] clock_reg;

  always @(posedge clk) begin
    if (rst || accept) begin
      clock_reg <= 13'd0;
    end else if (!idle && clock_reg != 13'h1fff) begin
      clock_reg <= clock_reg + 13'd1;
    end
  end

  always @(posedge clk) begin
    if (rst || set_discard) begin
      finish_reg <= 1'b0;
    end else begin
      finish_reg <= finish;
    end
  end

  wire [SUM_LINE_W-1:0] sum_out = sum_line_reg[SUM_DELAY-1];
  wire [SCALED_LINE_W-1:0] scaled_out = scaled_line_reg[SCALED_DELAY-1];
  wire [WRITE_LINE_W-1:0] write_out = write_line_reg[WRITE_DELAY-1];

  assign status_solving = !idle;
  assign load_shift     = load_reg;

  assign est_rd_valid = est_issue;
  assign est_rd_half  = half_reg;
  assign est_rd_pair  = est_trace ? diagonal_entry(row_reg) : entry_reg;

  assign null_cb_valid = word_read && !set_discard;
  assign null_cb_bank  = host_bank_reg;
  assign null_cb_addr  = {group_reg, mac_reg, col_reg};

  assign set_wr_valid       = write_out[WRITE_LINE_W-1];
  assign set_wr_bank        = set_bank_reg;
  assign set_wr_addr        = write_out[9:0];
  assign set_done           = finish_reg;
  assign set_done_bank      = set_bank_reg;
  assign set_done_host_bank = host_bank_reg;
  assign set_done_mask      = mask_reg;

  assign element_active = active_reg;
  assign round_clear    = accept;
  assign trace_valid    = est_data_line[11] && est_data_line[10];
  assign exponent_valid = exponent_reg;
  assign entry_valid    = est_data_line[11] && !est_data_line[10];
  assign load_valid     = loaded_reg;
  assign entry_row      = est_data_line[7:4];
  assign entry_col      = est_data_line[3:0];

  assign word_valid   = word_data_line[WORD_LINE_W-1];
  assign word_mac     = word_data_line[4+:MAC_W];
  assign word_element = word_data_line[3:0];

  assign op_valid = issue && !set_discard;
  assign op_first = issue_first;
  assign op_last  = issue_last;
  assign op_zero  = issue_zero;
  assign op_kind  = issue_kind;
  assign op_row   = row_reg;
  assign op_col   = col_reg;
  assign op_base  = base_reg[3:0];
  assign op_mac   = mac_reg;

  assign sum_event = sum_out[SUM_LINE_W-1];
  assign sum_kind  = sum_out[SUM_LINE_W-2-:KIND_W];
  assign sum_row   = sum_out[8+MAC_W-1:4+MAC_W];
  assign sum_col   = sum_out[4+MAC_W-1:MAC_W];
  assign sum_mac   = sum_out[MAC_W-1:0];

  assign scaled_event = scaled_out[SCALED_LINE_W-1];
  assign scaled_kind  = scaled_out[SCALED_LINE_W-2-:KIND_W];
  assign scaled_row   = scaled_out[7:4];
  assign scaled_base  = scaled_out[3:0];

  assign recip_start = recip_issue && !set_discard;
  assign recip_mac   = mac_reg;

endmodule
