// Ingress period statistics

`include "bw_defs.vh"

module bw_ingress_stats #(
    parameter LOG2N_MAX = 12
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire signed [ `BW_ADC_W-1:0] code_i,
    input  wire signed [ `BW_ADC_W-1:0] code_q,
    input  wire                         dropped,
    input  wire                         saturated,
    input  wire                         stat_enable,
    input  wire                         stat_first,
    input  wire                         snapshot,
    output wire                         drop_delayed,
    output wire                         period_enable,
    output wire                         period_first,
    output wire                         flag_dropout,
    output wire                         flag_saturation,
    output wire                         period_bad,
    output wire        [LOG2N_MAX+11:0] hold_sum_i,
    output wire        [LOG2N_MAX+11:0] hold_sum_q,
    output wire        [LOG2N_MAX+23:0] hold_power,
    output wire        [   LOG2N_MAX:0] hold_sat,
    output wire        [   LOG2N_MAX:0] hold_drop
);

  localparam ADC_W = `BW_ADC_W;
  localparam SUM_W = ADC_W + LOG2N_MAX;
  localparam POW_W = 2 * ADC_W + LOG2N_MAX;
  localparam COUNT_W = LOG2N_MAX + 1;
  localparam SQ_W = 2 * ADC_W;

  // Stage 1
  reg signed [ADC_W-1:0] stat_i_reg;
  reg signed [ADC_W-1:0] stat_q_reg;
  reg                    sat_d1_reg;
  reg                    drop_d1_reg;
  reg                    enable_d1_reg;
  reg                    first_d1_reg;
  reg                    flag_drop_reg;
  reg                    flag_sat_reg;

  always @(posedge clk) begin
    stat_i_reg  <= dropped ? $signed({ADC_W{1'b0}}) : code_i;
    stat_q_reg  <= dropped ? $signed({ADC_W{1'b0}}) : code_q;
    sat_d1_reg  <= saturated;
    drop_d1_reg <= dropped;
  end

  always @(posedge clk) begin
    if (rst) begin
      enable_d1_reg <= 1'b0;
      first_d1_reg  <= 1'b0;
      flag_drop_reg <= 1'b0;
      flag_sat_reg  <= 1'b0;
    end else begin
      enable_d1_reg <= stat_enable;
      first_d1_reg  <= stat_first;
      if (stat_first) begin
        flag_drop_reg <= dropped;
        flag_sat_reg  <= saturated;
      end else if (stat_enable) begin
        flag_drop_reg <= flag_drop_reg | dropped;
        flag_sat_reg  <= flag_sat_reg | saturated;
      end
    end
  end

  assign drop_delayed    = drop_d1_reg;
  assign flag_dropout    = flag_drop_reg;
  assign flag_saturation = flag_sat_reg;

  // Stage 2, squares of the codes
  reg         [   SQ_W-1:0] square_reg;
  reg signed  [  ADC_W-1:0] stat_i_d2_reg;
  reg signed  [  ADC_W-1:0] stat_q_d2_reg;
  reg                       sat_d2_reg;
  reg                       drop_d2_reg;
  reg                       enable_d2_reg;
  reg                       first_d2_reg;
  reg                       enable_d2_power_reg;
  reg                       first_d2_power_reg;
  reg                       enable_d2_count_reg;
  reg                       first_d2_count_reg;

  wire signed [2*ADC_W-1:0] square_i = stat_i_reg * stat_i_reg;
  wire signed [2*ADC_W-1:0] square_q = stat_q_reg * stat_q_reg;

  always @(posedge clk) begin
    square_reg    <= square_i[SQ_W-1:0] + square_q[SQ_W-1:0];
    stat_i_d2_reg <= stat_i_reg;
    stat_q_d2_reg <= stat_q_reg;
    sat_d2_reg    <= sat_d1_reg;
    drop_d2_reg   <= drop_d1_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      enable_d2_reg       <= 1'b0;
      first_d2_reg        <= 1'b0;
      enable_d2_power_reg <= 1'b0;
      first_d2_power_reg  <= 1'b0;
      enable_d2_count_reg <= 1'b0;
      first_d2_count_reg  <= 1'b0;
    end else begin
      enable_d2_reg       <= enable_d1_reg;
      first_d2_reg        <= first_d1_reg;
      enable_d2_power_reg <= enable_d1_reg;
      first_d2_power_reg  <= first_d1_reg;
      enable_d2_count_reg <= enable_d1_reg;
      first_d2_count_reg  <= first_d1_reg;
    end
  end

  assign period_enable = enable_d2_reg;
  assign period_first  = first_d2_reg;

  // Period accumulators
  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;
  reg [POW_W-1:0] power_reg;
  reg [COUNT_W-1:0] sat_count_reg;
  reg [COUNT_W-1:0] drop_count_reg;

  wire signed [SUM_W-1:0] term_i = $signed(
      {{(SUM_W - ADC_W) {stat_i_d2_reg[ADC_W-1]}}, stat_i_d2_reg}
  );
  wire signed [SUM_W-1:0] term_q = $signed(
      {{(SUM_W - ADC_W) {stat_q_d2_reg[ADC_W-1]}}, stat_q_d2_reg}
  );
  wire [POW_W-1:0] term_power = {{(POW_W - SQ_W) {1'b0}}, square_reg};
  wire [COUNT_W-1:0] term_sat = {{(COUNT_W - 1) {1'b0}}, sat_d2_reg};
  wire [COUNT_W-1:0] term_drop = {{(COUNT_W - 1) {1'b0}}, drop_d2_reg};

  always @(posedge clk) begin
    if (first_d2_reg) begin
      sum_i_reg <= term_i;
      sum_q_reg <= term_q;
    end else if (enable_d2_reg) begin
      sum_i_reg <= sum_i_reg + term_i;
      sum_q_reg <= sum_q_reg + term_q;
    end
  end

  wire [POW_W-1:0] power_next;

  bw_sum #(
      .WIDTH(POW_W),
      .TERMS(2)
  ) u_power_sum (
      .terms({power_reg, term_power}),
      .sum  (power_next)
  );

  always @(posedge clk) begin
    if (first_d2_power_reg) begin
      power_reg <= term_power;
    end else if (enable_d2_power_reg) begin
      power_reg <= power_next;
    end
  end

  always @(posedge clk) begin
    if (first_d2_count_reg) begin
      sat_count_reg  <= term_sat;
      drop_count_reg <= term_drop;
    end else if (enable_d2_count_reg) begin
      sat_count_reg  <= sat_count_reg + term_sat;
      drop_count_reg <= drop_count_reg + term_drop;
    end
  end

  // Hold the period for the shared sequence
  reg [  SUM_W-1:0] hold_sum_i_reg;
  reg [  SUM_W-1:0] hold_sum_q_reg;
  reg [  POW_W-1:0] hold_power_reg;
  reg [COUNT_W-1:0] hold_sat_reg;
  reg [COUNT_W-1:0] hold_drop_reg;

  always @(posedge clk) begin
    if (snapshot) begin
      hold_sum_i_reg <= $unsigned(sum_i_reg);
      hold_sum_q_reg <= $unsigned(sum_q_reg);
      hold_power_reg <= power_reg;
      hold_sat_reg   <= sat_count_reg;
      hold_drop_reg  <= drop_count_reg;
    end
  end

  assign hold_sum_i = hold_sum_i_reg;
  assign hold_sum_q = hold_sum_q_reg;
  assign hold_power = hold_power_reg;
  assign hold_sat   = hold_sat_reg;
  assign hold_drop  = hold_drop_reg;

  // Keep the flags of the last complete period
  reg flag_drop_hold_reg;
  reg flag_sat_hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      flag_drop_hold_reg <= 1'b0;
      flag_sat_hold_reg  <= 1'b0;
    end else if (snapshot) begin
      flag_drop_hold_reg <= drop_count_reg != {COUNT_W{1'b0}};
      flag_sat_hold_reg  <= sat_count_reg != {COUNT_W{1'b0}};
    end
  end

  assign period_bad = flag_drop_hold_reg || flag_sat_hold_reg;

endmodule
