// Coherent bank of one slot

`include "bw_defs.vh"

module bw_coherent_slot #(
    parameter SLOT_ID = 0,
    parameter DELAY   = 8,
    parameter PD_W    = 43,

    // Derived
    parameter DIRS    = `BW_SCHED_STEPS,
    parameter DIR_W   = $clog2(DIRS),
    parameter INDEX_W = `BW_WIN_INDEX_W,
    parameter ADDR_W  = DIR_W + INDEX_W - 3,
    parameter WORD_W  = 8 * 50,
    parameter REC_W   = `BW_REC_W
) (
    input wire clk,
    input wire rst,

    // Window stream, one clock after the unit's input
    input wire                    s_valid,
    input wire                    s_sop,
    input wire [     INDEX_W-1:0] s_index,
    input wire [  `BW_CPLX_W-1:0] s_data,
    input wire                    abort,
    input wire                    observe,
    input wire [       DIR_W-1:0] dir,
    input wire [             3:0] k,
    input wire [             1:0] mode,
    input wire [`BW_PERIOD_W-1:0] period,
    input wire [    `BW_TS_W-1:0] timestamp,
    input wire [            15:0] gate,
    input wire                    ref_enable,
    input wire [             2:0] ref_shift,

    // Tracker state of the window start, at the multiply stage
    input wire [15:0] phasor_cos,
    input wire [15:0] phasor_sin,
    input wire [31:0] frequency,
    input wire        locked,

    // Window start results
    output wire       started,
    output wire       added,
    output wire       skipped,
    output wire [2:0] aborted,

    // Phase detector sums of a window
    output wire            pd_valid,
    output wire [PD_W-1:0] pd_sum_i,
    output wire [PD_W-1:0] pd_sum_q,

    // Drain port
    output wire [      DIRS-1:0] done,
    output wire [DIRS*REC_W-1:0] header,
    input  wire [      DIRS-1:0] drained,
    output wire                  port_free,
    input  wire                  drain_en,
    input  wire [    ADDR_W-1:0] drain_addr,
    output wire [    WORD_W-1:0] drain_rdata
);

  localparam DEPTH = 1 << ADDR_W;
  localparam BIN_W = 50;
  localparam ACC_W = 25;
  localparam ROT_W = 17;
  localparam PERIOD_W = `BW_PERIOD_W;
  localparam TS_W = `BW_TS_W;
  localparam COUNT_W = 8;
  localparam SAT_W = 11;
  localparam Q_W = 4;
  localparam PROD_W = 33;
  localparam QUIET_W = 3;
  localparam [QUIET_W-1:0] QUIET_MIN = 3'd4;
  localparam [INDEX_W-1:0] INDEX_LAST = {INDEX_W{1'b1}};
  localparam signed [32:0] ROUND = 33'sd16384;
  localparam signed [ACC_W-1:0] ZERO = 25'sd0;

  // Direction states
  localparam [1:0] STATE_EMPTY = 2'd0;
  localparam [1:0] STATE_ACC = 2'd1;
  localparam [1:0] STATE_READY = 2'd2;

  // Window setup: add, direction, first, contributes, q, final, k, abort,
  // reference enable and shift
  localparam SETUP_W = 1 + DIR_W + 1 + 1 + Q_W + 1 + 4 + 1 + 1 + 3;
  localparam SETUP_ADD = SETUP_W - 1;
  localparam SETUP_DIR = SETUP_ADD - DIR_W;
  localparam SETUP_FIRST = SETUP_DIR - 1;
  localparam SETUP_CONTRIB = SETUP_FIRST - 1;
  localparam SETUP_Q = SETUP_CONTRIB - Q_W;
  localparam SETUP_FINAL = SETUP_Q - 1;
  localparam SETUP_K = SETUP_FINAL - 4;
  localparam SETUP_ABORT = SETUP_K - 1;
  localparam SETUP_REF = SETUP_ABORT - 1;
  localparam SETUP_SHIFT = 0;

  function [Q_W-1:0] floor_log2;
    input [COUNT_W-1:0] value;
    integer bit_index;
    begin
      floor_log2 = {Q_W{1'b0}};
      for (bit_index = 1; bit_index < COUNT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          floor_log2 = bit_index[Q_W-1:0];
        end
      end
    end
  endfunction

  // Sums at or above high, or below low, leave the drain limited
  function [ACC_W-1:0] limit_high;
    input [3:0] shift;
    begin
      if (shift == 4'd0) begin
        limit_high = 25'd32768;
      end else begin
        limit_high = (25'd32768 << shift) - (25'd1 << (shift - 4'd1));
      end
    end
  endfunction

  function [ACC_W-1:0] limit_low;
    input [3:0] shift;
    begin
      if (shift == 4'd0) begin
        limit_low = -25'sd32768;
      end else begin
        limit_low = -(25'd32768 << shift) - (25'd1 << (shift - 4'd1));
      end
    end
  endfunction

  // Per-direction state, for the window start decision
  wire [   DIRS-1:0] dir_acc;
  wire [   DIRS-1:0] dir_ready;
  wire [   DIRS-1:0] dir_ref;
  wire [COUNT_W-1:0] dir_count                                                  [0:DIRS-1];
  wire [        3:0] dir_k                                                      [0:DIRS-1];

  // Decide the observation at the window start
  wire               start_now = s_valid && s_sop;
  wire               observe_now = start_now && observe;
  wire               sel_ready = dir_ready[dir];
  wire               sel_acc = dir_acc[dir] && !abort;
  wire               sel_ref = dir_ref[dir] && !abort;
  wire [COUNT_W-1:0] sel_count = dir_count[dir];
  wire [        3:0] sel_k = dir_k[dir];
  wire               skip_now = observe_now && sel_ready;
  wire               add_now = observe_now && !sel_ready;
  wire               first_now = !sel_acc;
  wire [        3:0] k_now = first_now ? k : sel_k;
  wire [COUNT_W-1:0] count_before = sel_acc ? sel_count : {COUNT_W{1'b0}};
  wire [  COUNT_W:0] count_full = ({{COUNT_W{1'b0}}, 1'b1} << k_now) - 1'b1;
  wire               final_now = ({1'b0, count_before} == count_full);
  wire [    Q_W-1:0] q_now = sel_acc ? floor_log2(sel_count) : sel_k;
  wire               contrib_now = add_now && sel_ref;

  wire [   DIRS-1:0] abort_dirs = (start_now && abort) ? dir_acc : {DIRS{1'b0}};

  reg  [SETUP_W-1:0] setup_reg;
  reg                started_reg;
  reg                added_reg;
  reg                skipped_reg;
  reg  [        2:0] aborted_reg;

  always @(posedge clk) begin
    if (rst) begin
      setup_reg   <= {SETUP_W{1'b0}};
      started_reg <= 1'b0;
      added_reg   <= 1'b0;
      skipped_reg <= 1'b0;
      aborted_reg <= 3'd0;
    end else begin
      if (start_now) begin
        setup_reg <= {
          add_now,
          dir,
          first_now,
          contrib_now,
          q_now,
          final_now,
          k_now,
          abort,
          ref_enable,
          ref_shift
        };
      end
      started_reg <= add_now && first_now;
      added_reg <= add_now;
      skipped_reg <= skip_now;
      aborted_reg <= {2'd0, abort_dirs[0]} + {2'd0, abort_dirs[1]} + {2'd0, abort_dirs[2]} +
                     {2'd0, abort_dirs[3]};
    end
  end

  // Delay the stream to the multiply stage, each bin with its window setup
  reg [          2*DELAY-1:0] line_ctl_reg;
  reg [    INDEX_W*DELAY-1:0] line_index_reg;
  reg [ `BW_CPLX_W*DELAY-1:0] line_data_reg;
  reg [SETUP_W*(DELAY-1)-1:0] line_setup_reg;

  always @(posedge clk) begin
    if (rst) begin
      line_ctl_reg <= {2 * DELAY{1'b0}};
    end else begin
      line_ctl_reg <= {line_ctl_reg[2*(DELAY-1)-1:0], s_valid, s_sop};
    end
  end

  always @(posedge clk) begin
    line_index_reg <= {line_index_reg[INDEX_W*(DELAY-1)-1:0], s_index};
    line_data_reg  <= {line_data_reg[`BW_CPLX_W*(DELAY-1)-1:0], s_data};
    line_setup_reg <= {line_setup_reg[SETUP_W*(DELAY-2)-1:0], setup_reg};
  end

  // Stage i of the line holds the bin that entered i + 1 clocks ago
  wire [DELAY-1:0] line_read;

  genvar stage;
  generate
    for (stage = 0; stage < DELAY; stage = stage + 1) begin : g_line
      wire [SETUP_W-1:0] stage_setup;
      if (stage == 0) begin : g_first
        assign stage_setup = setup_reg;
      end else begin : g_later
        assign stage_setup = line_setup_reg[(stage-1)*SETUP_W+:SETUP_W];
      end
      assign line_read[stage] = line_ctl_reg[2*stage+1] && stage_setup[SETUP_ADD] &&
                                (line_index_reg[stage*INDEX_W+:3] == 3'd0);
    end
  endgenerate

  // Multiply stage
  wire                  mul_valid = line_ctl_reg[2*DELAY-1];
  wire                  mul_sop = line_ctl_reg[2*DELAY-2];
  wire [   INDEX_W-1:0] mul_index = line_index_reg[INDEX_W*(DELAY-1)+:INDEX_W];
  wire [`BW_CPLX_W-1:0] mul_data = line_data_reg[`BW_CPLX_W*(DELAY-1)+:`BW_CPLX_W];
  wire [   SETUP_W-1:0] mul_setup = line_setup_reg[SETUP_W*(DELAY-2)+:SETUP_W];
  wire                  mul_add = mul_valid && mul_setup[SETUP_ADD];
  wire [     DIR_W-1:0] mul_dir = mul_setup[SETUP_DIR+:DIR_W];
  wire                  mul_final = mul_setup[SETUP_FINAL];

  // Reduce each rotated part to a carry-save pair, because the products'
  // own carry chains do not fit the clock
  wire [  2*PROD_W-1:0] rot_pair_i;
  wire [  2*PROD_W-1:0] rot_pair_q;

  bw_coherent_product #(
      .WIDTH   (PROD_W),
      .SUBTRACT(0),
      .OFFSET  ($unsigned(ROUND))
  ) u_rotate_i (
      .first_x (mul_data[15:0]),
      .first_y (phasor_cos),
      .second_x(mul_data[31:16]),
      .second_y(phasor_sin),
      .pair    (rot_pair_i)
  );

  bw_coherent_product #(
      .WIDTH   (PROD_W),
      .SUBTRACT(1),
      .OFFSET  ($unsigned(ROUND))
  ) u_rotate_q (
      .first_x (mul_data[31:16]),
      .first_y (phasor_cos),
      .second_x(mul_data[15:0]),
      .second_y(phasor_sin),
      .pair    (rot_pair_q)
  );

  reg [2*PROD_W-1:0] rot_pair_i_reg;
  reg [2*PROD_W-1:0] rot_pair_q_reg;
  reg                rnd_valid_reg;
  reg                rnd_sop_reg;
  reg [ INDEX_W-1:0] rnd_index_reg;
  reg [ SETUP_W-1:0] rnd_setup_reg;

  always @(posedge clk) begin
    if (rst) begin
      rnd_valid_reg <= 1'b0;
    end else begin
      rnd_valid_reg <= mul_valid;
    end
  end

  always @(posedge clk) begin
    rot_pair_i_reg <= rot_pair_i;
    rot_pair_q_reg <= rot_pair_q;
    rnd_sop_reg <= mul_sop;
    rnd_index_reg <= mul_index;
    rnd_setup_reg <= mul_setup;
  end

  // Rounding stage: r = (x * conj(phasor) + 2^14) >> 15
  // verilator lint_off UNUSEDSIGNAL
  wire [PROD_W-1:0] rot_sum_i;
  wire [PROD_W-1:0] rot_sum_q;
  // verilator lint_on UNUSEDSIGNAL

  bw_sum #(
      .WIDTH(PROD_W),
      .TERMS(2)
  ) u_rot_sum_i (
      .terms(rot_pair_i_reg),
      .sum  (rot_sum_i)
  );

  bw_sum #(
      .WIDTH(PROD_W),
      .TERMS(2)
  ) u_rot_sum_q (
      .terms(rot_pair_q_reg),
      .sum  (rot_sum_q)
  );
  wire                     rnd_add = rnd_valid_reg && rnd_setup_reg[SETUP_ADD];
  wire                     rnd_load = rnd_add && (rnd_index_reg[2:0] == 3'd0);

  reg signed [  ROT_W-1:0] rot_i_reg;
  reg signed [  ROT_W-1:0] rot_q_reg;
  reg                      acc_valid_reg;
  reg                      acc_sop_reg;
  reg        [INDEX_W-1:0] acc_index_reg;
  reg        [SETUP_W-1:0] acc_setup_reg;
  reg        [ WORD_W-1:0] old_reg;

  wire       [ WORD_W-1:0] ram_rdata;

  always @(posedge clk) begin
    if (rst) begin
      acc_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg <= rnd_valid_reg;
    end
  end

  always @(posedge clk) begin
    rot_i_reg     <= $signed(rot_sum_i[15+ROT_W-1:15]);
    rot_q_reg     <= $signed(rot_sum_q[15+ROT_W-1:15]);
    acc_sop_reg   <= rnd_sop_reg;
    acc_index_reg <= rnd_index_reg;
    acc_setup_reg <= rnd_setup_reg;
  end

  // Accumulate stage fields
  wire              acc_add = acc_valid_reg && acc_setup_reg[SETUP_ADD];
  wire [ DIR_W-1:0] acc_dir = acc_setup_reg[SETUP_DIR+:DIR_W];
  wire              acc_first = acc_setup_reg[SETUP_FIRST];
  wire              acc_contrib = acc_setup_reg[SETUP_CONTRIB];
  wire [   Q_W-1:0] acc_q = acc_setup_reg[SETUP_Q+:Q_W];
  wire              acc_final = acc_setup_reg[SETUP_FINAL];
  wire [       3:0] acc_k = acc_setup_reg[SETUP_K+:4];
  wire              acc_clear = acc_valid_reg && acc_sop_reg && acc_setup_reg[SETUP_ABORT];
  wire [       2:0] acc_lane = acc_index_reg[2:0];
  wire              acc_last = acc_index_reg == INDEX_LAST;
  wire [ADDR_W-1:0] acc_addr = {acc_dir, acc_index_reg[INDEX_W-1:3]};

  // Take the word read in the multiply stage, then move the next old bin
  // down to lane 0 after each add
  always @(posedge clk) begin
    if (rnd_load) begin
      old_reg <= ram_rdata;
    end else if (acc_add) begin
      old_reg <= {{BIN_W{1'b0}}, old_reg[WORD_W-1:BIN_W]};
    end
  end

  // Add the rotated bin, or write it over the old sum at a block's first
  // observation
  wire signed [ACC_W-1:0] old_i = $signed(old_reg[ACC_W-1:0]);
  wire signed [ACC_W-1:0] old_q = $signed(old_reg[BIN_W-1:ACC_W]);
  wire signed [ACC_W-1:0] base_i = acc_first ? ZERO : old_i;
  wire signed [ACC_W-1:0] base_q = acc_first ? ZERO : old_q;
  wire signed [ACC_W-1:0] rot_i_wide = $signed({{(ACC_W - ROT_W) {rot_i_reg[ROT_W-1]}}, rot_i_reg});
  wire signed [ACC_W-1:0] rot_q_wide = $signed({{(ACC_W - ROT_W) {rot_q_reg[ROT_W-1]}}, rot_q_reg});
  wire signed [ACC_W-1:0] sum_i = base_i + rot_i_wide;
  wire signed [ACC_W-1:0] sum_q = base_q + rot_q_wide;

  reg [WORD_W-BIN_W-1:0] acc_word_reg;
  wire [WORD_W-1:0] word_next = {$unsigned(sum_q), $unsigned(sum_i), acc_word_reg};
  wire word_done = acc_add && (acc_lane == 3'd7);

  always @(posedge clk) begin
    if (acc_add) begin
      acc_word_reg <= word_next[WORD_W-1:BIN_W];
    end
  end

  // Hold the finished word until its write clock
  reg [WORD_W-1:0] write_data_reg;
  reg [ADDR_W-1:0] write_addr_reg;

  always @(posedge clk) begin
    if (word_done) begin
      write_data_reg <= word_next;
      write_addr_reg <= acc_addr;
    end
  end

  // Keep every two accesses of the accumulation at least four clocks apart,
  // so that the drain finds three free clocks in every four. Reads keep
  // their fixed clock, and a write waits until four clocks after the last
  // access and four before the next read.
  reg read_now_reg;
  reg write_now_reg;
  reg pending_reg;
  reg [QUIET_W-1:0] quiet_reg;

  wire pending_next = word_done || (pending_reg && !write_now_reg);
  wire access_now = read_now_reg || write_now_reg;
  wire [QUIET_W-1:0] quiet_next = access_now ? 3'd1 :
                                  (quiet_reg == QUIET_MIN) ? QUIET_MIN : quiet_reg + 1'b1;
  wire read_soon = |line_read[DELAY-2:DELAY-5];
  wire write_next = pending_next && (quiet_next == QUIET_MIN) && !read_soon;

  always @(posedge clk) begin
    if (rst) begin
      read_now_reg  <= 1'b0;
      write_now_reg <= 1'b0;
      pending_reg   <= 1'b0;
      quiet_reg     <= QUIET_MIN;
    end else begin
      read_now_reg  <= line_read[DELAY-2];
      write_now_reg <= write_next;
      pending_reg   <= pending_next;
      quiet_reg     <= quiet_next;
    end
  end

  // Bank RAM
  wire ram_en = access_now || drain_en;
  wire [ADDR_W-1:0] read_addr = {mul_dir, mul_index[INDEX_W-1:3]};
  wire [ADDR_W-1:0] ram_addr = read_now_reg ? read_addr :
                               write_now_reg ? write_addr_reg : drain_addr;

  bw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (write_now_reg),
      .addr (ram_addr),
      .wdata(write_data_reg),
      .rdata(ram_rdata)
  );

  // Limit stage: count the bins that the drain will limit
  reg                    lim_valid_reg;
  reg                    lim_sop_reg;
  reg        [DIR_W-1:0] lim_dir_reg;
  reg signed [ACC_W-1:0] lim_sum_i_reg;
  reg signed [ACC_W-1:0] lim_sum_q_reg;
  reg signed [ACC_W-1:0] lim_high_reg;
  reg signed [ACC_W-1:0] lim_low_reg;

  always @(posedge clk) begin
    if (rst) begin
      lim_valid_reg <= 1'b0;
    end else begin
      lim_valid_reg <= acc_add && acc_final;
    end
  end

  always @(posedge clk) begin
    lim_sop_reg   <= acc_sop_reg;
    lim_dir_reg   <= acc_dir;
    lim_sum_i_reg <= sum_i;
    lim_sum_q_reg <= sum_q;
    lim_high_reg  <= $signed(limit_high(acc_k));
    lim_low_reg   <= $signed(limit_low(acc_k));
  end

  wire limited = (lim_sum_i_reg >= lim_high_reg) || (lim_sum_i_reg < lim_low_reg) ||
                 (lim_sum_q_reg >= lim_high_reg) || (lim_sum_q_reg < lim_low_reg);

  // Compare each bin with its old sum
  bw_coherent_detector #(
      .PD_W   (PD_W),
      .DIRS   (DIRS),
      .DIR_W  (DIR_W),
      .INDEX_W(INDEX_W)
  ) u_detector (
      .clk         (clk),
      .rst         (rst),
      .window_start(start_now),
      .threshold   (gate),
      .in_valid    (acc_add && acc_contrib),
      .in_sop      (acc_sop_reg),
      .in_last     (acc_last),
      .in_q        (acc_q),
      .rot_i       (rot_i_reg),
      .rot_q       (rot_q_reg),
      .old_i       (old_i),
      .old_q       (old_q),
      .look_dir    (rnd_setup_reg[SETUP_DIR+:DIR_W]),
      .look_index  (rnd_index_reg),
      .in_clear    (acc_clear),
      .in_ref      (acc_setup_reg[SETUP_REF]),
      .in_shift    (acc_setup_reg[SETUP_SHIFT+:3]),
      .in_dir      (acc_dir),
      .in_index    (acc_index_reg),
      .pd_valid    (pd_valid),
      .pd_sum_i    (pd_sum_i),
      .pd_sum_q    (pd_sum_q)
  );

  // Directions
  genvar direction;
  generate
    for (direction = 0; direction < DIRS; direction = direction + 1) begin : g_dir
      localparam [DIR_W-1:0] DIR_ID = direction;
      localparam [`BW_DIR_W-1:0] DIRECTION = direction * 16 + SLOT_ID;
      localparam [3:0] SLOT_FIELD = SLOT_ID;

      reg  [         1:0] state_reg;
      reg  [ COUNT_W-1:0] count_reg;
      reg  [         3:0] k_reg;
      reg                 ref_reg;
      reg                 done_reg;
      reg                 drained_reg;
      reg  [   SAT_W-1:0] saturated_reg;
      reg  [PERIOD_W-1:0] first_period_reg;
      reg  [PERIOD_W-1:0] last_period_reg;
      reg  [    TS_W-1:0] first_ts_reg;
      reg  [    TS_W-1:0] last_ts_reg;
      reg  [         1:0] mode_reg;
      reg  [        31:0] frequency_reg;
      reg                 locked_reg;

      wire                hit = add_now && (dir == DIR_ID);
      wire                finish = acc_add && acc_final && acc_last && (acc_dir == DIR_ID);

      // State, count and reference bit
      always @(posedge clk) begin
        if (rst) begin
          state_reg   <= STATE_EMPTY;
          count_reg   <= {COUNT_W{1'b0}};
          k_reg       <= 4'd0;
          ref_reg     <= 1'b0;
          done_reg    <= 1'b0;
          drained_reg <= 1'b0;
        end else begin
          drained_reg <= drained[direction];

          if (drained[direction]) begin
            state_reg <= STATE_EMPTY;
          end else if (hit) begin
            state_reg <= final_now ? STATE_READY : STATE_ACC;
          end else if (abort_dirs[direction]) begin
            state_reg <= STATE_EMPTY;
          end

          if (hit) begin
            count_reg <= count_before + 1'b1;
            k_reg     <= k_now;
          end

          if (hit) begin
            ref_reg <= 1'b1;
          end else if (start_now && abort) begin
            ref_reg <= 1'b0;
          end

          if (drained[direction]) begin
            done_reg <= 1'b0;
          end else if (finish) begin
            done_reg <= 1'b1;
          end
        end
      end

      // Header fields
      always @(posedge clk) begin
        if (hit && first_now) begin
          first_period_reg <= period;
          first_ts_reg     <= timestamp;
        end
        if (hit && final_now) begin
          last_period_reg <= period;
          last_ts_reg     <= timestamp;
          mode_reg        <= mode;
        end
        if (mul_valid && mul_sop && mul_add && mul_final && (mul_dir == DIR_ID)) begin
          frequency_reg <= frequency;
          locked_reg    <= locked;
        end
        if (lim_valid_reg && (lim_dir_reg == DIR_ID)) begin
          saturated_reg <= (lim_sop_reg ? {SAT_W{1'b0}} : saturated_reg) +
                           {{(SAT_W - 1) {1'b0}}, limited};
        end
      end

      reg [REC_W-1:0] header_word;

      always @(*) begin
        header_word[`BW_REC_TYPE]         = `BW_REC_TYPE_COH;
        header_word[`BW_REC_SLOT]         = SLOT_FIELD;
        header_word[`BW_REC_DIR]          = DIRECTION;
        header_word[`BW_COH_MODE]         = mode_reg;
        header_word[`BW_COH_K]            = k_reg;
        header_word[`BW_COH_LOCKED]       = locked_reg;
        header_word[`BW_COH_SATURATED]    = saturated_reg;
        header_word[`BW_COH_FIRST_PERIOD] = first_period_reg;
        header_word[`BW_COH_LAST_PERIOD]  = last_period_reg;
        header_word[`BW_COH_FIRST_TS]     = first_ts_reg;
        header_word[`BW_COH_LAST_TS]      = last_ts_reg;
        header_word[`BW_COH_FREQUENCY]    = frequency_reg;
      end

      // A direction released in the clock of a window start was still ready
      // at that window start
      assign dir_acc[direction]             = state_reg == STATE_ACC;
      assign dir_ready[direction]           = (state_reg == STATE_READY) || drained_reg;
      assign dir_ref[direction]             = ref_reg;
      assign dir_count[direction]           = count_reg;
      assign dir_k[direction]               = k_reg;
      assign done[direction]                = done_reg;
      assign header[direction*REC_W+:REC_W] = header_word;
    end
  endgenerate

  // Outputs
  assign started     = started_reg;
  assign added       = added_reg;
  assign skipped     = skipped_reg;
  assign aborted     = aborted_reg;
  assign port_free   = !access_now;
  assign drain_rdata = ram_rdata;

endmodule
