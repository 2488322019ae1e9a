// Framer checker

`include "bw_defs.vh"

module bw_framer_checker #(
    parameter DEPTH = 8,
    parameter TAG_W = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               period_open,
    input logic               m_valid,
    input logic               m_sop,
    input logic [  TAG_W-1:0] m_tag,
    input logic [       11:0] m_index,
    input logic [  DEPTH-1:0] open,
    input logic [  DEPTH-1:0] classed,
    input logic [  DEPTH-1:0] triggered,
    input logic [DEPTH*3-1:0] released,
    input logic [  TAG_W-1:0] next_tag,
    input logic               pending,
    input logic [      127:0] counters,
    input logic [       31:0] slips,
    input logic               inc_trigger,
    input logic               inc_valid,
    input logic [        2:0] inc_invalid,
    input logic               inc_paused,
    input logic               mask_post_valid,
    input logic [  TAG_W-1:0] mask_post_tag,
    input logic               ing_flag_valid,
    input logic [  TAG_W-1:0] ing_flag_tag,
    input logic               fft_flag_valid,
    input logic [  TAG_W-1:0] fft_flag_tag,
    input logic               beam_flag_valid,
    input logic [  TAG_W-1:0] beam_flag_tag,
    input logic               zc_flag_valid,
    input logic [  TAG_W-1:0] zc_flag_tag,
    input logic               win_done_valid,
    input logic [  TAG_W-1:0] win_done_tag,
    input logic               pdap_class_valid,
    input logic [  TAG_W-1:0] pdap_class_tag,
    input logic               detect_release_valid,
    input logic [  TAG_W-1:0] detect_release_tag,
    input logic               pdap_release_valid,
    input logic [  TAG_W-1:0] pdap_release_tag,
    input logic               dma_release_valid,
    input logic [  TAG_W-1:0] dma_release_tag,
    input logic               trig_open,
    input logic               commit_break,
    input logic [  DEPTH-1:0] breaks
);

  // Track the done events of each entry
  logic [DEPTH-1:0] done_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      done_seen <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (period_open && next_tag == entry[TAG_W-1:0]) begin
          done_seen[entry] <= 1'b0;
        end else if (win_done_valid && win_done_tag == entry[TAG_W-1:0]) begin
          done_seen[entry] <= 1'b1;
        end
      end
    end
  end

  function automatic logic same_clock_class(input logic valid, input logic [TAG_W-1:0] tag);
    return valid && pdap_class_valid && tag == pdap_class_tag;
  endfunction

  // Every trigger stays accounted for
  logic [31:0] owed;
  always_comb begin
    owed = {31'd0, pending};
    for (int entry = 0; entry < DEPTH; entry++) begin
      owed = owed + {31'd0, open[entry] & triggered[entry] & ~classed[entry]};
    end
  end

  logic [31:0] seen_triggers;
  logic [31:0] placed_triggers;
  assign seen_triggers = counters[0+:32] + {31'd0, inc_trigger};
  assign placed_triggers = counters[32+:32] + {31'd0, inc_valid} + counters[64+:32] +
      {29'd0, inc_invalid} + counters[96+:32] + {31'd0, inc_paused} + owed;

  // Nothing leaves in reset
  reset_quiet :
  assert property (@(posedge clk) rst |-> !m_valid && !m_sop && !period_open);

  // Stream shape
  sop_has_valid :
  assert property (@(posedge clk) disable iff (rst) m_sop |-> m_valid && m_index == 12'd0);

  frame_continues :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_sop |-> $past(
      m_valid
  ) && m_tag == $past(
      m_tag
  ) && m_index == $past(
      m_index
  ) + 12'd1);

  // Allocation takes a free entry
  open_takes_free_entry :
  assert property (@(posedge clk) disable iff (rst) period_open |-> !open[next_tag]);

  // Posts address entries in use, before their class report
  mask_post_open :
  assert property (@(posedge clk) disable iff (rst) mask_post_valid |-> open[mask_post_tag] &&
      !classed[mask_post_tag] && !same_clock_class(
      mask_post_valid, mask_post_tag
  ));

  ing_flag_open :
  assert property (@(posedge clk) disable iff (rst) ing_flag_valid |-> open[ing_flag_tag] &&
      !classed[ing_flag_tag] && !same_clock_class(
      ing_flag_valid, ing_flag_tag
  ));

  fft_flag_open :
  assert property (@(posedge clk) disable iff (rst) fft_flag_valid |-> open[fft_flag_tag] &&
      !classed[fft_flag_tag] && !same_clock_class(
      fft_flag_valid, fft_flag_tag
  ));

  beam_flag_open :
  assert property (@(posedge clk) disable iff (rst) beam_flag_valid |-> open[beam_flag_tag] &&
      !classed[beam_flag_tag] && !same_clock_class(
      beam_flag_valid, beam_flag_tag
  ));

  zc_flag_open :
  assert property (@(posedge clk) disable iff (rst) zc_flag_valid |-> open[zc_flag_tag] &&
      !classed[zc_flag_tag] && !same_clock_class(
      zc_flag_valid, zc_flag_tag
  ));

  // One class report and one release per unit
  class_once :
  assert property (@(posedge clk) disable iff (rst) pdap_class_valid |-> open[pdap_class_tag] &&
      !classed[pdap_class_tag]);

  done_open :
  assert property (@(posedge clk) disable iff (rst) win_done_valid |-> open[win_done_tag] &&
      !done_seen[win_done_tag]);

  detect_release_once :
  assert property (@(posedge clk) disable iff (rst) detect_release_valid |->
      open[detect_release_tag] && !released[detect_release_tag*3+0] &&
      done_seen[detect_release_tag]);

  pdap_release_once :
  assert property (@(posedge clk) disable iff (rst) pdap_release_valid |->
      open[pdap_release_tag] && !released[pdap_release_tag*3+1] && done_seen[pdap_release_tag]);

  dma_release_once :
  assert property (@(posedge clk) disable iff (rst) dma_release_valid |->
      open[dma_release_tag] && !released[dma_release_tag*3+2] && done_seen[dma_release_tag]);

  // A lock or a slip opens a break, and a plain wrap opens none unless a
  // commit that breaks applies with it
  break_at_lock :
  assert property (@(posedge clk) disable iff (rst) period_open && trig_open |=> breaks[$past(
      next_tag
  )]);

  no_break_at_wrap :
  assert property (@(posedge clk) disable iff (rst) period_open && !trig_open ##1 !commit_break
                   |=> !breaks[$past(
      next_tag, 2
  )]);

  // Triggers equal classified plus owed
  triggers_accounted :
  assert property (@(posedge clk) disable iff (rst) seen_triggers == placed_triggers);

  // Coverage
  table_fills :
  cover property (@(posedge clk) disable iff (rst) &open);

  slip_seen :
  cover property (@(posedge clk) disable iff (rst) slips != 32'd0);

endmodule

bind bw_framer bw_framer_checker #(
    .DEPTH(`BW_TABLE_DEPTH),
    .TAG_W(`BW_TAG_W)
) u_framer_checker (
    .clk                 (clk),
    .rst                 (rst),
    .period_open         (period_open),
    .m_valid             (m_valid),
    .m_sop               (m_sop),
    .m_tag               (m_tag),
    .m_index             (m_index),
    .open                (open_reg),
    .classed             (classed_reg),
    .triggered           (triggered_reg),
    .released            (release_reg),
    .next_tag            (next_tag_reg),
    .pending             (pending_reg),
    .counters            (count_reg[127:0]),
    .slips               (count_reg[159:128]),
    .inc_trigger         (inc_trigger_reg),
    .inc_valid           (inc_valid_reg),
    .inc_invalid         (inc_invalid_reg),
    .inc_paused          (inc_paused_reg),
    .mask_post_valid     (mask_post_valid),
    .mask_post_tag       (mask_post_tag),
    .ing_flag_valid      (ing_flag_valid),
    .ing_flag_tag        (ing_flag_tag),
    .fft_flag_valid      (fft_flag_valid),
    .fft_flag_tag        (fft_flag_tag),
    .beam_flag_valid     (beam_flag_valid),
    .beam_flag_tag       (beam_flag_tag),
    .zc_flag_valid       (zc_flag_valid),
    .zc_flag_tag         (zc_flag_tag),
    .win_done_valid      (win_done_valid),
    .win_done_tag        (win_done_tag),
    .pdap_class_valid    (pdap_class_valid),
    .pdap_class_tag      (pdap_class_tag),
    .detect_release_valid(detect_release_valid),
    .detect_release_tag  (detect_release_tag),
    .pdap_release_valid  (pdap_release_valid),
    .pdap_release_tag    (pdap_release_tag),
    .dma_release_valid   (dma_release_valid),
    .dma_release_tag     (dma_release_tag),
    .trig_open           (trig_open),
    .commit_break        (cfg_commit_break),
    .breaks              (break_reg)
);
