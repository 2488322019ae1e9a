// Butterfly output quantizer

module bw_xform_quantize #(
    parameter DATA_W  = 16,
    parameter FORWARD = 1
) (
    input  wire [  DATA_W:0] value,
    input  wire              active,
    input  wire              scale,
    output wire [DATA_W-1:0] result,
    output wire              clipped
);

  localparam WIDE_W = DATA_W + 1;

  // Halve with rounding half up
  localparam signed [WIDE_W:0] ONE = 1;

  wire signed [WIDE_W:0] value_wide = $signed({value[DATA_W], value});
  wire signed [WIDE_W:0] rounded = value_wide + ONE;
  wire        [DATA_W:0] half = rounded[WIDE_W:1];

  generate
    if (FORWARD != 0) begin : g_saturate
      wire [DATA_W-1:0] limited;
      wire              limit_clipped;

      bw_xform_saturate #(
          .IN_W (WIDE_W),
          .OUT_W(DATA_W)
      ) u_limit (
          .value  (scale ? half : value),
          .result (limited),
          .clipped(limit_clipped)
      );

      assign result  = active ? limited : value[DATA_W-1:0];
      assign clipped = active && limit_clipped;
    end else begin : g_halve
      // The modulus bound keeps every halved sum inside DATA_W
      assign result  = active ? half[DATA_W-1:0] : value[DATA_W-1:0];
      assign clipped = 1'b0;
    end
  endgenerate

endmodule
