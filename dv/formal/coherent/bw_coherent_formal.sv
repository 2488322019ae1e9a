// Coherent bank proof harness

module bw_coherent_formal #(
    parameter DIRS    = 4,
    parameter INDEX_W = 4,
    parameter DELAY   = 8,
    parameter DIR_W   = $clog2(DIRS),
    parameter ADDR_W  = DIR_W + INDEX_W - 3
) (
    input logic              clk,
    input logic              rst,
    input logic              start,
    input logic              stop,
    input logic [      31:0] data,
    input logic              abort,
    input logic              observe,
    input logic [ DIR_W-1:0] dir,
    input logic [       3:0] k,
    input logic [      15:0] phasor_cos,
    input logic [      15:0] phasor_sin,
    input logic [  DIRS-1:0] drained,
    input logic              drain_en,
    input logic [ADDR_W-1:0] drain_addr
);

  localparam integer INDEX_LAST_VALUE = (1 << INDEX_W) - 1;
  localparam [INDEX_W-1:0] INDEX_LAST = INDEX_LAST_VALUE[INDEX_W-1:0];
  localparam WORDS = 1 << ADDR_W;

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (rst);
    end
  end

  // Windows start at any time. An observed window is whole, and any other
  // can be cut by the next first bin or by a gap.
  logic               active;
  logic               observed;
  logic [INDEX_W-1:0] index;
  logic               s_valid;
  logic               s_sop;
  logic [INDEX_W-1:0] s_index;
  logic               go_on;

  assign go_on   = active && (observed || !stop);
  assign s_sop   = !rst && start && (!active || !observed);
  assign s_valid = s_sop || (!rst && go_on);
  assign s_index = s_sop ? '0 : index;

  always_ff @(posedge clk) begin
    if (rst) begin
      active   <= 1'b0;
      observed <= 1'b0;
      index    <= '0;
    end else if (s_sop) begin
      active   <= 1'b1;
      observed <= observe;
      index    <= 1;
    end else if (go_on) begin
      active <= index != INDEX_LAST;
      index  <= index + 1'b1;
    end else begin
      active <= 1'b0;
    end
  end

  // The unit limits k to 8
  always_comb begin
    assume (k <= 4'd8);
  end

  // The drain engine releases one ready direction at a time and reads only
  // in free clocks
  logic [DIRS-1:0] done;
  logic            port_free;

  always_comb begin
    assume ((drained & ~done) == '0);
    assume ((drained & (drained - 1'b1)) == '0);
    if (drain_en) begin
      assume (port_free);
    end
  end

  bw_coherent_slot #(
      .SLOT_ID(0),
      .DELAY  (DELAY),
      .DIRS   (DIRS),
      .INDEX_W(INDEX_W)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_valid),
      .s_sop      (s_sop),
      .s_index    (s_index),
      .s_data     (data),
      .abort      (abort),
      .observe    (observe),
      .dir        (dir),
      .k          (k),
      .mode       (2'd0),
      .period     (32'd0),
      .timestamp  (64'd0),
      .gate       (16'd0),
      .ref_enable (1'b0),
      .ref_shift  (3'd0),
      .phasor_cos (phasor_cos),
      .phasor_sin (phasor_sin),
      .frequency  (32'd0),
      .locked     (1'b0),
      .started    (),
      .added      (),
      .skipped    (),
      .aborted    (),
      .pd_valid   (),
      .pd_sum_i   (),
      .pd_sum_q   (),
      .done       (done),
      .header     (),
      .drained    (drained),
      .port_free  (port_free),
      .drain_en   (drain_en),
      .drain_addr (drain_addr),
      .drain_rdata()
  );

  // Hypothesis of the induction: the watched RAM word holds the last word
  // written to it
  logic [399:0] ram_word[WORDS];

  genvar word_index;
  generate
    for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_ram
      assign ram_word[word_index] = dut.u_ram.g_registers.g_word[word_index].g_stored.word_reg;
    end
  endgenerate

  logic [ADDR_W-1:0] probe;
  logic              written_known;
  logic [     399:0] written_word;

  assign probe         = dut.u_proof_checker.probe;
  assign written_known = dut.u_proof_checker.written_known;
  assign written_word  = dut.u_proof_checker.written_word;

  // An added window that the checker has seen in part is still running
  logic               ctx_added;
  logic [INDEX_W-1:0] ctx_index;

  assign ctx_added = dut.u_proof_checker.ctx_added;
  assign ctx_index = dut.u_proof_checker.ctx_index;

  added_window_running :
  assert property (@(posedge clk)
      rst || !ctx_added || ctx_index == INDEX_LAST ||
      (active && observed && index == ctx_index + 1'b1));

  // The bank's window setup and delay line carry the checker's decision for
  // every watched bin. The setup field order is the bank's: add, direction,
  // first observation, then the fields that the proof does not use.
  localparam SETUP_W = 19;
  localparam FIRST_BIT = SETUP_W - 2 - DIR_W;

  logic                     ctx_first;
  logic [        DIR_W-1:0] ctx_dir;
  logic [        DELAY-1:0] line_probe;
  logic [        DELAY-1:0] line_first;
  logic [SETUP_W*DELAY-1:0] bank_setup;
  logic [        DELAY-1:0] setup_matches;

  assign ctx_first  = dut.u_proof_checker.ctx_first;
  assign ctx_dir    = dut.u_proof_checker.ctx_dir;
  assign line_probe = dut.u_proof_checker.line_probe;
  assign line_first = dut.u_proof_checker.line_first;
  assign bank_setup = {dut.line_setup_reg, dut.setup_reg};

  always_comb begin
    for (int stage = 0; stage < DELAY; stage++) begin
      setup_matches[stage] = !line_probe[stage] ||
          (dut.line_ctl_reg[2*stage+1] && bank_setup[stage*SETUP_W+SETUP_W-1] &&
           bank_setup[stage*SETUP_W+FIRST_BIT] == line_first[stage] &&
           bank_setup[stage*SETUP_W+SETUP_W-2-:DIR_W] == probe[ADDR_W-1:INDEX_W-3] &&
           dut.line_index_reg[stage*INDEX_W+:INDEX_W] ==
           {probe[INDEX_W-4:0], dut.u_proof_checker.line_lane[stage]});
    end
  end

  setup_follows_checker :
  assert property (@(posedge clk)
      rst || !ctx_added || ctx_index == INDEX_LAST || (dut.setup_reg[SETUP_W-1] &&
      dut.setup_reg[SETUP_W-2-:DIR_W] == ctx_dir && dut.setup_reg[FIRST_BIT] == ctx_first));

  line_follows_checker :
  assert property (@(posedge clk) rst || setup_matches == '1);

  ram_holds_written :
  assert property (@(posedge clk) rst || !written_known || ram_word[probe] == written_word);

endmodule
