// Beamforming unit checker

`include "bw_defs.vh"

module bw_beam_checker #(
    parameter LANES  = 16,
    parameter SLOTS  = 16,
    parameter GROUPS = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_sop,
    input logic [      `BW_TAG_W-1:0] s_tag,
    input logic [    `BW_INDEX_W-1:0] s_index,
    input logic                       m_valid,
    input logic                       m_sop,
    input logic [      `BW_TAG_W-1:0] m_tag,
    input logic [    `BW_INDEX_W-1:0] m_index,
    input logic                       flag_valid,
    input logic [      `BW_TAG_W-1:0] flag_tag,
    input logic [                1:0] bank_busy,
    input logic                       cb_valid,
    input logic                       cb_ready,
    input logic                       cb_write,
    input logic                       cb_bank,
    input logic [               12:0] cb_addr,
    input logic [               31:0] cb_wdata,
    input logic                       cb_rsp_valid,
    input logic                       cb_rsp_error,
    input logic                       load_read,
    input logic                       load_bank,
    input logic [                1:0] host_active,
    input logic                       stage_write,
    input logic                       take,
    input logic [       LANES*32-1:0] lanes,
    input logic [GROUPS*LANES*32-1:0] lanes_copy,
    input logic [                3:0] shift,
    input logic [       GROUPS*4-1:0] shift_copy,
    input logic [        SLOTS*3-1:0] subband_copy,
    input logic [          SLOTS-1:0] ready_copy,
    input logic                       cb_adapted,
    input logic                       load_from_set,
    input logic [   `BW_SUBBANDS-1:0] rdata_from_set,
    input logic [                1:0] set_host_active,
    input logic                       set_applied_valid,
    input logic                       set_applied_bank,
    input logic                       set_wr_valid,
    input logic                       set_wr_bank,
    input logic [                1:0] set_bank_busy,
    input logic                       null_cb_valid,
    input logic                       null_cb_ready,
    input logic                       null_cb_bank,
    input logic                       null_cb_rvalid,
    input logic                       host_ram_read,
    input logic                       host_ram_write,
    input logic                       host_ram_bank,
    input logic                       host_writing
);

  localparam LATENCY = 7;

  logic [`BW_TAG_W-1:0] frame_tag;
  logic                 frame_open;
  logic                 outstanding;

  // Track the frame at the output and the open codebook request
  always_ff @(posedge clk) begin
    if (rst) begin
      frame_open  <= 1'b0;
      frame_tag   <= '0;
      outstanding <= 1'b0;
    end else begin
      if (m_sop) begin
        frame_open <= 1'b1;
        frame_tag  <= m_tag;
      end else if (!m_valid) begin
        frame_open <= 1'b0;
      end
      if (cb_valid && cb_ready) begin
        outstanding <= 1'b1;
      end else if (cb_rsp_valid) begin
        outstanding <= 1'b0;
      end
    end
  end

  // Nothing moves in reset
  quiet_in_reset :
  assert property (@(posedge clk)
      rst |=> !m_valid && !flag_valid && !cb_rsp_valid && bank_busy == 2'b00);

  closed_in_reset :
  assert property (@(posedge clk) rst |-> !cb_ready);

  sop_is_valid :
  assert property (@(posedge clk) disable iff (rst) m_sop |-> m_valid);

  // Fixed latency of the sideband
  valid_latency :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> ##LATENCY m_valid && m_tag == $past(
      s_tag, LATENCY
  ) && m_index == $past(
      s_index, LATENCY
  ));

  gap_latency :
  assert property (@(posedge clk) disable iff (rst) !s_valid |-> ##LATENCY !m_valid);

  sop_latency :
  assert property (@(posedge clk) disable iff (rst) s_valid && s_sop |-> ##LATENCY m_sop);

  // One post for every frame, with the first item after it
  post_ends_frame :
  assert property (@(posedge clk) disable iff (rst)
      flag_valid |-> frame_open && flag_tag == frame_tag && (m_sop || !m_valid));

  frame_end_posts :
  assert property (@(posedge clk) disable iff (rst)
      frame_open && (m_sop || !m_valid) |-> flag_valid);

  // Codebook requests hold until taken and get one answer each
  request_holds :
  assert property (@(posedge clk) disable iff (rst) cb_valid && !cb_ready |=> cb_valid && $stable(
      cb_write
  ) && $stable(
      cb_bank
  ) && $stable(
      cb_addr
  ) && $stable(
      cb_wdata
  ));

  one_at_a_time :
  assert property (@(posedge clk) disable iff (rst) outstanding |-> !cb_ready);

  answer_is_expected :
  assert property (@(posedge clk) disable iff (rst) cb_rsp_valid |-> outstanding);

  answer_in_time :
  assert property (@(posedge clk) disable iff (rst) cb_valid && cb_ready |-> ##[2:3] cb_rsp_valid);

  error_with_answer :
  assert property (@(posedge clk) disable iff (rst) cb_rsp_error |-> cb_rsp_valid);

  // The loader only reads a busy bank, and never one the host holds
  loader_reads_busy_bank :
  assert property (@(posedge clk) disable iff (rst)
      load_read && !load_from_set |-> bank_busy[load_bank]);

  bank_port_exclusive :
  assert property (@(posedge clk) disable iff (rst)
      load_read && !load_from_set |-> !host_active[load_bank]);

  // A set bank is never written while it holds the applied set, while a
  // period still loads from it or while the host reads it
  set_write_to_free_bank :
  assert property (@(posedge clk) disable iff (rst) set_wr_valid |-> !set_bank_busy[set_wr_bank]);

  // The busy bits are registered and follow the applied set a clock late
  applied_set_bank_busy :
  assert property (@(posedge clk) disable iff (rst)
      set_applied_valid |=> set_bank_busy[$past(set_applied_bank)]);

  loader_reads_busy_set :
  assert property (@(posedge clk) disable iff (rst)
      load_read && load_from_set |-> set_bank_busy[load_bank] && !set_host_active[load_bank]);

  set_write_apart_from_load :
  assert property (@(posedge clk) disable iff (rst)
      set_wr_valid && load_read && load_from_set |-> set_wr_bank != load_bank);

  set_write_apart_from_host :
  assert property (@(posedge clk) disable iff (rst) set_wr_valid |-> !set_host_active[set_wr_bank]);

  // The set banks register each write and take it a clock later, when no
  // load or host read may use that bank either
  logic write_bank;

  always_ff @(posedge clk) write_bank <= set_wr_bank;

  registered_set_write_apart :
  assert property (@(posedge clk) disable iff (rst)
      set_wr_valid |=> !(load_read && load_from_set && load_bank == write_bank) &&
                       !set_host_active[write_bank]);

  // The copies of the loader's choice agree
  read_data_choice_copies :
  assert property (@(posedge clk) disable iff (rst)
      rdata_from_set == {`BW_SUBBANDS{load_from_set}});

  quiet_sets_in_reset :
  assert property (@(posedge clk) rst |=> set_bank_busy == 2'b00 && !null_cb_rvalid);

  solver_closed_in_reset :
  assert property (@(posedge clk) rst |-> !null_cb_ready);

  // An adapted host read is refused when no set is applied
  adapted_read_refused :
  assert property (@(posedge clk) disable iff (rst)
      cb_valid && cb_ready && cb_adapted && !set_applied_valid |-> ##2 cb_rsp_valid && cb_rsp_error);

  // Solver reads take only clocks that loads and host accesses leave free,
  // and answer exactly three clocks later
  null_read_in_free_clock :
  assert property (@(posedge clk) disable iff (rst)
      null_cb_valid && null_cb_ready |->
      !(load_read && !load_from_set && load_bank == null_cb_bank) &&
      !((host_ram_read || host_ram_write) && host_ram_bank == null_cb_bank));

  // The bank rules keep the solver and host writes on different banks
  null_read_apart_from_host_write :
  assert property (@(posedge clk) disable iff (rst)
      null_cb_valid && null_cb_ready |-> !(host_active[null_cb_bank] && host_writing));

  null_answer_in_time :
  assert property (@(posedge clk) disable iff (rst)
      null_cb_valid && null_cb_ready |-> ##3 null_cb_rvalid);

  null_answer_expected :
  assert property (@(posedge clk) disable iff (rst) null_cb_rvalid |-> $past(
      null_cb_valid && null_cb_ready, 3
  ));

  // Every copy of a shared operand holds the same value
  lane_copies_match :
  assert property (@(posedge clk) disable iff (rst) lanes_copy == {GROUPS{$past(
      lanes
  )}} && shift_copy == {GROUPS{$past(
      shift
  )}});

  subband_copies_match :
  assert property (@(posedge clk) disable iff (rst) subband_copy == {SLOTS{subband_copy[2:0]}});

  ready_copies_match :
  assert property (@(posedge clk) disable iff (rst) ready_copy == '0 || ready_copy == '1);

  staging_quiet_at_switch :
  cover property (@(posedge clk) disable iff (rst) take && stage_write);

  refused_access :
  cover property (@(posedge clk) disable iff (rst) cb_rsp_valid && cb_rsp_error);

  short_frame_seen :
  cover property (@(posedge clk) disable iff (rst) m_sop ##1 m_sop);

  set_load_seen :
  cover property (@(posedge clk) disable iff (rst) load_read && load_from_set);

  null_read_held_off :
  cover property (@(posedge clk) disable iff (rst) null_cb_valid && !null_cb_ready);

  adapted_read_seen :
  cover property (@(posedge clk) disable iff (rst) cb_valid && cb_ready && cb_adapted);

endmodule

bind bw_beam bw_beam_checker #(
    .LANES (LANES),
    .SLOTS (SLOTS),
    .GROUPS(GROUPS)
) u_bw_beam_checker (
    .clk              (clk),
    .rst              (rst),
    .s_valid          (s_valid),
    .s_sop            (s_sop),
    .s_tag            (s_tag),
    .s_index          (s_index),
    .m_valid          (m_valid),
    .m_sop            (m_sop),
    .m_tag            (m_tag),
    .m_index          (m_index),
    .flag_valid       (flag_valid),
    .flag_tag         (flag_tag),
    .bank_busy        (bank_busy),
    .cb_valid         (cb_valid),
    .cb_ready         (cb_ready),
    .cb_write         (cb_write),
    .cb_bank          (cb_bank),
    .cb_addr          (cb_addr),
    .cb_wdata         (cb_wdata),
    .cb_rsp_valid     (cb_rsp_valid),
    .cb_rsp_error     (cb_rsp_error),
    .load_read        (load_read),
    .load_bank        (load_bank),
    .host_active      (host_active),
    .stage_write      (stage_write),
    .take             (take),
    .lanes            (lanes_reg),
    .lanes_copy       (lanes_copy),
    .shift            (shift_reg),
    .shift_copy       (shift_copy),
    .subband_copy     (subband_copy),
    .ready_copy       (u_weights.ready),
    .cb_adapted       (cb_adapted),
    .load_from_set    (load_from_set),
    .rdata_from_set   (rdata_from_set),
    .set_host_active  (set_host_active),
    .set_applied_valid(set_applied_valid),
    .set_applied_bank (set_applied_bank),
    .set_wr_valid     (set_wr_valid),
    .set_wr_bank      (set_wr_bank),
    .set_bank_busy    (set_bank_busy),
    .null_cb_valid    (null_cb_valid),
    .null_cb_ready    (null_cb_ready),
    .null_cb_bank     (null_cb_bank),
    .null_cb_rvalid   (null_cb_rvalid),
    .host_ram_read    (u_codebook.host_read),
    .host_ram_write   (u_codebook.host_write),
    .host_ram_bank    (u_codebook.bank_reg),
    .host_writing     (u_codebook.write_reg)
);
