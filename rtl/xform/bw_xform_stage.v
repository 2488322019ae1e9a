// Single-path delay-feedback stage

module bw_xform_stage #(
    parameter LANES   = 16,
    parameter DATA_W  = 16,
    parameter FORWARD = 1,
    parameter SPAN    = 1024,
    parameter POS_W   = 12,
    parameter TAG_W   = 3,
    parameter TAGS    = 8
) (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                s_valid,
    input  wire                                s_sop,
    input  wire [                   TAG_W-1:0] s_tag,
    input  wire [LANES*(2*DATA_W+FORWARD)-1:0] s_data,
    input  wire [                    TAGS-1:0] scale_table,
    output wire                                m_valid,
    output wire                                m_sop,
    output wire [                   TAG_W-1:0] m_tag,
    output wire [LANES*(2*DATA_W+FORWARD)-1:0] m_data,
    output wire [                   POS_W-1:0] ahead_position
);

  localparam LANE_W = 2 * DATA_W + FORWARD;
  localparam DATA_BITS = LANES * LANE_W;
  localparam SPAN_LOG2 = $clog2(SPAN);
  localparam SECOND_KIND = (SPAN_LOG2 % 2 == 0);
  localparam BUTTERFLY_PIPE = 2;

  localparam [POS_W-1:0] ONE = {{(POS_W - 1) {1'b0}}, 1'b1};
  localparam [POS_W-1:0] SPAN_POS = SPAN[POS_W-1:0];
  localparam [POS_W-1:0] START_AHEAD = BUTTERFLY_PIPE[POS_W-1:0] - SPAN_POS;
  localparam [POS_W-1:0] STEP_AHEAD = START_AHEAD + ONE;

  // Count the frame position, restarted by the start marker
  reg  [POS_W-1:0] count_reg;
  reg              scale_reg;
  wire             start = s_valid && s_sop;
  wire [POS_W-1:0] position = start ? {POS_W{1'b0}} : count_reg + ONE;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {POS_W{1'b0}};
      scale_reg <= 1'b0;
    end else begin
      count_reg <= position;
      if (start) begin
        scale_reg <= scale_table[s_tag];
      end
    end
  end

  // Position of the output four clocks ahead, for the twiddle lookup. A restart
  // inside those four clocks only misplaces outputs of the frame it cuts, which
  // leave the delay line in the clocks after the restart.
  assign ahead_position = start ? START_AHEAD : count_reg + STEP_AHEAD;

  // Keep one copy of the butterfly controls per lane, a clock ahead. A copy
  // holds the bit of the position that follows the current one, and a start
  // clears it, so the wide drain and turn nets start at a register instead of
  // the counter's increment.
  wire [POS_W-1:0] step_position = position + ONE;
  reg  [LANES-1:0] drain_ahead_reg;
  wire [LANES-1:0] lane_drain = start ? {LANES{1'b0}} : drain_ahead_reg;
  wire [LANES-1:0] lane_turn;

  always @(posedge clk) begin
    if (rst) begin
      drain_ahead_reg <= {LANES{ONE[SPAN_LOG2]}};
    end else begin
      drain_ahead_reg <= {LANES{step_position[SPAN_LOG2]}};
    end
  end

  generate
    if (FORWARD != 0 && SECOND_KIND && SPAN_LOG2 + 1 < POS_W) begin : g_turn_forward
      reg [LANES-1:0] turn_ahead_reg;

      always @(posedge clk) begin
        if (rst) begin
          turn_ahead_reg <= {LANES{ONE[SPAN_LOG2+1]}};
        end else begin
          turn_ahead_reg <= {LANES{step_position[SPAN_LOG2+1]}};
        end
      end

      assign lane_turn = start ? {LANES{1'b0}} : turn_ahead_reg;
    end else if (FORWARD == 0 && !SECOND_KIND) begin : g_turn_inverse
      reg [LANES-1:0] turn_ahead_reg;

      always @(posedge clk) begin
        if (rst) begin
          turn_ahead_reg <= {LANES{ONE[SPAN_LOG2-1]}};
        end else begin
          turn_ahead_reg <= {LANES{step_position[SPAN_LOG2-1]}};
        end
      end

      assign lane_turn = start ? {LANES{1'b0}} : turn_ahead_reg;
    end else begin : g_no_turn
      assign lane_turn = {LANES{1'b0}};
    end
  endgenerate

  genvar lane;
  generate
    if (SPAN == 1) begin : g_pair
      reg  [DATA_BITS-1:0] first_reg;
      reg  [DATA_BITS-1:0] diff_hold_reg;
      reg  [          1:0] drain_reg;
      reg  [          2:0] valid_reg;
      reg  [          2:0] sop_reg;
      reg  [    TAG_W-1:0] tag_reg       [0:2];
      wire [DATA_BITS-1:0] sum_lanes;
      wire [DATA_BITS-1:0] diff_lanes;

      // Pair each sample with the one before it
      always @(posedge clk) begin
        first_reg     <= s_data;
        diff_hold_reg <= diff_lanes;
        tag_reg[0]    <= s_tag;
        tag_reg[1]    <= tag_reg[0];
        tag_reg[2]    <= tag_reg[1];
      end

      always @(posedge clk) begin
        if (rst) begin
          drain_reg <= 2'b00;
          valid_reg <= 3'b000;
          sop_reg   <= 3'b000;
        end else begin
          drain_reg <= {drain_reg[0], lane_drain[0]};
          valid_reg <= {valid_reg[1:0], s_valid};
          sop_reg   <= {sop_reg[1:0], s_sop};
        end
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        bw_xform_butterfly #(
            .DATA_W (DATA_W),
            .FORWARD(FORWARD)
        ) u_butterfly (
            .clk       (clk),
            .drain     (lane_drain[lane]),
            .turn      (lane_turn[lane]),
            .scale     (scale_reg),
            .first     (first_reg[lane*LANE_W+:LANE_W]),
            .second    (s_data[lane*LANE_W+:LANE_W]),
            .sum       (sum_lanes[lane*LANE_W+:LANE_W]),
            .difference(diff_lanes[lane*LANE_W+:LANE_W])
        );
      end

      // Sum in the clock after the pair, difference one clock later
      assign m_data  = drain_reg[1] ? sum_lanes : diff_hold_reg;
      assign m_valid = valid_reg[2];
      assign m_sop   = sop_reg[2];
      assign m_tag   = tag_reg[2];
    end else begin : g_feedback
      reg  [          1:0] in_valid_reg;
      reg  [          1:0] in_sop_reg;
      reg  [    TAG_W-1:0] in_tag_reg    [0:1];
      reg  [          1:0] out_valid_reg;
      reg  [          1:0] out_sop_reg;
      reg  [    TAG_W-1:0] out_tag_reg   [0:1];
      wire [DATA_BITS-1:0] sum_lanes;
      wire [DATA_BITS-1:0] diff_lanes;
      wire [DATA_BITS-1:0] line_data;
      wire [    TAG_W-1:0] line_tag;
      wire                 line_valid;
      wire                 line_sop;

      // The loop through the butterfly and the line is exactly SPAN clocks
      bw_xform_delay #(
          .DELAY (SPAN - BUTTERFLY_PIPE),
          .CTRL_W(2),
          .DATA_W(TAG_W + DATA_BITS)
      ) u_line (
          .clk     (clk),
          .rst     (rst),
          .in_ctrl ({in_valid_reg[1], in_sop_reg[1]}),
          .in_data ({in_tag_reg[1], diff_lanes}),
          .out_ctrl({line_valid, line_sop}),
          .out_data({line_tag, line_data})
      );

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        bw_xform_butterfly #(
            .DATA_W (DATA_W),
            .FORWARD(FORWARD)
        ) u_butterfly (
            .clk       (clk),
            .drain     (lane_drain[lane]),
            .turn      (lane_turn[lane]),
            .scale     (scale_reg),
            .first     (line_data[lane*LANE_W+:LANE_W]),
            .second    (s_data[lane*LANE_W+:LANE_W]),
            .sum       (sum_lanes[lane*LANE_W+:LANE_W]),
            .difference(diff_lanes[lane*LANE_W+:LANE_W])
        );
      end

      // Send the sideband into the line beside the new sample, out beside the old one
      always @(posedge clk) begin
        if (rst) begin
          in_valid_reg  <= 2'b00;
          in_sop_reg    <= 2'b00;
          out_valid_reg <= 2'b00;
          out_sop_reg   <= 2'b00;
        end else begin
          in_valid_reg  <= {in_valid_reg[0], s_valid};
          in_sop_reg    <= {in_sop_reg[0], s_sop};
          out_valid_reg <= {out_valid_reg[0], line_valid};
          out_sop_reg   <= {out_sop_reg[0], line_sop};
        end
      end

      always @(posedge clk) begin
        in_tag_reg[0]  <= s_tag;
        in_tag_reg[1]  <= in_tag_reg[0];
        out_tag_reg[0] <= line_tag;
        out_tag_reg[1] <= out_tag_reg[0];
      end

      assign m_data  = sum_lanes;
      assign m_valid = out_valid_reg[1];
      assign m_sop   = out_sop_reg[1];
      assign m_tag   = out_tag_reg[1];
    end
  endgenerate

endmodule
