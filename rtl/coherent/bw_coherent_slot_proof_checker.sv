// Coherent bank word checker

module bw_coherent_slot_proof_checker #(
    parameter SLOT_ID    = 0,
    parameter DIRS       = 4,
    parameter INDEX_W    = 10,
    parameter DELAY      = 8,
    parameter WRITE_WAIT = 16,

    // Derived
    parameter DIR_W   = $clog2(DIRS),
    parameter WORD_AW = INDEX_W - 3,
    parameter ADDR_W  = DIR_W + WORD_AW,
    parameter WORD_W  = 8 * 50
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_sop,
    input logic [INDEX_W-1:0] s_index,
    input logic [       31:0] s_data,
    input logic [       31:0] mul_bank_data,
    input logic               abort,
    input logic               observe,
    input logic [  DIR_W-1:0] dir,
    input logic [        3:0] k,
    input logic [       15:0] phasor_cos,
    input logic [       15:0] phasor_sin,
    input logic [   DIRS-1:0] drained,
    input logic [   DIRS-1:0] done,
    input logic               read_now,
    input logic               write_now,
    input logic [ ADDR_W-1:0] ram_addr,
    input logic [ WORD_W-1:0] ram_wdata,
    input logic [ WORD_W-1:0] ram_rdata,
    input logic [   DIRS-1:0] dir_acc,
    input logic [   DIRS-1:0] dir_ready,
    input logic [        7:0] dir_count    [DIRS],
    input logic [        3:0] dir_k        [DIRS]
);

  localparam int BIN_W = 50;
  localparam int ACC_W = 25;
  localparam int DEPTH = 1 << ADDR_W;
  localparam [1:0] EMPTY = 2'd0;
  localparam [1:0] ACC = 2'd1;
  localparam [1:0] READY = 2'd2;

  // Spacing of the first words that the checkers of neighboring slots watch
  localparam int PROBE_START = (SLOT_ID * 67 + 5) % DEPTH;
  localparam int PROBE_STRIDE = 37 % DEPTH;
  localparam int QUIET_LIMIT = DELAY + WRITE_WAIT + 2;
  localparam int PROBE_STAY = 4096;

  typedef logic [7:0][BIN_W-1:0] bins_t;
  localparam logic [5:0] IDLE_LIMIT = 6'(unsigned'(QUIET_LIMIT));
  localparam logic [5:0] ACCUMULATED = 6'(unsigned'(DELAY + 2));
  localparam logic [5:0] WAIT_LIMIT = 6'(unsigned'(WRITE_WAIT));

  // Direction states from the bank's inputs alone. A release is seen one
  // clock late, because the bank decides a window start one clock after the
  // unit sees it.
  logic [DIRS-1:0][1:0] state;
  logic [DIRS-1:0][8:0] count;
  logic [DIRS-1:0][3:0] block_k;
  logic [DIRS-1:0]      held;
  logic [DIRS-1:0]      model_ready;

  logic                 start;
  logic [     1:0]      sel_state;
  logic                 sel_ready;
  logic                 add;
  logic                 first;
  logic                 final_obs;
  logic [     3:0]      k_next;
  logic [     8:0]      count_next;

  assign start = s_valid && s_sop;

  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      model_ready[d] = (state[d] == READY) || held[d];
    end
  end

  // Decide the observation of a window start, after the abort
  always_comb begin
    sel_state = state[dir];
    if (abort && sel_state == ACC) begin
      sel_state = EMPTY;
    end
    sel_ready  = model_ready[dir];
    add        = start && observe && !sel_ready;
    first      = sel_state == EMPTY;
    k_next     = first ? k : block_k[dir];
    count_next = first ? 9'd1 : count[dir] + 9'd1;
    final_obs  = {8'd0, count_next} == (17'd1 << k_next);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
      for (int d = 0; d < DIRS; d++) begin
        state[d]   <= EMPTY;
        count[d]   <= '0;
        block_k[d] <= '0;
      end
    end else begin
      held <= drained;
      for (int d = 0; d < DIRS; d++) begin
        if (drained[d]) begin
          state[d] <= EMPTY;
        end else if (add && dir == DIR_W'(unsigned'(d))) begin
          state[d]   <= final_obs ? READY : ACC;
          count[d]   <= count_next;
          block_k[d] <= k_next;
        end else if (start && abort && state[d] == ACC) begin
          state[d] <= EMPTY;
        end
      end
    end
  end

  // Watched word
  logic [ ADDR_W-1:0] probe;
  logic [  DIR_W-1:0] probe_dir;
  logic [WORD_AW-1:0] probe_word;
  logic               probe_move;

  assign probe_dir  = probe[ADDR_W-1:WORD_AW];
  assign probe_word = probe[WORD_AW-1:0];

  // Carry the decision of the window start with every bin of the window
  logic               ctx_added;
  logic [  DIR_W-1:0] ctx_dir;
  logic               ctx_first;
  logic [INDEX_W-1:0] ctx_index;
  logic               bin_added;
  logic [  DIR_W-1:0] bin_dir;
  logic               bin_first;
  logic               bin_probe;

  assign bin_added = start ? add : ctx_added;
  assign bin_dir = start ? dir : ctx_dir;
  assign bin_first = start ? first : ctx_first;
  assign bin_probe = s_valid && bin_added && bin_dir == probe_dir &&
                     s_index[INDEX_W-1:3] == probe_word;

  always_ff @(posedge clk) begin
    if (rst) begin
      ctx_added <= 1'b0;
      ctx_dir   <= '0;
      ctx_first <= 1'b0;
      ctx_index <= '1;
    end else begin
      if (start) begin
        ctx_added <= add;
        ctx_dir   <= dir;
        ctx_first <= first;
      end
      if (s_valid) begin
        ctx_index <= s_index;
      end
    end
  end

  // Delay the watched bins to the clock in which the bank takes the phasor
  logic [DELAY-1:0] line_probe;
  logic [DELAY-1:0] line_first;
  logic [DELAY-1:0][2:0] line_lane;
  logic [DELAY-1:0][31:0] line_data;

  always_ff @(posedge clk) begin
    if (rst || probe_move) begin
      line_probe <= '0;
    end else begin
      line_probe <= {line_probe[DELAY-2:0], bin_probe};
    end
  end

  always_ff @(posedge clk) begin
    line_first   <= {line_first[DELAY-2:0], bin_first};
    line_lane[0] <= s_index[2:0];
    line_data[0] <= s_data;
    for (int stage = 1; stage < DELAY; stage++) begin
      line_lane[stage] <= line_lane[stage-1];
      line_data[stage] <= line_data[stage-1];
    end
  end

  logic        mul_probe;
  logic        mul_first;
  logic [ 2:0] mul_lane;
  logic [31:0] mul_data;

  assign mul_probe = line_probe[DELAY-1];
  assign mul_first = line_first[DELAY-1];
  assign mul_lane  = line_lane[DELAY-1];
  assign mul_data  = line_data[DELAY-1];

  // The bin that the bank multiplies must be the input bin of DELAY clocks
  // before. The rotation below starts from the bank's copy, which lets the
  // proof share the products with the bank.
  bank_bin_delayed :
  assert property (@(posedge clk) rst || !mul_probe || mul_bank_data == mul_data);

  // Rotate the bin: r = (x * conj(phasor) + 2^14) >> 15
  logic signed [15:0] x_i;
  logic signed [15:0] x_q;
  logic signed [15:0] cos_value;
  logic signed [15:0] sin_value;
  logic signed [31:0] prod_ic;
  logic signed [31:0] prod_qs;
  logic signed [31:0] prod_qc;
  logic signed [31:0] prod_is;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [32:0] rot_sum_i;
  logic signed [32:0] rot_sum_q;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [16:0] rot_i;
  logic signed [16:0] rot_q;

  assign x_i       = $signed(mul_bank_data[15:0]);
  assign x_q       = $signed(mul_bank_data[31:16]);
  assign cos_value = $signed(phasor_cos);
  assign sin_value = $signed(phasor_sin);
  assign prod_ic   = x_i * cos_value;
  assign prod_qs   = x_q * sin_value;
  assign prod_qc   = x_q * cos_value;
  assign prod_is   = x_i * sin_value;
`ifdef FORMAL
  // Take the rotation from the bank's own product rows in the proof, so that
  // the solver shares them with the bank instead of proving two multipliers
  // equal. Simulation checks the rows against the plain products below.
  logic [65:0] pair_i;
  logic [65:0] pair_q;

  bw_coherent_product #(
      .WIDTH   (33),
      .SUBTRACT(0),
      .OFFSET  (33'd16384)
  ) u_rotate_i (
      .first_x (mul_bank_data[15:0]),
      .first_y (phasor_cos),
      .second_x(mul_bank_data[31:16]),
      .second_y(phasor_sin),
      .pair    (pair_i)
  );

  bw_coherent_product #(
      .WIDTH   (33),
      .SUBTRACT(1),
      .OFFSET  (33'd16384)
  ) u_rotate_q (
      .first_x (mul_bank_data[31:16]),
      .first_y (phasor_cos),
      .second_x(mul_bank_data[15:0]),
      .second_y(phasor_sin),
      .pair    (pair_q)
  );

  assign rot_sum_i = $signed(pair_i[32:0] + pair_i[65:33]);
  assign rot_sum_q = $signed(pair_q[32:0] + pair_q[65:33]);
`else
  assign rot_sum_i = 33'(prod_ic) + 33'(prod_qs) + 33'sd16384;
  assign rot_sum_q = 33'(prod_qc) - 33'(prod_is) + 33'sd16384;
`endif
  assign rot_i     = $signed(rot_sum_i[31:15]);
  assign rot_q     = $signed(rot_sum_q[31:15]);

  // Collect the rotated bins of the watched word, and take the old sum that
  // the bank reads for it in the clock after the read
  logic  [7:0][2*17-1:0] rot_word;
  logic  [7:0][2*17-1:0] rot_next;
  bins_t                 base_word;
  bins_t                 expected_next;
  logic                  push;
  logic                  read_probe;
  logic                  read_done;

  always_comb begin
    rot_next = rot_word;
    for (int lane = 0; lane < 8; lane++) begin
      if (mul_lane == 3'(unsigned'(lane))) begin
        rot_next[lane] = {rot_q, rot_i};
      end
    end
  end

  // The word is the old sum, or zero for a block's first observation, plus
  // one rotated value in every bin
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      logic [ACC_W-1:0] old_i;
      logic [ACC_W-1:0] old_q;
      old_i = mul_first ? '0 : base_word[lane][ACC_W-1:0];
      old_q = mul_first ? '0 : base_word[lane][BIN_W-1:ACC_W];
      expected_next[lane] = {
        old_q + $unsigned(ACC_W'($signed(rot_next[lane][33:17]))),
        old_i + $unsigned(ACC_W'($signed(rot_next[lane][16:0])))
      };
    end
  end

  assign push       = mul_probe && mul_lane == 3'd7;
  assign read_probe = read_now && ram_addr == probe;

  always_ff @(posedge clk) begin
    if (mul_probe) begin
      rot_word <= rot_next;
    end
    if (read_done) begin
      base_word <= bins_t'(ram_rdata);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || probe_move) begin
      read_done <= 1'b0;
    end else begin
      read_done <= read_probe;
    end
  end

  // Finished words wait here for their write, oldest first
  logic [1:0][WORD_W-1:0] wait_word;
  logic [1:0][       5:0] wait_age;
  logic [1:0]             waiting;
  logic                   write_probe;
  logic                   pop;

  assign write_probe = write_now && ram_addr == probe;
  assign pop         = write_probe && waiting != 2'd0;

  always_ff @(posedge clk) begin
    if (rst || probe_move) begin
      waiting <= 2'd0;
    end else begin
      waiting <= waiting + {1'b0, push} - {1'b0, pop};
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      wait_word[0] <= wait_word[1];
      wait_age[0]  <= wait_age[1] + 6'd1;
    end else begin
      wait_age[0] <= (wait_age[0] == 6'h3F) ? wait_age[0] : wait_age[0] + 6'd1;
    end
    wait_age[1] <= (wait_age[1] == 6'h3F) ? wait_age[1] : wait_age[1] + 6'd1;
    if (push) begin
      if (waiting == 2'd0 || (waiting == 2'd1 && pop)) begin
        wait_word[0] <= WORD_W'(expected_next);
        wait_age[0]  <= 6'd0;
      end else begin
        wait_word[1] <= WORD_W'(expected_next);
        wait_age[1]  <= 6'd0;
      end
    end
  end

  // Last word written, and the reads and writes that each added
  // observation still owes
  logic [WORD_W-1:0] written_word;
  logic              written_known;
  logic              decide_probe;
  logic [       2:0] unread;
  logic [       2:0] unwritten;
  logic [       2:0] unpushed;

  assign decide_probe = add && dir == probe_dir;

  // Observations whose last watched bin has not yet reached the multiply
  logic       window_open;
  logic [2:0] lasts_in_line;

  always_comb begin
    lasts_in_line = '0;
    for (int stage = 0; stage < DELAY; stage++) begin
      if (line_probe[stage] && line_lane[stage] == 3'd7) begin
        lasts_in_line = lasts_in_line + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || probe_move) begin
      window_open <= 1'b0;
    end else if (decide_probe) begin
      window_open <= 1'b1;
    end else if (start || (bin_probe && s_index[2:0] == 3'd7)) begin
      window_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_probe) begin
      written_word <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || probe_move) begin
      written_known <= 1'b0;
      unread        <= 3'd0;
      unwritten     <= 3'd0;
      unpushed      <= 3'd0;
    end else begin
      written_known <= written_known || write_probe;
      unread        <= unread + {2'd0, decide_probe} - {2'd0, read_probe};
      unwritten     <= unwritten + {2'd0, read_probe} - {2'd0, write_probe};
      unpushed      <= unpushed + {2'd0, decide_probe} - {2'd0, push};
    end
  end

  // Clocks since the last bin of an added observation of each direction
  logic [DIRS-1:0][5:0] idle_clocks;

  always_ff @(posedge clk) begin
    for (int d = 0; d < DIRS; d++) begin
      if (rst) begin
        idle_clocks[d] <= IDLE_LIMIT;
      end else if (s_valid && bin_added && bin_dir == DIR_W'(unsigned'(d))) begin
        idle_clocks[d] <= '0;
      end else if (idle_clocks[d] < IDLE_LIMIT) begin
        idle_clocks[d] <= idle_clocks[d] + 6'd1;
      end
    end
  end

  // Bins of the word that the sum check compares
  logic [WORD_W-1:0] compared;

`ifdef FORMAL
  // Choose the watched word and one bin of it freely at every reset. One
  // bin is enough for the proof and keeps it to one rotation per write.
  logic [ADDR_W-1:0] probe_choice;
  logic [       2:0] lane_choice;
  logic [       2:0] probe_lane;

  assign probe_move = 1'b0;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      compared[lane*BIN_W+:BIN_W] = {BIN_W{probe_lane == 3'(unsigned'(lane))}};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      probe      <= probe_choice;
      probe_lane <= lane_choice;
    end
  end
`else
  assign compared = '1;

  // Move to another word once the watched one has been written and its
  // block has ended, when neither direction has an observation in flight
  // and the new one is empty, so that its next observation needs no old sum
  logic [ADDR_W-1:0] probe_target;
  logic [DIR_W-1:0] target_dir;
  int stay;

  assign probe_target = probe + ADDR_W'(unsigned'(PROBE_STRIDE));
  assign target_dir = probe_target[ADDR_W-1:WORD_AW];
  assign probe_move = !start && (written_known || stay >= PROBE_STAY) &&
                      (state[probe_dir] != ACC || stay >= PROBE_STAY) &&
                      idle_clocks[probe_dir] == IDLE_LIMIT &&
                      idle_clocks[target_dir] == IDLE_LIMIT &&
                      state[target_dir] == EMPTY && !held[target_dir];

  always_ff @(posedge clk) begin
    if (rst) begin
      probe <= ADDR_W'(unsigned'(PROBE_START));
      stay  <= 0;
    end else if (probe_move) begin
      probe <= probe_target;
      stay  <= 0;
    end else if (stay < PROBE_STAY) begin
      stay <= stay + 1;
    end
  end
`endif

  // Direction states of the bank against the model
  logic [DIRS-1:0] state_matches;
  logic [DIRS-1:0] count_in_block;

  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      count_in_block[d] = state[d] != 2'd3 && (state[d] != ACC ||
          (block_k[d] <= 4'd8 && count[d] != '0 && {8'd0, count[d]} < (17'd1 << block_k[d])));
      state_matches[d] = dir_ready[d] == model_ready[d] && dir_acc[d] == (state[d] == ACC) &&
          (state[d] != ACC || (dir_count[d] == count[d][7:0] && dir_k[d] == block_k[d]));
    end
  end

  states_follow_model :
  assert property (@(posedge clk) rst || state_matches == '1);

  // A block that accumulates holds fewer than 2^k observations
  states_in_range :
  assert property (@(posedge clk) rst || count_in_block == '1);

  // A record is offered only for a ready direction whose last bin has been
  // accumulated
  logic [DIRS-1:0] done_allowed;

  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      done_allowed[d] = model_ready[d] && idle_clocks[d] >= ACCUMULATED;
    end
  end

  done_only_ready :
  assert property (@(posedge clk) rst || (done & ~done_allowed) == '0);

  // A ready direction is written only by the observation that completed it
  ready_word_kept :
  assert property (@(posedge clk) rst || !write_probe || !model_ready[probe_dir] || waiting != 2'd0);

  // Every write belongs to an added observation whose bins have all been
  // multiplied
  write_expected :
  assert property (@(posedge clk) rst || !write_probe || waiting != 2'd0);

  // Every added observation reads the word once, before its write
  read_owed :
  assert property (@(posedge clk) rst || !read_probe || unread != 3'd0);

  write_after_read :
  assert property (@(posedge clk) rst || !write_probe || unwritten != 3'd0);

  reads_bounded :
  assert property (@(posedge clk) rst || !decide_probe || unread < 3'd2);

  // The bank has no path around its RAM, so the word of the previous
  // observation must be written before the next one reads it
  read_not_stale :
  assert property (@(posedge clk) rst || !read_probe || unwritten == 3'd0);

  // Every added observation is counted until its last watched bin has been
  // multiplied, and the word is read before that
  window_open_added :
  assert property (@(posedge clk)
      rst || !window_open || (ctx_added && ctx_dir == probe_dir &&
      ctx_index < {probe_word, 3'd7}));

  pushes_counted :
  assert property (@(posedge clk) rst || unpushed == {2'd0, window_open} + lasts_in_line);

  read_before_multiplied :
  assert property (@(posedge clk) rst || unread <= unpushed);

  owed_balance :
  assert property (@(posedge clk)
      rst || ({1'b0, unpushed} + {2'd0, waiting} == {1'b0, unread} + {1'b0, unwritten} &&
      unread <= 3'd2 && unwritten <= 3'd2 && unpushed <= 3'd2));

  // A finished word is written within the wait, before a second one follows
  write_in_time :
  assert property (@(posedge clk) rst || waiting == 2'd0 || wait_age[0] < WAIT_LIMIT);

  word_not_overtaken :
  assert property (@(posedge clk) rst || !push || waiting != 2'd2 || pop);

  // A read of the word returns its last write
  read_returns_written :
  assert property (@(posedge clk) rst || !read_done || !written_known || ram_rdata == written_word);

  // Every write is the old sum that the observation read, or zero for a
  // block's first observation, plus the rotated bins of that observation
  write_is_sum :
  assert property (@(posedge clk)
      rst || !write_probe || (waiting != 2'd0 && ((ram_wdata ^ wait_word[0]) & compared) == '0));

  // Coverage
  final_word_written :
  cover property (@(posedge clk) !rst && write_probe && model_ready[probe_dir]);

  read_soon_after_write :
  cover property (@(posedge clk) !rst && read_probe && written_known && state[probe_dir] == ACC);

  skipped_while_ready :
  cover property (@(posedge clk) !rst && start && observe && dir == probe_dir && model_ready[dir]);

  two_words_waiting :
  cover property (@(posedge clk) !rst && waiting == 2'd2);

endmodule

bind bw_coherent_slot bw_coherent_slot_proof_checker #(
    .SLOT_ID(SLOT_ID),
    .DIRS   (DIRS),
    .INDEX_W(INDEX_W),
    .DELAY  (DELAY)
) u_proof_checker (
    .clk          (clk),
    .rst          (rst),
    .s_valid      (s_valid),
    .s_sop        (s_sop),
    .s_index      (s_index),
    .s_data       (s_data),
    .mul_bank_data(mul_data),
    .abort        (abort),
    .observe      (observe),
    .dir          (dir),
    .k            (k),
    .phasor_cos   (phasor_cos),
    .phasor_sin   (phasor_sin),
    .drained      (drained),
    .done         (done),
    .read_now     (read_now_reg),
    .write_now    (write_now_reg),
    .ram_addr     (ram_addr),
    .ram_wdata    (write_data_reg),
    .ram_rdata    (ram_rdata),
    .dir_acc      (dir_acc),
    .dir_ready    (dir_ready),
    .dir_count    (dir_count),
    .dir_k        (dir_k)
);
