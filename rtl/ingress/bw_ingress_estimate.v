// Ingress tone amplitude estimate

`include "bw_defs.vh"

module bw_ingress_estimate #(
    parameter LOG2N_MAX = 12
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire        [`BW_LOG2N_W-1:0] cfg_log2n,
    input  wire                          second_half,
    input  wire                          period_enable,
    input  wire                          period_first,
    input  wire signed [           17:0] corr_i,
    input  wire signed [           17:0] corr_q,
    input  wire                          estimate_write,
    output wire signed [           16:0] est_i,
    output wire signed [           16:0] est_q,
    output wire        [           15:0] hold_z1_i,
    output wire        [           15:0] hold_z1_q,
    output wire        [           15:0] hold_z2_i,
    output wire        [           15:0] hold_z2_q,
    output wire        [            3:0] hold_shift
);

  localparam CORR_W = 18;
  localparam Z_W = CORR_W + LOG2N_MAX - 1;
  localparam AMP_W = 17;
  localparam NORM_W = 16;

  localparam [4:0] NORM_BIAS = NORM_W - 2;

  // Delay the controls over the correlation
  reg half_d1_reg;
  reg half_d2_reg;
  reg half_d3_reg;
  reg enable_d3_reg;
  reg first_d3_reg;

  always @(posedge clk) begin
    half_d1_reg <= second_half;
    half_d2_reg <= half_d1_reg;
    half_d3_reg <= half_d2_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      enable_d3_reg <= 1'b0;
      first_d3_reg  <= 1'b0;
    end else begin
      enable_d3_reg <= period_enable;
      first_d3_reg  <= period_first;
    end
  end

  // Decode the half-sum controls, one copy for each component
  reg [1:0] z1_load_reg;
  reg [1:0] z1_clear_reg;
  reg [1:0] z1_add_reg;
  reg [1:0] z2_load_reg;
  reg [1:0] z2_clear_reg;
  reg [1:0] z2_add_reg;

  always @(posedge clk) begin
    if (rst) begin
      z1_load_reg  <= 2'b00;
      z1_clear_reg <= 2'b00;
      z1_add_reg   <= 2'b00;
      z2_load_reg  <= 2'b00;
      z2_clear_reg <= 2'b00;
      z2_add_reg   <= 2'b00;
    end else begin
      z1_load_reg  <= {2{first_d3_reg && !half_d3_reg}};
      z1_clear_reg <= {2{first_d3_reg && half_d3_reg}};
      z1_add_reg   <= {2{!first_d3_reg && enable_d3_reg && !half_d3_reg}};
      z2_load_reg  <= {2{first_d3_reg && half_d3_reg}};
      z2_clear_reg <= {2{first_d3_reg && !half_d3_reg}};
      z2_add_reg   <= {2{!first_d3_reg && enable_d3_reg && half_d3_reg}};
    end
  end

  // Half-period sums
  reg signed  [Z_W-1:0] z1_i_reg;
  reg signed  [Z_W-1:0] z1_q_reg;
  reg signed  [Z_W-1:0] z2_i_reg;
  reg signed  [Z_W-1:0] z2_q_reg;

  wire signed [Z_W-1:0] corr_i_wide = $signed({{(Z_W - CORR_W) {corr_i[CORR_W-1]}}, corr_i});
  wire signed [Z_W-1:0] corr_q_wide = $signed({{(Z_W - CORR_W) {corr_q[CORR_W-1]}}, corr_q});

  always @(posedge clk) begin
    if (z1_clear_reg[0]) begin
      z1_i_reg <= {Z_W{1'b0}};
    end else if (z1_load_reg[0]) begin
      z1_i_reg <= corr_i_wide;
    end else if (z1_add_reg[0]) begin
      z1_i_reg <= z1_i_reg + corr_i_wide;
    end
    if (z1_clear_reg[1]) begin
      z1_q_reg <= {Z_W{1'b0}};
    end else if (z1_load_reg[1]) begin
      z1_q_reg <= corr_q_wide;
    end else if (z1_add_reg[1]) begin
      z1_q_reg <= z1_q_reg + corr_q_wide;
    end
    if (z2_clear_reg[0]) begin
      z2_i_reg <= {Z_W{1'b0}};
    end else if (z2_load_reg[0]) begin
      z2_i_reg <= corr_i_wide;
    end else if (z2_add_reg[0]) begin
      z2_i_reg <= z2_i_reg + corr_i_wide;
    end
    if (z2_clear_reg[1]) begin
      z2_q_reg <= {Z_W{1'b0}};
    end else if (z2_load_reg[1]) begin
      z2_q_reg <= corr_q_wide;
    end else if (z2_add_reg[1]) begin
      z2_q_reg <= z2_q_reg + corr_q_wide;
    end
  end

  // New amplitude estimate
  wire signed [Z_W:0] z_sum_i = z1_i_reg + z2_i_reg;
  wire signed [Z_W:0] z_sum_q = z1_q_reg + z2_q_reg;
  wire signed [Z_W:0] est_i_1k = (z_sum_i + 512) >>> 10;
  wire signed [Z_W:0] est_q_1k = (z_sum_q + 512) >>> 10;
  wire signed [Z_W:0] est_i_2k = (z_sum_i + 1024) >>> 11;
  wire signed [Z_W:0] est_q_2k = (z_sum_q + 1024) >>> 11;
  wire signed [Z_W:0] est_i_4k = (z_sum_i + 2048) >>> 12;
  wire signed [Z_W:0] est_q_4k = (z_sum_q + 2048) >>> 12;
  reg signed  [Z_W:0] est_i_full;
  reg signed  [Z_W:0] est_q_full;

  always @(*) begin
    case (cfg_log2n)
      `BW_LOG2N_1K: begin
        est_i_full = est_i_1k;
        est_q_full = est_q_1k;
      end
      `BW_LOG2N_2K: begin
        est_i_full = est_i_2k;
        est_q_full = est_q_2k;
      end
      default: begin
        est_i_full = est_i_4k;
        est_q_full = est_q_4k;
      end
    endcase
  end

  bw_ingress_sat #(
      .IN_W (Z_W + 1),
      .OUT_W(AMP_W)
  ) u_sat_est_i (
      .in_value (est_i_full),
      .out_value(est_i)
  );

  bw_ingress_sat #(
      .IN_W (Z_W + 1),
      .OUT_W(AMP_W)
  ) u_sat_est_q (
      .in_value (est_q_full),
      .out_value(est_q)
  );

  // Normalize the half sums for the drift
  wire    [Z_W-2:0] mag_z1_i = z1_i_reg[Z_W-2:0] ^ {(Z_W - 1) {z1_i_reg[Z_W-1]}};
  wire    [Z_W-2:0] mag_z1_q = z1_q_reg[Z_W-2:0] ^ {(Z_W - 1) {z1_q_reg[Z_W-1]}};
  wire    [Z_W-2:0] mag_z2_i = z2_i_reg[Z_W-2:0] ^ {(Z_W - 1) {z2_i_reg[Z_W-1]}};
  wire    [Z_W-2:0] mag_z2_q = z2_q_reg[Z_W-2:0] ^ {(Z_W - 1) {z2_q_reg[Z_W-1]}};
  wire    [Z_W-2:0] mag_all = mag_z1_i | mag_z1_q | mag_z2_i | mag_z2_q;
  reg     [    4:0] norm_shift;
  integer           bit_index;

  always @(*) begin
    norm_shift = 5'd0;
    for (bit_index = NORM_W - 1; bit_index < Z_W - 1; bit_index = bit_index + 1) begin
      if (mag_all[bit_index]) begin
        norm_shift = bit_index[4:0] - NORM_BIAS;
      end
    end
  end

  wire signed [   Z_W-1:0] norm_z1_i = z1_i_reg >>> norm_shift;
  wire signed [   Z_W-1:0] norm_z1_q = z1_q_reg >>> norm_shift;
  wire signed [   Z_W-1:0] norm_z2_i = z2_i_reg >>> norm_shift;
  wire signed [   Z_W-1:0] norm_z2_q = z2_q_reg >>> norm_shift;

  reg         [NORM_W-1:0] hold_z1_i_reg;
  reg         [NORM_W-1:0] hold_z1_q_reg;
  reg         [NORM_W-1:0] hold_z2_i_reg;
  reg         [NORM_W-1:0] hold_z2_q_reg;
  reg         [       3:0] hold_shift_reg;

  always @(posedge clk) begin
    if (estimate_write) begin
      hold_z1_i_reg  <= norm_z1_i[NORM_W-1:0];
      hold_z1_q_reg  <= norm_z1_q[NORM_W-1:0];
      hold_z2_i_reg  <= norm_z2_i[NORM_W-1:0];
      hold_z2_q_reg  <= norm_z2_q[NORM_W-1:0];
      hold_shift_reg <= norm_shift[3:0];
    end
  end

  assign hold_z1_i  = hold_z1_i_reg;
  assign hold_z1_q  = hold_z1_q_reg;
  assign hold_z2_i  = hold_z2_i_reg;
  assign hold_z2_q  = hold_z2_q_reg;
  assign hold_shift = hold_shift_reg;

endmodule
