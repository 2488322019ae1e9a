// PDAP bank write checker

module bw_pdap_bank_checker #(
    parameter DIRS        = 4,
    parameter WINDOW_BINS = 1024,
    parameter WORD_BINS   = 8,
    parameter POWER_W     = 32,

    // Derived
    parameter INDEX_W = $clog2(WINDOW_BINS),
    parameter LANE_W  = $clog2(WORD_BINS),
    parameter DIR_W   = $clog2(DIRS),
    parameter ADDR_W  = DIR_W + INDEX_W - LANE_W,
    parameter WORD_W  = WORD_BINS * POWER_W
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_sop,
    input logic [INDEX_W-1:0] s_index,
    input logic [POWER_W-1:0] s_power,
    input logic               s_add,
    input logic [  DIR_W-1:0] s_dir,
    input logic               clear_all,
    input logic               drain_en,
    input logic               write_pending,
    input logic               ram_en,
    input logic               ram_we,
    input logic [ ADDR_W-1:0] ram_addr,
    input logic [ WORD_W-1:0] ram_wdata
);

  localparam WORDS = WINDOW_BINS / WORD_BINS;
  localparam DEPTH = DIRS * WORDS;
  localparam integer LANE_LAST_VALUE = WORD_BINS - 1;
  localparam [LANE_W-1:0] LANE_LAST = LANE_LAST_VALUE[LANE_W-1:0];
  localparam integer INDEX_LAST_VALUE = WINDOW_BINS - 1;
  localparam [INDEX_W-1:0] INDEX_LAST = INDEX_LAST_VALUE[INDEX_W-1:0];

  // Reference contents, kept from the bank's inputs alone
  logic [ WORD_W-1:0] shadow           [DEPTH];
  logic [ WORD_W-1:0] expected         [DEPTH];
  logic [  DEPTH-1:0] expected_valid;
  logic [  DEPTH-1:0] zero_base;
  logic [   DIRS-1:0] empty;
  logic               window_add;
  logic [  DIR_W-1:0] window_dir;

  logic               add;
  logic [  DIR_W-1:0] dir;
  logic [ LANE_W-1:0] lane;
  logic [ ADDR_W-1:0] addr;
  logic               base_zero;
  logic [POWER_W-1:0] base;
  logic [  POWER_W:0] sum;
  logic [POWER_W-1:0] bin_next;
  logic [ WORD_W-1:0] word_next;
  logic [ WORD_W-1:0] shadow_word;
  logic               word_done;
  logic               written;
  logic [ WORD_W-1:0] expected_written;

  assign add = s_valid && (s_sop ? s_add : window_add);
  assign dir = s_sop ? s_dir : window_dir;
  assign lane = s_index[LANE_W-1:0];
  assign addr = {dir, s_index[INDEX_W-1:LANE_W]};
  assign base_zero = zero_base[addr] || (s_sop && empty[s_dir]);
  assign shadow_word = shadow[addr];
  assign sum = {1'b0, base} + {1'b0, s_power};
  assign bin_next = sum[POWER_W] ? {POWER_W{1'b1}} : sum[POWER_W-1:0];
  assign word_done = add && lane == LANE_LAST;
  assign written = ram_en && ram_we;
  assign expected_written = expected[ram_addr];

  always_comb begin
    base      = '0;
    word_next = shadow_word;
    for (int bin = 0; bin < WORD_BINS; bin++) begin
      if (lane == LANE_W'(unsigned'(bin))) begin
        base = base_zero ? '0 : shadow_word[bin*POWER_W+:POWER_W];
        word_next[bin*POWER_W+:POWER_W] = bin_next;
      end
    end
  end

  // Track windows and empty directions
  always_ff @(posedge clk) begin
    if (rst) begin
      window_add <= 1'b0;
      window_dir <= '0;
      empty      <= '1;
    end else begin
      if (s_valid && s_sop) begin
        window_add <= s_add;
        window_dir <= s_dir;
      end else if (!s_valid || s_index == INDEX_LAST) begin
        window_add <= 1'b0;
      end
      if (clear_all) begin
        empty <= '1;
      end else if (s_valid && s_sop && s_add) begin
        empty[s_dir] <= 1'b0;
      end
    end
  end

  // Add every bin to the reference and note each finished word
  always_ff @(posedge clk) begin
    if (rst) begin
      zero_base      <= '0;
      expected_valid <= '0;
    end else begin
      if (written) begin
        expected_valid[ram_addr] <= 1'b0;
      end
      if (s_valid && s_sop && s_add && empty[s_dir]) begin
        for (int word = 0; word < WORDS; word++) begin
          zero_base[{s_dir, (INDEX_W-LANE_W)'(unsigned'(word))}] <= 1'b1;
        end
      end
      if (word_done) begin
        zero_base[addr]      <= 1'b0;
        expected_valid[addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (add) begin
      shadow[addr] <= word_next;
    end
    if (word_done) begin
      expected[addr] <= word_next;
    end
  end

  // Every write is the saturating sum of the old word and its bins
  write_is_sum :
  assert property (@(posedge clk)
      rst || !written || (expected_valid[ram_addr] && ram_wdata == expected_written));

  // A drain read never displaces a waiting write
  drain_after_write :
  assert property (@(posedge clk) rst || !drain_en || !write_pending);

  // A finished word is written before its next sum finishes
  write_not_lost :
  assert property (@(posedge clk)
      rst || !word_done || !expected_valid[addr] || (written && ram_addr == addr));

endmodule

bind bw_pdap_bank bw_pdap_bank_checker #(
    .DIRS       (DIRS),
    .WINDOW_BINS(WINDOW_BINS),
    .WORD_BINS  (WORD_BINS),
    .POWER_W    (POWER_W)
) u_bank_checker (
    .clk          (clk),
    .rst          (rst),
    .s_valid      (s_valid),
    .s_sop        (s_sop),
    .s_index      (s_index),
    .s_power      (s_power),
    .s_add        (s_add),
    .s_dir        (s_dir),
    .clear_all    (clear_all),
    .drain_en     (drain_en),
    .write_pending(write_pending_reg),
    .ram_en       (ram_en),
    .ram_we       (write_now),
    .ram_addr     (ram_addr),
    .ram_wdata    (write_data_reg)
);
