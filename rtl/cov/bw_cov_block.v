// Covariance block accumulators and normalization

`include "bw_defs.vh"

module bw_cov_block #(
    parameter LANES     = 16,
    parameter LOG2N_MAX = 12,

    // Derived
    parameter PRODUCTS   = LANES * (LANES + 1) / 2,
    parameter SUM_W      = 2 * `BW_SAMPLE_W + 1 + LOG2N_MAX - 3,
    parameter WORDS      = (PRODUCTS + 1) / 2,
    parameter EST_WORDS  = (PRODUCTS + 3) / 4,
    parameter EST_ADDR_W = $clog2(`BW_SUBBANDS * EST_WORDS)
) (
    input wire clk,
    input wire rst,

    // One job per added period
    input wire                 job_valid,
    input wire [          2:0] job_subband,
    input wire                 job_first,
    input wire                 job_complete,
    input wire                 job_slot,
    input wire [`BW_TAG_W-1:0] job_tag,
    input wire [`BW_REC_W-1:0] job_header,

    // Period sums
    input  wire                 capture_done,
    input  wire [`BW_TAG_W-1:0] capture_tag,
    output wire                 drain,
    input  wire [  4*SUM_W-1:0] drain_data,

    // Normalized estimate words
    output wire                  est_write,
    output wire                  est_write_slot,
    output wire [EST_ADDR_W-1:0] est_write_addr,
    output wire [ `BW_REC_W-1:0] est_write_data,

    // Header of the last completed block
    output wire [`BW_REC_W-1:0] record_header
);

  localparam TAG_W = `BW_TAG_W;
  localparam REC_W = `BW_REC_W;
  localparam M_MAX = 7;
  localparam ACC_W = SUM_W + M_MAX;
  localparam WORD_W = 4 * ACC_W;
  localparam WORD_INDEX_W = $clog2(WORDS + 1);
  localparam ADDR_W = $clog2(`BW_SUBBANDS * WORDS);
  localparam OUT_W = 32;
  localparam EXP_W = 5;
  localparam HEADROOM = 30;
  localparam integer LAST_WORD_INDEX = WORDS - 1;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_INDEX_W-1:0];
  localparam integer WORDS_INDEX = WORDS;
  localparam [ADDR_W-1:0] WORDS_PER_SUBBAND = WORDS_INDEX[ADDR_W-1:0];
  localparam integer EST_WORDS_INDEX = EST_WORDS;
  localparam [EST_ADDR_W-1:0] EST_WORDS_PER_SUBBAND = EST_WORDS_INDEX[EST_ADDR_W-1:0];

  // Diagonal entries, row by row
  function [2*WORDS-1:0] diagonal_entries;
    input integer lanes;
    integer row, base;
    begin
      diagonal_entries = {2 * WORDS{1'b0}};
      base = 0;
      for (row = 0; row < lanes; row = row + 1) begin
        diagonal_entries[base] = 1'b1;
        base = base + lanes - row;
      end
    end
  endfunction

  localparam [2*WORDS-1:0] DIAGONAL = diagonal_entries(LANES);

  // Engine states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WAIT = 3'd1;
  localparam [2:0] STATE_READ = 3'd2;
  localparam [2:0] STATE_SUM = 3'd3;
  localparam [2:0] STATE_WRITE = 3'd4;
  localparam [2:0] STATE_EXPONENT = 3'd5;
  localparam [2:0] STATE_NORMALIZE = 3'd6;

  reg  [             2:0] state_reg;
  reg                     first_reg;
  reg                     complete_reg;
  reg                     slot_reg;
  reg  [       TAG_W-1:0] tag_reg;
  reg  [       REC_W-1:0] header_reg;
  reg  [WORD_INDEX_W-1:0] word_reg;
  reg  [      ADDR_W-1:0] addr_reg;
  reg  [      ADDR_W-1:0] base_reg;
  reg  [      WORD_W-1:0] sum_reg;
  reg  [       ACC_W-1:0] largest_reg;
  reg  [       EXP_W-1:0] exponent_reg;

  reg                     last_word_read;
  wire                    last_word = (word_reg == LAST_WORD);
  wire                    normalize_done;

  // Step through one job
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (job_valid) begin
            state_reg <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (capture_done && capture_tag == tag_reg) begin
            state_reg <= STATE_READ;
          end
        end
        STATE_READ: begin
          state_reg <= STATE_SUM;
        end
        STATE_SUM: begin
          state_reg <= STATE_WRITE;
        end
        STATE_WRITE: begin
          if (!last_word) begin
            state_reg <= STATE_READ;
          end else if (complete_reg) begin
            state_reg <= STATE_EXPONENT;
          end else begin
            state_reg <= STATE_IDLE;
          end
        end
        STATE_EXPONENT: begin
          state_reg <= STATE_NORMALIZE;
        end
        STATE_NORMALIZE: begin
          if (normalize_done) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Take the job
  always @(posedge clk) begin
    if (rst) begin
      first_reg    <= 1'b0;
      complete_reg <= 1'b0;
      slot_reg     <= 1'b0;
      tag_reg      <= {TAG_W{1'b0}};
      header_reg   <= {REC_W{1'b0}};
      base_reg     <= {ADDR_W{1'b0}};
    end else if (state_reg == STATE_IDLE && job_valid) begin
      first_reg    <= job_first;
      complete_reg <= job_complete;
      slot_reg     <= job_slot;
      tag_reg      <= job_tag;
      header_reg   <= job_header;
      base_reg     <= WORDS_PER_SUBBAND * {{(ADDR_W - 3) {1'b0}}, job_subband};
    end
  end

  // Walk the words of the subband
  wire start_walk = (state_reg == STATE_WAIT && capture_done && capture_tag == tag_reg) ||
                    (state_reg == STATE_EXPONENT);

  always @(posedge clk) begin
    if (rst) begin
      word_reg <= {WORD_INDEX_W{1'b0}};
      addr_reg <= {ADDR_W{1'b0}};
    end else if (start_walk) begin
      word_reg <= {WORD_INDEX_W{1'b0}};
      addr_reg <= base_reg;
    end else if (state_reg == STATE_WRITE || (state_reg == STATE_NORMALIZE && !last_word_read)) begin
      word_reg <= word_reg + 1'b1;
      addr_reg <= addr_reg + 1'b1;
    end
  end

  // Add the two staged entries to the word that was read, or start the
  // block with them
  wire [WORD_W-1:0] block_rdata;
  wire [WORD_W-1:0] staged;

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      wire [SUM_W-1:0] staged_value = drain_data[part*SUM_W+:SUM_W];
      assign staged[part*ACC_W+:ACC_W] = {{M_MAX{staged_value[SUM_W-1]}}, staged_value};
    end
  endgenerate

  integer component;

  always @(posedge clk) begin
    if (state_reg == STATE_SUM) begin
      for (component = 0; component < 4; component = component + 1) begin
        sum_reg[component*ACC_W+:ACC_W] <= staged[component*ACC_W+:ACC_W] +
            (first_reg ? {ACC_W{1'b0}} : block_rdata[component*ACC_W+:ACC_W]);
      end
    end
  end

  assign drain = (state_reg == STATE_SUM);

  // Track the largest diagonal entry of the block
  wire [1:0] diagonal_pair = DIAGONAL[{word_reg, 1'b0}+:2];
  wire [ACC_W-1:0] low_real = sum_reg[ACC_W-1:0];
  wire [ACC_W-1:0] high_real = sum_reg[2*ACC_W+:ACC_W];
  wire [ACC_W-1:0] low_largest = (diagonal_pair[0] && low_real > largest_reg) ? low_real : largest_reg;
  wire [ACC_W-1:0] pair_largest = (diagonal_pair[1] && high_real > low_largest) ? high_real : low_largest;

  always @(posedge clk) begin
    if (rst || start_walk) begin
      largest_reg <= {ACC_W{1'b0}};
    end else if (state_reg == STATE_WRITE) begin
      largest_reg <= pair_largest;
    end
  end

  // Choose the shift that leaves the largest diagonal entry below 2^30
  function [EXP_W-1:0] exponent_of;
    input [ACC_W-1:0] value;
    integer bit_index;
    begin
      exponent_of = {EXP_W{1'b0}};
      for (bit_index = HEADROOM; bit_index < ACC_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          exponent_of = bit_index[EXP_W-1:0] - HEADROOM[EXP_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      exponent_reg <= {EXP_W{1'b0}};
    end else if (state_reg == STATE_WRITE && last_word) begin
      exponent_reg <= exponent_of(pair_largest);
    end
  end

  // Read the block for normalization, one word per clock
  wire normalize_read = (state_reg == STATE_NORMALIZE) && !last_word_read;

  always @(posedge clk) begin
    if (rst || start_walk) begin
      last_word_read <= 1'b0;
    end else if (normalize_read && last_word) begin
      last_word_read <= 1'b1;
    end
  end

  // Block accumulators, two entries per word
  wire ram_read = (state_reg == STATE_READ && !first_reg) || normalize_read;
  wire ram_write = (state_reg == STATE_WRITE);

  bw_ram_sp #(
      .DEPTH(`BW_SUBBANDS * WORDS),
      .WIDTH(WORD_W)
  ) u_accumulators (
      .clk  (clk),
      .en   (ram_read || ram_write),
      .we   (ram_write),
      .addr (addr_reg),
      .wdata(sum_reg),
      .rdata(block_rdata)
  );

  // Round to nearest at the exponent, halves up
  reg [2:0] norm_valid_reg;
  reg [2:0] norm_last_reg;
  reg [2:0] norm_odd_reg;
  reg [WORD_W-1:0] rounded_reg;
  reg [4*OUT_W-1:0] shifted_reg;
  reg [2*2*OUT_W-1:0] low_pair_reg;
  wire [    ACC_W-1:0] half = (exponent_reg == {EXP_W{1'b0}}) ? {ACC_W{1'b0}} :
                              ({{(ACC_W - 1) {1'b0}}, 1'b1} << (exponent_reg - 1'b1));

  always @(posedge clk) begin
    if (rst || start_walk) begin
      norm_valid_reg <= 3'd0;
    end else begin
      norm_valid_reg <= {norm_valid_reg[1:0], normalize_read};
    end
  end

  always @(posedge clk) begin
    norm_last_reg <= {norm_last_reg[1:0], last_word};
    norm_odd_reg  <= {norm_odd_reg[1:0], word_reg[0]};
  end

  always @(posedge clk) begin
    for (component = 0; component < 4; component = component + 1) begin
      rounded_reg[component*ACC_W+:ACC_W] <= block_rdata[component*ACC_W+:ACC_W] + half;
    end
  end

  // Shift, and keep the low 32 bits, which hold the whole value
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_shift
      wire signed [ACC_W-1:0] shifted = $signed(rounded_reg[part*ACC_W+:ACC_W]) >>> exponent_reg;

      always @(posedge clk) begin
        shifted_reg[part*OUT_W+:OUT_W] <= shifted[OUT_W-1:0];
      end
    end
  endgenerate

  // Pair two block words into one estimate word
  wire gather = norm_valid_reg[2];
  wire gather_odd = norm_odd_reg[2];
  wire gather_last = norm_last_reg[2];

  always @(posedge clk) begin
    if (gather && !gather_odd) begin
      low_pair_reg <= shifted_reg;
    end
  end

  reg                  write_reg;
  reg [EST_ADDR_W-1:0] write_addr_reg;
  reg [     REC_W-1:0] write_data_reg;
  reg                  write_last_reg;
  reg [EST_ADDR_W-1:0] est_base_reg;

  always @(posedge clk) begin
    if (rst) begin
      est_base_reg <= {EST_ADDR_W{1'b0}};
    end else if (state_reg == STATE_IDLE && job_valid) begin
      est_base_reg <= EST_WORDS_PER_SUBBAND * {{(EST_ADDR_W - 3) {1'b0}}, job_subband};
    end
  end

  always @(posedge clk) begin
    if (rst || start_walk) begin
      write_reg      <= 1'b0;
      write_last_reg <= 1'b0;
      write_addr_reg <= {EST_ADDR_W{1'b0}};
    end else begin
      write_reg      <= gather && (gather_odd || gather_last);
      write_last_reg <= gather && gather_last;
      if (write_reg) begin
        write_addr_reg <= write_addr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (gather) begin
      write_data_reg <= gather_odd ? {shifted_reg, low_pair_reg} :
                                     {{(2 * 2 * OUT_W) {1'b0}}, shifted_reg};
    end
  end

  assign normalize_done = write_reg && write_last_reg;
  assign est_write      = write_reg;
  assign est_write_slot = slot_reg;
  assign est_write_addr = est_base_reg + write_addr_reg;
  assign est_write_data = write_data_reg;

  // Put the exponent into the header
  reg [REC_W-1:0] record_header_reg;

  always @(posedge clk) begin
    record_header_reg <= header_reg;
    record_header_reg[`BW_COV_EXPONENT] <= exponent_reg;
  end

  assign record_header = record_header_reg;

endmodule
