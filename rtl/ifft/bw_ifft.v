// Inverse transforms and delay window

`include "bw_defs.vh"

module bw_ifft #(
    parameter SLOTS     = 16,
    parameter LOG2N_MAX = 12
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [              `BW_LOG2N_W-1:0] cfg_log2n,
    input  wire [`BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input  wire                                 s_valid,
    input  wire                                 s_sop,
    input  wire [                `BW_TAG_W-1:0] s_tag,
    input  wire [              `BW_INDEX_W-1:0] s_index,
    input  wire [         SLOTS*`BW_CPLX_W-1:0] s_data,
    output reg                                  m_valid,
    output reg                                  m_sop,
    output reg  [                `BW_TAG_W-1:0] m_tag,
    output reg  [          `BW_WIN_INDEX_W-1:0] m_index,
    output reg  [         SLOTS*`BW_CPLX_W-1:0] m_data,
    output reg                                  done_valid,
    output reg  [                `BW_TAG_W-1:0] done_tag,
    output reg                                  done_complete,
    output reg                                  event_saturation
);

  localparam TAG_W = `BW_TAG_W;
  localparam TAGS = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam CPLX_W = `BW_CPLX_W;
  localparam WIN_BINS = `BW_WIN_BINS;
  localparam WIN_INDEX_W = `BW_WIN_INDEX_W;
  localparam LOG2N_MIN = 10;
  localparam STAGES = LOG2N_MAX;
  localparam POS_W = LOG2N_MAX;
  localparam TWIDDLE_COPIES = (SLOTS + 3) / 4;
  localparam SKIP_W = 4;
  localparam MAX_SKIP = LOG2N_MAX - LOG2N_MIN;
  localparam GUARD_W = 3;
  localparam DATA_W = SAMPLE_W + 1 + GUARD_W;
  localparam LANE_W = 2 * DATA_W;
  localparam DATA_BITS = SLOTS * LANE_W;
  localparam START_W = 12;
  localparam COMPARE_W = START_W + 1;

  localparam [SKIP_W-1:0] LOG2N_TOP = LOG2N_MAX[SKIP_W-1:0];
  localparam [SKIP_W-1:0] LOG2N_BOTTOM = LOG2N_MIN[SKIP_W-1:0];
  localparam [SKIP_W-1:0] SKIP_TOP = MAX_SKIP[SKIP_W-1:0];
  localparam [COMPARE_W-1:0] WIN_LAST = WIN_BINS - 1;
  localparam [DATA_W:0] ROUND_HALF = 1 << (GUARD_W - 1);

  // Find the trailing stages that the size bypasses
  reg [SKIP_W-1:0] skip_next;

  always @* begin
    if (cfg_log2n >= LOG2N_TOP) begin
      skip_next = {SKIP_W{1'b0}};
    end else if (cfg_log2n <= LOG2N_BOTTOM) begin
      skip_next = SKIP_TOP;
    end else begin
      skip_next = LOG2N_TOP - cfg_log2n;
    end
  end

  // Load each copy of the size decisions from the next size, so that every
  // copy changes in the clock after cfg_log2n does. The stages and the window
  // keep their own copies, one per slot where a decision selects slot data,
  // to keep the fan-out of one shared register off the datapath.
  wire    [    POS_W-1:0] mask_next = {POS_W{1'b1}} >> skip_next;

  // Register the input, with guard bits below each component
  reg                     in_valid_reg;
  reg                     in_sop_reg;
  reg     [    TAG_W-1:0] in_tag_reg;
  reg     [DATA_BITS-1:0] in_data_reg;

  integer                 slot_index;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
      in_sop_reg   <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
      in_sop_reg   <= s_valid && s_sop;
    end
  end

  always @(posedge clk) begin
    in_tag_reg <= s_tag;
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      in_data_reg[slot_index*LANE_W+:LANE_W] <= {
        s_data[slot_index*CPLX_W+CPLX_W-1],
        s_data[slot_index*CPLX_W+SAMPLE_W+:SAMPLE_W],
        {GUARD_W{1'b0}},
        s_data[slot_index*CPLX_W+SAMPLE_W-1],
        s_data[slot_index*CPLX_W+:SAMPLE_W],
        {GUARD_W{1'b0}}
      };
    end
  end

  // Chain the stages, with the twiddle of a BF2II stage ahead of it
  wire [STAGES-1:0] out_valid;
  wire [STAGES-1:0] out_sop;
  wire [TAG_W-1:0] out_tag[0:STAGES-1];
  wire [DATA_BITS-1:0] out_data[0:STAGES-1];
  wire [STAGES-2:0] post_valid;
  wire [STAGES-2:0] post_sop;
  wire [TAG_W-1:0] post_tag[0:STAGES-2];
  wire [DATA_BITS-1:0] post_data[0:STAGES-2];

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam SPAN = 1 << stage;
      localparam NEXT_SPAN = 2 << stage;
      localparam NEXT_TWIDDLE = (stage + 1 < STAGES) && ((stage + 1) % 2 == 0) && (NEXT_SPAN >= 4);

      wire                 stage_valid;
      wire                 stage_sop;
      wire [    TAG_W-1:0] stage_tag;
      wire [DATA_BITS-1:0] stage_data;
      wire [    POS_W-1:0] ahead_position;

      if (stage == 0) begin : g_head
        assign stage_valid = in_valid_reg;
        assign stage_sop   = in_sop_reg;
        assign stage_tag   = in_tag_reg;
        assign stage_data  = in_data_reg;
      end else if (stage >= STAGES - MAX_SKIP) begin : g_tail
        // A skipped stage sees no valid, so its line holds no frame when the size grows
        localparam LATER_COUNT = STAGES - 1 - stage;
        localparam [SKIP_W-1:0] LATER = LATER_COUNT[SKIP_W-1:0];

        reg skipped_reg;

        always @(posedge clk) begin
          if (rst) begin
            skipped_reg <= 1'b0;
          end else begin
            skipped_reg <= (skip_next > LATER);
          end
        end

        assign stage_valid = post_valid[stage-1] && !skipped_reg;
        assign stage_sop   = post_sop[stage-1] && !skipped_reg;
        assign stage_tag   = post_tag[stage-1];
        assign stage_data  = post_data[stage-1];
      end else begin : g_chain
        assign stage_valid = post_valid[stage-1];
        assign stage_sop   = post_sop[stage-1];
        assign stage_tag   = post_tag[stage-1];
        assign stage_data  = post_data[stage-1];
      end

      bw_xform_stage #(
          .LANES  (SLOTS),
          .DATA_W (DATA_W),
          .FORWARD(0),
          .SPAN   (SPAN),
          .POS_W  (POS_W),
          .TAG_W  (TAG_W),
          .TAGS   (TAGS)
      ) u_stage (
          .clk           (clk),
          .rst           (rst),
          .s_valid       (stage_valid),
          .s_sop         (stage_sop),
          .s_tag         (stage_tag),
          .s_data        (stage_data),
          .scale_table   ({TAGS{1'b1}}),
          .m_valid       (out_valid[stage]),
          .m_sop         (out_sop[stage]),
          .m_tag         (out_tag[stage]),
          .m_data        (out_data[stage]),
          .ahead_position(ahead_position)
      );

      if (NEXT_TWIDDLE) begin : g_twiddle
        wire [16*TWIDDLE_COPIES-1:0] cosine;
        wire [16*TWIDDLE_COPIES-1:0] sine;
        reg  [            POS_W-1:0] mask_reg;

        always @(posedge clk) begin
          if (rst) begin
            mask_reg <= {POS_W{1'b1}};
          end else begin
            mask_reg <= mask_next;
          end
        end

        bw_xform_twiddle #(
            .SPAN  (NEXT_SPAN),
            .POS_W (POS_W),
            .COPIES(TWIDDLE_COPIES)
        ) u_twiddle (
            .clk     (clk),
            .position(ahead_position & mask_reg),
            .cosine  (cosine),
            .sine    (sine)
        );

        bw_xform_rotate #(
            .LANES  (SLOTS),
            .DATA_W (DATA_W),
            .FORWARD(0),
            .TAG_W  (TAG_W),
            .COPIES (TWIDDLE_COPIES)
        ) u_rotate (
            .clk    (clk),
            .rst    (rst),
            .s_valid(out_valid[stage]),
            .s_sop  (out_sop[stage]),
            .s_tag  (out_tag[stage]),
            .s_data (out_data[stage]),
            .cosine (cosine),
            .sine   (sine),
            .m_valid(post_valid[stage]),
            .m_sop  (post_sop[stage]),
            .m_tag  (post_tag[stage]),
            .m_data (post_data[stage])
        );
      end else if (stage < STAGES - 1) begin : g_direct
        assign post_valid[stage] = out_valid[stage];
        assign post_sop[stage]   = out_sop[stage];
        assign post_tag[stage]   = out_tag[stage];
        assign post_data[stage]  = out_data[stage];
      end
    end
  endgenerate

  // Take the last active stage, ahead of any twiddle. Bit k of a pick is set
  // when the size skips k stages, and the sideband and every slot have their
  // own pick.
  localparam PICK_W = MAX_SKIP + 1;
  localparam [PICK_W-1:0] PICK_NONE = 1;

  reg     [      PICK_W-1:0] pick_next;
  reg     [      PICK_W-1:0] pick_reg;
  reg     [SLOTS*PICK_W-1:0] pick_slot_reg;
  reg     [       POS_W-1:0] frame_mask_reg;

  integer                    skip_index;

  always @* begin
    for (skip_index = 0; skip_index <= MAX_SKIP; skip_index = skip_index + 1) begin
      pick_next[skip_index] = (skip_next == skip_index[SKIP_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pick_reg       <= PICK_NONE;
      frame_mask_reg <= {POS_W{1'b1}};
      pick_slot_reg  <= {SLOTS{PICK_NONE}};
    end else begin
      pick_reg       <= pick_next;
      frame_mask_reg <= mask_next;
      pick_slot_reg  <= {SLOTS{pick_next}};
    end
  end

  reg                 last_valid;
  reg                 last_sop;
  reg [    TAG_W-1:0] last_tag;
  reg [DATA_BITS-1:0] last_data;

  always @* begin
    last_valid = 1'b0;
    last_sop   = 1'b0;
    last_tag   = {TAG_W{1'b0}};
    for (skip_index = 0; skip_index <= MAX_SKIP; skip_index = skip_index + 1) begin
      if (pick_reg[skip_index]) begin
        last_valid = out_valid[STAGES-1-skip_index];
        last_sop   = out_sop[STAGES-1-skip_index];
        last_tag   = out_tag[STAGES-1-skip_index];
      end
    end
  end

  always @* begin
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      last_data[slot_index*LANE_W+:LANE_W] = {LANE_W{1'b0}};
      for (skip_index = 0; skip_index <= MAX_SKIP; skip_index = skip_index + 1) begin
        if (pick_slot_reg[slot_index*PICK_W+skip_index]) begin
          last_data[slot_index*LANE_W+:LANE_W] = out_data[STAGES-1-skip_index][slot_index*LANE_W+:LANE_W];
        end
      end
    end
  end

  // Read the window start of every tag
  reg [START_W-1:0] table_start[0:TAGS-1];
  reg [CFG_W-1:0] entry_cfg;

  integer tag_index;

  always @* begin
    for (tag_index = 0; tag_index < TAGS; tag_index = tag_index + 1) begin
      entry_cfg              = table_cfg[tag_index*CFG_W+:CFG_W];
      table_start[tag_index] = entry_cfg[`BW_CFG_WIN_START];
    end
  end

  // Follow the frame position and window at the window stage
  reg  [    POS_W-1:0] count_reg;
  reg  [  START_W-1:0] start_reg;
  reg  [    TAG_W-1:0] frame_tag_reg;
  reg                  open_reg;
  reg                  pending_reg;
  reg                  window_last_reg;
  reg                  frame_last_reg;

  wire                 start = last_valid && last_sop;
  wire [    POS_W-1:0] position = start ? {POS_W{1'b0}} : count_reg + 1'b1;
  wire [  START_W-1:0] window_start = start ? table_start[last_tag] : start_reg;
  wire                 in_frame = start || (open_reg && last_valid);
  wire [COMPARE_W-1:0] position_wide = {{(COMPARE_W - POS_W) {1'b0}}, position};
  wire [COMPARE_W-1:0] start_wide = {1'b0, window_start};
  wire [COMPARE_W-1:0] offset = position_wide - start_wide;
  wire                 in_window = in_frame && !offset[COMPARE_W-1] && (offset <= WIN_LAST);
  wire                 window_last = in_window && (offset == WIN_LAST);
  wire                 frame_last = in_frame && (position == frame_mask_reg);

  // The previous clock ended the window or the frame
  wire                 cut = open_reg && (!last_valid || last_sop);
  wire                 done_now = pending_reg && (window_last_reg || frame_last_reg || cut);

  always @(posedge clk) begin
    if (rst) begin
      count_reg       <= {POS_W{1'b0}};
      start_reg       <= {START_W{1'b0}};
      frame_tag_reg   <= {TAG_W{1'b0}};
      open_reg        <= 1'b0;
      pending_reg     <= 1'b0;
      window_last_reg <= 1'b0;
      frame_last_reg  <= 1'b0;
    end else begin
      count_reg       <= position;
      open_reg        <= in_frame && !frame_last;
      window_last_reg <= window_last;
      frame_last_reg  <= frame_last;
      if (start) begin
        start_reg     <= window_start;
        frame_tag_reg <= last_tag;
        pending_reg   <= 1'b1;
      end else if (done_now) begin
        pending_reg <= 1'b0;
      end
    end
  end

  // Round once and saturate at the window
  wire [DATA_BITS-1:0] window_data = last_data;
  wire [2*SLOTS-1:0] clipped;
  wire [SLOTS*CPLX_W-1:0] rounded;

  genvar component;
  generate
    for (component = 0; component < 2 * SLOTS; component = component + 1) begin : g_round
      wire [DATA_W-1:0] value = window_data[component*DATA_W+:DATA_W];
      wire [  DATA_W:0] sum = {value[DATA_W-1], value} + ROUND_HALF;

      bw_xform_saturate #(
          .IN_W (DATA_W + 1 - GUARD_W),
          .OUT_W(SAMPLE_W)
      ) u_limit (
          .value  (sum[DATA_W:GUARD_W]),
          .result (rounded[component*SAMPLE_W+:SAMPLE_W]),
          .clipped(clipped[component])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      m_valid          <= 1'b0;
      m_sop            <= 1'b0;
      done_valid       <= 1'b0;
      event_saturation <= 1'b0;
    end else begin
      m_valid          <= in_window;
      m_sop            <= in_window && (offset == {COMPARE_W{1'b0}});
      done_valid       <= done_now;
      event_saturation <= in_window && (|clipped);
    end
  end

  always @(posedge clk) begin
    m_tag         <= last_tag;
    m_index       <= offset[WIN_INDEX_W-1:0];
    m_data        <= rounded;
    done_tag      <= frame_tag_reg;
    done_complete <= window_last_reg;
  end

endmodule
