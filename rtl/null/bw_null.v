// Adaptive nulling solver

`include "bw_defs.vh"
`include "bw_null_defs.vh"

module bw_null #(
    parameter LANES = 16,
    parameter MACS  = 4
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               cfg_null,
    input  wire [                        3:0] cfg_load,
    input  wire                               cfg_bank,
    // Round handover from bw_cov
    output wire                               round_ready,
    input  wire                               round_valid,
    input  wire                               round_half,
    input  wire [                  LANES-1:0] round_mask,
    input  wire [         `BW_SUBBANDS*5-1:0] round_exponent,
    // Estimate reads
    output wire                               est_rd_valid,
    output wire                               est_rd_half,
    output wire [                        7:0] est_rd_pair,
    input  wire [        `BW_SUBBANDS*64-1:0] est_rd_data,
    // Codebook reads through bw_beam
    output wire                               null_cb_valid,
    input  wire                               null_cb_ready,
    output wire                               null_cb_bank,
    output wire [                        9:0] null_cb_addr,
    input  wire                               null_cb_rvalid,
    input  wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] null_cb_rdata,
    // Set writes into bw_beam
    output wire                               set_wr_valid,
    output wire                               set_wr_bank,
    output wire [           `BW_SUBBANDS-1:0] set_wr_enable,
    output wire [                        9:0] set_wr_addr,
    output wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] set_wr_data,
    input  wire [                        1:0] set_bank_busy,
    // Set ownership from bw_framer
    input  wire                               set_applied_valid,
    input  wire                               set_applied_bank,
    input  wire                               set_waiting,
    input  wire                               set_discard,
    output wire                               set_done,
    output wire                               set_done_bank,
    output wire                               set_done_host_bank,
    output wire [                  LANES-1:0] set_done_mask,
    // Counters and status
    output wire                               event_fallback,
    output wire [                        3:0] event_saturated,
    output wire [                        3:0] event_clamped,
    output wire [                        9:0] event_nonpositive,
    output wire                               status_solving
);

  localparam MAC_W = $clog2(MACS);
  localparam KIND_W = `BW_NULL_KIND_W;

  wire [15:0] element_active;
  wire [3:0] load_shift;
  wire set_done_pulse;
  wire factored;
  wire round_clear;
  wire trace_valid;
  wire exponent_valid;
  wire entry_valid;
  wire load_valid;
  wire [3:0] entry_row;
  wire [3:0] entry_col;
  wire word_valid;
  wire word_bank;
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
  wire op_bank;
  wire sum_event;
  wire [KIND_W-1:0] sum_kind;
  wire [3:0] sum_row;
  wire scaled_event;
  wire [KIND_W-1:0] scaled_kind;
  wire [3:0] scaled_row;
  wire [3:0] scaled_base;
  wire scaled_bank;
  wire back_valid;
  wire back_first;
  wire back_output;
  wire back_bank;
  wire [MAC_W-1:0] back_mac;
  wire [3:0] back_element;
  wire write_push;
  wire [9:0] write_addr;
  wire write_pop;
  wire recip_start;
  wire [MAC_W-1:0] recip_mac;

  bw_null_control #(
      .LANES(LANES),
      .MACS (MACS)
  ) u_control (
      .clk               (clk),
      .rst               (rst),
      .cfg_null          (cfg_null),
      .cfg_load          (cfg_load),
      .cfg_bank          (cfg_bank),
      .round_valid       (round_valid),
      .round_half        (round_half),
      .round_mask        (round_mask),
      .est_rd_valid      (est_rd_valid),
      .est_rd_half       (est_rd_half),
      .est_rd_pair       (est_rd_pair),
      .null_cb_valid     (null_cb_valid),
      .null_cb_ready     (null_cb_ready),
      .null_cb_bank      (null_cb_bank),
      .null_cb_addr      (null_cb_addr),
      .write_push        (write_push),
      .write_addr        (write_addr),
      .write_pop         (write_pop),
      .set_wr_bank       (set_wr_bank),
      .first_bank_busy   (set_bank_busy[0]),
      .set_applied_valid (set_applied_valid),
      .set_applied_bank  (set_applied_bank),
      .set_waiting       (set_waiting),
      .set_discard       (set_discard),
      .round_ready       (round_ready),
      .set_done          (set_done_pulse),
      .set_done_bank     (set_done_bank),
      .set_done_host_bank(set_done_host_bank),
      .set_done_mask     (set_done_mask),
      .status_solving    (status_solving),
      .load_shift        (load_shift),
      .factored          (factored),
      .element_active    (element_active),
      .round_clear       (round_clear),
      .trace_valid       (trace_valid),
      .exponent_valid    (exponent_valid),
      .entry_valid       (entry_valid),
      .load_valid        (load_valid),
      .entry_row         (entry_row),
      .entry_col         (entry_col),
      .word_valid        (word_valid),
      .word_bank         (word_bank),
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
      .op_bank           (op_bank),
      .sum_event         (sum_event),
      .sum_kind          (sum_kind),
      .sum_row           (sum_row),
      .scaled_event      (scaled_event),
      .scaled_kind       (scaled_kind),
      .scaled_row        (scaled_row),
      .scaled_base       (scaled_base),
      .scaled_bank       (scaled_bank),
      .back_valid        (back_valid),
      .back_first        (back_first),
      .back_output       (back_output),
      .back_bank         (back_bank),
      .back_mac          (back_mac),
      .back_element      (back_element),
      .recip_start       (recip_start),
      .recip_mac         (recip_mac)
  );

  wire [`BW_SUBBANDS-1:0] engine_saturated;
  wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] engine_weight;
  wire [`BW_SUBBANDS-1:0] engine_fallback;
  wire [`BW_SUBBANDS-1:0] engine_clamped;
  wire [`BW_SUBBANDS*7-1:0] engine_nonpositive;

  // One engine per subband, all on the same schedule
  genvar subband;
  generate
    for (subband = 0; subband < `BW_SUBBANDS; subband = subband + 1) begin : g_engine

      bw_null_engine #(
          .MACS(MACS)
      ) u_engine (
          .clk             (clk),
          .rst             (rst),
          .cfg_loading     (load_shift),
          .element_active  (element_active),
          .round_clear     (round_clear),
          .set_discard     (set_discard),
          .trace_valid     (trace_valid),
          .exponent_valid  (exponent_valid),
          .entry_valid     (entry_valid),
          .load_valid      (load_valid),
          .entry_row       (entry_row),
          .entry_col       (entry_col),
          .entry_data      (est_rd_data[subband*64+:64]),
          .word_valid      (word_valid),
          .word_bank       (word_bank),
          .word_mac        (word_mac),
          .word_element    (word_element),
          .word_data       (null_cb_rdata[subband*`BW_CPLX_W+:`BW_CPLX_W]),
          .op_valid        (op_valid),
          .op_first        (op_first),
          .op_last         (op_last),
          .op_zero         (op_zero),
          .op_kind         (op_kind),
          .op_row          (op_row),
          .op_col          (op_col),
          .op_base         (op_base),
          .op_bank         (op_bank),
          .sum_event       (sum_event),
          .sum_kind        (sum_kind),
          .sum_row         (sum_row),
          .scaled_event    (scaled_event),
          .scaled_kind     (scaled_kind),
          .scaled_row      (scaled_row),
          .scaled_base     (scaled_base),
          .scaled_bank     (scaled_bank),
          .back_valid      (back_valid),
          .back_first      (back_first),
          .back_output     (back_output),
          .back_bank       (back_bank),
          .back_mac        (back_mac),
          .back_element    (back_element),
          .recip_start     (recip_start),
          .recip_mac       (recip_mac),
          .fallback        (engine_fallback[subband]),
          .clamped         (engine_clamped[subband]),
          .nonpositive     (engine_nonpositive[subband*7+:7]),
          .weight          (engine_weight[subband*`BW_CPLX_W+:`BW_CPLX_W]),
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

  // Count the clamped subbands and nonpositive directions. The engines hold
  // them from their last scale until the next handover, so the registered
  // sums are complete well before set_done.
  reg [3:0] clamped_count;
  reg [9:0] nonpositive_count;
  reg [3:0] clamped_count_reg;
  reg [9:0] nonpositive_count_reg;

  always @(*) begin
    clamped_count = 4'd0;
    nonpositive_count = 10'd0;
    for (index = 0; index < `BW_SUBBANDS; index = index + 1) begin
      clamped_count = clamped_count + {3'd0, engine_clamped[index]};
      nonpositive_count = nonpositive_count + {3'd0, engine_nonpositive[index*7+:7]};
    end
  end

  always @(posedge clk) begin
    clamped_count_reg     <= clamped_count;
    nonpositive_count_reg <= nonpositive_count;
  end

  // Hold the weights while the set bank is busy
  wire write_ready;
  wire [3:0] write_count;

  bw_null_write #(
      .DATA_W(`BW_SUBBANDS * `BW_CPLX_W)
  ) u_write (
      .clk            (clk),
      .rst            (rst),
      .set_discard    (set_discard),
      .push           (write_push),
      .push_addr      (write_addr),
      .push_saturated (saturated_count),
      .push_data      (engine_weight),
      .push_ready     (write_ready),
      .pop            (write_pop),
      .count          (write_count),
      .set_bank_busy  (set_bank_busy),
      .set_wr_bank    (set_wr_bank),
      .set_wr_valid   (set_wr_valid),
      .set_wr_addr    (set_wr_addr),
      .set_wr_data    (set_wr_data),
      .event_saturated(event_saturated)
  );

  // Pulse once per subband that fell back, once the factorizations are done
  reg [`BW_SUBBANDS-1:0] fallback_reg;

  always @(posedge clk) begin
    if (rst || set_discard) begin
      fallback_reg <= {`BW_SUBBANDS{1'b0}};
    end else if (factored) begin
      fallback_reg <= engine_fallback;
    end else begin
      fallback_reg <= fallback_reg & (fallback_reg - 1'b1);
    end
  end

  assign set_done          = set_done_pulse;
  assign set_wr_enable     = {`BW_SUBBANDS{write_pop}};
  assign event_fallback    = |fallback_reg;
  assign event_clamped     = set_done_pulse ? clamped_count_reg : 4'd0;
  assign event_nonpositive = set_done_pulse ? nonpositive_count_reg : 10'd0;

endmodule
