// Beamforming

`include "bw_defs.vh"

module bw_beam #(
    parameter LANES     = 16,
    parameter SLOTS     = 16,
    parameter LOG2N_MAX = 12
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [              `BW_LOG2N_W-1:0] cfg_log2n,
    input  wire                                 cfg_bank,
    input  wire [          `BW_TABLE_DEPTH-1:0] table_open,
    input  wire [`BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input  wire [    `BW_TABLE_DEPTH*LANES-1:0] table_mask,
    input  wire [`BW_TABLE_DEPTH*`BW_SET_W-1:0] table_set,
    input  wire [          `BW_TABLE_DEPTH-1:0] table_set_bank,
    input  wire [          `BW_TABLE_DEPTH-1:0] table_set_ready,
    input  wire                                 s_valid,
    input  wire                                 s_sop,
    input  wire [                `BW_TAG_W-1:0] s_tag,
    input  wire [              `BW_INDEX_W-1:0] s_index,
    input  wire [         LANES*`BW_CPLX_W-1:0] s_data,
    output wire                                 m_valid,
    output wire                                 m_sop,
    output wire [                `BW_TAG_W-1:0] m_tag,
    output wire [              `BW_INDEX_W-1:0] m_index,
    output wire [         SLOTS*`BW_CPLX_W-1:0] m_data,
    output wire                                 flag_valid,
    output wire [                `BW_TAG_W-1:0] flag_tag,
    output wire                                 flag_saturation,
    output wire [                          1:0] bank_busy,
    input  wire                                 cb_valid,
    output wire                                 cb_ready,
    input  wire                                 cb_write,
    input  wire                                 cb_bank,
    input  wire                                 cb_adapted,
    input  wire [                         12:0] cb_addr,
    input  wire [                         31:0] cb_wdata,
    output wire                                 cb_rsp_valid,
    output wire [                         31:0] cb_rsp_rdata,
    output wire                                 cb_rsp_error,
    input  wire                                 set_applied_valid,
    input  wire                                 set_applied_bank,
    input  wire                                 set_wr_valid,
    input  wire                                 set_wr_bank,
    input  wire [             `BW_SUBBANDS-1:0] set_wr_enable,
    input  wire [           `BW_SET_ADDR_W-1:0] set_wr_addr,
    input  wire [  `BW_SUBBANDS*`BW_CPLX_W-1:0] set_wr_data,
    output wire [                          1:0] set_bank_busy,
    input  wire                                 null_cb_valid,
    output wire                                 null_cb_ready,
    input  wire                                 null_cb_bank,
    input  wire [           `BW_SET_ADDR_W-1:0] null_cb_addr,
    output wire                                 null_cb_rvalid,
    output wire [  `BW_SUBBANDS*`BW_CPLX_W-1:0] null_cb_rdata
);

  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam TAG_W = `BW_TAG_W;
  localparam INDEX_W = `BW_INDEX_W;
  localparam CFG_W = `BW_CFG_W;
  localparam CPLX_W = `BW_CPLX_W;
  localparam LANE_W = $clog2(LANES);
  localparam SLOT_W = $clog2(SLOTS);
  localparam WORD_W = `BW_SUBBANDS * CPLX_W;
  localparam ADDR_W = `BW_DIR_W + LANE_W;
  localparam LATENCY = 7;
  localparam GROUP = 4;
  localparam GROUPS = (SLOTS + GROUP - 1) / GROUP;

  // Split the period table by entry
  wire [CFG_W-1:0] entry_cfg [0:DEPTH-1];
  wire [LANES-1:0] entry_mask[0:DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      assign entry_cfg[entry]  = table_cfg[entry*CFG_W+:CFG_W];
      assign entry_mask[entry] = table_mask[entry*LANES+:LANES];
    end
  endgenerate

  wire             take = s_valid && s_sop;
  wire [CFG_W-1:0] sop_cfg = entry_cfg[s_tag];

  // Hold the mask and shift of the running period
  reg  [LANES-1:0] mask_reg;
  reg  [      3:0] shift_reg;
  wire [LANES-1:0] mask_now = take ? entry_mask[s_tag] : mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      mask_reg  <= {LANES{1'b0}};
      shift_reg <= 4'd0;
    end else if (take) begin
      mask_reg  <= entry_mask[s_tag];
      shift_reg <= sop_cfg[`BW_CFG_BEAM_SHIFT];
    end
  end

  // Register the lanes with the masked ones zeroed
  reg [LANES*CPLX_W-1:0] lanes_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CPLX_W-1:0] sample = s_data[lane*CPLX_W+:CPLX_W];

      always @(posedge clk) begin
        lanes_reg[lane*CPLX_W+:CPLX_W] <= mask_now[lane] ? {CPLX_W{1'b0}} : sample;
      end
    end
  endgenerate

  // Take the subband from the top three bits of k
  localparam [`BW_LOG2N_W-1:0] SUBBAND_BITS = 3;

  wire [          LOG2N_MAX-1:0] bin = s_index[LOG2N_MAX-1:0];
  wire [          LOG2N_MAX-1:0] subband_index = bin >> (cfg_log2n - SUBBAND_BITS);

  // Give every group of slots its own copy of the lanes and the shift, and
  // every slot its own subband, to bound the fan-out of each register. The
  // copies are kept apart in synthesis, which would else join equal registers.
  wire [GROUPS*LANES*CPLX_W-1:0] lanes_copy;
  wire [           GROUPS*4-1:0] shift_copy;
  wire [            SLOTS*3-1:0] subband_copy;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      (* keep *)reg [LANES*CPLX_W-1:0] lanes_copy_reg;
      (* keep *)reg [             3:0] shift_copy_reg;

      always @(posedge clk) begin
        lanes_copy_reg <= lanes_reg;
        shift_copy_reg <= shift_reg;
      end

      assign lanes_copy[group*LANES*CPLX_W+:LANES*CPLX_W] = lanes_copy_reg;
      assign shift_copy[group*4+:4] = shift_copy_reg;
    end
  endgenerate

  genvar copy;
  generate
    for (copy = 0; copy < SLOTS; copy = copy + 1) begin : g_subband
      (* keep *) reg [2:0] subband_reg;

      always @(posedge clk) begin
        subband_reg <= subband_index[2:0];
      end

      assign subband_copy[copy*3+:3] = subband_reg;
    end
  endgenerate

  // Load the next period's weights
  wire                    sop_ready;
  wire                    host_hold;
  wire [             1:0] host_active;
  wire                    load_read;
  wire                    load_bank;
  wire [      ADDR_W-1:0] load_addr;
  wire                    load_from_set;
  wire [`BW_SUBBANDS-1:0] rdata_from_set;
  wire [      WORD_W-1:0] load_rdata;
  wire [             1:0] set_host_active;
  wire [      WORD_W-1:0] codebook_load_rdata;
  wire [      WORD_W-1:0] set_load_rdata;
  wire                    set_host_read;
  wire                    set_host_bank;
  wire [      ADDR_W-1:0] set_host_addr;
  wire [      WORD_W-1:0] set_host_rdata;
  wire                    stage_write;
  wire [      SLOT_W-1:0] stage_slot;
  wire [      LANE_W-1:0] stage_lane;
  wire [      WORD_W-1:0] stage_word;

  bw_beam_loader #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_loader (
      .clk              (clk),
      .rst              (rst),
      .cfg_bank         (cfg_bank),
      .table_open       (table_open),
      .table_cfg        (table_cfg),
      .table_set        (table_set),
      .table_set_bank   (table_set_bank),
      .table_set_ready  (table_set_ready),
      .set_applied_valid(set_applied_valid),
      .set_applied_bank (set_applied_bank),
      .set_host_active  (set_host_active),
      .set_bank_busy    (set_bank_busy),
      .load_from_set    (load_from_set),
      .rdata_from_set   (rdata_from_set),
      .sop_take         (take),
      .sop_tag          (s_tag),
      .sop_ready        (sop_ready),
      .bank_busy        (bank_busy),
      .host_hold        (host_hold),
      .host_active      (host_active),
      .load_read        (load_read),
      .load_bank        (load_bank),
      .load_addr        (load_addr),
      .load_rdata       (load_rdata),
      .stage_write      (stage_write),
      .stage_slot       (stage_slot),
      .stage_lane       (stage_lane),
      .stage_word       (stage_word)
  );

  // Select the read data per subband, each from its own copy of the choice
  genvar subband;
  generate
    for (subband = 0; subband < `BW_SUBBANDS; subband = subband + 1) begin : g_load_rdata
      assign load_rdata[subband*CPLX_W+:CPLX_W] = rdata_from_set[subband] ?
          set_load_rdata[subband*CPLX_W+:CPLX_W] : codebook_load_rdata[subband*CPLX_W+:CPLX_W];
    end
  endgenerate

  bw_beam_codebook #(
      .LANES(LANES)
  ) u_codebook (
      .clk              (clk),
      .rst              (rst),
      .host_hold        (host_hold),
      .bank_busy        (bank_busy),
      .cb_valid         (cb_valid),
      .cb_ready         (cb_ready),
      .cb_write         (cb_write),
      .cb_bank          (cb_bank),
      .cb_adapted       (cb_adapted),
      .cb_addr          (cb_addr),
      .cb_wdata         (cb_wdata),
      .cb_rsp_valid     (cb_rsp_valid),
      .cb_rsp_rdata     (cb_rsp_rdata),
      .cb_rsp_error     (cb_rsp_error),
      .host_active      (host_active),
      .load_read        (load_read && !load_from_set),
      .load_bank        (load_bank),
      .load_addr        (load_addr),
      .load_rdata       (codebook_load_rdata),
      .set_applied_valid(set_applied_valid),
      .set_applied_bank (set_applied_bank),
      .set_host_active  (set_host_active),
      .set_host_read    (set_host_read),
      .set_host_bank    (set_host_bank),
      .set_host_addr    (set_host_addr),
      .set_host_rdata   (set_host_rdata),
      .null_cb_valid    (null_cb_valid),
      .null_cb_ready    (null_cb_ready),
      .null_cb_bank     (null_cb_bank),
      .null_cb_addr     (null_cb_addr),
      .null_cb_rvalid   (null_cb_rvalid),
      .null_cb_rdata    (null_cb_rdata)
  );

  // Set banks of adapted weights
  bw_beam_sets #(
      .LANES(LANES)
  ) u_sets (
      .clk          (clk),
      .rst          (rst),
      .set_wr_valid (set_wr_valid),
      .set_wr_bank  (set_wr_bank),
      .set_wr_enable(set_wr_enable),
      .set_wr_addr  (set_wr_addr),
      .set_wr_data  (set_wr_data),
      .load_read    (load_read && load_from_set),
      .load_bank    (load_bank),
      .load_addr    (load_addr),
      .load_rdata   (set_load_rdata),
      .host_read    (set_host_read),
      .host_bank    (set_host_bank),
      .host_addr    (set_host_addr),
      .host_rdata   (set_host_rdata)
  );

  // Switch to the staged weights on the period start
  wire [SLOTS*LANES*CPLX_W-1:0] weights;

  bw_beam_weights #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_weights (
      .clk         (clk),
      .rst         (rst),
      .stage_write (stage_write),
      .stage_slot  (stage_slot),
      .stage_lane  (stage_lane),
      .stage_word  (stage_word),
      .switch      (take),
      .switch_ready(sop_ready),
      .subband     (subband_copy),
      .weights     (weights)
  );

  // Form every beam
  wire [SLOTS*CPLX_W-1:0] beams;
  wire [       SLOTS-1:0] clipping;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      bw_beam_slot #(
          .LANES(LANES)
      ) u_slot (
          .clk     (clk),
          .weights (weights[slot*LANES*CPLX_W+:LANES*CPLX_W]),
          .lanes   (lanes_copy[(slot/GROUP)*LANES*CPLX_W+:LANES*CPLX_W]),
          .shift   (shift_copy[(slot/GROUP)*4+:4]),
          .beam    (beams[slot*CPLX_W+:CPLX_W]),
          .clipping(clipping[slot])
      );
    end
  endgenerate

  // Carry the sideband with the bins
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY-1:0] sop_pipe_reg;
  reg [LATENCY-1:0] unready_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg   <= {LATENCY{1'b0}};
      sop_pipe_reg     <= {LATENCY{1'b0}};
      unready_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg   <= {valid_pipe_reg[LATENCY-2:0], s_valid};
      sop_pipe_reg     <= {sop_pipe_reg[LATENCY-2:0], take};
      unready_pipe_reg <= {unready_pipe_reg[LATENCY-2:0], take && !sop_ready};
    end
  end

  reg [(LATENCY-1)*(TAG_W+INDEX_W)-1:0] label_pipe_reg;
  reg [                      TAG_W-1:0] out_tag_reg;
  reg [                    INDEX_W-1:0] out_index_reg;

  always @(posedge clk) begin
    label_pipe_reg <= {label_pipe_reg[(LATENCY-2)*(TAG_W+INDEX_W)-1:0], s_tag, s_index};
    {out_tag_reg, out_index_reg} <= label_pipe_reg[(LATENCY-1)*(TAG_W+INDEX_W)-1-:TAG_W+INDEX_W];
  end

  // Follow each frame as it enters the output registers
  wire             next_valid = valid_pipe_reg[LATENCY-2];
  wire             next_sop = sop_pipe_reg[LATENCY-2];
  wire             next_unready = unready_pipe_reg[LATENCY-2];
  wire [TAG_W-1:0] next_tag = label_pipe_reg[(LATENCY-1)*(TAG_W+INDEX_W)-1-:TAG_W];
  wire             bin_clipped = next_valid && (|clipping);

  // Post the saturation of a frame with the first item after it
  bw_frame_saturation #(
      .TAG_W(TAG_W)
  ) u_frame_saturation (
      .clk            (clk),
      .rst            (rst),
      .valid          (next_valid),
      .sop            (next_sop),
      .tag            (next_tag),
      .first_saturated(bin_clipped || next_unready),
      .saturated      (bin_clipped),
      .flag_valid     (flag_valid),
      .flag_tag       (flag_tag),
      .flag_saturation(flag_saturation)
  );

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_sop   = sop_pipe_reg[LATENCY-1];
  assign m_tag   = out_tag_reg;
  assign m_index = out_index_reg;
  assign m_data  = beams;

endmodule
