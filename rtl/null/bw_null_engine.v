// Solver engine of one subband

`include "bw_null_defs.vh"

module bw_null_engine #(
    parameter MACS = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [                3:0] cfg_loading,
    input  wire [               15:0] element_active,
    // Estimate
    input  wire                       round_clear,
    input  wire                       set_discard,
    input  wire                       trace_valid,
    input  wire                       exponent_valid,
    input  wire                       entry_valid,
    input  wire                       load_valid,
    input  wire [                3:0] entry_row,
    input  wire [                3:0] entry_col,
    input  wire [               63:0] entry_data,
    // Quiescent weights
    input  wire                       word_valid,
    input  wire                       word_bank,
    input  wire [   $clog2(MACS)-1:0] word_mac,
    input  wire [                3:0] word_element,
    input  wire [               31:0] word_data,
    // Operations
    input  wire                       op_valid,
    input  wire                       op_first,
    input  wire                       op_last,
    input  wire                       op_zero,
    input  wire [`BW_NULL_KIND_W-1:0] op_kind,
    input  wire [                3:0] op_row,
    input  wire [                3:0] op_col,
    input  wire [                3:0] op_base,
    input  wire                       op_bank,
    // Results, aligned with each lane's outputs
    input  wire                       sum_event,
    input  wire [`BW_NULL_KIND_W-1:0] sum_kind,
    input  wire [                3:0] sum_row,
    input  wire                       scaled_event,
    input  wire [`BW_NULL_KIND_W-1:0] scaled_kind,
    input  wire [                3:0] scaled_row,
    input  wire [                3:0] scaled_base,
    input  wire                       scaled_bank,
    // Forms and output
    input  wire                       back_valid,
    input  wire                       back_first,
    input  wire                       back_output,
    input  wire                       back_bank,
    input  wire [   $clog2(MACS)-1:0] back_mac,
    input  wire [                3:0] back_element,
    input  wire                       recip_start,
    input  wire [   $clog2(MACS)-1:0] recip_mac,
    output wire                       fallback,
    output wire                       clamped,
    output wire [                6:0] nonpositive,
    output wire [               31:0] weight,
    output wire                       weight_saturated
);

  localparam VALUE_W = 24;
  localparam SUM_W = 54;
  localparam MAC_W = $clog2(MACS);
  localparam ENTRIES = 120;
  localparam GUARD_FORWARD = 4;
  localparam GUARD_BACKWARD = 1;

  // Register the estimate reads ahead of their scaling. A discard drops the
  // reads still on their way, because the next round can clear the trace in
  // the clock of the pulse, before they would land.
  reg trace_valid_reg;
  reg exponent_valid_reg;
  reg entry_valid_reg;
  reg load_valid_reg;
  reg [3:0] entry_row_reg;
  reg [3:0] entry_col_reg;
  reg [63:0] entry_data_reg;

  always @(posedge clk) begin
    if (rst || set_discard) begin
      trace_valid_reg    <= 1'b0;
      exponent_valid_reg <= 1'b0;
      entry_valid_reg    <= 1'b0;
      load_valid_reg     <= 1'b0;
    end else begin
      trace_valid_reg    <= trace_valid;
      exponent_valid_reg <= exponent_valid;
      entry_valid_reg    <= entry_valid;
      load_valid_reg     <= load_valid;
    end
  end

  always @(posedge clk) begin
    entry_row_reg  <= entry_row;
    entry_col_reg  <= entry_col;
    entry_data_reg <= entry_data;
  end

  // Position of entry (row, col), col < row, in the lower triangle. The
  // start of each row, row * (row - 1) / 2, is a table rather than a
  // multiply, because the read and write selects of the factor depend on it.
  function [6:0] triangle;
    input [3:0] row;
    input [3:0] col;
    reg [6:0] row_start;
    begin
      case (row)
        4'd0, 4'd1: row_start = 7'd0;
        4'd2: row_start = 7'd1;
        4'd3: row_start = 7'd3;
        4'd4: row_start = 7'd6;
        4'd5: row_start = 7'd10;
        4'd6: row_start = 7'd15;
        4'd7: row_start = 7'd21;
        4'd8: row_start = 7'd28;
        4'd9: row_start = 7'd36;
        4'd10: row_start = 7'd45;
        4'd11: row_start = 7'd55;
        4'd12: row_start = 7'd66;
        4'd13: row_start = 7'd78;
        4'd14: row_start = 7'd91;
        default: row_start = 7'd105;
      endcase
      triangle = row_start + {3'd0, col};
    end
  endfunction

  // Round by a signed shift, halves up, then saturate to 24 bits. A right
  // shift adds the last bit shifted out after the shifter, which keeps the
  // rounding carry within the 24 bits that survive the saturation. The clamp
  // flag is returned above the value.
  function [VALUE_W:0] rescale;
    input [31:0] value;
    input signed [6:0] shift;
    reg signed [63:0] wide;
    reg signed [64:0] lowered;
    reg signed [63:0] kept;
    reg half;
    begin
      wide = $signed({{32{value[31]}}, value});
      half = 1'b0;
      if (shift > 0) begin
        lowered = $signed({wide, 1'b0}) >>> shift;
        kept    = $signed(lowered[64:1]);
        half    = lowered[0];
      end else begin
        kept = wide <<< (-shift);
      end
      if (kept > 64'sd8388607 || (kept == 64'sd8388607 && half)) begin
        rescale = 25'h17fffff;
      end else if (kept < -64'sd8388608) begin
        rescale = 25'h1800000;
      end else begin
        rescale = {1'b0, kept[VALUE_W-1:0] + {{(VALUE_W - 1) {1'b0}}, half}};
      end
    end
  endfunction

  // Normalization state
  localparam TRACE_W = 36;
  localparam TRACE_LOW_W = 18;
  localparam TRACE_HIGH_W = TRACE_W - TRACE_LOW_W;
  reg [TRACE_LOW_W-1:0] trace_low_reg;
  reg [TRACE_HIGH_W-1:0] trace_high_reg;
  reg trace_carry_reg;
  reg signed [6:0] exponent_reg;
  // Copy of the exponent for the imaginary part, to halve the load of each
  reg signed [6:0] exponent_im_reg;
  reg signed [27:0] trace_rounded_reg;
  reg trace_started_reg;
  reg fallback_reg;
  reg [4:0] block_k_reg;

  // Matrix, pivots and per-lane vectors
  wire [2*VALUE_W-1:0] factor_word[0:127];
  reg [VALUE_W-1:0] diagonal_reg[0:15];
  reg [VALUE_W-1:0] pivot_r_reg[0:15];
  reg [4:0] pivot_k_reg[0:15];
  reg [31:0] quiescent_reg[0:2*MACS*16-1];
  reg [2*VALUE_W-1:0] forward_reg[0:MACS*16-1];
  reg [2*VALUE_W-1:0] solution_even_reg[0:MACS*16-1];
  reg [2*VALUE_W-1:0] solution_odd_reg[0:MACS*16-1];

  // Highest set bit of the trace
  function [5:0] trace_msb;
    input [35:0] value;
    integer bit_index;
    begin
      trace_msb = 6'd0;
      for (bit_index = 0; bit_index < 36; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          trace_msb = bit_index[5:0];
        end
      end
    end
  endfunction

  wire [VALUE_W:0] entry_re_limited = rescale(entry_data_reg[31:0], exponent_reg);
  wire [VALUE_W:0] entry_im_limited = rescale(entry_data_reg[63:32], exponent_im_reg);
  wire [VALUE_W-1:0] entry_re = entry_re_limited[VALUE_W-1:0];
  wire [VALUE_W-1:0] entry_im = entry_im_limited[VALUE_W-1:0];
  wire [4:0] load_shift = 5'd4 + {1'b0, cfg_loading};
  reg [4:0] load_shift_reg;
  reg signed [27:0] load_half_reg;

  // Shift the rounded trace by the loading
  function [VALUE_W-1:0] round_loading;
    input signed [27:0] value;
    input [4:0] shift;
    reg signed [27:0] shifted;
    begin
      shifted       = value >>> shift;
      round_loading = shifted[VALUE_W-1:0];
    end
  endfunction

  wire [VALUE_W-1:0] delta_value = round_loading(trace_rounded_reg, load_shift_reg);
  reg [VALUE_W-1:0] delta_reg;
  integer index;

  // Register each scaled entry before it is stored or added to the trace, to
  // keep the scaling and the writes in separate clocks
  reg scaled_entry_valid_reg;
  reg [3:0] scaled_entry_row_reg;
  reg [3:0] scaled_entry_col_reg;
  reg [VALUE_W-1:0] scaled_entry_re_reg;
  reg [VALUE_W-1:0] scaled_entry_im_reg;

  always @(posedge clk) begin
    if (rst || set_discard) begin
      scaled_entry_valid_reg <= 1'b0;
    end else begin
      scaled_entry_valid_reg <= entry_valid_reg;
    end
  end

  // Flag a clamp of the normalization, on the real part alone for the diagonal
  reg scaled_entry_clamped_reg;

  always @(posedge clk) begin
    scaled_entry_clamped_reg <= entry_re_limited[VALUE_W] ||
        (entry_im_limited[VALUE_W] && entry_row_reg != entry_col_reg);
  end

  always @(posedge clk) begin
    scaled_entry_row_reg <= entry_row_reg;
    scaled_entry_col_reg <= entry_col_reg;
    scaled_entry_re_reg  <= entry_re;
    scaled_entry_im_reg  <= entry_im;
  end

  wire diagonal_valid = scaled_entry_valid_reg && scaled_entry_row_reg == scaled_entry_col_reg;

  // Register the loading to keep its shift off the diagonal update. Its
  // shift and rounding half are decoded a clock ahead, which is safe because
  // the setting changes only at a handover, well before that round's first
  // diagonal. The shift is at least 4, so the 24 low bits of delta hold all
  // of it.
  always @(posedge clk) begin
    load_shift_reg <= load_shift;
    load_half_reg  <= 28'sd1 <<< (load_shift - 5'd1);
    delta_reg      <= delta_value;
  end

  // Add the loading to every diagonal
  localparam LOADED_W = VALUE_W + 1;
  reg [LOADED_W-1:0] loaded_sum_reg[0:15];
  reg loaded_sum_valid_reg;
  reg loaded_over_valid_reg;

  always @(posedge clk) begin
    if (load_valid_reg) begin
      for (index = 0; index < 16; index = index + 1) begin
        loaded_sum_reg[index] <= {diagonal_reg[index][VALUE_W-1], diagonal_reg[index]} +
            {delta_reg[VALUE_W-1], delta_reg};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      loaded_sum_valid_reg  <= 1'b0;
      loaded_over_valid_reg <= 1'b0;
    end else begin
      loaded_sum_valid_reg  <= load_valid_reg;
      loaded_over_valid_reg <= load_valid_reg && !round_clear;
    end
  end

  // Saturate the sums a clock after the add
  reg [VALUE_W:0] loaded[0:15];
  reg [15:0] loaded_over;

  always @(*) begin
    for (index = 0; index < 16; index = index + 1) begin
      loaded[index] = rescale({{(32 - LOADED_W) {loaded_sum_reg[index][LOADED_W-1]}}, loaded_sum_reg[index]}, 7'sd0);
      loaded_over[index] = loaded[index][VALUE_W];
    end
  end

  // Bypass the diagonals while the saturated sums are written, because the
  // first pivot is issued in that clock
  reg [VALUE_W-1:0] diagonal_current[0:15];

  always @(*) begin
    for (index = 0; index < 16; index = index + 1) begin
      diagonal_current[index] = loaded_sum_valid_reg ? loaded[index][VALUE_W-1:0] : diagonal_reg[index];
    end
  end

  // Accumulate the trace in two halves, the carry of the low half reaching
  // the high half a clock later, to keep each add to 18 bits. The halves are
  // joined only where the exponent is taken.
  wire [TRACE_W-1:0] trace_value = {
    trace_high_reg + {{(TRACE_HIGH_W - 1) {1'b0}}, trace_carry_reg}, trace_low_reg
  };
  wire [TRACE_HIGH_W-1:0] trace_data_high = {
    {(TRACE_W - 32) {entry_data_reg[31]}}, entry_data_reg[31:TRACE_LOW_W]
  };

  // Trace, exponent and loaded entries
  always @(posedge clk) begin
    if (rst || round_clear) begin
      trace_low_reg     <= {TRACE_LOW_W{1'b0}};
      trace_high_reg    <= {TRACE_HIGH_W{1'b0}};
      trace_carry_reg   <= 1'b0;
      trace_rounded_reg <= 28'sd0;
      trace_started_reg <= 1'b0;
      exponent_reg      <= 7'sd0;
      exponent_im_reg   <= 7'sd0;
    end else begin
      if (trace_valid_reg) begin
        {trace_carry_reg, trace_low_reg} <= {1'b0, trace_low_reg} + {1'b0, entry_data_reg[TRACE_LOW_W-1:0]};
        trace_high_reg <= trace_high_reg + trace_data_high + {{(TRACE_HIGH_W - 1) {1'b0}}, trace_carry_reg};
      end
      if (exponent_valid_reg) begin
        exponent_reg    <= $signed({1'b0, trace_msb(trace_value)}) - 7'sd21;
        exponent_im_reg <= $signed({1'b0, trace_msb(trace_value)}) - 7'sd21;
      end

      // Start the loaded trace from the rounding half of delta, to leave
      // delta a shift alone
      if (diagonal_valid) begin
        trace_started_reg <= 1'b1;
        trace_rounded_reg <= (trace_started_reg ? trace_rounded_reg : load_half_reg) +
            $signed({{4{scaled_entry_re_reg[VALUE_W-1]}}, scaled_entry_re_reg});
      end
    end
  end

  // Shared operand of every lane
  wire [3:0] shared_row = (op_kind == `BW_NULL_BACKWARD) ? op_col : op_row;
  wire [3:0] shared_col = (op_kind == `BW_NULL_BACKWARD) ? op_row : op_col;
  wire [2*VALUE_W-1:0] shared_entry = factor_word[triangle(shared_row, shared_col)];

  // Start of the forward and backward sums
  wire [4:0] forward_shift = 5'd31 - block_k_reg - GUARD_FORWARD[4:0];
  wire signed [6:0] backward_shift = $signed({2'b00, block_k_reg}) + GUARD_BACKWARD - 7'sd23;

  // Pivot unit, shared by the factorization and the scale
  wire pivot_done;
  wire pivot_fail;
  wire [VALUE_W-1:0] pivot_result;
  wire [4:0] pivot_result_k;
  wire [7:0] pivot_shift;
  wire [SUM_W-1:0] lane_sum_re[0:MACS-1];
  wire [MACS-1:0] lane_scaled_valid;
  wire [MACS-1:0] lane_scaled_clamped;
  wire [VALUE_W-1:0] lane_scaled_re[0:MACS-1];
  wire [VALUE_W-1:0] lane_scaled_im[0:MACS-1];
  wire start_rsqrt = sum_event && (sum_kind == `BW_NULL_PIVOT);
  wire [45:0] form_p;
  wire [35:0] form_q;
  reg [3:0] pivot_column_reg;
  reg pivot_recip_reg;
  reg [MAC_W-1:0] pivot_mac_reg;

  bw_null_pivot u_pivot (
      .clk        (clk),
      .rst        (rst),
      .cancel     (round_clear || set_discard),
      .start_rsqrt(start_rsqrt),
      .start_recip(recip_start),
      .pivot_sum  (lane_sum_re[0]),
      .form_p     (form_p),
      .form_q     (form_q),
      .done       (pivot_done),
      .fail       (pivot_fail),
      .result     (pivot_result),
      .pivot_k    (pivot_result_k),
      .scale_shift(pivot_shift)
  );

  reg pivot_weighted_reg;

  always @(posedge clk) begin
    if (start_rsqrt) begin
      pivot_column_reg <= sum_row;
      pivot_recip_reg  <= 1'b0;
    end else if (recip_start) begin
      pivot_mac_reg      <= recip_mac;
      pivot_recip_reg    <= 1'b1;
      pivot_weighted_reg <= form_q != 36'd0;
    end
  end

  // Pivots, block exponent and fallback
  always @(posedge clk) begin
    if (rst || round_clear) begin
      fallback_reg <= 1'b0;
      block_k_reg  <= 5'd0;
    end else begin
      if (exponent_valid_reg && $signed(trace_value) <= 36'sd0) begin
        fallback_reg <= 1'b1;
      end
      if (pivot_done && !pivot_recip_reg) begin
        if (pivot_fail) begin
          fallback_reg <= 1'b1;
        end
        if (element_active[pivot_column_reg] && pivot_result_k > block_k_reg) begin
          block_k_reg <= pivot_result_k;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pivot_done && !pivot_recip_reg) begin
      pivot_r_reg[pivot_column_reg] <= pivot_result;
      pivot_k_reg[pivot_column_reg] <= pivot_result_k;
    end
  end

  // Quiescent weights
  always @(posedge clk) begin
    if (word_valid) begin
      quiescent_reg[{word_bank, word_mac, word_element}] <= word_data;
    end
  end

  // Lanes
  genvar mac;
  generate
    for (mac = 0; mac < MACS; mac = mac + 1) begin : g_mac
      localparam [MAC_W-1:0] MAC_INDEX = mac;
      wire [3:0] lane_row = op_base + mac[3:0];
      wire lane_row_valid = ({1'b0, op_base} + mac) < 16;
      wire [2*VALUE_W-1:0] lane_entry = factor_word[triangle(lane_row, op_col)];
      wire [2*VALUE_W-1:0] lane_start = factor_word[triangle(lane_row, op_row)];
      wire [31:0] lane_weight_row = element_active[op_row] ? quiescent_reg[{op_bank, MAC_INDEX, op_row}] : 32'd0;
      wire [2*VALUE_W-1:0] lane_forward = forward_reg[{MAC_INDEX, op_col}];
      wire [2*VALUE_W-1:0] lane_forward_row = forward_reg[{MAC_INDEX, op_row}];
      wire [2*VALUE_W-1:0] lane_backward = op_bank ? solution_odd_reg[{MAC_INDEX, op_col}] :
          solution_even_reg[{MAC_INDEX, op_col}];
      wire signed [SUM_W-1:0] forward_start_re = $signed(
          {{(SUM_W - 16) {lane_weight_row[15]}}, lane_weight_row[15:0]}
      ) <<< forward_shift;
      wire signed [SUM_W-1:0] forward_start_im = $signed(
          {{(SUM_W - 16) {lane_weight_row[31]}}, lane_weight_row[31:16]}
      ) <<< forward_shift;
      wire signed [SUM_W-1:0] row_re = $signed(
          {{(SUM_W - VALUE_W) {lane_forward_row[VALUE_W-1]}}, lane_forward_row[VALUE_W-1:0]}
      );
      wire signed [SUM_W-1:0] row_im = $signed(
          {
            {(SUM_W - VALUE_W) {lane_forward_row[2*VALUE_W-1]}},
            lane_forward_row[2*VALUE_W-1:VALUE_W]
          }
      );
      wire signed [SUM_W-1:0] backward_start_re = (backward_shift > 0) ?
          (row_re + (54'sd1 <<< (backward_shift - 7'sd1))) >>> backward_shift : row_re <<< (-backward_shift);
      wire signed [SUM_W-1:0] backward_start_im = (backward_shift > 0) ?
          (row_im + (54'sd1 <<< (backward_shift - 7'sd1))) >>> backward_shift : row_im <<< (-backward_shift);

      reg lane_valid;
      reg lane_conj;
      reg [SUM_W-1:0] init_re;
      reg [SUM_W-1:0] init_im;
      reg [VALUE_W-1:0] a_re;
      reg [VALUE_W-1:0] a_im;
      reg [VALUE_W-1:0] b_re;
      reg [VALUE_W-1:0] b_im;
      reg [VALUE_W-1:0] lane_r;
      reg [4:0] lane_k;

      // Select the operands of this lane
      always @(*) begin
        lane_valid = op_valid;
        lane_conj  = 1'b0;
        init_re    = {SUM_W{1'b0}};
        init_im    = {SUM_W{1'b0}};
        a_re       = shared_entry[VALUE_W-1:0];
        a_im       = shared_entry[2*VALUE_W-1:VALUE_W];
        b_re       = shared_entry[VALUE_W-1:0];
        b_im       = shared_entry[2*VALUE_W-1:VALUE_W];
        lane_r     = pivot_r_reg[op_row];
        lane_k     = pivot_k_reg[op_row];
        case (op_kind)
          `BW_NULL_PIVOT: begin
            lane_valid = op_valid && (mac == 0);
            lane_conj = 1'b1;
            init_re = {
              {(SUM_W - VALUE_W - 23) {diagonal_current[op_row][VALUE_W-1]}},
              diagonal_current[op_row],
              23'd0
            };
          end
          `BW_NULL_COLUMN: begin
            lane_valid = op_valid && lane_row_valid;
            lane_conj = 1'b1;
            a_re = lane_entry[VALUE_W-1:0];
            a_im = lane_entry[2*VALUE_W-1:VALUE_W];
            init_re = {
              {(SUM_W - VALUE_W - 23) {lane_start[VALUE_W-1]}}, lane_start[VALUE_W-1:0], 23'd0
            };
            init_im = {
              {(SUM_W - VALUE_W - 23) {lane_start[2*VALUE_W-1]}},
              lane_start[2*VALUE_W-1:VALUE_W],
              23'd0
            };
          end
          `BW_NULL_FORWARD: begin
            a_re    = lane_forward[VALUE_W-1:0];
            a_im    = lane_forward[2*VALUE_W-1:VALUE_W];
            init_re = $unsigned(forward_start_re);
            init_im = $unsigned(forward_start_im);
          end
          `BW_NULL_BACKWARD: begin
            lane_conj = 1'b1;
            a_re      = lane_backward[VALUE_W-1:0];
            a_im      = lane_backward[2*VALUE_W-1:VALUE_W];
            init_re   = $unsigned(backward_start_re);
            init_im   = $unsigned(backward_start_im);
          end
          default: begin
          end
        endcase
        if (op_zero) begin
          a_re = {VALUE_W{1'b0}};
          a_im = {VALUE_W{1'b0}};
        end
      end

      bw_null_mac u_mac (
          .clk           (clk),
          .rst           (rst),
          .op_valid      (lane_valid),
          .op_first      (op_first),
          .op_last       (op_last),
          .op_conj       (lane_conj),
          .init_re       (init_re),
          .init_im       (init_im),
          .a_re          (a_re),
          .a_im          (a_im),
          .b_re          (b_re),
          .b_im          (b_im),
          .pivot_r       (lane_r),
          .pivot_k       (lane_k),
          .sum_re        (lane_sum_re[mac]),
          .scaled_valid  (lane_scaled_valid[mac]),
          .scaled_re     (lane_scaled_re[mac]),
          .scaled_im     (lane_scaled_im[mac]),
          .scaled_clamped(lane_scaled_clamped[mac])
      );

    end
  endgenerate

  // Write the loaded matrix and the results of every lane
  integer lane;
  reg [3:0] write_row[0:MACS-1];
  always @(*) begin
    for (lane = 0; lane < MACS; lane = lane + 1) begin
      write_row[lane] = scaled_base + lane[3:0];
    end
  end

  integer writer;
  always @(posedge clk) begin
    if (diagonal_valid) begin
      diagonal_reg[scaled_entry_row_reg] <= scaled_entry_re_reg;
    end
    if (loaded_sum_valid_reg) begin
      for (index = 0; index < 16; index = index + 1) begin
        diagonal_reg[index] <= loaded[index][VALUE_W-1:0];
      end
    end
    for (writer = 0; writer < MACS; writer = writer + 1) begin
      if (scaled_event && lane_scaled_valid[writer]) begin
        case (scaled_kind)
          `BW_NULL_FORWARD: begin
            forward_reg[{
              writer[MAC_W-1:0], scaled_row
            }] <= {
              lane_scaled_im[writer], lane_scaled_re[writer]
            };
          end
          `BW_NULL_BACKWARD: begin
            if (scaled_bank) begin
              solution_odd_reg[{
                writer[MAC_W-1:0], scaled_row
              }] <= {
                lane_scaled_im[writer], lane_scaled_re[writer]
              };
            end else begin
              solution_even_reg[{
                writer[MAC_W-1:0], scaled_row
              }] <= {
                lane_scaled_im[writer], lane_scaled_re[writer]
              };
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Factor entries as single registers, written by the load or by the lanes
  wire [6:0] load_index = triangle(scaled_entry_col_reg, scaled_entry_row_reg);
  wire load_write = scaled_entry_valid_reg && (scaled_entry_row_reg != scaled_entry_col_reg);
  wire [MACS-1:0] column_write;
  wire [6:0] column_index[0:MACS-1];

  genvar writer_index;
  generate
    for (
        writer_index = 0; writer_index < MACS; writer_index = writer_index + 1
    ) begin : g_column_write
      assign column_write[writer_index] = scaled_event && lane_scaled_valid[writer_index] &&
          (scaled_kind == `BW_NULL_COLUMN) && ({1'b0, scaled_base} + writer_index < 16);
      assign column_index[writer_index] = triangle(write_row[writer_index], scaled_row);
    end
  endgenerate

  genvar entry;
  generate
    for (entry = 0; entry < 128; entry = entry + 1) begin : g_factor
      if (entry < ENTRIES) begin : g_stored
        localparam [6:0] ENTRY_INDEX = entry;
        reg [2*VALUE_W-1:0] value_reg;
        integer source;

        always @(posedge clk) begin
          if (load_write && load_index == ENTRY_INDEX) begin
            value_reg <= {scaled_entry_im_reg, scaled_entry_re_reg};
          end
          for (source = 0; source < MACS; source = source + 1) begin
            if (column_write[source] && column_index[source] == ENTRY_INDEX) begin
              value_reg <= {lane_scaled_im[source], lane_scaled_re[source]};
            end
          end
        end

        assign factor_word[entry] = value_reg;
      end else begin : g_absent
        assign factor_word[entry] = {2 * VALUE_W{1'b0}};
      end
    end
  endgenerate

  // Clamps of the scaling and directions with no positive w^H u
  wire lane_clamped = scaled_event && |(lane_scaled_valid & lane_scaled_clamped) &&
      (scaled_kind == `BW_NULL_COLUMN || scaled_kind == `BW_NULL_FORWARD ||
       scaled_kind == `BW_NULL_BACKWARD);
  reg clamped_reg;
  reg [6:0] nonpositive_reg;

  always @(posedge clk) begin
    if (rst || round_clear) begin
      clamped_reg     <= 1'b0;
      nonpositive_reg <= 7'd0;
    end else begin
      if ((scaled_entry_valid_reg && scaled_entry_clamped_reg) || (loaded_over_valid_reg && |loaded_over) ||
          lane_clamped) begin
        clamped_reg <= 1'b1;
      end
      if (pivot_done && pivot_recip_reg && pivot_fail && pivot_weighted_reg) begin
        nonpositive_reg <= nonpositive_reg + 7'd1;
      end
    end
  end

  // Forms and output scale of the directions on the lanes
  wire [31:0] back_weight = element_active[back_element] ?
      quiescent_reg[{back_bank, back_mac, back_element}] : 32'd0;
  wire [2*VALUE_W-1:0] back_solution = back_bank ? solution_odd_reg[{back_mac, back_element}] :
      solution_even_reg[{back_mac, back_element}];

  bw_null_scale #(
      .MACS(MACS)
  ) u_scale (
      .clk             (clk),
      .rst             (rst),
      .back_valid      (back_valid),
      .back_first      (back_first),
      .back_output     (back_output),
      .back_mac        (back_mac),
      .back_weight     (back_weight),
      .back_solution   (back_solution),
      .fallback        (fallback_reg),
      .recip_done      (pivot_done && pivot_recip_reg),
      .recip_fail      (pivot_fail),
      .recip_result    (pivot_result),
      .recip_shift     (pivot_shift),
      .recip_mac       (pivot_mac_reg),
      .form_mac        (recip_mac),
      .form_p          (form_p),
      .form_q          (form_q),
      .weight          (weight),
      .weight_saturated(weight_saturated)
  );

  assign fallback = fallback_reg;
  assign clamped = clamped_reg && !fallback_reg;
  assign nonpositive = fallback_reg ? 7'd0 : nonpositive_reg;

endmodule
