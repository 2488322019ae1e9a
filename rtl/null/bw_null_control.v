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
    output wire                       write_push,
    output wire [                9:0] write_addr,
    input  wire                       write_pop,
    output wire                       set_wr_bank,
    input  wire                       first_bank_busy,
    input  wire                       set_applied_valid,
    input  wire                       set_applied_bank,
    input  wire                       set_waiting,
    input  wire                       set_discard,
    output wire                       round_ready,
    output wire                       set_done,
    output wire                       set_done_bank,
    output wire                       set_done_host_bank,
    output wire [          LANES-1:0] set_done_mask,
    output wire                       status_solving,
    output wire [                3:0] load_shift,
    output wire                       factored,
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
    output wire                       word_bank,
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
    output wire                       op_bank,
    output wire                       sum_event,
    output wire [`BW_NULL_KIND_W-1:0] sum_kind,
    output wire [                3:0] sum_row,
    output wire                       scaled_event,
    output wire [`BW_NULL_KIND_W-1:0] scaled_kind,
    output wire [                3:0] scaled_row,
    output wire [                3:0] scaled_base,
    output wire                       scaled_bank,
    output wire                       back_valid,
    output wire                       back_first,
    output wire                       back_output,
    output wire                       back_bank,
    output wire [   $clog2(MACS)-1:0] back_mac,
    output wire [                3:0] back_element,
    output wire                       recip_start,
    output wire [   $clog2(MACS)-1:0] recip_mac
);

  localparam MAC_W = $clog2(MACS);
  localparam KIND_W = `BW_NULL_KIND_W;
  localparam GROUPS = 64 / MACS;
  localparam GROUP_W = $clog2(GROUPS);
  localparam [MAC_W-1:0] LAST_MAC = MAC_W'(MACS - 1);
  localparam [3:0] LAST_ELEMENT = 4'(LANES - 1);
  localparam [4:0] MAC_STEP = 5'(MACS);
  localparam [GROUP_W:0] ALL_GROUPS = (GROUP_W + 1)'(GROUPS);

  // Clocks from an operation to its sum, its scaled result and its weight
  localparam SUM_DELAY = 4;
  localparam SCALED_DELAY = 8;
  localparam WRITE_DELAY = 3;
  localparam READ_DELAY = 2;
  localparam WORD_DELAY = 3;
  localparam [12:0] SOLVE_CLOCKS = 13'd7000;

  // Waits between steps, in clocks less two
  localparam [4:0] WAIT_EXPONENT = 5'd0;
  localparam [4:0] WAIT_LOAD = 5'd5;
  localparam [4:0] WAIT_PIVOT = 5'd20;
  localparam [4:0] WAIT_COLUMN = 5'd7;
  localparam [4:0] WAIT_FORM = 5'd1;
  localparam [4:0] WAIT_RECIP = 5'd15;
  // The output starts a clock early, which the extra clock of its weights
  // in the scale pipeline takes up again
  localparam [4:0] WAIT_SCALE = 5'd15;
  localparam [3:0] RESULT_READY = 4'd8;
  localparam [3:0] HANDOFF = 4'd9;
  localparam [3:0] WRITE_SLOTS = 4'd8;

  // Phases of the factorization and substitution
  localparam [3:0] PHASE_IDLE = 4'd0;
  localparam [3:0] PHASE_TRACE = 4'd1;
  localparam [3:0] PHASE_ENTRIES = 4'd2;
  localparam [3:0] PHASE_PIVOT = 4'd3;
  localparam [3:0] PHASE_COLUMN = 4'd4;
  localparam [3:0] PHASE_GROUP = 4'd5;
  localparam [3:0] PHASE_FORWARD = 4'd6;
  localparam [3:0] PHASE_BACKWARD = 4'd7;
  localparam [3:0] PHASE_FINISH = 4'd8;
  localparam [3:0] PHASE_WAIT = 4'd9;

  // Steps of the forms and output
  localparam [2:0] BACK_IDLE = 3'd0;
  localparam [2:0] BACK_FORM = 3'd1;
  localparam [2:0] BACK_RECIP = 3'd2;
  localparam [2:0] BACK_OUTPUT = 3'd3;
  localparam [2:0] BACK_WAIT = 3'd4;
  localparam [2:0] BACK_CLOSE = 3'd5;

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
  reg [GROUP_W:0] group_reg;
  reg [GROUP_W:0] group_next;
  reg [3:0] ready_reg;
  reg [3:0] ready_next;
  reg half_reg;
  reg host_bank_reg;
  reg set_bank_reg;
  reg [3:0] load_reg;
  reg [LANES-1:0] mask_reg;
  reg [15:0] active_reg;
  reg [12:0] clock_reg;

  // Progress of the three sequences, in groups
  reg [GROUP_W:0] fetch_group_reg;
  reg [GROUP_W:0] fetched_reg;
  reg [GROUP_W:0] handed_reg;
  reg [GROUP_W:0] finished_reg;
  reg [3:0] outstanding_reg;
  reg issued_reg;
  reg [9:0] issued_addr_reg;

  wire idle = phase_reg == PHASE_IDLE;
  wire accept = round_valid && cfg_null && (idle || set_discard) && !set_waiting;
  localparam [16:0] BUILT = (17'd1 << LANES) - 17'd1;
  wire [15:0] built = BUILT[15:0];
  wire [15:0] mask_wide = {{(16 - LANES) {1'b0}}, round_mask};
  localparam [GROUP_W+1:0] BANKS_AHEAD = 2;
  wire [GROUP_W+1:0] bank_limit = {1'b0, finished_reg} + BANKS_AHEAD;
  wire group_ready = (group_reg < fetched_reg) && ({1'b0, group_reg} < bank_limit);
  wire drained = (finished_reg == ALL_GROUPS) &&
      ((outstanding_reg == 4'd0) || (outstanding_reg == 4'd1 && write_pop));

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
  reg finish;
  reg handoff;

  always @(*) begin
    phase_next  = phase_reg;
    after_next  = after_reg;
    wait_next   = wait_reg;
    row_next    = row_reg;
    col_next    = col_reg;
    base_next   = base_reg;
    entry_next  = entry_reg;
    group_next  = group_reg;
    ready_next  = (ready_reg != 4'd0) ? ready_reg - 4'd1 : 4'd0;
    issue       = 1'b0;
    issue_first = 1'b0;
    issue_last  = 1'b0;
    issue_zero  = 1'b0;
    issue_kind  = `BW_NULL_PIVOT;
    est_issue   = 1'b0;
    est_trace   = 1'b0;
    finish      = 1'b0;
    handoff     = 1'b0;

    case (phase_reg)
      PHASE_IDLE: begin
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
            after_next = PHASE_GROUP;
            group_next = {(GROUP_W + 1) {1'b0}};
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
          base_next = base_reg + MAC_STEP;
          if (base_reg + MAC_STEP > 5'd15) begin
            phase_next = PHASE_WAIT;
            wait_next  = WAIT_COLUMN;
            after_next = PHASE_PIVOT;
            row_next   = row_reg + 4'd1;
          end
        end
      end

      // Next group once its weights are in and its solution bank is free
      PHASE_GROUP: begin
        row_next = 4'd0;
        col_next = 4'd0;
        if (group_reg == ALL_GROUPS) begin
          phase_next = PHASE_FINISH;
        end else if (group_ready) begin
          phase_next = PHASE_FORWARD;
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
              phase_next = PHASE_GROUP;
              group_next = group_reg + 1'b1;
              handoff    = 1'b1;
            end
          end
        end
      end

      // Report the set once written, no earlier than the fixed solve time
      PHASE_FINISH: begin
        if (drained && clock_reg >= SOLVE_CLOCKS - 13'd2) begin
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
      group_next = {(GROUP_W + 1) {1'b0}};
    end

    // Start a round, also one handed over in the clock of a discard pulse
    if (accept) begin
      phase_next = PHASE_TRACE;
      row_next   = 4'd0;
      group_next = {(GROUP_W + 1) {1'b0}};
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
      group_reg <= {(GROUP_W + 1) {1'b0}};
      ready_reg <= 4'd0;
    end else begin
      phase_reg <= phase_next;
      after_reg <= after_next;
      wait_reg  <= wait_next;
      row_reg   <= row_next;
      col_reg   <= col_next;
      base_reg  <= base_next;
      entry_reg <= entry_next;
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
      set_bank_reg  <= set_applied_valid ? !set_applied_bank : first_bank_busy;
      load_reg      <= cfg_load;
      mask_reg      <= round_mask;
      active_reg    <= built & ~mask_wide;
    end
  end

  // Count the clocks since the handover
  always @(posedge clk) begin
    if (rst || accept) begin
      clock_reg <= 13'd0;
    end else if (!idle && clock_reg != 13'h1fff) begin
      clock_reg <= clock_reg + 13'd1;
    end
  end

  // Fetch the quiescent weights a group ahead, into the bank that its
  // group two earlier has left
  reg fetch_active_reg;
  reg [MAC_W-1:0] fetch_mac_reg;
  reg [3:0] fetch_col_reg;
  reg [1:0] landing_reg;

  wire fetch_here = active_reg[fetch_col_reg];
  wire fetch_start = !idle && !fetch_active_reg && (fetch_group_reg < ALL_GROUPS) &&
      ({1'b0, fetch_group_reg} < bank_limit) && !set_discard;
  wire fetch_step = fetch_active_reg && (!fetch_here || null_cb_ready) && !set_discard;
  wire fetch_last = fetch_step && (fetch_col_reg == 4'd15) && (fetch_mac_reg == LAST_MAC);

  always @(posedge clk) begin
    if (rst || set_discard || accept) begin
      fetch_active_reg <= 1'b0;
      fetch_group_reg  <= {(GROUP_W + 1) {1'b0}};
      fetched_reg      <= {(GROUP_W + 1) {1'b0}};
      fetch_mac_reg    <= {MAC_W{1'b0}};
      fetch_col_reg    <= 4'd0;
      landing_reg      <= 2'd0;
    end else begin
      if (fetch_start) begin
        fetch_active_reg <= 1'b1;
      end
      if (fetch_step) begin
        fetch_col_reg <= fetch_col_reg + 4'd1;
        if (fetch_col_reg == 4'd15) begin
          fetch_mac_reg <= fetch_mac_reg + 1'b1;
        end
      end
      if (fetch_last) begin
        fetch_active_reg <= 1'b0;
        fetch_group_reg  <= fetch_group_reg + 1'b1;
        landing_reg      <= 2'(WORD_DELAY);
      end else if (landing_reg != 2'd0) begin
        landing_reg <= landing_reg - 2'd1;
        if (landing_reg == 2'd1) begin
          fetched_reg <= fetched_reg + 1'b1;
        end
      end
    end
  end

  // Hand each solved group to the forms once its last row has landed
  reg [3:0] handoff_reg;

  always @(posedge clk) begin
    if (rst || set_discard || accept) begin
      handoff_reg <= 4'd0;
      handed_reg  <= {(GROUP_W + 1) {1'b0}};
    end else if (handoff) begin
      handoff_reg <= HANDOFF;
    end else if (handoff_reg != 4'd0) begin
      handoff_reg <= handoff_reg - 4'd1;
      if (handoff_reg == 4'd1) begin
        handed_reg <= handed_reg + 1'b1;
      end
    end
  end

  // Forms, reciprocals and output of one group at a time
  reg [2:0] back_reg;
  reg [2:0] back_after_reg;
  reg [4:0] back_wait_reg;
  reg [MAC_W-1:0] back_mac_reg;
  reg [3:0] back_col_reg;

  wire back_bank_value = finished_reg[0];
  wire [GROUP_W-1:0] back_group = finished_reg[GROUP_W-1:0];
  wire [5:0] back_direction = {back_group, back_mac_reg};
  wire back_form = back_reg == BACK_FORM;
  wire [3:0] outstanding_next = outstanding_reg + {3'd0, issued_reg} - {3'd0, write_pop};
  wire back_write = (back_reg == BACK_OUTPUT) && (outstanding_next < WRITE_SLOTS);
  wire back_recip = back_reg == BACK_RECIP;
  wire back_last_col = back_form ? (back_col_reg == 4'd15) : (back_col_reg == LAST_ELEMENT);

  always @(posedge clk) begin
    if (rst || set_discard || accept) begin
      back_reg       <= BACK_IDLE;
      back_after_reg <= BACK_IDLE;
      back_wait_reg  <= 5'd0;
      back_mac_reg   <= {MAC_W{1'b0}};
      back_col_reg   <= 4'd0;
      finished_reg   <= {(GROUP_W + 1) {1'b0}};
    end else begin
      case (back_reg)
        BACK_IDLE: begin
          if (finished_reg < handed_reg) begin
            back_reg     <= BACK_FORM;
            back_mac_reg <= {MAC_W{1'b0}};
            back_col_reg <= 4'd0;
          end
        end
        BACK_FORM, BACK_OUTPUT: begin
          if (back_form || back_write) begin
            back_col_reg <= back_last_col ? 4'd0 : back_col_reg + 4'd1;
            if (back_last_col) begin
              back_mac_reg <= back_mac_reg + 1'b1;
              if (back_mac_reg == LAST_MAC) begin
                back_mac_reg <= {MAC_W{1'b0}};
                if (back_form) begin
                  back_reg       <= BACK_WAIT;
                  back_wait_reg  <= WAIT_FORM;
                  back_after_reg <= BACK_RECIP;
                end else begin
                  back_reg <= BACK_CLOSE;
                end
              end
            end
          end
        end
        BACK_RECIP: begin
          back_reg       <= BACK_WAIT;
          back_wait_reg  <= WAIT_RECIP;
          back_after_reg <= BACK_RECIP;
          back_mac_reg   <= back_mac_reg + 1'b1;
          if (back_mac_reg == LAST_MAC) begin
            back_wait_reg  <= WAIT_SCALE;
            back_after_reg <= BACK_OUTPUT;
            back_mac_reg   <= {MAC_W{1'b0}};
          end
        end
        // Close the group a clock after its last weight, as the weight lands
        BACK_CLOSE: begin
          back_reg     <= BACK_IDLE;
          finished_reg <= finished_reg + 1'b1;
        end
        default: begin
          back_wait_reg <= back_wait_reg - 5'd1;
          if (back_wait_reg == 5'd0) begin
            back_reg <= back_after_reg;
          end
        end
      endcase
    end
  end

  // Hold each weight issue for the clock by which it leads its weight
  always @(posedge clk) begin
    if (rst || set_discard) begin
      issued_reg <= 1'b0;
    end else begin
      issued_reg <= back_write;
    end
  end

  always @(posedge clk) begin
    issued_addr_reg <= {back_direction, back_col_reg};
  end

  // Weights issued and not yet written, counted from the clock after the
  // issue. The issue itself looks a clock ahead at the count, so that it
  // waits for the queue exactly as an issue in the next clock would.
  always @(posedge clk) begin
    if (rst || set_discard || accept) begin
      outstanding_reg <= 4'd0;
    end else begin
      outstanding_reg <= outstanding_next;
    end
  end

  // Delay the reads to their data
  localparam EST_LINE_W = 12;
  localparam WORD_LINE_W = 2 + MAC_W + 4;
  reg [EST_LINE_W-1:0] est_line_reg[0:READ_DELAY-1];
  reg [WORD_LINE_W-1:0] word_line_reg[0:WORD_DELAY-1];
  reg exponent_reg;
  reg loaded_reg;
  reg loaded_late_reg;
  reg loaded_last_reg;
  integer stage;

  wire [EST_LINE_W-1:0] est_data_line = est_line_reg[READ_DELAY-1];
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
      loaded_reg <= 1'b0;
      loaded_late_reg <= 1'b0;
      loaded_last_reg <= 1'b0;
    end else begin
      est_line_reg[0] <= {
        est_issue, est_trace, est_last_trace, est_last_entry, row_reg, est_trace ? row_reg : col_reg
      };
      word_line_reg[0] <= {
        fetch_step && fetch_here, fetch_group_reg[0], fetch_mac_reg, fetch_col_reg
      };
      for (stage = 1; stage < READ_DELAY; stage = stage + 1) begin
        est_line_reg[stage] <= est_line_reg[stage-1];
      end
      for (stage = 1; stage < WORD_DELAY; stage = stage + 1) begin
        word_line_reg[stage] <= word_line_reg[stage-1];
      end
      exponent_reg <= est_data_line[11] && est_data_line[9];
      loaded_reg <= est_data_line[11] && est_data_line[8];
      loaded_late_reg <= loaded_reg;
      loaded_last_reg <= loaded_late_reg;
    end
  end

  wire [WORD_LINE_W-1:0] word_data_line = word_line_reg[WORD_DELAY-1];

  // Delay the operations to their sums, scaled results and weights
  localparam SUM_LINE_W = 1 + KIND_W + 4;
  localparam SCALED_LINE_W = 2 + KIND_W + 4 + 4;
  localparam WRITE_LINE_W = 1 + 6 + 4;
  reg [SUM_LINE_W-1:0] sum_line_reg[0:SUM_DELAY-1];
  reg [SCALED_LINE_W-1:0] scaled_line_reg[0:SCALED_DELAY-1];
  reg [WRITE_LINE_W-1:0] write_line_reg[0:WRITE_DELAY-1];
  reg finish_reg;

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
      finish_reg <= 1'b0;
    end else begin
      sum_line_reg[0] <= {issue && issue_last, issue_kind, row_reg};
      scaled_line_reg[0] <= {issue && issue_last, group_reg[0], issue_kind, row_reg, base_reg[3:0]};
      write_line_reg[0] <= {issued_reg, issued_addr_reg};
      for (stage = 1; stage < SUM_DELAY; stage = stage + 1) begin
        sum_line_reg[stage] <= sum_line_reg[stage-1];
      end
      for (stage = 1; stage < SCALED_DELAY; stage = stage + 1) begin
        scaled_line_reg[stage] <= scaled_line_reg[stage-1];
      end
      for (stage = 1; stage < WRITE_DELAY; stage = stage + 1) begin
        write_line_reg[stage] <= write_line_reg[stage-1];
      end
      finish_reg <= finish;
    end
  end

  wire [SUM_LINE_W-1:0] sum_out = sum_line_reg[SUM_DELAY-1];
  wire [SCALED_LINE_W-1:0] scaled_out = scaled_line_reg[SCALED_DELAY-1];
  wire [WRITE_LINE_W-1:0] write_out = write_line_reg[WRITE_DELAY-1];

  // Offer the next clock to a round while nulling is on, the solver idle
  // and no set complete. The two clocks after the last step count as
  // complete, because set_done comes in the first and bw_framer raises
  // set_waiting one clock after it.
  reg round_ready_reg;
  reg done_due_reg;

  always @(posedge clk) begin
    if (rst) begin
      round_ready_reg <= 1'b0;
      done_due_reg    <= 1'b0;
    end else begin
      round_ready_reg <= cfg_null && !set_waiting && (phase_next == PHASE_IDLE) && !finish &&
          !done_due_reg;
      done_due_reg <= finish;
    end
  end

  assign status_solving = !idle;
  assign load_shift = load_reg;
  assign factored = (back_reg == BACK_IDLE) && (finished_reg == {(GROUP_W + 1) {1'b0}}) &&
      (handed_reg != {(GROUP_W + 1) {1'b0}}) && !set_discard;

  // Skip the abandoned round's read in the clock of a handover, whose old half is bw_cov's again
  assign est_rd_valid = est_issue && !accept;
  assign est_rd_half = half_reg;
  assign est_rd_pair = est_trace ? diagonal_entry(row_reg) : entry_reg;

  assign null_cb_valid = fetch_active_reg && fetch_here && !set_discard;
  assign null_cb_bank = host_bank_reg;
  assign null_cb_addr = {fetch_group_reg[GROUP_W-1:0], fetch_mac_reg, fetch_col_reg};

  assign write_push = write_out[WRITE_LINE_W-1];
  assign write_addr = write_out[9:0];
  assign set_wr_bank = set_bank_reg;
  assign round_ready = round_ready_reg;
  assign set_done = finish_reg && !set_discard;
  assign set_done_bank = set_bank_reg;
  assign set_done_host_bank = host_bank_reg;
  assign set_done_mask = mask_reg;

  assign element_active = active_reg;
  assign round_clear = accept;
  assign trace_valid = est_data_line[11] && est_data_line[10];
  assign exponent_valid = exponent_reg;
  assign entry_valid = est_data_line[11] && !est_data_line[10];
  assign load_valid = loaded_last_reg;
  assign entry_row = est_data_line[7:4];
  assign entry_col = est_data_line[3:0];

  assign word_valid = word_data_line[WORD_LINE_W-1];
  assign word_bank = word_data_line[WORD_LINE_W-2];
  assign word_mac = word_data_line[4+:MAC_W];
  assign word_element = word_data_line[3:0];

  assign op_valid = issue && !set_discard;
  assign op_first = issue_first;
  assign op_last = issue_last;
  assign op_zero = issue_zero;
  assign op_kind = issue_kind;
  assign op_row = row_reg;
  assign op_col = col_reg;
  assign op_base = base_reg[3:0];
  assign op_bank = group_reg[0];

  assign sum_event = sum_out[SUM_LINE_W-1];
  assign sum_kind = sum_out[SUM_LINE_W-2-:KIND_W];
  assign sum_row = sum_out[3:0];

  assign scaled_event = scaled_out[SCALED_LINE_W-1];
  assign scaled_bank = scaled_out[SCALED_LINE_W-2];
  assign scaled_kind = scaled_out[SCALED_LINE_W-3-:KIND_W];
  assign scaled_row = scaled_out[7:4];
  assign scaled_base = scaled_out[3:0];

  assign back_valid = (back_form || back_write) && !set_discard;
  assign back_first = back_col_reg == 4'd0;
  assign back_output = back_reg == BACK_OUTPUT;
  assign back_bank = back_bank_value;
  assign back_mac = back_mac_reg;
  assign back_element = back_col_reg;

  assign recip_start = back_recip && !set_discard;
  assign recip_mac = back_mac_reg;

endmodule
