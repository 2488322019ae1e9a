// Adaptive nulling solver

`include "bw_defs.vh"
`include "bw_null_defs.vh"

module bw_null #(
    parameter LANES = 16,
    parameter MACS  = 4
) (
    input  wire                                clk,
    input  wire                                rst,
    input  wire [                         3:0] cfg_loading,
    input  wire                                solve_abort,
    // Round from bw_cov
    input  wire                                s_round_valid,
    output wire                                s_round_ready,
    input  wire                                s_round_slot,
    input  wire                                s_round_bank,
    input  wire [                   LANES-1:0] s_round_mask,
    output wire                                round_release,
    // Estimate reads
    output wire                                est_read,
    output wire                                est_slot,
    output wire [                         7:0] est_entry,
    input  wire [        `BW_SUBBANDS*64-1:0] est_rdata,
    // Codebook reads
    output wire                                cb_read,
    output wire                                cb_bank,
    output wire [                         9:0] cb_addr,
    input  wire                                cb_grant,
    input  wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] cb_rdata,
    // Adapted set writes
    input  wire [                         1:0] set_busy,
    output wire                                set_write,
    output wire                                set_bank,
    output wire [                         9:0] set_addr,
    output wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] set_wdata,
    output wire [                         3:0] set_saturated,
    output wire                                set_done,
    output wire                                set_done_bank,
    output wire                                set_done_host_bank,
    output wire [            `BW_SUBBANDS-1:0] set_fallback,
    output wire                                busy
);

  localparam MAC_W = $clog2(MACS);
  localparam KIND_W = `BW_NULL_KIND_W;

  wire [15:0] element_active;
  wire round_clear;
  wire trace_valid;
  wire exponent_valid;
  wire entry_valid;
  wire load_valid;
  wire [3:0] entry_row;
  wire [3:0] entry_col;
  wire word_valid;
  wire word_zero;
  wire [MAC_W-1:0] word_mac;
  wire [3:0] word_element;
  wire op_valid;
  wire op_first;
  wire op_last;
  wire op_zero;
  wire [KIND_W-1:0] op_kind;
  wire [3:0] op_row;
  wire [3:0] op_col;
  wire [3:0] op_base;
  wire [MAC_W-1:0] op_mac;
  wire sum_event;
  wire [KIND_W-1:0] sum_kind;
  wire [3:0] sum_row;
  wire [3:0] sum_col;
  wire [MAC_W-1:0] sum_mac;
  wire scaled_event;
  wire [KIND_W-1:0] scaled_kind;
  wire [3:0] scaled_row;
  wire [3:0] scaled_base;
  wire recip_start;
  wire [MAC_W-1:0] recip_mac;

  bw_null_control #(
      .LANES(LANES),
      .MACS (MACS)
  ) u_control (
      .clk               (clk),
      .rst               (rst),
      .solve_abort       (solve_abort),
      .s_round_valid     (s_round_valid),
      .s_round_ready     (s_round_ready),
      .s_round_slot      (s_round_slot),
      .s_round_bank      (s_round_bank),
      .s_round_mask      (s_round_mask),
      .round_release     (round_release),
      .est_read          (est_read),
      .est_slot          (est_slot),
      .est_entry         (est_entry),
      .cb_read           (cb_read),
      .cb_bank           (cb_bank),
      .cb_addr           (cb_addr),
      .cb_grant          (cb_grant),
      .set_busy          (set_busy),
      .set_write         (set_write),
      .set_bank          (set_bank),
      .set_addr          (set_addr),
      .set_done          (set_done),
      .set_done_bank     (set_done_bank),
      .set_done_host_bank(set_done_host_bank),
      .busy              (busy),
      .element_active    (element_active),
      .round_clear       (round_clear),
      .trace_valid       (trace_valid),
      .exponent_valid    (exponent_valid),
      .entry_valid       (entry_valid),
      .load_valid        (load_valid),
      .entry_row         (entry_row),
      .entry_col         (entry_col),
      .word_valid        (word_valid),
      .word_zero         (word_zero),
      .word_mac          (word_mac),
      .word_element      (word_element),
      .op_valid          (op_valid),
      .op_first          (op_first),
      .op_last           (op_last),
      .op_zero           (op_zero),
      .op_kind           (op_kind),
      .op_row            (op_row),
      .op_col            (op_col),
      .op_base           (op_base),
      .op_mac            (op_mac),
      .sum_event         (sum_event),
      .sum_kind          (sum_kind),
      .sum_row           (sum_row),
      .sum_col           (sum_col),
      .sum_mac           (sum_mac),
      .scaled_event      (scaled_event),
      .scaled_kind       (scaled_kind),
      .scaled_row        (scaled_row),
      .scaled_base       (scaled_base),
      .recip_start       (recip_start),
      .recip_mac         (recip_mac)
  );

  wire [`BW_SUBBANDS-1:0] engine_saturated;
  wire [`BW_SUBBANDS-1:0] engine_fallback;

  // One engine per subband, all on the same schedule
  genvar subband;
  generate
    for (subband = 0; subband < `BW_SUBBANDS; subband = subband + 1) begin : g_engine
      wire [`BW_CPLX_W-1:0] word = word_zero ? {`BW_CPLX_W{1'b0}} :
          cb_rdata[subband*`BW_CPLX_W+:`BW_CPLX_W];

      bw_null_engine #(
          .MACS(MACS)
      ) u_engine (
          .clk             (clk),
          .rst             (rst),
          .cfg_loading     (cfg_loading),
          .element_active  (element_active),
          .round_clear     (round_clear),
          .trace_valid     (trace_valid),
          .exponent_valid  (exponent_valid),
          .entry_valid     (entry_valid),
          .load_valid      (load_valid),
          .entry_row       (entry_row),
          .entry_col       (entry_col),
          .entry_data      (est_rdata[subband*64+:64]),
          .word_valid      (word_valid),
          .word_mac        (word_mac),
          .word_element    (word_element),
          .word_data       (word),
          .op_valid        (op_valid),
          .op_first        (op_first),
          .op_last         (op_last),
          .op_zero         (op_zero),
          .op_kind         (op_kind),
          .op_row          (op_row),
          .op_col          (op_col),
          .op_base         (op_base),
          .op_mac          (op_mac),
          .sum_event       (sum_event),
          .sum_kind        (sum_kind),
          .sum_row         (sum_row),
          .sum_col         (sum_col),
          .sum_mac         (sum_mac),
          .scaled_event    (scaled_event),
          .scaled_kind     (scaled_kind),
          .scaled_row      (scaled_row),
          .scaled_base     (scaled_base),
          .recip_start     (recip_start),
          .recip_mac       (recip_mac),
          .fallback        (engine_fallback[subband]),
          .weight          (set_wdata[subband*`BW_CPLX_W+:`BW_CPLX_W]),
          .weight_saturated(engine_saturated[subband])
      );
    end
  endgenerate

  // Count the saturated weights of each write
  reg [3:0] saturated_count;
  integer index;
  always @(*) begin
    saturated_count = 4'd0;
    for (index = 0; index < `BW_SUBBANDS; index = index + 1) begin
      saturated_count = saturated_count + {3'd0, engine_saturated[index]};
    end
  end

  assign set_saturated = set_write ? saturated_count : 4'd0;
  assign set_fallback  = engine_fallback;

endmodule
