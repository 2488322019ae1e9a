// Narrowband excision

`include "bw_defs.vh"

module bw_excise #(
    parameter LANES     = 16,
    parameter LOG2N_MAX = 12
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [              `BW_LOG2N_W-1:0] cfg_log2n,
    input  wire [`BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input  wire [    `BW_TABLE_DEPTH*LANES-1:0] table_mask,
    input  wire                                 s_valid,
    input  wire                                 s_sop,
    input  wire [                `BW_TAG_W-1:0] s_tag,
    input  wire [              `BW_INDEX_W-1:0] s_index,
    input  wire [                 LANES*32-1:0] s_data,
    output wire                                 m_valid,
    output wire                                 m_sop,
    output wire [                `BW_TAG_W-1:0] m_tag,
    output wire [              `BW_INDEX_W-1:0] m_index,
    output wire [                 LANES*32-1:0] m_data,
    output wire                                 tone_hint_valid,
    output wire [              `BW_INDEX_W-1:0] tone_hint_bin,
    output wire [                `BW_TAG_W-1:0] tone_hint_tag,
    output wire                                 stat_valid,
    output wire [                          4:0] stat_zeroed,
    output wire [              `BW_INDEX_W-1:0] stat_over
);

  localparam TAG_W = `BW_TAG_W;
  localparam IDX_W = `BW_INDEX_W;
  localparam CFG_W = `BW_CFG_W;
  localparam DATA_W = LANES * 32;
  localparam LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam SQUARE_W = 32;
  localparam TOTAL_W = SQUARE_W + LANE_BITS;
  localparam POWER_SHIFT = 8;
  localparam POWER_W = TOTAL_W - POWER_SHIFT;
  localparam WINDOW = 8;
  localparam SUM_W = POWER_W + 3;
  localparam RATIO_W = 16;
  localparam HALF_W = (POWER_W + 1) / 2;
  localparam QUARTER_W = (HALF_W + 1) / 2;
  localparam POWER_STAGE = 7;
  localparam MEAN_STAGE = POWER_STAGE + 11;
  localparam SETTINGS_STAGE = 15;
  localparam CAND_STAGE = MEAN_STAGE + 4;
  localparam LATENCY = CAND_STAGE + 1;
  localparam TREE_LANES = 16;
  localparam SIDE_W = 2 + TAG_W + IDX_W;
  localparam POS_W = LOG2N_MAX;

  localparam [POS_W-1:0] EDGE = WINDOW;

  reg [SIDE_W-1:0] side_reg[0:LATENCY-1];
  reg [DATA_W-1:0] data_reg[0:CAND_STAGE-1];

  // Table entries by tag
  wire [LANES-1:0] entry_mask[0:`BW_TABLE_DEPTH-1];
  wire [CFG_W-1:0] entry_cfg[0:`BW_TABLE_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < `BW_TABLE_DEPTH; entry = entry + 1) begin : g_entry
      assign entry_mask[entry] = table_mask[entry*LANES+:LANES];
      assign entry_cfg[entry]  = table_cfg[entry*CFG_W+:CFG_W];
    end
  endgenerate

  // Frame position
  reg              in_frame_reg;
  reg  [POS_W-1:0] position_reg;
  reg  [LANES-1:0] mask_reg;

  wire [POS_W-1:0] last_position = ({{(POS_W - 1) {1'b0}}, 1'b1} << cfg_log2n) - 1'b1;
  wire [POS_W-1:0] position = s_sop ? {POS_W{1'b0}} : position_reg + 1'b1;
  wire             in_frame = s_valid && (s_sop || in_frame_reg);
  wire             bin_final = in_frame && position == last_position;
  wire             near_start = position < EDGE;
  wire             near_end = position > last_position - EDGE;
  wire [LANES-1:0] mask_now = (s_valid && s_sop) ? entry_mask[s_tag] : mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
      position_reg <= {POS_W{1'b0}};
      mask_reg     <= {LANES{1'b0}};
    end else begin
      in_frame_reg <= in_frame && !bin_final;
      position_reg <= position;
      mask_reg     <= mask_now;
    end
  end

  // Square every lane over two clocks, then zero the masked lanes
  wire [SQUARE_W-1:0] lane_square_i[0:TREE_LANES-1];
  wire [SQUARE_W-1:0] lane_square_q[0:TREE_LANES-1];
  reg  [LANES-1:0] counted_reg;
  reg  [LANES-1:0] counted2_reg;

  always @(posedge clk) begin
    counted_reg  <= s_valid ? ~mask_now : {LANES{1'b0}};
    counted2_reg <= counted_reg;
  end

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < TREE_LANES; lane_index = lane_index + 1) begin : g_square
      if (lane_index < LANES) begin : g_present
        wire [SQUARE_W-1:0] square_i;
        wire [SQUARE_W-1:0] square_q;

        bw_square #(
            .WIDTH(16)
        ) u_square_i (
            .clk   (clk),
            .value (s_data[lane_index*32+:16]),
            .square(square_i)
        );

        bw_square #(
            .WIDTH(16)
        ) u_square_q (
            .clk   (clk),
            .value (s_data[lane_index*32+16+:16]),
            .square(square_q)
        );

        assign lane_square_i[lane_index] = counted2_reg[lane_index] ? square_i : {SQUARE_W{1'b0}};
        assign lane_square_q[lane_index] = counted2_reg[lane_index] ? square_q : {SQUARE_W{1'b0}};
      end else begin : g_absent
        assign lane_square_i[lane_index] = {SQUARE_W{1'b0}};
        assign lane_square_q[lane_index] = {SQUARE_W{1'b0}};
      end
    end
  endgenerate

  // Sum over the lanes in two narrow trees, one for the lower 16 bits of each
  // square and one for the upper bits, and join them at the end. Every add
  // stays below 22 bits, because a wide ripple add does not fit the clock.
  localparam PART_W = 16;
  localparam EIGHT_W = PART_W + 4;
  localparam TOTAL_PART_W = PART_W + 5;

  reg [PART_W:0] lane_low_reg[0:TREE_LANES-1];
  reg [PART_W:0] lane_high_reg[0:TREE_LANES-1];
  reg [PART_W+1:0] pair_low_reg[0:TREE_LANES/2-1];
  reg [PART_W+1:0] pair_high_reg[0:TREE_LANES/2-1];
  reg [EIGHT_W-1:0] eight_low_reg[0:1];
  reg [EIGHT_W-1:0] eight_high_reg[0:1];
  reg [TOTAL_PART_W-1:0] total_low_reg;
  reg [TOTAL_PART_W-1:0] total_high_reg;
  reg [POWER_W-1:0] power_reg;
  integer lane;

  wire [TOTAL_PART_W:0] total_upper = {1'b0, total_high_reg} +
      {{(PART_W + 1) {1'b0}}, total_low_reg[TOTAL_PART_W-1:PART_W]};
  wire [TOTAL_PART_W+PART_W:0] total_power = {total_upper, total_low_reg[PART_W-1:0]};

  always @(posedge clk) begin
    for (lane = 0; lane < TREE_LANES; lane = lane + 1) begin
      lane_low_reg[lane]  <= {1'b0, lane_square_i[lane][PART_W-1:0]} +
                             {1'b0, lane_square_q[lane][PART_W-1:0]};
      lane_high_reg[lane] <= {1'b0, lane_square_i[lane][SQUARE_W-1:PART_W]} +
                             {1'b0, lane_square_q[lane][SQUARE_W-1:PART_W]};
    end
    for (lane = 0; lane < TREE_LANES / 2; lane = lane + 1) begin
      pair_low_reg[lane]  <= {1'b0, lane_low_reg[2*lane]} + {1'b0, lane_low_reg[2*lane+1]};
      pair_high_reg[lane] <= {1'b0, lane_high_reg[2*lane]} + {1'b0, lane_high_reg[2*lane+1]};
    end
    for (lane = 0; lane < 2; lane = lane + 1) begin
      eight_low_reg[lane] <= {2'b00, pair_low_reg[4*lane]} + {2'b00, pair_low_reg[4*lane+1]} +
                             {2'b00, pair_low_reg[4*lane+2]} + {2'b00, pair_low_reg[4*lane+3]};
      eight_high_reg[lane] <= {2'b00, pair_high_reg[4*lane]} + {2'b00, pair_high_reg[4*lane+1]} +
                              {2'b00, pair_high_reg[4*lane+2]} + {2'b00, pair_high_reg[4*lane+3]};
    end
    total_low_reg  <= {1'b0, eight_low_reg[0]} + {1'b0, eight_low_reg[1]};
    total_high_reg <= {1'b0, eight_high_reg[0]} + {1'b0, eight_high_reg[1]};
    power_reg <= total_power[TOTAL_W-1:POWER_SHIFT];
  end

  // Look-ahead window of powers
  reg [POWER_W-1:0] window_reg[1:WINDOW-1];
  reg [POWER_W:0] pair_reg[0:3];
  reg [POWER_W+1:0] quad_reg[0:1];
  reg [SUM_W-1:0] ahead_reg;
  reg [SUM_W-1:0] behind_reg[0:WINDOW];
  integer stage;

  always @(posedge clk) begin
    window_reg[1] <= power_reg;
    for (stage = 2; stage < WINDOW; stage = stage + 1) begin
      window_reg[stage] <= window_reg[stage-1];
    end
    pair_reg[0] <= {1'b0, power_reg} + {1'b0, window_reg[1]};
    pair_reg[1] <= {1'b0, window_reg[2]} + {1'b0, window_reg[3]};
    pair_reg[2] <= {1'b0, window_reg[4]} + {1'b0, window_reg[5]};
    pair_reg[3] <= {1'b0, window_reg[6]} + {1'b0, window_reg[7]};
    quad_reg[0] <= {1'b0, pair_reg[0]} + {1'b0, pair_reg[1]};
    quad_reg[1] <= {1'b0, pair_reg[2]} + {1'b0, pair_reg[3]};
    ahead_reg <= {1'b0, quad_reg[0]} + {1'b0, quad_reg[1]};
    behind_reg[0] <= ahead_reg;
    for (stage = 1; stage <= WINDOW; stage = stage + 1) begin
      behind_reg[stage] <= behind_reg[stage-1];
    end
  end

  // Carry the bin to the decision
  reg [POWER_W-1:0] own_power_reg[POWER_STAGE+1:CAND_STAGE];
  reg [IDX_W-1:0] index_reg[1:CAND_STAGE];
  reg [CAND_STAGE:1] near_start_reg;
  reg [CAND_STAGE:1] near_end_reg;
  reg [CAND_STAGE:1] final_reg;
  reg [CAND_STAGE:1] frame_reg;

  always @(posedge clk) begin
    own_power_reg[POWER_STAGE+1] <= power_reg;
    for (stage = POWER_STAGE + 2; stage <= CAND_STAGE; stage = stage + 1) begin
      own_power_reg[stage] <= own_power_reg[stage-1];
    end
    index_reg[1] <= s_index;
    for (stage = 2; stage <= CAND_STAGE; stage = stage + 1) begin
      index_reg[stage] <= index_reg[stage-1];
    end
    near_start_reg <= {near_start_reg[CAND_STAGE-1:1], near_start};
    near_end_reg   <= {near_end_reg[CAND_STAGE-1:1], near_end};
  end

  always @(posedge clk) begin
    if (rst) begin
      final_reg <= {CAND_STAGE{1'b0}};
      frame_reg <= {CAND_STAGE{1'b0}};
    end else begin
      final_reg <= {final_reg[CAND_STAGE-1:1], bin_final};
      frame_reg <= {frame_reg[CAND_STAGE-1:1], in_frame};
    end
  end

  // Mean of the neighbours
  reg [POWER_W-1:0] mean_reg;

  wire [SUM_W:0] both_sides = {1'b0, ahead_reg} + {1'b0, behind_reg[WINDOW]};
  wire [SUM_W:0] mean_both = both_sides >> 4;
  wire [SUM_W-1:0] mean_ahead = ahead_reg >> 3;
  wire [SUM_W-1:0] mean_behind = behind_reg[WINDOW] >> 3;

  always @(posedge clk) begin
    if (near_start_reg[MEAN_STAGE]) begin
      mean_reg <= mean_ahead[POWER_W-1:0];
    end else if (near_end_reg[MEAN_STAGE]) begin
      mean_reg <= mean_behind[POWER_W-1:0];
    end else begin
      mean_reg <= mean_both[POWER_W-1:0];
    end
  end

  // Read the period settings 15 clocks after the bin arrives, and carry them
  // one stage per clock to the mean, where the sop latches them. Frames as
  // short as one bin can follow each other, so every stage holds its own copy.
  reg [RATIO_W:0] settings_reg[SETTINGS_STAGE+1:MEAN_STAGE];
  reg [RATIO_W-1:0] ratio_reg;
  reg enable_reg;

  wire [TAG_W-1:0] settings_tag = side_reg[SETTINGS_STAGE-1][IDX_W+TAG_W-1:IDX_W];
  wire [CFG_W-1:0] settings_cfg = entry_cfg[settings_tag];
  wire [SIDE_W-1:0] side_at_mean;
  wire mean_sop = side_at_mean[SIDE_W-2];

  always @(posedge clk) begin
    settings_reg[SETTINGS_STAGE+1] <= {settings_cfg[`BW_CFG_EXCISE_EN],
                                       settings_cfg[`BW_CFG_EXCISE_RATIO]};
    for (stage = SETTINGS_STAGE + 2; stage <= MEAN_STAGE; stage = stage + 1) begin
      settings_reg[stage] <= settings_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ratio_reg  <= {RATIO_W{1'b0}};
      enable_reg <= 1'b0;
    end else if (mean_sop) begin
      ratio_reg  <= settings_reg[MEAN_STAGE][RATIO_W-1:0];
      enable_reg <= settings_reg[MEAN_STAGE][RATIO_W];
    end
  end

  // Multiply the mean by the ratio, first in quarters of the mean
  reg [RATIO_W+QUARTER_W-1:0] partial_reg[0:3];
  reg [RATIO_W+HALF_W-1:0] product_high_reg;
  reg [RATIO_W+HALF_W-1:0] product_low_reg;
  reg enable_partial_reg;
  reg enable_bin_reg;

  wire [2*QUARTER_W:0] mean_high = {
    {(2 * QUARTER_W + 1 - POWER_W + HALF_W) {1'b0}}, mean_reg[POWER_W-1:HALF_W]
  };
  wire [2*QUARTER_W:0] mean_low = {{(2 * QUARTER_W + 1 - HALF_W) {1'b0}}, mean_reg[HALF_W-1:0]};

  always @(posedge clk) begin
    partial_reg[0] <= ratio_reg * {{(RATIO_W - QUARTER_W) {1'b0}}, mean_low[QUARTER_W-1:0]};
    partial_reg[1] <= ratio_reg * {{(RATIO_W - QUARTER_W) {1'b0}}, mean_low[2*QUARTER_W-1:QUARTER_W]};
    partial_reg[2] <= ratio_reg * {{(RATIO_W - QUARTER_W) {1'b0}}, mean_high[QUARTER_W-1:0]};
    partial_reg[3] <= ratio_reg * {{(RATIO_W - QUARTER_W) {1'b0}}, mean_high[2*QUARTER_W-1:QUARTER_W]};
    enable_partial_reg <= enable_reg;
  end

  // Add the quarters of each half
  wire [RATIO_W+2*QUARTER_W-1:0] product_high = ({{QUARTER_W{1'b0}}, partial_reg[3]} << QUARTER_W) +
      {{QUARTER_W{1'b0}}, partial_reg[2]};
  wire [RATIO_W+2*QUARTER_W-1:0] product_low = ({{QUARTER_W{1'b0}}, partial_reg[1]} << QUARTER_W) +
      {{QUARTER_W{1'b0}}, partial_reg[0]};

  always @(posedge clk) begin
    product_high_reg <= product_high[RATIO_W+HALF_W-1:0];
    product_low_reg  <= product_low[RATIO_W+HALF_W-1:0];
    enable_bin_reg   <= enable_partial_reg;
  end

  // Compare with the bin power
  reg candidate_reg;

  localparam CMP_W = RATIO_W + POWER_W + 2;

  wire [CMP_W-1:0] scaled_power = {
    {(CMP_W - POWER_W - 8) {1'b0}}, own_power_reg[CAND_STAGE-1], 8'd0
  };
  wire [CMP_W-1:0] threshold = ({{(CMP_W - RATIO_W - HALF_W) {1'b0}}, product_high_reg} << HALF_W) +
      {{(CMP_W - RATIO_W - HALF_W) {1'b0}}, product_low_reg};

  always @(posedge clk) begin
    if (rst) begin
      candidate_reg <= 1'b0;
    end else begin
      candidate_reg <= enable_bin_reg && scaled_power > threshold;
    end
  end

  // Budget and prior list
  wire zero_bin;

  bw_excise_budget #(
      .POWER_W(POWER_W)
  ) u_budget (
      .clk            (clk),
      .rst            (rst),
      .bin_valid      (frame_reg[CAND_STAGE]),
      .bin_sop        (side_reg[CAND_STAGE-1][SIDE_W-2]),
      .bin_final      (final_reg[CAND_STAGE]),
      .bin_candidate  (candidate_reg),
      .bin_power      (own_power_reg[CAND_STAGE]),
      .bin_index      (index_reg[CAND_STAGE]),
      .zero           (zero_bin),
      .stat_valid     (stat_valid),
      .stat_zeroed    (stat_zeroed),
      .stat_over      (stat_over),
      .tone_hint_valid(tone_hint_valid),
      .tone_hint_bin  (tone_hint_bin)
  );

  // Keep the tag of the frame whose last bin is at the decision
  reg [TAG_W-1:0] hint_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      hint_tag_reg <= {TAG_W{1'b0}};
    end else if (final_reg[CAND_STAGE]) begin
      hint_tag_reg <= side_reg[CAND_STAGE-1][IDX_W+TAG_W-1:IDX_W];
    end
  end

  assign tone_hint_tag = hint_tag_reg;

  // Delay the sideband and the data to the decision. The data delay is 22
  // clocks of every lane, 11,264 bits in the shipped build, and stays in flops
  // because a RAM would have to read and write on every clock.
  reg [DATA_W-1:0] out_reg;

  assign side_at_mean = side_reg[MEAN_STAGE-1];

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        side_reg[stage] <= {SIDE_W{1'b0}};
      end
    end else begin
      side_reg[0] <= {s_valid, s_valid && s_sop, s_tag, s_index};
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        side_reg[stage] <= side_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    data_reg[0] <= s_data;
    for (stage = 1; stage < CAND_STAGE; stage = stage + 1) begin
      data_reg[stage] <= data_reg[stage-1];
    end
  end

  // Zero the bin on every lane
  always @(posedge clk) begin
    if (rst || zero_bin || !side_reg[CAND_STAGE-1][SIDE_W-1]) begin
      out_reg <= {DATA_W{1'b0}};
    end else begin
      out_reg <= data_reg[CAND_STAGE-1];
    end
  end

  assign m_valid = side_reg[LATENCY-1][SIDE_W-1];
  assign m_sop   = side_reg[LATENCY-1][SIDE_W-2];
  assign m_tag   = side_reg[LATENCY-1][IDX_W+TAG_W-1:IDX_W];
  assign m_index = side_reg[LATENCY-1][IDX_W-1:0];
  assign m_data  = out_reg;

endmodule
