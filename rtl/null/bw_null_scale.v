// Solver forms and output scale

module bw_null_scale #(
    parameter MACS = 4
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    back_valid,
    input  wire                    back_first,
    input  wire                    back_output,
    input  wire [$clog2(MACS)-1:0] back_mac,
    input  wire [            31:0] back_weight,
    input  wire [            47:0] back_solution,
    input  wire                    fallback,
    input  wire                    recip_done,
    input  wire                    recip_fail,
    input  wire [            23:0] recip_result,
    input  wire [             7:0] recip_shift,
    input  wire [$clog2(MACS)-1:0] recip_mac,
    input  wire [$clog2(MACS)-1:0] form_mac,
    output wire [            45:0] form_p,
    output wire [            35:0] form_q,
    output wire [            31:0] weight,
    output wire                    weight_saturated
);

  localparam MAC_W = $clog2(MACS);
  localparam VALUE_W = 24;
  localparam HALF_W = VALUE_W / 2;
  localparam PART_W = VALUE_W + 1;
  localparam PARTS = 4;
  localparam WEIGHT_PART_W = 16 + HALF_W + 1;
  localparam ROUND_W = 50;
  localparam signed [7:0] LAST_ROUNDED = 8'sd48;
  localparam ROUND_LOW_W = ROUND_W / 2;
  localparam ROUND_HIGH_W = ROUND_W - ROUND_LOW_W;
  localparam FORM_P_W = 46;
  localparam FORM_LOW_W = FORM_P_W / 2;
  localparam FORM_HIGH_W = FORM_P_W - FORM_LOW_W;

  reg [FORM_LOW_W-1:0] form_p_low_reg[0:MACS-1];
  reg [MACS-1:0] form_p_carry_reg;
  reg [FORM_HIGH_W-1:0] form_p_high_reg[0:MACS-1];
  reg [35:0] form_q_reg[0:MACS-1];
  reg [VALUE_W-1:0] scale_reg[0:MACS-1];
  reg [7:0] shift_reg[0:MACS-1];
  reg [MACS-1:0] pass_reg;

  // Scale of each direction from the pivot unit
  always @(posedge clk) begin
    if (recip_done) begin
      scale_reg[recip_mac] <= recip_result;
      shift_reg[recip_mac] <= recip_shift;
      pass_reg[recip_mac]  <= !recip_fail;
    end
  end

  // Operand stage
  reg operand_valid_reg;
  reg operand_first_reg;
  reg operand_output_reg;
  reg [MAC_W-1:0] operand_mac_reg;
  reg signed [15:0] w_re_reg;
  reg signed [15:0] w_im_reg;
  reg signed [VALUE_W-1:0] u_re_reg;
  reg signed [VALUE_W-1:0] u_im_reg;
  reg [VALUE_W-1:0] scale_value_reg;
  reg [7:0] operand_shift_reg;
  reg operand_adapted_reg;

  always @(posedge clk) begin
    if (rst) begin
      operand_valid_reg <= 1'b0;
    end else begin
      operand_valid_reg <= back_valid;
    end
  end

  always @(posedge clk) begin
    operand_first_reg   <= back_first;
    operand_output_reg  <= back_output;
    operand_mac_reg     <= back_mac;
    w_re_reg            <= $signed(back_weight[15:0]);
    w_im_reg            <= $signed(back_weight[31:16]);
    u_re_reg            <= $signed(back_solution[VALUE_W-1:0]);
    u_im_reg            <= $signed(back_solution[2*VALUE_W-1:VALUE_W]);
    scale_value_reg     <= scale_reg[back_mac];
    operand_shift_reg   <= shift_reg[back_mac];
    operand_adapted_reg <= !fallback && pass_reg[back_mac];
  end

  // Multiply two halves, each widened by its sign or by a zero
  function [PART_W-1:0] multiply_half;
    input [HALF_W-1:0] x;
    input x_signed;
    input [HALF_W-1:0] y;
    input y_signed;
    reg signed [  HALF_W:0] x_wide;
    reg signed [  HALF_W:0] y_wide;
    reg signed [PART_W-1:0] result;
    begin
      x_wide        = $signed({x_signed & x[HALF_W-1], x});
      y_wide        = $signed({y_signed & y[HALF_W-1], y});
      result        = x_wide * y_wide;
      multiply_half = $unsigned(result);
    end
  endfunction

  // Part stage: every multiply of 24 bits is split at its halves, and the
  // halves are added in the next clock
  reg part_valid_reg;
  reg part_first_reg;
  reg part_output_reg;
  reg [MAC_W-1:0] part_mac_reg;
  reg signed [WEIGHT_PART_W-1:0] wu_re_part_reg[0:1];
  reg signed [WEIGHT_PART_W-1:0] wu_im_part_reg[0:1];
  reg [PART_W-1:0] out_re_part_reg[0:PARTS-1];
  reg [PART_W-1:0] out_im_part_reg[0:PARTS-1];
  reg signed [31:0] ww_re_reg;
  reg signed [31:0] ww_im_reg;
  reg [ROUND_W-1:0] half_reg;
  reg [7:0] part_shift_reg;
  reg part_adapted_reg;
  reg [31:0] part_weight_reg;

  // Return the half of the rounding for a right shift of 1 to 48. A larger
  // shift leaves zero of every product, with or without the half.
  function [ROUND_W-1:0] rounding_half;
    input [7:0] shift;
    reg signed [7:0] signed_shift;
    begin
      signed_shift = $signed(shift);
      if (signed_shift > 0 && signed_shift <= LAST_ROUNDED) begin
        rounding_half = {{(ROUND_W - 1) {1'b0}}, 1'b1} << (shift - 8'd1);
      end else begin
        rounding_half = {ROUND_W{1'b0}};
      end
    end
  endfunction

  // Widen the operands of a weight part
  function signed [WEIGHT_PART_W-1:0] widen_weight;
    input signed [15:0] value;
    begin
      widen_weight = $signed({{(WEIGHT_PART_W - 16) {value[15]}}, value});
    end
  endfunction

  function signed [WEIGHT_PART_W-1:0] widen_low;
    input [HALF_W-1:0] value;
    begin
      widen_low = $signed({{(WEIGHT_PART_W - HALF_W) {1'b0}}, value});
    end
  endfunction

  function signed [WEIGHT_PART_W-1:0] widen_high;
    input [HALF_W-1:0] value;
    begin
      widen_high = $signed({{(WEIGHT_PART_W - HALF_W) {value[HALF_W-1]}}, value});
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= operand_valid_reg;
    end
  end

  always @(posedge clk) begin
    part_first_reg    <= operand_first_reg;
    part_output_reg   <= operand_output_reg;
    part_mac_reg      <= operand_mac_reg;
    wu_re_part_reg[0] <= widen_weight(w_re_reg) * widen_low(u_re_reg[HALF_W-1:0]);
    wu_re_part_reg[1] <= widen_weight(w_re_reg) * widen_high(u_re_reg[VALUE_W-1:HALF_W]);
    wu_im_part_reg[0] <= widen_weight(w_im_reg) * widen_low(u_im_reg[HALF_W-1:0]);
    wu_im_part_reg[1] <= widen_weight(w_im_reg) * widen_high(u_im_reg[VALUE_W-1:HALF_W]);
    ww_re_reg         <= w_re_reg * w_re_reg;
    ww_im_reg         <= w_im_reg * w_im_reg;
    half_reg          <= rounding_half(operand_shift_reg);
    part_shift_reg    <= operand_shift_reg;
    part_adapted_reg  <= operand_adapted_reg;
    part_weight_reg   <= {w_im_reg, w_re_reg};
  end

  genvar quadrant;
  generate
    for (quadrant = 0; quadrant < PARTS; quadrant = quadrant + 1) begin : g_out_part
      localparam X_HIGH = quadrant / 2;
      localparam Y_HIGH = quadrant % 2;

      always @(posedge clk) begin
        out_re_part_reg[quadrant] <= multiply_half(
            u_re_reg[X_HIGH*HALF_W+:HALF_W],
            X_HIGH != 0,
            scale_value_reg[Y_HIGH*HALF_W+:HALF_W],
            1'b0
        );
        out_im_part_reg[quadrant] <= multiply_half(
            u_im_reg[X_HIGH*HALF_W+:HALF_W],
            X_HIGH != 0,
            scale_value_reg[Y_HIGH*HALF_W+:HALF_W],
            1'b0
        );
      end
    end
  endgenerate

  // Product stage: add the halves, and the rounding half to the output products
  reg product_valid_reg;
  reg product_first_reg;
  reg product_output_reg;
  reg [MAC_W-1:0] product_mac_reg;
  reg [FORM_LOW_W-1:0] p_low_reg;
  reg p_carry_reg;
  reg [FORM_HIGH_W-1:0] p_high_reg;
  reg [35:0] q_term_reg;
  reg [ROUND_LOW_W-1:0] out_re_low_reg;
  reg out_re_carry_reg;
  reg [ROUND_HIGH_W-1:0] out_re_high_reg;
  reg [ROUND_LOW_W-1:0] out_im_low_reg;
  reg out_im_carry_reg;
  reg [ROUND_HIGH_W-1:0] out_im_high_reg;
  (* keep *)reg [7:0] re_left_reg;
  (* keep *)reg [7:0] re_right_reg;
  (* keep *)reg       re_clear_reg;
  (* keep *)reg [7:0] im_left_reg;
  (* keep *)reg [7:0] im_right_reg;
  (* keep *)reg       im_clear_reg;
  reg product_adapted_reg;
  reg [31:0] product_weight_reg;

  // Place a part in a sum of the given width, shifted by whole halves
  function [ROUND_W-1:0] align_part;
    input [ROUND_W-1:0] value;
    input integer halves;
    begin
      align_part = value << (HALF_W * halves);
    end
  endfunction

  wire [ 5*ROUND_W-1:0] out_re_terms;
  wire [ 5*ROUND_W-1:0] out_im_terms;
  wire [4*FORM_P_W-1:0] p_terms;
  wire [ 2*ROUND_W-1:0] out_re_pair;
  wire [ 2*ROUND_W-1:0] out_im_pair;
  wire [2*FORM_P_W-1:0] p_pair;

  generate
    for (quadrant = 0; quadrant < PARTS; quadrant = quadrant + 1) begin : g_out_term
      localparam HALVES = (quadrant / 2) + (quadrant % 2);

      assign out_re_terms[quadrant*ROUND_W+:ROUND_W] = align_part(
          {
            {(ROUND_W - PART_W) {out_re_part_reg[quadrant][PART_W-1]}}, out_re_part_reg[quadrant]
          },
          HALVES
      );
      assign out_im_terms[quadrant*ROUND_W+:ROUND_W] = align_part(
          {
            {(ROUND_W - PART_W) {out_im_part_reg[quadrant][PART_W-1]}}, out_im_part_reg[quadrant]
          },
          HALVES
      );
    end
  endgenerate

  assign out_re_terms[PARTS*ROUND_W+:ROUND_W] = half_reg;
  assign out_im_terms[PARTS*ROUND_W+:ROUND_W] = half_reg;

  assign p_terms = {
    {
      {(FORM_P_W - WEIGHT_PART_W - HALF_W) {wu_im_part_reg[1][WEIGHT_PART_W-1]}},
      wu_im_part_reg[1],
      {HALF_W{1'b0}}
    },
    {{(FORM_P_W - WEIGHT_PART_W) {wu_im_part_reg[0][WEIGHT_PART_W-1]}}, wu_im_part_reg[0]},
    {
      {(FORM_P_W - WEIGHT_PART_W - HALF_W) {wu_re_part_reg[1][WEIGHT_PART_W-1]}},
      wu_re_part_reg[1],
      {HALF_W{1'b0}}
    },
    {{(FORM_P_W - WEIGHT_PART_W) {wu_re_part_reg[0][WEIGHT_PART_W-1]}}, wu_re_part_reg[0]}
  };

  bw_csa #(
      .TERMS(PARTS + 1),
      .WIDTH(ROUND_W)
  ) u_out_re (
      .terms(out_re_terms),
      .pair (out_re_pair)
  );

  bw_csa #(
      .TERMS(PARTS + 1),
      .WIDTH(ROUND_W)
  ) u_out_im (
      .terms(out_im_terms),
      .pair (out_im_pair)
  );

  bw_csa #(
      .TERMS(4),
      .WIDTH(FORM_P_W)
  ) u_p_term (
      .terms(p_terms),
      .pair (p_pair)
  );

  // Add each pair in two halves. The carry out of the low half is held in a
  // register of its own and taken by the high half in the next clock, to keep
  // each carry chain to 25 bits.
  wire [ROUND_LOW_W:0] out_re_low = {1'b0, out_re_pair[0+:ROUND_LOW_W]} +
      {1'b0, out_re_pair[ROUND_W+:ROUND_LOW_W]};
  wire [ROUND_LOW_W:0] out_im_low = {1'b0, out_im_pair[0+:ROUND_LOW_W]} +
      {1'b0, out_im_pair[ROUND_W+:ROUND_LOW_W]};
  wire [FORM_LOW_W:0] p_low = {1'b0, p_pair[0+:FORM_LOW_W]} + {1'b0, p_pair[FORM_P_W+:FORM_LOW_W]};
  wire [ROUND_HIGH_W-1:0] out_re_high = out_re_pair[ROUND_LOW_W+:ROUND_HIGH_W] +
      out_re_pair[ROUND_W+ROUND_LOW_W+:ROUND_HIGH_W];
  wire [ROUND_HIGH_W-1:0] out_im_high = out_im_pair[ROUND_LOW_W+:ROUND_HIGH_W] +
      out_im_pair[ROUND_W+ROUND_LOW_W+:ROUND_HIGH_W];
  wire [FORM_HIGH_W-1:0] p_high = p_pair[FORM_LOW_W+:FORM_HIGH_W] +
      p_pair[FORM_P_W+FORM_LOW_W+:FORM_HIGH_W];

  always @(posedge clk) begin
    if (rst) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    product_first_reg   <= part_first_reg;
    product_output_reg  <= part_output_reg;
    product_mac_reg     <= part_mac_reg;
    p_low_reg           <= p_low[FORM_LOW_W-1:0];
    p_carry_reg         <= p_low[FORM_LOW_W];
    p_high_reg          <= p_high;
    q_term_reg          <= {4'd0, ww_re_reg} + {4'd0, ww_im_reg};
    out_re_low_reg      <= out_re_low[ROUND_LOW_W-1:0];
    out_re_carry_reg    <= out_re_low[ROUND_LOW_W];
    out_re_high_reg     <= out_re_high;
    out_im_low_reg      <= out_im_low[ROUND_LOW_W-1:0];
    out_im_carry_reg    <= out_im_low[ROUND_LOW_W];
    out_im_high_reg     <= out_im_high;
    product_adapted_reg <= part_adapted_reg;
    product_weight_reg  <= part_weight_reg;
  end

  // Decode the output shift a clock ahead, one copy for each part, because
  // the shift amount fans out over a whole 50-bit shifter and its saturation
  wire signed [7:0] part_shift_signed = $signed(part_shift_reg);
  wire [7:0] left_value = (part_shift_signed <= 0) ? 8'd0 - part_shift_reg : 8'd0;
  wire [7:0] right_value = (part_shift_signed > 0 && part_shift_signed <= LAST_ROUNDED) ? part_shift_reg : 8'd0;
  wire clear_value = part_shift_signed > LAST_ROUNDED;

  always @(posedge clk) begin
    re_left_reg  <= left_value;
    re_right_reg <= right_value;
    re_clear_reg <= clear_value;
    im_left_reg  <= left_value;
    im_right_reg <= right_value;
    im_clear_reg <= clear_value;
  end

  // Accumulate the two forms of each direction. The form p keeps the carry
  // out of its low half apart, like its term, and takes it in the high half of
  // the next sum or at the read.
  wire [FORM_LOW_W-1:0] base_low = product_first_reg ? {FORM_LOW_W{1'b0}} : form_p_low_reg[product_mac_reg];
  wire [FORM_HIGH_W-1:0] base_high = product_first_reg ? {FORM_HIGH_W{1'b0}} :
      form_p_high_reg[product_mac_reg];
  wire base_carry = !product_first_reg && form_p_carry_reg[product_mac_reg];
  wire [FORM_LOW_W:0] form_low = {1'b0, base_low} + {1'b0, p_low_reg};
  wire [FORM_HIGH_W-1:0] form_high = base_high + p_high_reg +
      {{(FORM_HIGH_W - 1) {1'b0}}, p_carry_reg} + {{(FORM_HIGH_W - 1) {1'b0}}, base_carry};

  always @(posedge clk) begin
    if (product_valid_reg && !product_output_reg) begin
      form_p_low_reg[product_mac_reg] <= form_low[FORM_LOW_W-1:0];
      form_p_carry_reg[product_mac_reg] <= form_low[FORM_LOW_W];
      form_p_high_reg[product_mac_reg] <= form_high;
      form_q_reg[product_mac_reg] <= (product_first_reg ? 36'd0 : form_q_reg[product_mac_reg]) + q_term_reg;
    end
  end

  // Shift the rounded product by the signed shift and limit it to 16 bits
  function [16:0] limit_weight;
    input [ROUND_W-1:0] rounded;
    input [7:0] left;
    input [7:0] right;
    input clear;
    reg signed [63:0] value;
    reg signed [63:0] scaled;
    begin
      value  = $signed({{(64 - ROUND_W) {rounded[ROUND_W-1]}}, rounded});
      scaled = clear ? 64'sd0 : (value <<< left) >>> right;
      if (scaled > 64'sd32767) begin
        limit_weight = {1'b1, 16'h7fff};
      end else if (scaled < -64'sd32768) begin
        limit_weight = {1'b1, 16'h8000};
      end else begin
        limit_weight = {1'b0, scaled[15:0]};
      end
    end
  endfunction

  // Resolve the pending carries of the products
  wire [ROUND_W-1:0] out_re = {
    out_re_high_reg + {{(ROUND_HIGH_W - 1) {1'b0}}, out_re_carry_reg}, out_re_low_reg
  };
  wire [ROUND_W-1:0] out_im = {
    out_im_high_reg + {{(ROUND_HIGH_W - 1) {1'b0}}, out_im_carry_reg}, out_im_low_reg
  };
  wire [16:0] rounded_re = limit_weight(out_re, re_left_reg, re_right_reg, re_clear_reg);
  wire [16:0] rounded_im = limit_weight(out_im, im_left_reg, im_right_reg, im_clear_reg);

  reg [31:0] weight_reg;
  reg weight_saturated_reg;

  always @(posedge clk) begin
    if (rst) begin
      weight_saturated_reg <= 1'b0;
    end else begin
      weight_saturated_reg <= product_valid_reg && product_output_reg && product_adapted_reg &&
          (rounded_re[16] || rounded_im[16]);
    end
  end

  always @(posedge clk) begin
    if (product_valid_reg && product_output_reg) begin
      weight_reg <= product_adapted_reg ? {rounded_im[15:0], rounded_re[15:0]} : product_weight_reg;
    end
  end

  assign form_p = {
    form_p_high_reg[form_mac] + {{(FORM_HIGH_W - 1) {1'b0}}, form_p_carry_reg[form_mac]},
    form_p_low_reg[form_mac]
  };
  assign form_q = form_q_reg[form_mac];
  assign weight = weight_reg;
  assign weight_saturated = weight_saturated_reg;

endmodule
