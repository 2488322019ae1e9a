// Forward transforms

`include "bw_defs.vh"

module bw_fft #(
    parameter LANES     = 16,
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
    input  wire [         LANES*`BW_CPLX_W-1:0] s_data,
    output reg                                  m_valid,
    output reg                                  m_sop,
    output reg  [                `BW_TAG_W-1:0] m_tag,
    output reg  [              `BW_INDEX_W-1:0] m_index,
    output reg  [         LANES*`BW_CPLX_W-1:0] m_data,
    output reg                                  flag_valid,
    output reg  [                `BW_TAG_W-1:0] flag_tag,
    output reg  [                    LANES-1:0] flag_overflow
);

  localparam TAG_W = `BW_TAG_W;
  localparam TAGS = `BW_TABLE_DEPTH;
  localparam CFG_W = `BW_CFG_W;
  localparam INDEX_W = `BW_INDEX_W;
  localparam SAMPLE_W = `BW_SAMPLE_W;
  localparam CPLX_W = `BW_CPLX_W;
  localparam LOG2N_MIN = 10;
  localparam STAGES = LOG2N_MAX;
  localparam POS_W = LOG2N_MAX;
  localparam TWIDDLE_COPIES = (LANES + 3) / 4;
  localparam SKIP_W = 4;
  localparam MAX_SKIP = LOG2N_MAX - LOG2N_MIN;
  localparam LANE_W = 2 * SAMPLE_W + 1;
  localparam SCALE_W = 12;
  localparam DATA_BITS = LANES * LANE_W;
  localparam [SKIP_W-1:0] LOG2N_TOP = LOG2N_MAX[SKIP_W-1:0];
  localparam [SKIP_W-1:0] LOG2N_BOTTOM = LOG2N_MIN[SKIP_W-1:0];
  localparam [SKIP_W-1:0] SKIP_TOP = MAX_SKIP[SKIP_W-1:0];

  // Find the leading stages that the size bypasses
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
  // copy changes in the clock after cfg_log2n does. Each stage keeps its own
  // copies, one per lane where a decision selects lane data, to keep the
  // fan-out of one shared register off the butterflies.
  wire    [    POS_W-1:0] mask_next = {POS_W{1'b1}} >> skip_next;

  // Register the input
  reg                     in_valid_reg;
  reg                     in_sop_reg;
  reg     [    TAG_W-1:0] in_tag_reg;
  reg     [DATA_BITS-1:0] in_data_reg;

  integer                 lane_index;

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
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      in_data_reg[lane_index*LANE_W+:LANE_W] <= {1'b0, s_data[lane_index*CPLX_W+:CPLX_W]};
    end
  end

  // Chain the stages
  wire [STAGES-1:0] post_valid;
  wire [STAGES-1:0] post_sop;
  wire [TAG_W-1:0] post_tag[0:STAGES-1];
  wire [DATA_BITS-1:0] post_data[0:STAGES-1];

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam SPAN = 1 << (STAGES - 1 - stage);
      localparam SPAN_LOG2 = STAGES - 1 - stage;
      localparam HAS_TWIDDLE = (SPAN_LOG2 % 2 == 0) && (SPAN >= 4);

      wire                 stage_valid;
      wire                 stage_sop;
      wire [    TAG_W-1:0] stage_tag;
      wire [DATA_BITS-1:0] stage_data;
      wire                 out_valid;
      wire                 out_sop;
      wire [    TAG_W-1:0] out_tag;
      wire [DATA_BITS-1:0] out_data;
      wire [    POS_W-1:0] ahead_position;
      reg  [     TAGS-1:0] scale_table;

      // Enter here when the size skips every stage before this one. A skipped
      // stage sees no valid, so its line holds no frame when the size grows.
      if (stage == 0) begin : g_head
        reg skipped_reg;

        always @(posedge clk) begin
          if (rst) begin
            skipped_reg <= 1'b0;
          end else begin
            skipped_reg <= (skip_next != {SKIP_W{1'b0}});
          end
        end

        assign stage_valid = in_valid_reg && !skipped_reg;
        assign stage_sop   = in_sop_reg && !skipped_reg;
        assign stage_tag   = in_tag_reg;
        assign stage_data  = in_data_reg;
      end else if (stage <= MAX_SKIP) begin : g_entry
        localparam [SKIP_W-1:0] ENTRY_SKIP = stage;

        reg             entry_reg;
        reg             skipped_reg;
        reg [LANES-1:0] entry_lane_reg;

        always @(posedge clk) begin
          if (rst) begin
            entry_reg      <= 1'b0;
            skipped_reg    <= 1'b0;
            entry_lane_reg <= {LANES{1'b0}};
          end else begin
            entry_reg      <= (skip_next >= ENTRY_SKIP);
            skipped_reg    <= (skip_next > ENTRY_SKIP);
            entry_lane_reg <= {LANES{skip_next >= ENTRY_SKIP}};
          end
        end

        assign stage_valid = !skipped_reg && (entry_reg ? in_valid_reg : post_valid[stage-1]);
        assign stage_sop   = !skipped_reg && (entry_reg ? in_sop_reg : post_sop[stage-1]);
        assign stage_tag   = entry_reg ? in_tag_reg : post_tag[stage-1];

        // Select each lane with its own copy
        genvar lane;
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          assign stage_data[lane*LANE_W+:LANE_W] = entry_lane_reg[lane] ?
              in_data_reg[lane*LANE_W+:LANE_W] : post_data[stage-1][lane*LANE_W+:LANE_W];
        end
      end else begin : g_chain
        assign stage_valid = post_valid[stage-1];
        assign stage_sop   = post_sop[stage-1];
        assign stage_tag   = post_tag[stage-1];
        assign stage_data  = post_data[stage-1];
      end

      // Pick this stage's scale bit for every tag, by a one-hot copy of the
      // number of skipped stages that has a bit only for counts up to this one
      localparam PICK_TOP = (stage < MAX_SKIP) ? stage : MAX_SKIP;
      localparam [PICK_TOP:0] PICK_NONE = 1;

      integer               tag_index;
      integer               pick_index;
      reg     [  CFG_W-1:0] entry_cfg;
      reg     [SCALE_W-1:0] entry_scale;
      reg     [ PICK_TOP:0] pick_next;
      reg     [ PICK_TOP:0] pick_reg;

      always @* begin
        for (pick_index = 0; pick_index <= PICK_TOP; pick_index = pick_index + 1) begin
          pick_next[pick_index] = (skip_next == pick_index[SKIP_W-1:0]);
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          pick_reg <= PICK_NONE;
        end else begin
          pick_reg <= pick_next;
        end
      end

      always @* begin
        for (tag_index = 0; tag_index < TAGS; tag_index = tag_index + 1) begin
          entry_cfg = table_cfg[tag_index*CFG_W+:CFG_W];
          entry_scale = entry_cfg[`BW_CFG_FFT_SCALE];
          scale_table[tag_index] = 1'b0;
          for (pick_index = 0; pick_index <= PICK_TOP; pick_index = pick_index + 1) begin
            if (pick_reg[pick_index]) begin
              scale_table[tag_index] = entry_scale[stage-pick_index];
            end
          end
        end
      end

      bw_xform_stage #(
          .LANES  (LANES),
          .DATA_W (SAMPLE_W),
          .FORWARD(1),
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
          .scale_table   (scale_table),
          .m_valid       (out_valid),
          .m_sop         (out_sop),
          .m_tag         (out_tag),
          .m_data        (out_data),
          .ahead_position(ahead_position)
      );

      if (HAS_TWIDDLE) begin : g_twiddle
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
            .SPAN  (SPAN),
            .POS_W (POS_W),
            .COPIES(TWIDDLE_COPIES)
        ) u_twiddle (
            .clk     (clk),
            .position(ahead_position & mask_reg),
            .cosine  (cosine),
            .sine    (sine)
        );

        bw_xform_rotate #(
            .LANES  (LANES),
            .DATA_W (SAMPLE_W),
            .FORWARD(1),
            .TAG_W  (TAG_W),
            .COPIES (TWIDDLE_COPIES)
        ) u_rotate (
            .clk    (clk),
            .rst    (rst),
            .s_valid(out_valid),
            .s_sop  (out_sop),
            .s_tag  (out_tag),
            .s_data (out_data),
            .cosine (cosine),
            .sine   (sine),
            .m_valid(post_valid[stage]),
            .m_sop  (post_sop[stage]),
            .m_tag  (post_tag[stage]),
            .m_data (post_data[stage])
        );
      end else begin : g_direct
        assign post_valid[stage] = out_valid;
        assign post_sop[stage]   = out_sop;
        assign post_tag[stage]   = out_tag;
        assign post_data[stage]  = out_data;
      end
    end
  endgenerate

  // Keep the size decisions of the output beside it
  reg [ POS_W-1:0] frame_mask_reg;
  reg [SKIP_W-1:0] bin_shift_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame_mask_reg <= {POS_W{1'b1}};
      bin_shift_reg  <= {SKIP_W{1'b0}};
    end else begin
      frame_mask_reg <= mask_next;
      bin_shift_reg  <= skip_next;
    end
  end

  // Count the output position and bin number
  wire                    last_valid = post_valid[STAGES-1];
  wire                    last_start = post_valid[STAGES-1] && post_sop[STAGES-1];
  wire    [    TAG_W-1:0] last_tag = post_tag[STAGES-1];
  wire    [DATA_BITS-1:0] last_data = post_data[STAGES-1];

  reg     [    POS_W-1:0] out_count_reg;
  wire    [    POS_W-1:0] out_position = last_start ? {POS_W{1'b0}} : out_count_reg + 1'b1;
  wire    [    POS_W-1:0] frame_position = out_position & frame_mask_reg;
  reg     [    POS_W-1:0] reversed;

  integer                 bit_index;

  always @* begin
    for (bit_index = 0; bit_index < POS_W; bit_index = bit_index + 1) begin
      reversed[bit_index] = frame_position[POS_W-1-bit_index];
    end
  end

  wire [  POS_W-1:0] bin = reversed >> bin_shift_reg;
  wire [INDEX_W-1:0] bin_index;

  generate
    if (INDEX_W > POS_W) begin : g_index_pad
      assign bin_index = {{(INDEX_W - POS_W) {1'b0}}, bin};
    end else begin : g_index_full
      assign bin_index = bin;
    end
  endgenerate

  // Collect the overflow bits at the output
  reg [LANES-1:0] overflow;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      overflow[lane_index] = last_data[lane_index*LANE_W+LANE_W-1];
    end
  end

  reg              open_reg;
  reg              last_bin_reg;
  reg  [TAG_W-1:0] frame_tag_reg;
  reg  [LANES-1:0] frame_overflow_reg;

  // The previous clock held the frame's last bin
  wire             frame_end = open_reg && (last_bin_reg || !last_valid || last_start);

  always @(posedge clk) begin
    if (rst) begin
      out_count_reg      <= {POS_W{1'b0}};
      open_reg           <= 1'b0;
      last_bin_reg       <= 1'b0;
      frame_tag_reg      <= {TAG_W{1'b0}};
      frame_overflow_reg <= {LANES{1'b0}};
    end else begin
      out_count_reg <= out_position;
      if (last_start) begin
        open_reg           <= 1'b1;
        last_bin_reg       <= 1'b0;
        frame_tag_reg      <= last_tag;
        frame_overflow_reg <= overflow;
      end else if (frame_end) begin
        open_reg     <= 1'b0;
        last_bin_reg <= 1'b0;
      end else if (open_reg && last_valid) begin
        last_bin_reg       <= (frame_position == frame_mask_reg);
        frame_overflow_reg <= frame_overflow_reg | overflow;
      end
    end
  end

  // Register the outputs
  always @(posedge clk) begin
    if (rst) begin
      m_valid    <= 1'b0;
      m_sop      <= 1'b0;
      flag_valid <= 1'b0;
    end else begin
      m_valid    <= last_valid;
      m_sop      <= last_start;
      flag_valid <= frame_end;
    end
  end

  always @(posedge clk) begin
    m_tag         <= last_tag;
    m_index       <= bin_index;
    flag_tag      <= frame_tag_reg;
    flag_overflow <= frame_overflow_reg;
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      m_data[lane_index*CPLX_W+:CPLX_W] <= last_data[lane_index*LANE_W+:CPLX_W];
    end
  end

endmodule
