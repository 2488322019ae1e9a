// Signed saturation

module bw_xform_saturate #(
    parameter IN_W  = 17,
    parameter OUT_W = 16
) (
    input  wire [ IN_W-1:0] value,
    output wire [OUT_W-1:0] result,
    output wire             clipped
);

  localparam [OUT_W-1:0] MAXIMUM = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] MINIMUM = {1'b1, {(OUT_W - 1) {1'b0}}};

  // The dropped bits must all equal the new sign bit
  wire [IN_W-OUT_W:0] top = value[IN_W-1:OUT_W-1];
  wire fits = (top == {(IN_W - OUT_W + 1) {1'b0}}) || (top == {(IN_W - OUT_W + 1) {1'b1}});

  assign clipped = !fits;
  assign result  = fits ? value[OUT_W-1:0] : (value[IN_W-1] ? MINIMUM : MAXIMUM);

endmodule
