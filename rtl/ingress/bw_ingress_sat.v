// Signed saturation

module bw_ingress_sat #(
    parameter IN_W  = 18,
    parameter OUT_W = 16
) (
    input  wire signed [ IN_W-1:0] in_value,
    output wire signed [OUT_W-1:0] out_value
);

  localparam signed [OUT_W-1:0] OUT_MAX = $signed({1'b0, {(OUT_W - 1) {1'b1}}});
  localparam signed [OUT_W-1:0] OUT_MIN = $signed({1'b1, {(OUT_W - 1) {1'b0}}});

  // Clamp when the dropped bits are not all sign
  wire [IN_W-OUT_W:0] top_bits = in_value[IN_W-1:OUT_W-1];
  wire fits = (top_bits == {(IN_W - OUT_W + 1) {1'b0}}) || (top_bits == {(IN_W - OUT_W + 1) {1'b1}});

  assign out_value = fits ? $signed(in_value[OUT_W-1:0]) : (in_value[IN_W-1] ? OUT_MIN : OUT_MAX);

endmodule
