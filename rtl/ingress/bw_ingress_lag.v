// Ingress lag products

`include "bw_defs.vh"

module bw_ingress_lag (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           sample_good,
    input  wire signed [`BW_SAMPLE_W-1:0] y_i,
    input  wire signed [`BW_SAMPLE_W-1:0] y_q,
    input  wire                           period_enable,
    input  wire                           period_first,
    input  wire                           snapshot,
    output wire        [            36:0] hold_lag_i,
    output wire        [            36:0] hold_lag_q,
    output wire        [            36:0] hold_lag16_i,
    output wire        [            36:0] hold_lag16_q
);

  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam CODE_W = `BW_ADC_W;
  localparam PRODUCT_W = 2 * CODE_W;
  localparam LAG_W = 37;
  localparam FAR = 16;

  // Align the sample flags with y
  reg good_d1_reg;
  reg good_d2_reg;

  always @(posedge clk) begin
    if (rst) begin
      good_d1_reg <= 1'b0;
      good_d2_reg <= 1'b0;
    end else begin
      good_d1_reg <= sample_good;
      good_d2_reg <= good_d1_reg;
    end
  end

  // Keep the previous sample
  wire signed [CODE_W-1:0] now_i = $signed(y_i[SAMPLE_W-1:SAMPLE_W-CODE_W]);
  wire signed [CODE_W-1:0] now_q = $signed(y_q[SAMPLE_W-1:SAMPLE_W-CODE_W]);

  reg signed  [CODE_W-1:0] previous_i_reg;
  reg signed  [CODE_W-1:0] previous_q_reg;
  reg                      previous_good_reg;

  always @(posedge clk) begin
    previous_i_reg <= now_i;
    previous_q_reg <= now_q;
  end

  always @(posedge clk) begin
    if (rst) begin
      previous_good_reg <= 1'b0;
    end else begin
      previous_good_reg <= good_d2_reg;
    end
  end

  // Delay the samples by up to 16
  reg signed [CODE_W-1:0] older_i_reg   [1:FAR-1];
  reg signed [CODE_W-1:0] older_q_reg   [1:FAR-1];
  reg        [ FAR-1:1] older_good_reg;
  integer               stage;

  always @(posedge clk) begin
    older_i_reg[1] <= previous_i_reg;
    older_q_reg[1] <= previous_q_reg;
    for (stage = 2; stage < FAR; stage = stage + 1) begin
      older_i_reg[stage] <= older_i_reg[stage-1];
      older_q_reg[stage] <= older_q_reg[stage-1];
    end
  end

  // Clear the flags of the samples before a period, so that no lag-16 pair
  // reaches back across its start
  always @(posedge clk) begin
    if (period_first) begin
      older_good_reg <= {(FAR - 1) {1'b0}};
    end else begin
      older_good_reg <= {older_good_reg[FAR-2:1], previous_good_reg};
    end
  end

  wire signed [CODE_W-1:0] far_i = older_i_reg[FAR-1];
  wire signed [CODE_W-1:0] far_q = older_q_reg[FAR-1];
  wire                     far_good = older_good_reg[FAR-1];

  // Multiply by the previous sample
  reg signed [PRODUCT_W-1:0] product_ii_reg;
  reg signed [PRODUCT_W-1:0] product_qq_reg;
  reg signed [PRODUCT_W-1:0] product_qi_reg;
  reg signed [PRODUCT_W-1:0] product_iq_reg;
  reg                        pair_reg;
  reg                        first_reg;

  always @(posedge clk) begin
    product_ii_reg <= now_i * previous_i_reg;
    product_qq_reg <= now_q * previous_q_reg;
    product_qi_reg <= now_q * previous_i_reg;
    product_iq_reg <= now_i * previous_q_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      pair_reg  <= 1'b0;
      first_reg <= 1'b0;
    end else begin
      pair_reg  <= period_enable && !period_first && good_d2_reg && previous_good_reg;
      first_reg <= period_first;
    end
  end

  // Multiply by the sample 16 before
  reg signed [PRODUCT_W-1:0] product16_ii_reg;
  reg signed [PRODUCT_W-1:0] product16_qq_reg;
  reg signed [PRODUCT_W-1:0] product16_qi_reg;
  reg signed [PRODUCT_W-1:0] product16_iq_reg;
  reg                        pair16_reg;

  always @(posedge clk) begin
    product16_ii_reg <= now_i * far_i;
    product16_qq_reg <= now_q * far_q;
    product16_qi_reg <= now_q * far_i;
    product16_iq_reg <= now_i * far_q;
  end

  always @(posedge clk) begin
    if (rst) begin
      pair16_reg <= 1'b0;
    end else begin
      pair16_reg <= period_enable && !period_first && good_d2_reg && far_good;
    end
  end

  // Sum the pairs of the period
  reg signed [LAG_W-1:0] lag_i_reg;
  reg signed [LAG_W-1:0] lag_q_reg;

  wire [LAG_W-1:0] product_ii_wide = {
    {(LAG_W - PRODUCT_W) {product_ii_reg[PRODUCT_W-1]}}, product_ii_reg
  };
  wire [LAG_W-1:0] product_qq_wide = {
    {(LAG_W - PRODUCT_W) {product_qq_reg[PRODUCT_W-1]}}, product_qq_reg
  };
  wire [LAG_W-1:0] product_qi_wide = {
    {(LAG_W - PRODUCT_W) {product_qi_reg[PRODUCT_W-1]}}, product_qi_reg
  };
  wire [LAG_W-1:0] product_iq_wide = {
    {(LAG_W - PRODUCT_W) {product_iq_reg[PRODUCT_W-1]}}, product_iq_reg
  };
  wire [LAG_W-1:0] lag_i_next;
  wire [LAG_W-1:0] lag_q_next;

  bw_sum #(
      .WIDTH(LAG_W),
      .TERMS(3)
  ) u_lag_i_sum (
      .terms({lag_i_reg, product_ii_wide, product_qq_wide}),
      .sum  (lag_i_next)
  );

  // Subtract the second product as its complement plus one
  bw_sum #(
      .WIDTH(LAG_W),
      .TERMS(4)
  ) u_lag_q_sum (
      .terms({lag_q_reg, product_qi_wide, ~product_iq_wide, {{(LAG_W - 1) {1'b0}}, 1'b1}}),
      .sum  (lag_q_next)
  );

  always @(posedge clk) begin
    if (first_reg) begin
      lag_i_reg <= {LAG_W{1'b0}};
      lag_q_reg <= {LAG_W{1'b0}};
    end else if (pair_reg) begin
      lag_i_reg <= $signed(lag_i_next);
      lag_q_reg <= $signed(lag_q_next);
    end
  end

  // Sum the lag-16 pairs of the period
  reg signed [LAG_W-1:0] lag16_i_reg;
  reg signed [LAG_W-1:0] lag16_q_reg;

  wire [LAG_W-1:0] product16_ii_wide = {
    {(LAG_W - PRODUCT_W) {product16_ii_reg[PRODUCT_W-1]}}, product16_ii_reg
  };
  wire [LAG_W-1:0] product16_qq_wide = {
    {(LAG_W - PRODUCT_W) {product16_qq_reg[PRODUCT_W-1]}}, product16_qq_reg
  };
  wire [LAG_W-1:0] product16_qi_wide = {
    {(LAG_W - PRODUCT_W) {product16_qi_reg[PRODUCT_W-1]}}, product16_qi_reg
  };
  wire [LAG_W-1:0] product16_iq_wide = {
    {(LAG_W - PRODUCT_W) {product16_iq_reg[PRODUCT_W-1]}}, product16_iq_reg
  };
  wire [LAG_W-1:0] lag16_i_next;
  wire [LAG_W-1:0] lag16_q_next;

  bw_sum #(
      .WIDTH(LAG_W),
      .TERMS(3)
  ) u_lag16_i_sum (
      .terms({lag16_i_reg, product16_ii_wide, product16_qq_wide}),
      .sum  (lag16_i_next)
  );

  bw_sum #(
      .WIDTH(LAG_W),
      .TERMS(4)
  ) u_lag16_q_sum (
      .terms({lag16_q_reg, product16_qi_wide, ~product16_iq_wide, {{(LAG_W - 1) {1'b0}}, 1'b1}}),
      .sum  (lag16_q_next)
  );

  always @(posedge clk) begin
    if (first_reg) begin
      lag16_i_reg <= {LAG_W{1'b0}};
      lag16_q_reg <= {LAG_W{1'b0}};
    end else if (pair16_reg) begin
      lag16_i_reg <= $signed(lag16_i_next);
      lag16_q_reg <= $signed(lag16_q_next);
    end
  end

  // Hold the sums of a complete period for the coarse frequency
  reg             snapshot_reg;
  reg [LAG_W-1:0] hold_lag_i_reg;
  reg [LAG_W-1:0] hold_lag_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      snapshot_reg <= 1'b0;
    end else begin
      snapshot_reg <= snapshot;
    end
  end

  reg [LAG_W-1:0] hold_lag16_i_reg;
  reg [LAG_W-1:0] hold_lag16_q_reg;

  always @(posedge clk) begin
    if (snapshot_reg) begin
      hold_lag_i_reg <= $unsigned(lag_i_reg);
      hold_lag_q_reg <= $unsigned(lag_q_reg);
      hold_lag16_i_reg <= $unsigned(lag16_i_reg);
      hold_lag16_q_reg <= $unsigned(lag16_q_reg);
    end
  end

  assign hold_lag_i   = hold_lag_i_reg;
  assign hold_lag_q   = hold_lag_q_reg;
  assign hold_lag16_i = hold_lag16_i_reg;
  assign hold_lag16_q = hold_lag16_q_reg;

endmodule
