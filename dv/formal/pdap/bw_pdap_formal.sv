// PDAP bank forwarding proof harness

module bw_pdap_formal #(
    parameter DIRS        = 2,
    parameter WINDOW_BINS = 4,
    parameter WORD_BINS   = 2,
    parameter POWER_W     = 4,
    parameter INDEX_W     = $clog2(WINDOW_BINS),
    parameter ADDR_W      = $clog2(DIRS) + INDEX_W - $clog2(WORD_BINS)
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    start,
    input logic                    add,
    input logic [$clog2(DIRS)-1:0] dir,
    input logic [     POWER_W-1:0] power,
    input logic                    drain_request,
    input logic [      ADDR_W-1:0] drain_addr,
    input logic                    clear_request
);

  localparam integer INDEX_LAST_VALUE = WINDOW_BINS - 1;
  localparam [INDEX_W-1:0] INDEX_LAST = INDEX_LAST_VALUE[INDEX_W-1:0];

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

  // Whole windows with any gap between them, back to back included
  logic               active;
  logic [INDEX_W-1:0] index;
  logic               s_valid;
  logic               s_sop;
  logic [INDEX_W-1:0] s_index;
  logic               busy;

  assign s_sop   = !active && start;
  assign s_valid = active || start;
  assign s_index = active ? index : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      active <= 1'b0;
      index  <= '0;
    end else if (s_valid) begin
      active <= s_index != INDEX_LAST;
      index  <= s_index + 1'b1;
    end
  end

  // Drain only while the bank adds nothing, as bw_pdap does
  logic quiet;

  assign quiet = !busy && !(s_valid && s_sop && add);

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
      .s_power         (power),
      .s_add           (add),
      .s_dir           (dir),
      .s_period        (4'd0),
      .s_timestamp     (4'd0),
      .clear_all       (clear_request && quiet),
      .drain_en        (drain_request && quiet),
      .drain_addr      (drain_addr),
      .drain_rdata     (),
      .busy            (busy),
      .adding          (),
      .empty           (),
      .meta_periods    (),
      .meta_last_period(),
      .meta_timestamp  (),
      .saturated       ()
  );

endmodule
