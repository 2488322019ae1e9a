// Ingress tone cancel term

module bw_ingress_cancel (
    input  wire               clk,
    input  wire               rst,
    input  wire signed [16:0] est_i,
    input  wire signed [16:0] est_q,
    input  wire               estimate_write,
    input  wire               period_bad,
    input  wire               amp_clear,
    input  wire               amp_load,
    input  wire signed [15:0] cancel_cos,
    input  wire signed [15:0] cancel_sin,
    input  wire signed [15:0] cancel_cos_cross,
    input  wire signed [15:0] cancel_sin_cross,
    output wire        [16:0] amp_i,
    output wire        [16:0] amp_q,
    output wire signed [18:0] cancel_i,
    output wire signed [18:0] cancel_q
);

  localparam AMP_W = 17;
  localparam CANCEL_W = 19;
  localparam BYTE_W = 8;
  localparam CANCEL_LOW_W = AMP_W + BYTE_W + 1;
  localparam CANCEL_HIGH_W = AMP_W + BYTE_W;
  localparam CANCEL_SUM_W = AMP_W + 17;

  localparam [CANCEL_SUM_W-1:0] CANCEL_ROUND = 1 << 14;

  // Rounding constant with the two ones that complete the complements
  localparam [CANCEL_SUM_W-1:0] CANCEL_ROUND_DIFF = (1 << 14) + 2;

  // Stored and active amplitudes
  reg signed [AMP_W-1:0] amp_i_reg;
  reg signed [AMP_W-1:0] amp_q_reg;

  // Keep one copy of the active amplitude for each partial product, because
  // the multipliers of the cancel term load a single register too heavily
  reg signed [AMP_W-1:0] active_i_reg[0:3];
  reg signed [AMP_W-1:0] active_q_reg[0:3];

  wire amp_write = estimate_write && !period_bad;

  always @(posedge clk) begin
    if (rst || amp_clear) begin
      amp_i_reg <= {AMP_W{1'b0}};
      amp_q_reg <= {AMP_W{1'b0}};
    end else if (amp_write) begin
      amp_i_reg <= est_i;
      amp_q_reg <= est_q;
    end
  end

  wire signed [AMP_W-1:0] load_i = amp_write ? est_i : amp_i_reg;
  wire signed [AMP_W-1:0] load_q = amp_write ? est_q : amp_q_reg;

  integer part;

  always @(posedge clk) begin
    for (part = 0; part < 4; part = part + 1) begin
      if (rst) begin
        active_i_reg[part] <= {AMP_W{1'b0}};
        active_q_reg[part] <= {AMP_W{1'b0}};
      end else if (amp_load) begin
        active_i_reg[part] <= load_i;
        active_q_reg[part] <= load_q;
      end
    end
  end

  assign amp_i = $unsigned(amp_i_reg);
  assign amp_q = $unsigned(amp_q_reg);

  // Multiply in partial products of the NCO bytes
  reg signed [CANCEL_LOW_W-1:0] cancel_ic_low_reg;
  reg signed [CANCEL_LOW_W-1:0] cancel_qs_low_reg;
  reg signed [CANCEL_LOW_W-1:0] cancel_is_low_reg;
  reg signed [CANCEL_LOW_W-1:0] cancel_qc_low_reg;
  reg signed [CANCEL_HIGH_W-1:0] cancel_ic_high_reg;
  reg signed [CANCEL_HIGH_W-1:0] cancel_qs_high_reg;
  reg signed [CANCEL_HIGH_W-1:0] cancel_is_high_reg;
  reg signed [CANCEL_HIGH_W-1:0] cancel_qc_high_reg;

  wire signed [AMP_W-1:0] cancel_cos_low = $signed(
      {{(AMP_W - BYTE_W) {1'b0}}, cancel_cos[BYTE_W-1:0]}
  );
  wire signed [AMP_W-1:0] cancel_sin_low = $signed(
      {{(AMP_W - BYTE_W) {1'b0}}, cancel_sin[BYTE_W-1:0]}
  );
  wire signed [AMP_W-1:0] cancel_cos_high = $signed(
      {{(AMP_W - BYTE_W) {cancel_cos[2*BYTE_W-1]}}, cancel_cos[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [AMP_W-1:0] cancel_sin_high = $signed(
      {{(AMP_W - BYTE_W) {cancel_sin[2*BYTE_W-1]}}, cancel_sin[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [AMP_W-1:0] cancel_cos_cross_low = $signed(
      {{(AMP_W - BYTE_W) {1'b0}}, cancel_cos_cross[BYTE_W-1:0]}
  );
  wire signed [AMP_W-1:0] cancel_sin_cross_low = $signed(
      {{(AMP_W - BYTE_W) {1'b0}}, cancel_sin_cross[BYTE_W-1:0]}
  );
  wire signed [AMP_W-1:0] cancel_cos_cross_high = $signed(
      {{(AMP_W - BYTE_W) {cancel_cos_cross[2*BYTE_W-1]}}, cancel_cos_cross[2*BYTE_W-1:BYTE_W]}
  );
  wire signed [AMP_W-1:0] cancel_sin_cross_high = $signed(
      {{(AMP_W - BYTE_W) {cancel_sin_cross[2*BYTE_W-1]}}, cancel_sin_cross[2*BYTE_W-1:BYTE_W]}
  );

  always @(posedge clk) begin
    cancel_ic_low_reg  <= active_i_reg[0] * cancel_cos_low;
    cancel_ic_high_reg <= active_i_reg[1] * cancel_cos_high;
    cancel_is_low_reg  <= active_i_reg[2] * cancel_sin_cross_low;
    cancel_is_high_reg <= active_i_reg[3] * cancel_sin_cross_high;
    cancel_qc_low_reg  <= active_q_reg[0] * cancel_cos_cross_low;
    cancel_qc_high_reg <= active_q_reg[1] * cancel_cos_cross_high;
    cancel_qs_low_reg  <= active_q_reg[2] * cancel_sin_low;
    cancel_qs_high_reg <= active_q_reg[3] * cancel_sin_high;
  end

  // Add the partial products and round
  reg signed [CANCEL_W-1:0] cancel_i_reg;
  reg signed [CANCEL_W-1:0] cancel_q_reg;

  wire signed [CANCEL_SUM_W-1:0] cancel_ic_low_wide = $signed(
      {{(CANCEL_SUM_W - CANCEL_LOW_W) {cancel_ic_low_reg[CANCEL_LOW_W-1]}}, cancel_ic_low_reg}
  );
  wire signed [CANCEL_SUM_W-1:0] cancel_ic_high_wide = $signed(
      {{(CANCEL_SUM_W - CANCEL_HIGH_W) {cancel_ic_high_reg[CANCEL_HIGH_W-1]}}, cancel_ic_high_reg}
  );
  wire signed [CANCEL_SUM_W-1:0] cancel_qs_low_wide = $signed(
      {{(CANCEL_SUM_W - CANCEL_LOW_W) {cancel_qs_low_reg[CANCEL_LOW_W-1]}}, cancel_qs_low_reg}
  );
  wire signed [CANCEL_SUM_W-1:0] cancel_qs_high_wide = $signed(
      {{(CANCEL_SUM_W - CANCEL_HIGH_W) {cancel_qs_high_reg[CANCEL_HIGH_W-1]}}, cancel_qs_high_reg}
  );
  wire signed [CANCEL_SUM_W-1:0] cancel_is_low_wide = $signed(
      {{(CANCEL_SUM_W - CANCEL_LOW_W) {cancel_is_low_reg[CANCEL_LOW_W-1]}}, cancel_is_low_reg}
  );
  wire signed [CANCEL_SUM_W-1:0] cancel_is_high_wide = $signed(
      {{(CANCEL_SUM_W - CANCEL_HIGH_W) {cancel_is_high_reg[CANCEL_HIGH_W-1]}}, cancel_is_high_reg}
  );
  wire signed [CANCEL_SUM_W-1:0] cancel_qc_low_wide = $signed(
      {{(CANCEL_SUM_W - CANCEL_LOW_W) {cancel_qc_low_reg[CANCEL_LOW_W-1]}}, cancel_qc_low_reg}
  );
  wire signed [CANCEL_SUM_W-1:0] cancel_qc_high_wide = $signed(
      {{(CANCEL_SUM_W - CANCEL_HIGH_W) {cancel_qc_high_reg[CANCEL_HIGH_W-1]}}, cancel_qc_high_reg}
  );
  wire [CANCEL_SUM_W-1:0] cancel_i_full;
  wire [CANCEL_SUM_W-1:0] cancel_q_full;

  bw_sum #(
      .WIDTH(CANCEL_SUM_W),
      .TERMS(5)
  ) u_cancel_i_sum (
      .terms({
        cancel_ic_high_wide <<< BYTE_W,
        cancel_ic_low_wide,
        ~(cancel_qs_high_wide <<< BYTE_W),
        ~cancel_qs_low_wide,
        CANCEL_ROUND_DIFF
      }),
      .sum(cancel_i_full)
  );

  bw_sum #(
      .WIDTH(CANCEL_SUM_W),
      .TERMS(5)
  ) u_cancel_q_sum (
      .terms({
        cancel_is_high_wide <<< BYTE_W,
        cancel_is_low_wide,
        cancel_qc_high_wide <<< BYTE_W,
        cancel_qc_low_wide,
        CANCEL_ROUND
      }),
      .sum(cancel_q_full)
  );

  always @(posedge clk) begin
    cancel_i_reg <= $signed(cancel_i_full[CANCEL_SUM_W-1:15]);
    cancel_q_reg <= $signed(cancel_q_full[CANCEL_SUM_W-1:15]);
  end

  assign cancel_i = cancel_i_reg;
  assign cancel_q = cancel_q_reg;

endmodule
