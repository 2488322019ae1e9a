// PDAP bank equivalence harness

module bw_pdap_bank_harness #(
    parameter DIRS        = 2,
    parameter WINDOW_BINS = 16,
    parameter WORD_BINS   = 8,
    parameter POWER_W     = 2,
    parameter INDEX_W     = $clog2(WINDOW_BINS),
    parameter DIR_W       = $clog2(DIRS),
    parameter ADDR_W      = DIR_W + INDEX_W - $clog2(WORD_BINS),
    parameter WORD_W      = WORD_BINS * POWER_W
) (
    input  logic               clk,
    input  logic               rst,
    input  logic               free_valid,
    input  logic               free_sop,
    input  logic [INDEX_W-1:0] free_index,
    input  logic [POWER_W-1:0] s_power,
    input  logic               s_add,
    input  logic [  DIR_W-1:0] s_dir,
    input  logic [        3:0] s_period,
    input  logic [        3:0] s_timestamp,
    input  logic               clear_request,
    input  logic               drain_request,
    input  logic [ ADDR_W-1:0] drain_addr,
    output logic [ WORD_W-1:0] drain_data,
    output logic               busy,
    output logic [   DIRS-1:0] empty,
    output logic [ DIRS*4-1:0] meta_periods,
    output logic [ DIRS*4-1:0] meta_last_period,
    output logic [ DIRS*4-1:0] meta_timestamp,
    output logic               saturated
);

  localparam integer INDEX_LAST_VALUE = WINDOW_BINS - 1;
  localparam [INDEX_W-1:0] INDEX_LAST = INDEX_LAST_VALUE[INDEX_W-1:0];

  // An added window is whole, as bw_ifft delivers it for every valid period.
  // Its bins arrive in order from bin 0 on consecutive clocks. Other windows
  // can be cut, and after a gap the index is free until the next sop.
  logic               s_valid;
  logic               s_sop;
  logic [INDEX_W-1:0] s_index;
  logic [INDEX_W-1:0] next_index;
  logic               last_valid;
  logic               window_open;

  assign s_valid = window_open || free_valid;
  assign s_sop   = !window_open && free_valid && free_sop;
  assign s_index = s_sop ? '0 : last_valid ? next_index : free_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_valid  <= 1'b0;
      window_open <= 1'b0;
    end else begin
      last_valid <= s_valid;
      if (s_sop && s_add) begin
        window_open <= 1'b1;
      end else if (s_index == INDEX_LAST) begin
        window_open <= 1'b0;
      end
    end
    next_index <= s_index + 1'b1;
  end

  // Clear and drain only while the bank adds nothing, as bw_pdap does. A drain
  // reads a direction that holds data, or held it when the banks were last
  // cleared.
  logic              quiet;
  logic              clear_all;
  logic              drain_en;
  logic              drain_taken;
  logic [WORD_W-1:0] drain_rdata;
  logic [  DIRS-1:0] kept;
  logic [  DIRS-1:0] holds;

  assign quiet     = !busy && !(s_valid && s_sop && s_add);
  assign clear_all = clear_request && quiet;
  assign holds     = ~empty | kept;
  assign drain_en  = drain_request && quiet && holds[drain_addr[ADDR_W-1-:DIR_W]];

  always_ff @(posedge clk) begin
    if (rst) begin
      kept <= '0;
    end else if (clear_all) begin
      kept <= ~empty;
    end
  end

  bw_pdap_bank #(
      .DIRS       (DIRS),
      .WINDOW_BINS(WINDOW_BINS),
      .WORD_BINS  (WORD_BINS),
      .POWER_W    (POWER_W),
      .PERIOD_W   (4),
      .TS_W       (4)
  ) u_bank (
      .clk             (clk),
      .rst             (rst),
      .s_valid         (s_valid),
      .s_sop           (s_sop),
      .s_index         (s_index),
      .s_power         (s_power),
      .s_add           (s_add),
      .s_dir           (s_dir),
      .s_period        (s_period),
      .s_timestamp     (s_timestamp),
      .clear_all       (clear_all),
      .drain_en        (drain_en),
      .drain_addr      (drain_addr),
      .drain_rdata     (drain_rdata),
      .busy            (busy),
      .adding          (),
      .empty           (empty),
      .meta_periods    (meta_periods),
      .meta_last_period(meta_last_period),
      .meta_timestamp  (meta_timestamp),
      .saturated       (saturated)
  );

  // Show the read data only in the clock after a drain read, where bw_pdap takes it
  always_ff @(posedge clk) begin
    if (rst) begin
      drain_taken <= 1'b0;
    end else begin
      drain_taken <= drain_en;
    end
  end

  assign drain_data = drain_taken ? drain_rdata : '0;

endmodule
