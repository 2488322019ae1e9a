// Zadoff-Chu reference multiply

`include "bw_defs.vh"

module bw_zc #(
    parameter SLOTS     = 16,
    parameter LOG2N_MAX = 12,
    parameter LEAD      = 26
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [              `BW_LOG2N_W-1:0] cfg_log2n,
    input  wire [`BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input  wire                                 lead_valid,
    input  wire                                 lead_sop,
    input  wire [                `BW_TAG_W-1:0] lead_tag,
    input  wire [              `BW_INDEX_W-1:0] lead_index,
    input  wire                                 s_valid,
    input  wire                                 s_sop,
    input  wire [                `BW_TAG_W-1:0] s_tag,
    input  wire [              `BW_INDEX_W-1:0] s_index,
    input  wire [         SLOTS*`BW_CPLX_W-1:0] s_data,
    output wire                                 m_valid,
    output wire                                 m_sop,
    output wire [                `BW_TAG_W-1:0] m_tag,
    output wire [              `BW_INDEX_W-1:0] m_index,
    output wire [         SLOTS*`BW_CPLX_W-1:0] m_data,
    output wire                                 flag_valid,
    output wire [                `BW_TAG_W-1:0] flag_tag,
    output wire                                 flag_saturation
);

  localparam TAG_W = `BW_TAG_W;
  localparam INDEX_W = `BW_INDEX_W;
  localparam CFG_W = `BW_CFG_W;
  localparam DATA_W = SLOTS * `BW_CPLX_W;
  localparam SAMPLE_W = `BW_SAMPLE_W;

  localparam GROUP = 4;
  localparam GROUPS = (SLOTS + GROUP - 1) / GROUP;

  // Clocks from lead_* to the reference copies without a hold, and from s_*
  // to m_*
  localparam REFERENCE_DEPTH = 27;
  localparam HOLD = LEAD + 1 - REFERENCE_DEPTH;
  localparam LATENCY = 4;

  // Period parameters held from the last early sop, read in the clock of
  // the sop so that a later change of the entry never reaches the period
  reg [11:0] root_reg;
  reg [11:0] nzc_reg;
  reg [11:0] first_bin_reg;
  reg [12:0] length_reg;
  reg [11:0] cyclic_shift_reg;
  reg [25:0] recip_reg;
  reg [15:0] amplitude_reg;
  reg [INDEX_W-1:0] index_reg;

  wire [CFG_W-1:0] entry_cfg[0:`BW_TABLE_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < `BW_TABLE_DEPTH; entry = entry + 1) begin : g_entry
      assign entry_cfg[entry] = table_cfg[entry*CFG_W+:CFG_W];
    end
  endgenerate

  wire [CFG_W-1:0] sop_cfg = entry_cfg[lead_tag];
  wire [     31:0] recip_field = sop_cfg[`BW_CFG_ZC_RECIP];
  wire             take = s_valid && s_sop;

  // Latch the parameters of a new period
  always @(posedge clk) begin
    if (rst) begin
      root_reg         <= 12'd0;
      nzc_reg          <= 12'd0;
      first_bin_reg    <= 12'd0;
      length_reg       <= 13'd0;
      cyclic_shift_reg <= 12'd0;
      recip_reg        <= 26'd0;
      amplitude_reg    <= 16'd0;
    end else if (lead_valid && lead_sop) begin
      root_reg         <= sop_cfg[`BW_CFG_ZC_ROOT];
      nzc_reg          <= sop_cfg[`BW_CFG_ZC_NZC];
      first_bin_reg    <= sop_cfg[`BW_CFG_ZC_K0];
      length_reg       <= sop_cfg[`BW_CFG_ZC_LEN];
      cyclic_shift_reg <= sop_cfg[`BW_CFG_ZC_SHIFT];
      recip_reg        <= recip_field[25:0];
      amplitude_reg    <= sop_cfg[`BW_CFG_ZC_AMP];
    end
  end

  always @(posedge clk) begin
    index_reg <= lead_index;
  end

  // Evaluate the reference of every bin
  wire [SAMPLE_W-1:0] reference_i;
  wire [SAMPLE_W-1:0] reference_q;

  bw_zc_phase #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_phase (
      .clk         (clk),
      .log2n       (cfg_log2n),
      .index       (index_reg),
      .root        (root_reg),
      .nzc         (nzc_reg),
      .first_bin   (first_bin_reg),
      .length      (length_reg),
      .cyclic_shift(cyclic_shift_reg),
      .recip       (recip_reg),
      .amplitude   (amplitude_reg),
      .reference_i (reference_i),
      .reference_q (reference_q)
  );

  // Hold the reference until its beam arrives
  wire [2*SAMPLE_W-1:0] reference_held;

  generate
    if (HOLD > 0) begin : g_hold
      bw_zc_delay #(
          .WIDTH(2 * SAMPLE_W),
          .DEPTH(HOLD)
      ) u_reference_hold (
          .clk(clk),
          .in ({reference_q, reference_i}),
          .out(reference_held)
      );
    end else begin : g_direct
      assign reference_held = {reference_q, reference_i};
    end
  endgenerate

  // Copy the reference once per group of slots, and the beams once for the
  // real and once for the imaginary products. The copies are kept apart in
  // synthesis, which would else join equal registers.
  wire [GROUPS*SAMPLE_W-1:0] copy_i;
  wire [GROUPS*SAMPLE_W-1:0] copy_q;
  wire [        DATA_W-1:0] beam_real;
  wire [        DATA_W-1:0] beam_imag;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_copy
      (* keep *) reg [SAMPLE_W-1:0] copy_i_reg;
      (* keep *) reg [SAMPLE_W-1:0] copy_q_reg;

      always @(posedge clk) begin
        copy_i_reg <= reference_held[SAMPLE_W-1:0];
        copy_q_reg <= reference_held[2*SAMPLE_W-1:SAMPLE_W];
      end

      assign copy_i[group*SAMPLE_W+:SAMPLE_W] = copy_i_reg;
      assign copy_q[group*SAMPLE_W+:SAMPLE_W] = copy_q_reg;
    end
  endgenerate

  (* keep *) reg [DATA_W-1:0] beam_real_reg;
  (* keep *) reg [DATA_W-1:0] beam_imag_reg;

  always @(posedge clk) begin
    beam_real_reg <= s_data;
    beam_imag_reg <= s_data;
  end

  assign beam_real = beam_real_reg;
  assign beam_imag = beam_imag_reg;

  // Carry the sideband with the bins
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY-1:0] sop_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      sop_pipe_reg   <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
      sop_pipe_reg   <= {sop_pipe_reg[LATENCY-2:0], take};
    end
  end

  wire [TAG_W+INDEX_W-1:0] label_delayed;

  bw_zc_delay #(
      .WIDTH(TAG_W + INDEX_W),
      .DEPTH(LATENCY - 1)
  ) u_label_delay (
      .clk(clk),
      .in ({s_tag, s_index}),
      .out(label_delayed)
  );

  reg [  TAG_W-1:0] out_tag_reg;
  reg [INDEX_W-1:0] out_index_reg;

  always @(posedge clk) begin
    out_tag_reg   <= label_delayed[TAG_W+INDEX_W-1:INDEX_W];
    out_index_reg <= label_delayed[INDEX_W-1:0];
  end

  // Multiply every slot by the reference
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam ROWS = 2 * SAMPLE_W + 1;
  localparam LOW_W = 17;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam [SUM_W-1:0] ROUND_HALF = 33'd16384;
  localparam signed [SUM_W-16:0] POSITIVE_LIMIT = 18'sd32767;
  localparam signed [SUM_W-16:0] NEGATIVE_LIMIT = -18'sd32768;

  // Sum of the constants that stand in for the negative partial products of
  // a signed product (see the rows below), modulo 2^SUM_W
  function [SUM_W-1:0] row_constant;
    input integer negate;
    reg [63:0] total;
    integer term_row;
    integer column;
    begin
      total = 64'd0;
      for (term_row = 0; term_row < SAMPLE_W; term_row = term_row + 1) begin
        for (column = 0; column < SAMPLE_W; column = column + 1) begin
          if (((term_row == SAMPLE_W - 1) != (column == SAMPLE_W - 1)) != (negate != 0)) begin
            total = total - (64'd1 << (term_row + column));
          end
        end
      end
      row_constant = total[SUM_W-1:0];
    end
  endfunction

  // The rounding half step rides in the constants
  localparam [SUM_W-1:0] REAL_CONSTANT = row_constant(0) + row_constant(1) + ROUND_HALF;
  localparam [SUM_W-1:0] IMAG_CONSTANT = row_constant(0) + row_constant(0) + ROUND_HALF;

  // Partial products that weigh negative in a signed product, row by row
  localparam [SAMPLE_W-1:0] PLAIN_ROW_MASK = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam [SAMPLE_W-1:0] SIGN_ROW_MASK = {1'b0, {(SAMPLE_W - 1) {1'b1}}};

  wire [DATA_W-1:0] product_data;
  wire [ SLOTS-1:0] product_clipping;

  genvar slot, row;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [SAMPLE_W-1:0] real_i = beam_real[slot*32+:SAMPLE_W];
      wire [SAMPLE_W-1:0] real_q = beam_real[slot*32+SAMPLE_W+:SAMPLE_W];
      wire [SAMPLE_W-1:0] imag_i = beam_imag[slot*32+:SAMPLE_W];
      wire [SAMPLE_W-1:0] imag_q = beam_imag[slot*32+SAMPLE_W+:SAMPLE_W];
      wire [SAMPLE_W-1:0] reference_slot_i = copy_i[(slot/GROUP)*SAMPLE_W+:SAMPLE_W];
      wire [SAMPLE_W-1:0] reference_slot_q = copy_q[(slot/GROUP)*SAMPLE_W+:SAMPLE_W];
      wire [ROWS*SUM_W-1:0] real_rows;
      wire [ROWS*SUM_W-1:0] imag_rows;

      // Form the partial products. A negative partial product p of weight 2^k
      // is added as its complement with -2^k in the constant, so that the rows
      // reduce to two words without a carry chain.
      for (row = 0; row < SAMPLE_W; row = row + 1) begin : g_row
        localparam [SAMPLE_W-1:0] MASK = (row == SAMPLE_W - 1) ? SIGN_ROW_MASK : PLAIN_ROW_MASK;

        // Real part adds b_I ref_I and subtracts b_Q ref_Q
        wire [SAMPLE_W-1:0] ii_bits = (real_i & {SAMPLE_W{reference_slot_i[row]}}) ^ MASK;
        wire [SAMPLE_W-1:0] qq_bits = (real_q & {SAMPLE_W{reference_slot_q[row]}}) ^ ~MASK;

        // Imaginary part adds b_I ref_Q and b_Q ref_I
        wire [SAMPLE_W-1:0] iq_bits = (imag_i & {SAMPLE_W{reference_slot_q[row]}}) ^ MASK;
        wire [SAMPLE_W-1:0] qi_bits = (imag_q & {SAMPLE_W{reference_slot_i[row]}}) ^ MASK;

        assign real_rows[(2*row)*SUM_W+:SUM_W] = {{(SUM_W - SAMPLE_W) {1'b0}}, ii_bits} << row;
        assign real_rows[(2*row+1)*SUM_W+:SUM_W] = {{(SUM_W - SAMPLE_W) {1'b0}}, qq_bits} << row;
        assign imag_rows[(2*row)*SUM_W+:SUM_W] = {{(SUM_W - SAMPLE_W) {1'b0}}, iq_bits} << row;
        assign imag_rows[(2*row+1)*SUM_W+:SUM_W] = {{(SUM_W - SAMPLE_W) {1'b0}}, qi_bits} << row;
      end

      assign real_rows[(ROWS-1)*SUM_W+:SUM_W] = REAL_CONSTANT;
      assign imag_rows[(ROWS-1)*SUM_W+:SUM_W] = IMAG_CONSTANT;

      wire [2*SUM_W-1:0] real_pair;
      wire [2*SUM_W-1:0] imag_pair;

      bw_csa #(
          .TERMS(ROWS),
          .WIDTH(SUM_W)
      ) u_real_csa (
          .terms(real_rows),
          .pair (real_pair)
      );

      bw_csa #(
          .TERMS(ROWS),
          .WIDTH(SUM_W)
      ) u_imag_csa (
          .terms(imag_rows),
          .pair (imag_pair)
      );

      reg [2*SUM_W-1:0] real_pair_reg;
      reg [2*SUM_W-1:0] imag_pair_reg;

      always @(posedge clk) begin
        real_pair_reg <= real_pair;
        imag_pair_reg <= imag_pair;
      end

      // Add the low halves of the two words, then the high halves with the
      // carry
      wire [LOW_W:0] real_low = {1'b0, real_pair_reg[LOW_W-1:0]} +
          {1'b0, real_pair_reg[SUM_W+LOW_W-1:SUM_W]};
      wire [LOW_W:0] imag_low = {1'b0, imag_pair_reg[LOW_W-1:0]} +
          {1'b0, imag_pair_reg[SUM_W+LOW_W-1:SUM_W]};

      reg [   LOW_W:0] real_low_reg;
      reg [   LOW_W:0] imag_low_reg;
      reg [HIGH_W-1:0] real_high_a_reg;
      reg [HIGH_W-1:0] real_high_b_reg;
      reg [HIGH_W-1:0] imag_high_a_reg;
      reg [HIGH_W-1:0] imag_high_b_reg;

      always @(posedge clk) begin
        real_low_reg    <= real_low;
        imag_low_reg    <= imag_low;
        real_high_a_reg <= real_pair_reg[SUM_W-1:LOW_W];
        real_high_b_reg <= real_pair_reg[2*SUM_W-1:SUM_W+LOW_W];
        imag_high_a_reg <= imag_pair_reg[SUM_W-1:LOW_W];
        imag_high_b_reg <= imag_pair_reg[2*SUM_W-1:SUM_W+LOW_W];
      end

      wire [HIGH_W-1:0] real_high = real_high_a_reg + real_high_b_reg +
          {{(HIGH_W - 1) {1'b0}}, real_low_reg[LOW_W]};
      wire [HIGH_W-1:0] imag_high = imag_high_a_reg + imag_high_b_reg +
          {{(HIGH_W - 1) {1'b0}}, imag_low_reg[LOW_W]};

      // Take 16 bits of the rounded sum and saturate
      wire signed [SUM_W-16:0] real_short = $signed({real_high, real_low_reg[LOW_W-1:15]});
      wire signed [SUM_W-16:0] imag_short = $signed({imag_high, imag_low_reg[LOW_W-1:15]});
      wire real_over = real_short > POSITIVE_LIMIT;
      wire real_under = real_short < NEGATIVE_LIMIT;
      wire imag_over = imag_short > POSITIVE_LIMIT;
      wire imag_under = imag_short < NEGATIVE_LIMIT;

      reg [SAMPLE_W-1:0] out_i_reg;
      reg [SAMPLE_W-1:0] out_q_reg;

      always @(posedge clk) begin
        out_i_reg <= real_over ? 16'h7fff : real_under ? 16'h8000 : real_short[SAMPLE_W-1:0];
        out_q_reg <= imag_over ? 16'h7fff : imag_under ? 16'h8000 : imag_short[SAMPLE_W-1:0];
      end

      assign product_data[slot*32+:32] = {out_q_reg, out_i_reg};
      assign product_clipping[slot]    = real_over || real_under || imag_over || imag_under;
    end
  endgenerate

  // Follow each frame as it enters the output registers
  wire             next_valid = valid_pipe_reg[LATENCY-2];
  wire             next_sop = sop_pipe_reg[LATENCY-2];
  wire [TAG_W-1:0] next_tag = label_delayed[TAG_W+INDEX_W-1:INDEX_W];
  wire             bin_clipped = next_valid && (|product_clipping);

  // Post the saturation of a frame with the first item after it
  bw_frame_saturation #(
      .TAG_W(TAG_W)
  ) u_frame_saturation (
      .clk            (clk),
      .rst            (rst),
      .valid          (next_valid),
      .sop            (next_sop),
      .tag            (next_tag),
      .first_saturated(bin_clipped),
      .saturated      (bin_clipped),
      .flag_valid     (flag_valid),
      .flag_tag       (flag_tag),
      .flag_saturation(flag_saturation)
  );

  assign m_valid         = valid_pipe_reg[LATENCY-1];
  assign m_sop           = sop_pipe_reg[LATENCY-1];
  assign m_tag           = out_tag_reg;
  assign m_index         = out_index_reg;
  assign m_data          = product_data;

endmodule
