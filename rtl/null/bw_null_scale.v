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
  localparam PRODUCT_W = 48;

  reg [45:0] form_p_reg[0:MACS-1];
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
  reg signed [VALUE_W:0] scale_value_reg;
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
    scale_value_reg     <= $signed({1'b0, scale_reg[back_mac]});
    operand_shift_reg   <= shift_reg[back_mac];
    operand_adapted_reg <= !fallback && pass_reg[back_mac];
  end

  // Product stage
  reg product_valid_reg;
  reg product_first_reg;
  reg product_output_reg;
  reg [MAC_W-1:0] product_mac_reg;
  reg signed [39:0] wu_re_reg;
  reg signed [39:0] wu_im_reg;
  reg signed [31:0] ww_re_reg;
  reg signed [31:0] ww_im_reg;
  reg signed [PRODUCT_W:0] out_re_reg;
  reg signed [PRODUCT_W:0] out_im_reg;
  reg [7:0] product_shift_reg;
  reg product_adapted_reg;
  reg [31:0] product_weight_reg;

  always @(posedge clk) begin
    if (rst) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= operand_valid_reg;
    end
  end

  always @(posedge clk) begin
    product_first_reg   <= operand_first_reg;
    product_output_reg  <= operand_output_reg;
    product_mac_reg     <= operand_mac_reg;
    wu_re_reg           <= $signed({{8{w_re_reg[15]}}, w_re_reg}) * u_re_reg;
    wu_im_reg           <= $signed({{8{w_im_reg[15]}}, w_im_reg}) * u_im_reg;
    ww_re_reg           <= w_re_reg * w_re_reg;
    ww_im_reg           <= w_im_reg * w_im_reg;
    out_re_reg          <= $signed({u_re_reg[VALUE_W-1], u_re_reg}) * scale_value_reg;
    out_im_reg          <= $signed({u_im_reg[VALUE_W-1], u_im_reg}) * scale_value_reg;
    product_shift_reg   <= operand_shift_reg;
    product_adapted_reg <= operand_adapted_reg;
    product_weight_reg  <= {w_im_reg, w_re_reg};
  end

  // Accumulate the two forms of each direction
  wire [45:0] p_term = {{6{wu_re_reg[39]}}, wu_re_reg} + {{6{wu_im_reg[39]}}, wu_im_reg};
  wire [35:0] q_term = {4'd0, ww_re_reg} + {4'd0, ww_im_reg};

  always @(posedge clk) begin
    if (product_valid_reg && !product_output_reg) begin
      form_p_reg[product_mac_reg] <= (product_first_reg ? 46'd0 : form_p_reg[product_mac_reg]) + p_term;
      form_q_reg[product_mac_reg] <= (product_first_reg ? 36'd0 : form_q_reg[product_mac_reg]) + q_term;
    end
  end

  // Round by the signed shift, halves up, and limit to 16 bits
  function [16:0] round_weight;
    input [PRODUCT_W:0] product;
    input [7:0] shift;
    reg signed [63:0] value;
    reg signed [63:0] scaled;
    reg signed [ 7:0] signed_shift;
    begin
      value = $signed({{(63 - PRODUCT_W) {product[PRODUCT_W]}}, product});
      signed_shift = $signed(shift);
      if (signed_shift <= 0) begin
        scaled = value <<< (-signed_shift);
      end else if (signed_shift >= 8'sd62) begin
        scaled = 64'sd0;
      end else begin
        scaled = (value + (64'sd1 <<< (signed_shift - 8'sd1))) >>> signed_shift;
      end
      if (scaled > 64'sd32767) begin
        round_weight = {1'b1, 16'h7fff};
      end else if (scaled < -64'sd32768) begin
        round_weight = {1'b1, 16'h8000};
      end else begin
        round_weight = {1'b0, scaled[15:0]};
      end
    end
  endfunction

  wire [16:0] rounded_re = round_weight($unsigned(out_re_reg), product_shift_reg);
  wire [16:0] rounded_im = round_weight($unsigned(out_im_reg), product_shift_reg);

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

  assign form_p           = form_p_reg[form_mac];
  assign form_q           = form_q_reg[form_mac];
  assign weight           = weight_reg;
  assign weight_saturated = weight_saturated_reg;

endmodule
