// Ingress DC tracker

`include "bw_defs.vh"

module bw_ingress_dc (
    input  wire                           clk,
    input  wire                           rst,
    input  wire signed [`BW_SAMPLE_W-1:0] x_i,
    input  wire signed [`BW_SAMPLE_W-1:0] x_q,
    input  wire        [             3:0] dc_shift,
    input  wire                           track,
    input  wire                           drop,
    output wire signed [`BW_SAMPLE_W-1:0] y_i,
    output wire signed [`BW_SAMPLE_W-1:0] y_q
);

  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam DC_W = 32;
  localparam DC_PARTS = 4;
  localparam DC_PART_W = DC_W / DC_PARTS;

  // Input term and decoded shift
  reg signed [DC_W-1:0] term_i_reg;
  reg signed [DC_W-1:0] term_q_reg;
  reg signed [SAMPLE_W-1:0] x_i_reg;
  reg signed [SAMPLE_W-1:0] x_q_reg;
  reg [15:1] decay_select_i_reg[0:DC_PARTS-1];
  reg [15:1] decay_select_q_reg[0:DC_PARTS-1];
  reg dc_clear_reg;
  reg dc_track_reg;

  wire [4:0] dc_up_shift = 5'd16 - {1'b0, dc_shift};
  wire signed [DC_W-1:0] x_i_wide = $signed({{(DC_W - SAMPLE_W) {x_i[SAMPLE_W-1]}}, x_i});
  wire signed [DC_W-1:0] x_q_wide = $signed({{(DC_W - SAMPLE_W) {x_q[SAMPLE_W-1]}}, x_q});
  wire [15:1] decay_decoded = 15'd1 << (dc_shift - 4'd1);

  integer part;

  always @(posedge clk) begin
    term_i_reg <= x_i_wide <<< dc_up_shift;
    term_q_reg <= x_q_wide <<< dc_up_shift;
    x_i_reg <= x_i;
    x_q_reg <= x_q;
    for (part = 0; part < DC_PARTS; part = part + 1) begin
      decay_select_i_reg[part] <= decay_decoded;
      decay_select_q_reg[part] <= decay_decoded;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dc_clear_reg <= 1'b0;
      dc_track_reg <= 1'b0;
    end else begin
      dc_clear_reg <= dc_shift == 4'd0;
      dc_track_reg <= track;
    end
  end

  // Track one clock after the sample, with one copy of the decoded shift for
  // each byte of the decay
  reg signed [DC_W-1:0] dc_i_reg;
  reg signed [DC_W-1:0] dc_q_reg;
  reg signed [DC_W-1:0] decay_i;
  reg signed [DC_W-1:0] decay_q;
  reg signed [DC_W-1:0] shifted_i;
  reg signed [DC_W-1:0] shifted_q;
  integer shift;
  integer byte_index;

  always @(*) begin
    decay_i = {DC_W{1'b0}};
    decay_q = {DC_W{1'b0}};
    for (shift = 1; shift < 16; shift = shift + 1) begin
      shifted_i = dc_i_reg >>> shift;
      shifted_q = dc_q_reg >>> shift;
      for (byte_index = 0; byte_index < DC_PARTS; byte_index = byte_index + 1) begin
        if (decay_select_i_reg[byte_index][shift]) begin
          decay_i[byte_index*DC_PART_W+:DC_PART_W] = decay_i[byte_index*DC_PART_W+:DC_PART_W] |
              shifted_i[byte_index*DC_PART_W+:DC_PART_W];
        end
        if (decay_select_q_reg[byte_index][shift]) begin
          decay_q[byte_index*DC_PART_W+:DC_PART_W] = decay_q[byte_index*DC_PART_W+:DC_PART_W] |
              shifted_q[byte_index*DC_PART_W+:DC_PART_W];
        end
      end
    end
  end

  // Subtract the decay as its complement plus one
  wire [DC_W-1:0] dc_i_sum;
  wire [DC_W-1:0] dc_q_sum;

  bw_sum #(
      .WIDTH(DC_W),
      .TERMS(4)
  ) u_dc_i_sum (
      .terms({dc_i_reg, ~decay_i, term_i_reg, {{(DC_W - 1) {1'b0}}, 1'b1}}),
      .sum  (dc_i_sum)
  );

  bw_sum #(
      .WIDTH(DC_W),
      .TERMS(4)
  ) u_dc_q_sum (
      .terms({dc_q_reg, ~decay_q, term_q_reg, {{(DC_W - 1) {1'b0}}, 1'b1}}),
      .sum  (dc_q_sum)
  );

  wire signed [DC_W-1:0] dc_i_next = $signed(dc_i_sum);
  wire signed [DC_W-1:0] dc_q_next = $signed(dc_q_sum);

  always @(posedge clk) begin
    if (rst || dc_clear_reg) begin
      dc_i_reg <= {DC_W{1'b0}};
      dc_q_reg <= {DC_W{1'b0}};
    end else if (dc_track_reg) begin
      dc_i_reg <= dc_i_next;
      dc_q_reg <= dc_q_next;
    end
  end

  // Remove the rounded DC
  wire signed [SAMPLE_W:0] dc_i_round = $signed(
      {dc_i_reg[DC_W-1], dc_i_reg[DC_W-1:16]}
  ) + $signed(
      {{SAMPLE_W{1'b0}}, dc_i_reg[15]}
  );
  wire signed [SAMPLE_W:0] dc_q_round = $signed(
      {dc_q_reg[DC_W-1], dc_q_reg[DC_W-1:16]}
  ) + $signed(
      {{SAMPLE_W{1'b0}}, dc_q_reg[15]}
  );

  // Subtract nothing while a clear is registered. The DC registers reach zero
  // only at the end of that clock, and the sample beside it must already pass
  // unchanged.
  wire signed [SAMPLE_W:0] dc_i_used = dc_clear_reg ? $signed({(SAMPLE_W + 1) {1'b0}}) : dc_i_round;
  wire signed [SAMPLE_W:0] dc_q_used = dc_clear_reg ? $signed({(SAMPLE_W + 1) {1'b0}}) : dc_q_round;
  wire signed [SAMPLE_W+1:0] y_i_full = $signed(
      {{2{x_i_reg[SAMPLE_W-1]}}, x_i_reg}
  ) - $signed(
      {dc_i_used[SAMPLE_W], dc_i_used}
  );
  wire signed [SAMPLE_W+1:0] y_q_full = $signed(
      {{2{x_q_reg[SAMPLE_W-1]}}, x_q_reg}
  ) - $signed(
      {dc_q_used[SAMPLE_W], dc_q_used}
  );
  wire signed [SAMPLE_W-1:0] y_i_sat;
  wire signed [SAMPLE_W-1:0] y_q_sat;

  bw_ingress_sat #(
      .IN_W (SAMPLE_W + 2),
      .OUT_W(SAMPLE_W)
  ) u_sat_y_i (
      .in_value (y_i_full),
      .out_value(y_i_sat)
  );

  bw_ingress_sat #(
      .IN_W (SAMPLE_W + 2),
      .OUT_W(SAMPLE_W)
  ) u_sat_y_q (
      .in_value (y_q_full),
      .out_value(y_q_sat)
  );

  // Zero a dropped sample
  reg signed [SAMPLE_W-1:0] y_i_reg;
  reg signed [SAMPLE_W-1:0] y_q_reg;

  always @(posedge clk) begin
    y_i_reg <= drop ? $signed({SAMPLE_W{1'b0}}) : y_i_sat;
    y_q_reg <= drop ? $signed({SAMPLE_W{1'b0}}) : y_q_sat;
  end

  assign y_i = y_i_reg;
  assign y_q = y_q_reg;

endmodule
