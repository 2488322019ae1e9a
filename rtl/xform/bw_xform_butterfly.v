// Radix-2 butterfly of one lane

module bw_xform_butterfly #(
    parameter DATA_W  = 16,
    parameter FORWARD = 1
) (
    input  wire                        clk,
    input  wire                        drain,
    input  wire                        turn,
    input  wire                        scale,
    input  wire [2*DATA_W+FORWARD-1:0] first,
    input  wire [2*DATA_W+FORWARD-1:0] second,
    output wire [2*DATA_W+FORWARD-1:0] sum,
    output wire [2*DATA_W+FORWARD-1:0] difference
);

  localparam LANE_W = 2 * DATA_W + FORWARD;
  localparam WIDE_W = DATA_W + 1;

  wire        [DATA_W-1:0] first_i = first[0+:DATA_W];
  wire        [DATA_W-1:0] first_q = first[DATA_W+:DATA_W];
  wire        [DATA_W-1:0] second_i = second[0+:DATA_W];
  wire        [DATA_W-1:0] second_q = second[DATA_W+:DATA_W];

  // Turn the second operand by -j (forward) or +j (inverse), exact in one more bit
  wire signed [WIDE_W-1:0] a_i = $signed({first_i[DATA_W-1], first_i});
  wire signed [WIDE_W-1:0] a_q = $signed({first_q[DATA_W-1], first_q});
  wire signed [WIDE_W-1:0] b_i = $signed({second_i[DATA_W-1], second_i});
  wire signed [WIDE_W-1:0] b_q = $signed({second_q[DATA_W-1], second_q});
  wire signed [WIDE_W-1:0] op_i = !turn ? b_i : (FORWARD != 0) ? b_q : -b_q;
  wire signed [WIDE_W-1:0] op_q = !turn ? b_q : (FORWARD != 0) ? -b_i : b_i;

  // Sum and difference fit one bit above the operands
  wire signed [WIDE_W-1:0] add_i = a_i + op_i;
  wire signed [WIDE_W-1:0] add_q = a_q + op_q;
  wire signed [WIDE_W-1:0] sub_i = a_i - op_i;
  wire signed [WIDE_W-1:0] sub_q = a_q - op_q;

  reg signed  [WIDE_W-1:0] sum_i_reg;
  reg signed  [WIDE_W-1:0] sum_q_reg;
  reg signed  [WIDE_W-1:0] diff_i_reg;
  reg signed  [WIDE_W-1:0] diff_q_reg;
  reg                      drain_reg;
  reg                      scale_reg;

  // Add and subtract, or pass both operands while the line fills
  always @(posedge clk) begin
    drain_reg <= drain;
    scale_reg <= scale;
    if (drain) begin
      sum_i_reg  <= add_i;
      sum_q_reg  <= add_q;
      diff_i_reg <= sub_i;
      diff_q_reg <= sub_q;
    end else begin
      sum_i_reg  <= a_i;
      sum_q_reg  <= a_q;
      diff_i_reg <= b_i;
      diff_q_reg <= b_q;
    end
  end

  // Quantize the four components
  wire [DATA_W-1:0] sum_i_out;
  wire [DATA_W-1:0] sum_q_out;
  wire [DATA_W-1:0] diff_i_out;
  wire [DATA_W-1:0] diff_q_out;
  wire [       3:0] clipped;

  bw_xform_quantize #(
      .DATA_W (DATA_W),
      .FORWARD(FORWARD)
  ) u_sum_i (
      .value  ($unsigned(sum_i_reg)),
      .active (drain_reg),
      .scale  (scale_reg),
      .result (sum_i_out),
      .clipped(clipped[0])
  );

  bw_xform_quantize #(
      .DATA_W (DATA_W),
      .FORWARD(FORWARD)
  ) u_sum_q (
      .value  ($unsigned(sum_q_reg)),
      .active (drain_reg),
      .scale  (scale_reg),
      .result (sum_q_out),
      .clipped(clipped[1])
  );

  bw_xform_quantize #(
      .DATA_W (DATA_W),
      .FORWARD(FORWARD)
  ) u_diff_i (
      .value  ($unsigned(diff_i_reg)),
      .active (drain_reg),
      .scale  (scale_reg),
      .result (diff_i_out),
      .clipped(clipped[2])
  );

  bw_xform_quantize #(
      .DATA_W (DATA_W),
      .FORWARD(FORWARD)
  ) u_diff_q (
      .value  ($unsigned(diff_q_reg)),
      .active (drain_reg),
      .scale  (scale_reg),
      .result (diff_q_out),
      .clipped(clipped[3])
  );

  generate
    if (FORWARD != 0) begin : g_flag
      reg [LANE_W-1:0] sum_reg;
      reg [LANE_W-1:0] diff_reg;
      reg first_flag_reg;
      reg second_flag_reg;

      wire first_flag = first[LANE_W-1];
      wire second_flag = second[LANE_W-1];
      wire both_flags = first_flag_reg | second_flag_reg;
      wire sum_flag = drain_reg ? (both_flags | clipped[0] | clipped[1]) : first_flag_reg;
      wire diff_flag = drain_reg ? (both_flags | clipped[2] | clipped[3]) : second_flag_reg;

      // Carry the overflow bits through both paths
      always @(posedge clk) begin
        first_flag_reg  <= first_flag;
        second_flag_reg <= second_flag;
        sum_reg         <= {sum_flag, sum_q_out, sum_i_out};
        diff_reg        <= {diff_flag, diff_q_out, diff_i_out};
      end

      assign sum        = sum_reg;
      assign difference = diff_reg;
    end else begin : g_plain
      reg [LANE_W-1:0] sum_reg;
      reg [LANE_W-1:0] diff_reg;

      always @(posedge clk) begin
        sum_reg  <= {sum_q_out, sum_i_out};
        diff_reg <= {diff_q_out, diff_i_out};
      end

      assign sum        = sum_reg;
      assign difference = diff_reg;
    end
  endgenerate

endmodule
