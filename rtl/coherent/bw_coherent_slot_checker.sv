// Coherent bank checker

module bw_coherent_slot_checker #(
    parameter DIRS    = 4,
    parameter COUNT_W = 8,
    parameter ADDR_W  = 9,

    // Derived
    parameter DIR_W  = $clog2(DIRS),
    parameter WORD_W = ADDR_W - DIR_W
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_sop,
    input logic               abort,
    input logic               observe,
    input logic [  DIR_W-1:0] dir,
    input logic [        3:0] k,
    input logic [   DIRS-1:0] drained,
    input logic               read_now,
    input logic               write_now,
    input logic               drain_en,
    input logic [ ADDR_W-1:0] ram_addr,
    input logic [        2:0] quiet,
    input logic               pending,
    input logic               word_done,
    input logic [   DIRS-1:0] dir_acc,
    input logic [COUNT_W-1:0] dir_count[DIRS],
    input logic [        3:0] dir_k    [DIRS]
);

  localparam WORDS = 1 << WORD_W;
  localparam [1:0] EMPTY = 2'd0;
  localparam [1:0] ACC = 2'd1;
  localparam [1:0] READY = 2'd2;

  // Reference direction states, kept from the bank's inputs alone. A release
  // takes effect one clock late, because the bank decides a window start one
  // clock after the unit sees it.
  logic [       1:0] state        [DIRS];
  int                count        [DIRS];
  int                block_k      [DIRS];
  int                owed         [DIRS];
  logic [  DIRS-1:0] drained_prev;
  logic [ WORDS-1:0] awaiting     [DIRS];
  int                reads        [DIRS];

  logic [ DIR_W-1:0] addr_dir;
  logic [WORD_W-1:0] addr_word;
  logic              start;

  assign addr_dir  = ram_addr[ADDR_W-1:WORD_W];
  assign addr_word = ram_addr[WORD_W-1:0];
  assign start     = s_valid && s_sop;

  // Decide each window start, then apply the releases of the clock before
  always_ff @(posedge clk) begin
    if (rst) begin
      drained_prev <= '0;
      for (int d = 0; d < DIRS; d++) begin
        state[d]   <= EMPTY;
        count[d]   <= 0;
        block_k[d] <= 0;
      end
    end else begin
      drained_prev <= drained;
      for (int d = 0; d < DIRS; d++) begin
        logic [1:0] now;
        now = state[d];
        if (start && abort && now == ACC) begin
          now = EMPTY;
        end
        if (start && observe && dir == DIR_W'(unsigned'(d)) && now != READY) begin
          if (now == EMPTY) begin
            block_k[d] <= (k > 4'd8) ? 8 : int'(k);
            count[d]   <= 1;
            now = (k == 4'd0) ? READY : ACC;
          end else begin
            count[d] <= count[d] + 1;
            now = (count[d] + 1 == (1 << block_k[d])) ? READY : ACC;
          end
        end
        if (drained_prev[d]) begin
          now = EMPTY;
        end
        state[d] <= now;
      end
    end
  end

  // Each added observation owes one write of every word
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < DIRS; d++) begin
        owed[d] <= 0;
      end
    end else begin
      for (int d = 0; d < DIRS; d++) begin
        int next;
        next = owed[d];
        if (start && observe && dir == DIR_W'(unsigned'(d)) && state[d] != READY) begin
          next = next + WORDS;
        end
        if (write_now && addr_dir == DIR_W'(unsigned'(d)) && next != 0) begin
          next = next - 1;
        end
        owed[d] <= next;
      end
    end
  end

  // Each word alternates between a read and its write, and an observation
  // reads every word once from word 0 on
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < DIRS; d++) begin
        awaiting[d] <= '0;
        reads[d]    <= 0;
      end
    end else begin
      if (read_now) begin
        awaiting[addr_dir][addr_word] <= 1'b1;
        reads[addr_dir] <= (addr_word == '0) ? 1 : reads[addr_dir] + 1;
      end
      if (write_now) begin
        awaiting[addr_dir][addr_word] <= 1'b0;
      end
    end
  end

  // A write belongs to an added observation, so a ready direction that
  // skips its observation is never written
  write_owed :
  assert property (@(posedge clk) disable iff (rst) write_now |-> owed[addr_dir] != 0);

  // Every word is read once and written once per observation
  read_once :
  assert property (@(posedge clk) disable iff (rst)
      read_now |-> !awaiting[addr_dir][addr_word] &&
      (addr_word == '0 ? (reads[addr_dir] == 0 || reads[addr_dir] == WORDS) :
                         reads[addr_dir] == int'(addr_word)));

  write_once :
  assert property (@(posedge clk) disable iff (rst) write_now |-> awaiting[addr_dir][addr_word]);

  // The drain reads only a ready direction, only words that its last
  // observation wrote, and only in a clock that the accumulation leaves free
  drain_ready :
  assert property (@(posedge clk) disable iff (rst)
      drain_en |-> state[addr_dir] == READY && !awaiting[addr_dir][addr_word]);

  drain_port_free :
  assert property (@(posedge clk) disable iff (rst) drain_en |-> !read_now && !write_now);

  // Accesses of the accumulation are at least four clocks apart
  access_spacing :
  assert property (@(posedge clk) disable iff (rst) read_now || write_now |-> quiet == 3'd4);

  // A finished word never replaces one that waits for its write
  write_not_lost :
  assert property (@(posedge clk) disable iff (rst) word_done |-> !pending || write_now);

  // Counts stay below 2^k while a block accumulates
  generate
    for (genvar d = 0; d < DIRS; d++) begin : g_dir
      count_below_block :
      assert property (@(posedge clk) disable iff (rst)
          dir_acc[d] |-> 32'(dir_count[d]) < (32'd1 << dir_k[d]));
    end
  endgenerate

  // Coverage
  drain_beside_adds :
  cover property (@(posedge clk) disable iff (rst) drain_en && quiet != 3'd4);

  write_delayed :
  cover property (@(posedge clk) disable iff (rst) pending && !write_now && quiet == 3'd4);

endmodule

bind bw_coherent_slot bw_coherent_slot_checker #(
    .DIRS   (DIRS),
    .COUNT_W(8),
    .ADDR_W (ADDR_W)
) u_slot_checker (
    .clk      (clk),
    .rst      (rst),
    .s_valid  (s_valid),
    .s_sop    (s_sop),
    .abort    (abort),
    .observe  (observe),
    .dir      (dir),
    .k        (k),
    .drained  (drained),
    .read_now (read_now_reg),
    .write_now(write_now_reg),
    .drain_en (drain_en),
    .ram_addr (ram_addr),
    .quiet    (quiet_reg),
    .pending  (pending_reg),
    .word_done(word_done),
    .dir_acc  (dir_acc),
    .dir_count(dir_count),
    .dir_k    (dir_k)
);
