// Long-term reference checker

module bw_coherent_reference_checker #(
    parameter DIRS    = 4,
    parameter INDEX_W = 10,

    // Derived
    parameter ENTRIES = DIRS * 4
) (
    input logic               clk,
    input logic               rst,
    input logic               w_valid,
    input logic               w_clear,
    input logic               w_hit,
    input logic               w_keep,
    input logic               w_pass,
    input logic               free_any,
    input logic               take_now,
    input logic               update_now,
    input logic               used      [ENTRIES],
    input logic [INDEX_W-1:0] bin       [ENTRIES]
);

  // Flag two used entries of one direction that hold the same bin
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (first / 4 == second / 4 && used[first] && used[second] && bin[first] == bin[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  logic any_used;

  always_comb begin
    any_used = 1'b0;
    for (int index = 0; index < ENTRIES; index++) any_used = any_used | used[index];
  end

  // A bin is held by one entry of its direction at most
  bin_held_once :
  assert property (@(posedge clk) disable iff (rst) !duplicate);

  // An abort clears in the clock of its window's first bin, which never
  // reads or writes the entries
  clear_alone :
  assert property (@(posedge clk) disable iff (rst) w_clear |-> !w_valid);

  cleared_after_abort :
  assert property (@(posedge clk) disable iff (rst) w_clear |=> !any_used);

  // A bin either updates its entry or takes a free one, never both
  update_or_take :
  assert property (@(posedge clk) disable iff (rst) !(update_now && take_now));

  take_needs_gate :
  assert property (@(posedge clk) disable iff (rst) take_now |-> w_valid && !w_hit && w_pass);

  // Coverage
  entry_taken :
  cover property (@(posedge clk) disable iff (rst) take_now);

  entry_kept :
  cover property (@(posedge clk) disable iff (rst) update_now && w_keep);

  entry_freed :
  cover property (@(posedge clk) disable iff (rst) update_now && !w_keep);

  entries_full :
  cover property (@(posedge clk) disable iff (rst) w_valid && !w_hit && w_pass && !free_any);

  used_entries_cleared :
  cover property (@(posedge clk) disable iff (rst) w_clear && any_used);

endmodule

bind bw_coherent_reference bw_coherent_reference_checker #(
    .DIRS   (DIRS),
    .INDEX_W(INDEX_W)
) u_reference_checker (
    .clk       (clk),
    .rst       (rst),
    .w_valid   (w_valid_reg),
    .w_clear   (w_clear_reg),
    .w_hit     (w_hit_reg),
    .w_keep    (w_keep_reg),
    .w_pass    (w_pass_reg),
    .free_any  (free_any),
    .take_now  (take_now),
    .update_now(update_now),
    .used      (used_reg),
    .bin       (bin_reg)
);
