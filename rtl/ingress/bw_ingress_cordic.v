// Ingress angle CORDIC

module bw_ingress_cordic #(
    parameter IN_W = 24
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   start,
    input  wire signed [IN_W-1:0] x_in,
    input  wire signed [IN_W-1:0] y_in,
    output wire signed [    15:0] angle
);

  localparam WORK_W = IN_W + 2;
  localparam ANGLE_W = 18;
  localparam [3:0] LAST_STEP = 4'd13;
  localparam STEP_W = 4;

  localparam signed [ANGLE_W-1:0] ANGLE_PI = 18'sd32768;

  // Arctangent of 2^-i in units of pi/32768
  function [ANGLE_W-1:0] arctan;
    input [STEP_W-1:0] step;
    begin
      case (step)
        4'd0: arctan = 18'd8192;
        4'd1: arctan = 18'd4836;
        4'd2: arctan = 18'd2555;
        4'd3: arctan = 18'd1297;
        4'd4: arctan = 18'd651;
        4'd5: arctan = 18'd326;
        4'd6: arctan = 18'd163;
        4'd7: arctan = 18'd81;
        4'd8: arctan = 18'd41;
        4'd9: arctan = 18'd20;
        4'd10: arctan = 18'd10;
        4'd11: arctan = 18'd5;
        4'd12: arctan = 18'd3;
        4'd13: arctan = 18'd1;
        default: arctan = 18'd0;
      endcase
    end
  endfunction

  reg signed  [ WORK_W-1:0] x_reg;
  reg signed  [ WORK_W-1:0] y_reg;
  reg signed  [ANGLE_W-1:0] z_reg;
  reg         [ STEP_W-1:0] step_reg;
  reg         [ STEP_W-1:0] step_x_reg;
  reg         [ STEP_W-1:0] step_y_reg;
  reg                       busy_reg;

  wire signed [ WORK_W-1:0] x_start = $signed({{2{x_in[IN_W-1]}}, x_in});
  wire signed [ WORK_W-1:0] y_start = $signed({{2{y_in[IN_W-1]}}, y_in});
  wire signed [ WORK_W-1:0] x_shifted = x_reg >>> step_x_reg;
  wire signed [ WORK_W-1:0] y_shifted = y_reg >>> step_y_reg;
  wire signed [ANGLE_W-1:0] step_angle = $signed(arctan(step_reg));

  // Add or subtract the shifted values through a prefix adder, as the
  // complement plus one when y is negative
  wire y_negative = y_reg < 0;
  wire [WORK_W-1:0] x_step;
  wire [WORK_W-1:0] y_step;

  bw_sum #(
      .WIDTH(WORK_W),
      .TERMS(3)
  ) u_x_step (
      .terms({
        x_reg,
        y_negative ? ~y_shifted : y_shifted,
        {{(WORK_W - 1) {1'b0}}, y_negative}
      }),
      .sum(x_step)
  );

  bw_sum #(
      .WIDTH(WORK_W),
      .TERMS(3)
  ) u_y_step (
      .terms({
        y_reg,
        y_negative ? x_shifted : ~x_shifted,
        {{(WORK_W - 1) {1'b0}}, !y_negative}
      }),
      .sum(y_step)
  );

  // Copy the step for each shifter
  always @(posedge clk) begin
    if (rst || start) begin
      step_x_reg <= {STEP_W{1'b0}};
      step_y_reg <= {STEP_W{1'b0}};
    end else if (busy_reg) begin
      step_x_reg <= step_x_reg + 1'b1;
      step_y_reg <= step_y_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else begin
      if (start) begin
        busy_reg <= 1'b1;
        step_reg <= {STEP_W{1'b0}};
      end else if (busy_reg) begin
        step_reg <= step_reg + 1'b1;
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  // Rotate into the right half plane, then iterate
  always @(posedge clk) begin
    if (start) begin
      if (x_in < 0) begin
        x_reg <= -x_start;
        y_reg <= -y_start;
        z_reg <= (y_in >= 0) ? ANGLE_PI : -ANGLE_PI;
      end else begin
        x_reg <= x_start;
        y_reg <= y_start;
        z_reg <= {ANGLE_W{1'b0}};
      end
    end else if (busy_reg) begin
      x_reg <= $signed(x_step);
      y_reg <= $signed(y_step);
      if (y_negative) begin
        z_reg <= z_reg - step_angle;
      end else begin
        z_reg <= z_reg + step_angle;
      end
    end
  end

  assign angle = $signed(z_reg[15:0]);

endmodule
