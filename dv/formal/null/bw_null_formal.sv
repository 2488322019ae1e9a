// Solver set bank ownership proof harness

module bw_null_formal (
    input logic       clk,
    input logic       rst,
    input logic       cfg_null,
    input logic [3:0] cfg_load,
    input logic       cfg_bank,
    input logic       round_valid,
    input logic       round_half,
    input logic [3:0] round_mask,
    input logic       null_cb_ready,
    input logic [1:0] set_bank_busy,
    input logic       set_applied_valid,
    input logic       set_applied_bank,
    input logic       set_waiting,
    input logic       set_discard,
    input logic [3:0] push_saturated,
    input logic [7:0] push_data
);

  localparam logic [2:0] BACK_IDLE = 3'd0;
  localparam logic [3:0] PHASE_TRACE = 4'd1;
  localparam logic [3:0] PHASE_ENTRIES = 4'd2;
  localparam logic [3:0] PHASE_PIVOT = 4'd3;
  localparam logic [3:0] PHASE_COLUMN = 4'd4;
  localparam logic [3:0] PHASE_GROUP = 4'd5;
  localparam logic [3:0] PHASE_FORWARD = 4'd6;
  localparam logic [3:0] PHASE_BACKWARD = 4'd7;
  localparam logic [3:0] PHASE_FINISH = 4'd8;
  localparam logic [3:0] PHASE_WAIT = 4'd9;

  logic       status_solving;
  logic       write_push;
  logic [9:0] write_addr;
  logic       write_pop;
  logic       write_ready;
  logic [3:0] write_count;
  logic       set_wr_bank;
  logic       set_wr_valid;

  bw_null_control #(
      .LANES(4),
      .MACS (4)
  ) u_control (
      .clk               (clk),
      .rst               (rst),
      .cfg_null          (cfg_null),
      .cfg_load          (cfg_load),
      .cfg_bank          (cfg_bank),
      .round_valid       (round_valid),
      .round_half        (round_half),
      .round_mask        (round_mask),
      .est_rd_valid      (),
      .est_rd_half       (),
      .est_rd_pair       (),
      .null_cb_valid     (),
      .null_cb_ready     (null_cb_ready),
      .null_cb_bank      (),
      .null_cb_addr      (),
      .write_push        (write_push),
      .write_addr        (write_addr),
      .write_pop         (write_pop),
      .set_wr_bank       (set_wr_bank),
      .first_bank_busy   (set_bank_busy[0]),
      .set_applied_valid (set_applied_valid),
      .set_applied_bank  (set_applied_bank),
      .set_waiting       (set_waiting),
      .set_discard       (set_discard),
      .set_done          (),
      .set_done_bank     (),
      .set_done_host_bank(),
      .set_done_mask     (),
      .status_solving    (status_solving),
      .load_shift        (),
      .factored          (),
      .element_active    (),
      .round_clear       (),
      .trace_valid       (),
      .exponent_valid    (),
      .entry_valid       (),
      .load_valid        (),
      .entry_row         (),
      .entry_col         (),
      .word_valid        (),
      .word_bank         (),
      .word_mac          (),
      .word_element      (),
      .op_valid          (),
      .op_first          (),
      .op_last           (),
      .op_zero           (),
      .op_kind           (),
      .op_row            (),
      .op_col            (),
      .op_base           (),
      .op_bank           (),
      .sum_event         (),
      .sum_kind          (),
      .sum_row           (),
      .scaled_event      (),
      .scaled_kind       (),
      .scaled_row        (),
      .scaled_base       (),
      .scaled_bank       (),
      .back_valid        (),
      .back_first        (),
      .back_output       (),
      .back_bank         (),
      .back_mac          (),
      .back_element      (),
      .recip_start       (),
      .recip_mac         ()
  );

  bw_null_write #(
      .DATA_W(8)
  ) u_write (
      .clk            (clk),
      .rst            (rst),
      .set_discard    (set_discard),
      .push           (write_push),
      .push_addr      (write_addr),
      .push_saturated (push_saturated),
      .push_data      (push_data),
      .push_ready     (write_ready),
      .pop            (write_pop),
      .count          (write_count),
      .set_bank_busy  (set_bank_busy),
      .set_wr_bank    (set_wr_bank),
      .set_wr_valid   (set_wr_valid),
      .set_wr_addr    (),
      .set_wr_data    (),
      .event_saturated()
  );

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // The applied set neither appears nor moves while the solver owns a bank:
  // from the handover, through the solve, until its last write. It may be
  // released at any time.
  logic owned;
  logic owned_reg;
  logic applied_valid_reg;
  logic applied_bank_reg;

  assign owned = u_control.accept || status_solving || (u_control.outstanding_reg != 4'd0);

  always_ff @(posedge clk) begin
    owned_reg         <= owned;
    applied_valid_reg <= set_applied_valid;
    applied_bank_reg  <= set_applied_bank;
  end

  always_comb begin
    if (first) begin
      assume (rst);
    end
    if (!first && owned_reg && set_applied_valid) begin
      assume (applied_valid_reg && set_applied_bank == applied_bank_reg);
    end
  end

  // Writes in flight, queued or issued and not yet written
  logic [4:0] in_flight;

  assign in_flight = {4'd0, u_control.write_line_reg[0][10]} +
      {4'd0, u_control.write_line_reg[1][10]} + {4'd0, u_control.write_line_reg[2][10]};

  // Phases ahead of the substitutions
  logic before_groups;
  logic [3:0] phase;
  logic [3:0] after;

  assign phase = u_control.phase_reg;
  assign after = u_control.after_reg;
  assign before_groups = (phase >= PHASE_TRACE && phase <= PHASE_COLUMN) ||
      (phase == PHASE_WAIT && after >= PHASE_ENTRIES && after <= PHASE_COLUMN);

  always_comb begin
    if (!rst && !first) begin
      // Ownership of the set banks
      write_bank_not_busy : assert (!(set_wr_valid && set_bank_busy[set_wr_bank]));
      write_bank_not_applied :
      assert (!(set_wr_valid && set_applied_valid && set_wr_bank == set_applied_bank));

      // Hypotheses that tie the write queue and the schedule together
      solving_bank_not_applied :
      assert (!(status_solving && set_applied_valid && set_wr_bank == set_applied_bank));
      writes_counted :
      assert ({1'b0, u_control.outstanding_reg} == {1'b0, write_count} + in_flight);
      queue_bounded : assert (write_count <= 4'd8);
      writes_bounded : assert (u_control.outstanding_reg <= 4'd8);
      idle_without_writes : assert (status_solving || u_control.outstanding_reg == 4'd0);
      idle_without_forms : assert (status_solving || u_control.back_reg == BACK_IDLE);
      idle_without_handoff :
      assert (status_solving ||
          (u_control.handed_reg == u_control.finished_reg && u_control.handoff_reg == 4'd0));
      groups_handed_in_order :
      assert ({1'b0, u_control.handed_reg} + {4'd0, u_control.handoff_reg != 4'd0} ==
          {1'b0, u_control.group_reg});
      groups_formed_after_handoff : assert (u_control.finished_reg <= u_control.handed_reg);
      forms_on_handed_group :
      assert (u_control.back_reg == BACK_IDLE || u_control.finished_reg < u_control.handed_reg);
      groups_bounded : assert (u_control.group_reg <= 5'd16);
      phase_known : assert (phase <= PHASE_WAIT);
      wait_leads_on :
      assert (phase != PHASE_WAIT || (after >= PHASE_ENTRIES && after <= PHASE_GROUP));
      lanes_on_a_group :
      assert (!(phase == PHASE_FORWARD || phase == PHASE_BACKWARD) || u_control.group_reg < 5'd16);
      handoff_before_next_group :
      assert (u_control.handoff_reg == 4'd0 || phase == PHASE_GROUP || phase == PHASE_FINISH ||
          (phase == PHASE_FORWARD && {1'b0, u_control.row_reg} + {1'b0, u_control.handoff_reg} <= 5'd9));
      nothing_ahead_of_groups :
      assert (!before_groups || (u_control.group_reg == 5'd0 && u_control.handoff_reg == 4'd0 &&
          u_control.finished_reg == 5'd0 && u_control.outstanding_reg == 4'd0));
    end
  end

endmodule
