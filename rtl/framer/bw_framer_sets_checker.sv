// Set decision checker

`include "bw_defs.vh"

module bw_framer_sets_checker #(
    parameter DEPTH = 8,
    parameter TAG_W = 3,
    parameter SET_W = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   open_valid,
    input logic [      TAG_W-1:0] open_tag,
    input logic                   cfg_valid,
    input logic [      TAG_W-1:0] cfg_tag,
    input logic                   mask_valid,
    input logic [      TAG_W-1:0] mask_tag,
    input logic                   set_done,
    input logic                   set_done_bank,
    input logic                   applied_valid,
    input logic                   applied_bank,
    input logic [      SET_W-1:0] applied_number,
    input logic                   waiting,
    input logic                   waiting_bank,
    input logic [      SET_W-1:0] waiting_number,
    input logic                   discard_all,
    input logic                   promote,
    input logic                   set_discard,
    input logic [      DEPTH-1:0] awaiting,
    input logic [      DEPTH-1:0] ready,
    input logic [DEPTH*SET_W-1:0] entry_set,
    input logic [      DEPTH-1:0] entry_bank
);

  // Reset leaves no set and no pulse
  reset_clears :
  assert property (@(posedge clk) rst |=> !applied_valid && !waiting && !set_discard);

  // Set numbers are never zero while they name a set
  applied_numbered :
  assert property (@(posedge clk) disable iff (rst) applied_valid |-> applied_number != '0);

  released_unnumbered :
  assert property (@(posedge clk) disable iff (rst) !applied_valid |-> applied_number == '0);

  waiting_numbered :
  assert property (@(posedge clk) disable iff (rst) waiting |-> waiting_number != '0);

  // The solver writes the set bank that holds no applied set, and starts no
  // solve while a set waits
  done_other_bank :
  assert property (@(posedge clk) disable iff (rst) set_done && applied_valid |->
      set_done_bank != applied_bank);

  done_not_waiting :
  assert property (@(posedge clk) disable iff (rst) set_done |-> !waiting);

  waiting_other_bank :
  assert property (@(posedge clk) disable iff (rst) waiting && applied_valid |->
      waiting_bank != applied_bank);

  // A discard leaves nothing applied or waiting and tells the solver
  discard_empties :
  assert property (@(posedge clk) disable iff (rst) discard_all |=> !applied_valid && !waiting &&
      set_discard);

  // An opening takes a waiting set
  promote_applies :
  assert property (@(posedge clk) disable iff (rst) promote |=> applied_valid && !waiting &&
      applied_number == $past(
      waiting_number
  ));

  // Each entry is decided once and keeps its decision until it opens again
  generate
    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
      localparam logic [TAG_W-1:0] TAG = entry;

      opening_undecided :
      assert property (@(posedge clk) disable iff (rst) open_valid && open_tag == TAG |=>
          !ready[entry] && !awaiting[entry]);

      decision_kept :
      assert property (@(posedge clk) disable iff (rst) ready[entry] &&
          !(open_valid && open_tag == TAG) |=> ready[entry] && $stable(
          entry_set[entry*SET_W+:SET_W]
      ) && $stable(
          entry_bank[entry]
      ));

      awaiting_undecided :
      assert property (@(posedge clk) disable iff (rst) awaiting[entry] |-> !ready[entry]);

      quiescent_bank_zero :
      assert property (@(posedge clk) disable iff (rst) ready[entry] &&
          entry_set[entry*SET_W+:SET_W] == '0 |-> !entry_bank[entry]);

      post_decides :
      assert property (@(posedge clk) disable iff (rst) mask_valid && mask_tag == TAG &&
          awaiting[entry] |=> ready[entry]);

      settings_decide_or_wait :
      assert property (@(posedge clk) disable iff (rst) cfg_valid && cfg_tag == TAG |=>
          ready[entry] || awaiting[entry]);
    end
  endgenerate

  // Coverage
  set_applied_seen :
  cover property (@(posedge clk) disable iff (rst) promote);

  discard_seen :
  cover property (@(posedge clk) disable iff (rst) discard_all && applied_valid);

  adapted_entry_seen :
  cover property (@(posedge clk) disable iff (rst) ready != '0 && entry_set != '0);

endmodule

bind bw_framer_sets bw_framer_sets_checker #(
    .DEPTH(`BW_TABLE_DEPTH),
    .TAG_W(`BW_TAG_W),
    .SET_W(`BW_SET_W)
) u_sets_checker (
    .clk           (clk),
    .rst           (rst),
    .open_valid    (open_valid),
    .open_tag      (open_tag),
    .cfg_valid     (cfg_valid),
    .cfg_tag       (cfg_tag),
    .mask_valid    (mask_valid),
    .mask_tag      (mask_tag),
    .set_done      (set_done),
    .set_done_bank (set_done_bank),
    .applied_valid (applied_valid_reg),
    .applied_bank  (applied_bank_reg),
    .applied_number(applied_number_reg),
    .waiting       (waiting_reg),
    .waiting_bank  (waiting_bank_reg),
    .waiting_number(waiting_number_reg),
    .discard_all   (discard_all),
    .promote       (promote),
    .set_discard   (set_discard),
    .awaiting      (awaiting_reg),
    .ready         (ready_reg),
    .entry_set     (set_reg),
    .entry_bank    (set_bank_reg)
);
