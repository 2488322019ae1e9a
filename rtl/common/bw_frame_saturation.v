// Frame saturation flag

`include "bw_defs.vh"

module bw_frame_saturation #(
    parameter TAG_W = `BW_TAG_W
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             valid,
    input  wire             sop,
    input  wire [TAG_W-1:0] tag,
    input  wire             first_saturated,
    input  wire             saturated,
    output wire             flag_valid,
    output wire [TAG_W-1:0] flag_tag,
    output wire             flag_saturation
);

  reg             frame_open_reg;
  reg [TAG_W-1:0] frame_tag_reg;
  reg             frame_saturated_reg;
  reg             flag_valid_reg;
  reg [TAG_W-1:0] flag_tag_reg;
  reg             flag_saturation_reg;

  // Post the saturation of a frame with the first item after it
  always @(posedge clk) begin
    if (rst) begin
      frame_open_reg      <= 1'b0;
      frame_tag_reg       <= {TAG_W{1'b0}};
      frame_saturated_reg <= 1'b0;
      flag_valid_reg      <= 1'b0;
      flag_tag_reg        <= {TAG_W{1'b0}};
      flag_saturation_reg <= 1'b0;
    end else begin
      flag_valid_reg      <= frame_open_reg && (!valid || sop);
      flag_tag_reg        <= frame_tag_reg;
      flag_saturation_reg <= frame_saturated_reg;
      if (sop) begin
        frame_open_reg      <= 1'b1;
        frame_tag_reg       <= tag;
        frame_saturated_reg <= first_saturated;
      end else if (!valid) begin
        frame_open_reg <= 1'b0;
      end else begin
        frame_saturated_reg <= frame_saturated_reg || saturated;
      end
    end
  end

  assign flag_valid      = flag_valid_reg;
  assign flag_tag        = flag_tag_reg;
  assign flag_saturation = flag_saturation_reg;

endmodule
