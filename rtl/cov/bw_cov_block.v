// Covariance block accumulators and normalization

`include "bw_defs.vh"

module bw_cov_block #(
    parameter LANES     = 16,
    parameter LOG2N_MAX = 12,

    // Derived
    parameter PRODUCTS  = LANES * (LANES + 1) / 2,
    parameter SUM_W     = 2 * `BW_SAMPLE_W + 1 + LOG2N_MAX - 3,
    parameter WORDS     = (PRODUCTS + 1) / 2,
    parameter EST_WORDS = (PRODUCTS + 3) / 4,
    parameter PAIR_W    = $clog2(PRODUCTS),
    parameter RECORD_W  = $clog2(EST_WORDS)
) (
    input wire clk,
    input wire rst,

    // One job per added period
    input wire                 job_valid,
    input wire [          2:0] job_subband,
    input wire                 job_first,
    input wire                 job_complete,
    input wire                 job_half,
    input wire [`BW_TAG_W-1:0] job_tag,

    // Period sums
    input  wire                 capture_done,
    input  wire [`BW_TAG_W-1:0] capture_tag,
    output wire                 drain,
    input  wire [  8*SUM_W-1:0] drain_data,

    // Scaled pairs into the estimate half, and words into the record buffer
    output wire                     est_write,
    output wire                     est_write_half,
    output wire [              2:0] est_write_subband,
    output wire [       PAIR_W-1:0] est_write_pair,
    output wire [             63:0] est_write_data,
    output wire                     record_write,
    output wire [     RECORD_W-1:0] record_write_addr,
    output wire [    `BW_REC_W-1:0] record_write_data,
    output wire [`BW_COV_EXP_W-1:0] exponent
);

  localparam TAG_W = `BW_TAG_W;
  localparam M_MAX = 7;
  localparam ACC_W = SUM_W + M_MAX;
  localparam WORD_W = 4 * ACC_W;
  localparam WORD_INDEX_W = $clog2(WORDS + 2);
  localparam ADDR_W = $clog2(`BW_SUBBANDS * WORDS);
  localparam OUT_W = `BW_COV_VALUE_W;
  localparam EXP_W = `BW_COV_EXP_W;
  localparam HEADROOM = 30;
  localparam integer LAST_WORD_INDEX = WORDS - 1;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_INDEX_W-1:0];
  localparam integer WORDS_INDEX = WORDS;
  localparam [ADDR_W-1:0] WORDS_PER_SUBBAND = WORDS_INDEX[ADDR_W-1:0];
  localparam [WORD_INDEX_W-1:0] TWO_WORDS = 2;
  localparam integer PAIR_COUNT_INDEX = PRODUCTS;
  localparam [PAIR_W:0] PAIR_COUNT = PAIR_COUNT_INDEX[PAIR_W:0];

  // Diagonal entries, row by row
  function [2*WORDS+1:0] diagonal_entries;
    input integer lanes;
    integer row, base;
    begin
      diagonal_entries = {2 * WORDS + 2{1'b0}};
      base = 0;
      for (row = 0; row < lanes; row = row + 1) begin
        diagonal_entries[base] = 1'b1;
        base = base + lanes - row;
      end
    end
  endfunction

  localparam [2*WORDS+1:0] DIAGONAL = diagonal_entries(LANES);

  // Engine states. The add pass takes two words in five clocks: read both,
  // finish the add of the low one, then write both, so the single port
  // never reads and writes at once.
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_WAIT = 4'd1;
  localparam [3:0] STATE_READ_LOW = 4'd2;
  localparam [3:0] STATE_READ_HIGH = 4'd3;
  localparam [3:0] STATE_ADD_LOW = 4'd4;
  localparam [3:0] STATE_WRITE_LOW = 4'd5;
  localparam [3:0] STATE_WRITE_HIGH = 4'd6;
  localparam [3:0] STATE_EXPONENT = 4'd7;
  localparam [3:0] STATE_NORMALIZE = 4'd8;

  reg [3:0] state_reg;
  reg first_reg;
  reg complete_reg;
  reg half_reg;
  reg [2:0] subband_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [WORD_INDEX_W-1:0] word_reg;
  reg [ADDR_W-1:0] base_reg;
  reg [2*ACC_W*2-1:0] low_sum_reg;
  reg [2*ACC_W*2-1:0] high_sum_reg;
  reg [ACC_W-1:0] largest_reg;
  reg [EXP_W-1:0] exponent_reg;
  reg last_word_read;
  reg normalize_step_reg;

  wire captured = (state_reg == STATE_WAIT) && capture_done && (capture_tag == tag_reg);
  wire high_present = (word_reg + 1'b1 <= LAST_WORD);
  wire last_group = (word_reg + TWO_WORDS > LAST_WORD);
  wire last_word = (word_reg == LAST_WORD);
  wire normalize_done;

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
          if (captured) begin
            state_reg <= STATE_READ_LOW;
          end
        end
        STATE_READ_LOW: begin
          state_reg <= STATE_READ_HIGH;
        end
        STATE_READ_HIGH: begin
          state_reg <= STATE_ADD_LOW;
        end
        STATE_ADD_LOW: begin
          state_reg <= STATE_WRITE_LOW;
        end
        STATE_WRITE_LOW: begin
          state_reg <= STATE_WRITE_HIGH;
        end
        STATE_WRITE_HIGH: begin
          if (!last_group) begin
            state_reg <= STATE_READ_LOW;
          end else if (complete_reg) begin
            state_reg <= STATE_EXPONENT;
          end else begin
            state_reg <= STATE_IDLE;
          end
        end
        STATE_EXPONENT: begin
          state_reg <= STATE_NORMALIZE;
        end
        default: begin
          if (normalize_done) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // Take the job
  always @(posedge clk) begin
    if (rst) begin
      first_reg    <= 1'b0;
      complete_reg <= 1'b0;
      half_reg     <= 1'b0;
      subband_reg  <= 3'd0;
      tag_reg      <= {TAG_W{1'b0}};
      base_reg     <= {ADDR_W{1'b0}};
    end else if (state_reg == STATE_IDLE && job_valid) begin
      first_reg    <= job_first;
      complete_reg <= job_complete;
      half_reg     <= job_half;
      subband_reg  <= job_subband;
      tag_reg      <= job_tag;
      base_reg     <= WORDS_PER_SUBBAND * {{(ADDR_W - 3) {1'b0}}, job_subband};
    end
  end

  // Walk the words of the subband
  wire start_walk = captured || (state_reg == STATE_EXPONENT);
  wire normalize_read = (state_reg == STATE_NORMALIZE) && !last_word_read && !normalize_step_reg;

  always @(posedge clk) begin
    if (rst || start_walk) begin
      word_reg <= {WORD_INDEX_W{1'b0}};
    end else if (state_reg == STATE_WRITE_HIGH) begin
      word_reg <= word_reg + TWO_WORDS;
    end else if (normalize_read) begin
      word_reg <= word_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || start_walk) begin
      last_word_read     <= 1'b0;
      normalize_step_reg <= 1'b0;
    end else if (state_reg == STATE_NORMALIZE) begin
      normalize_step_reg <= !normalize_step_reg;
      if (normalize_read && last_word) begin
        last_word_read <= 1'b1;
      end
    end
  end

  // Add the staged pairs to the words that were read, or start the block
  // with them
  wire [  WORD_W-1:0] block_rdata;
  reg  [  WORD_W-1:0] block_rdata_reg;
  wire [2*WORD_W-1:0] staged;

  genvar part;
  generate
    for (part = 0; part < 8; part = part + 1) begin : g_part
      wire [SUM_W-1:0] staged_value = drain_data[part*SUM_W+:SUM_W];
      assign staged[part*ACC_W+:ACC_W] = {{M_MAX{staged_value[SUM_W-1]}}, staged_value};
    end
  endgenerate

  // Split each add over two clocks, the low half as the word leaves the RAM
  // and the high half with its carry from the registered word, because the
  // RAM's output and a 49-bit add do not fit in one clock
  localparam LOWER_W = ACC_W / 2;
  localparam UPPER_W = ACC_W - LOWER_W;

  reg  [4*(LOWER_W+1)-1:0] lower_reg;
  wire [4*(LOWER_W+1)-1:0] lower_next;
  wire [       WORD_W-1:0] low_next;
  wire [       WORD_W-1:0] high_next;

  generate
    for (part = 0; part < 4; part = part + 1) begin : g_add
      wire [ACC_W-1:0] low_staged = staged[part*ACC_W+:ACC_W];
      wire [ACC_W-1:0] high_staged = staged[(part+4)*ACC_W+:ACC_W];
      wire [ACC_W-1:0] read_now = first_reg ? {ACC_W{1'b0}} : block_rdata[part*ACC_W+:ACC_W];
      wire [ACC_W-1:0] read_before = first_reg ? {ACC_W{1'b0}} : block_rdata_reg[part*ACC_W+:ACC_W];
      wire [ACC_W-1:0] lower_staged = (state_reg == STATE_READ_HIGH) ? low_staged : high_staged;
      wire [LOWER_W:0] lower = lower_reg[part*(LOWER_W+1)+:LOWER_W+1];
      wire [UPPER_W-1:0] carry = {{(UPPER_W - 1) {1'b0}}, lower[LOWER_W]};

      assign lower_next[part*(LOWER_W+1)+:LOWER_W+1] =
          {1'b0, lower_staged[LOWER_W-1:0]} + {1'b0, read_now[LOWER_W-1:0]};
      assign low_next[part*ACC_W+:ACC_W] = {
        low_staged[ACC_W-1:LOWER_W] + read_before[ACC_W-1:LOWER_W] + carry, lower[LOWER_W-1:0]
      };
      assign high_next[part*ACC_W+:ACC_W] = {
        high_staged[ACC_W-1:LOWER_W] + read_before[ACC_W-1:LOWER_W] + carry, lower[LOWER_W-1:0]
      };
    end
  endgenerate

  always @(posedge clk) begin
    block_rdata_reg <= block_rdata;
    lower_reg <= lower_next;
    if (state_reg == STATE_ADD_LOW) begin
      low_sum_reg <= low_next;
    end
    if (state_reg == STATE_WRITE_LOW) begin
      high_sum_reg <= high_next;
    end
  end

  assign drain = (state_reg == STATE_WRITE_LOW);

  // Track the largest diagonal entry of the block
  wire writing_high = (state_reg == STATE_WRITE_HIGH);
  wire [3:0] diagonal_table[0:(1<<WORD_INDEX_W)-1];
  wire [3:0] diagonal_group = diagonal_table[word_reg];

  genvar group;
  generate
    for (group = 0; group < (1 << WORD_INDEX_W); group = group + 1) begin : g_diagonal
      if (2 * group + 3 < 2 * WORDS + 2) begin : g_inside
        assign diagonal_table[group] = DIAGONAL[2*group+:4];
      end else begin : g_outside
        assign diagonal_table[group] = 4'd0;
      end
    end
  endgenerate
  wire [1:0] diagonal_pair = writing_high ? diagonal_group[3:2] : diagonal_group[1:0];
  wire [WORD_W-1:0] written = writing_high ? high_sum_reg : low_sum_reg;
  wire [ACC_W-1:0] low_real = written[ACC_W-1:0];
  wire [ACC_W-1:0] high_real = written[2*ACC_W+:ACC_W];
  wire [ ACC_W-1:0] low_largest =
      (diagonal_pair[0] && low_real > largest_reg) ? low_real : largest_reg;
  wire [ ACC_W-1:0] pair_largest =
      (diagonal_pair[1] && high_real > low_largest) ? high_real : low_largest;
  wire write_low = (state_reg == STATE_WRITE_LOW);
  wire write_high = writing_high && high_present;

  always @(posedge clk) begin
    if (rst || captured) begin
      largest_reg <= {ACC_W{1'b0}};
    end else if (write_low || write_high) begin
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
    end else if (state_reg == STATE_EXPONENT) begin
      exponent_reg <= exponent_of(largest_reg);
    end
  end

  // Block accumulators, two pairs per word
  wire read_low = (state_reg == STATE_READ_LOW) && !first_reg;
  wire read_high = (state_reg == STATE_READ_HIGH) && !first_reg && high_present;
  wire ram_read = read_low || read_high || normalize_read;
  wire ram_write = write_low || write_high;
  wire [WORD_INDEX_W-1:0] word_offset = word_reg + {{(WORD_INDEX_W - 1) {1'b0}},
                                                    (read_high || writing_high)};
  wire [ADDR_W+WORD_INDEX_W-1:0] word_wide = {{ADDR_W{1'b0}}, word_offset};

  bw_ram_sp #(
      .DEPTH(`BW_SUBBANDS * WORDS),
      .WIDTH(WORD_W)
  ) u_accumulators (
      .clk  (clk),
      .en   (!rst && (ram_read || ram_write)),
      .we   (ram_write),
      .addr (base_reg + word_wide[ADDR_W-1:0]),
      .wdata(written),
      .rdata(block_rdata)
  );

  // Round to nearest at the exponent, halves up, then shift and keep the low
  // 32 bits, which hold the whole value
  reg [3:0] norm_valid_reg;
  reg [3:0] norm_last_reg;
  reg [WORD_W-1:0] rounded_reg;
  reg [4*OUT_W-1:0] shifted_reg;
  wire [ACC_W-1:0] half = (exponent_reg == {EXP_W{1'b0}}) ? {ACC_W{1'b0}} :
      ({{(ACC_W - 1) {1'b0}}, 1'b1} << (exponent_reg - 1'b1));

  always @(posedge clk) begin
    if (rst || start_walk) begin
      norm_valid_reg <= 4'd0;
    end else begin
      norm_valid_reg <= {norm_valid_reg[2:0], normalize_read};
    end
  end

  integer component;

  always @(posedge clk) begin
    norm_last_reg <= {norm_last_reg[2:0], last_word};
  end

  // Split the round like the accumulate, the low half as the word leaves the
  // RAM and the high half with its carry from the registered word. The half
  // is decoded into a register, which is ready as the first word leaves the
  // RAM because the exponent is registered in the clock before the first read.
  reg [ACC_W-1:0] half_step_reg;
  reg [4*(LOWER_W+1)-1:0] round_lower_reg;

  always @(posedge clk) begin
    half_step_reg <= half;
    for (component = 0; component < 4; component = component + 1) begin
      round_lower_reg[component*(LOWER_W+1)+:LOWER_W+1] <=
          {1'b0, block_rdata[component*ACC_W+:LOWER_W]} + {1'b0, half_step_reg[LOWER_W-1:0]};
    end
  end

  generate
    for (part = 0; part < 4; part = part + 1) begin : g_round
      wire [  LOWER_W:0] round_lower = round_lower_reg[part*(LOWER_W+1)+:LOWER_W+1];
      wire [UPPER_W-1:0] round_carry = {{(UPPER_W - 1) {1'b0}}, round_lower[LOWER_W]};

      always @(posedge clk) begin
        rounded_reg[part*ACC_W+:ACC_W] <= {
          block_rdata_reg[part*ACC_W+LOWER_W+:UPPER_W] + half_step_reg[ACC_W-1:LOWER_W] + round_carry,
          round_lower[LOWER_W-1:0]
        };
      end
    end
  endgenerate

  generate
    for (part = 0; part < 4; part = part + 1) begin : g_shift
      wire signed [ACC_W-1:0] shifted = $signed(rounded_reg[part*ACC_W+:ACC_W]) >>> exponent_reg;

      always @(posedge clk) begin
        shifted_reg[part*OUT_W+:OUT_W] <= shifted[OUT_W-1:0];
      end
    end
  endgenerate

  // Write the word's two pairs into the subband's estimate RAM, one per
  // clock, and every two words into the record buffer
  wire gather = norm_valid_reg[3];
  wire gather_last = norm_last_reg[3];
  reg [2*OUT_W-1:0] second_pair_reg;
  reg second_valid_reg;
  reg second_last_reg;
  reg [PAIR_W:0] pair_reg;
  reg [2*2*OUT_W-1:0] low_words_reg;
  reg odd_word_reg;
  reg [RECORD_W:0] record_addr_reg;

  always @(posedge clk) begin
    if (rst || start_walk) begin
      second_valid_reg <= 1'b0;
      second_last_reg  <= 1'b0;
      pair_reg         <= {(PAIR_W + 1) {1'b0}};
      odd_word_reg     <= 1'b0;
      record_addr_reg  <= {(RECORD_W + 1) {1'b0}};
    end else begin
      second_valid_reg <= gather;
      second_last_reg  <= gather && gather_last;
      if (gather || second_valid_reg) begin
        pair_reg <= pair_reg + 1'b1;
      end
      if (gather) begin
        odd_word_reg <= !odd_word_reg;
        if (odd_word_reg || gather_last) begin
          record_addr_reg <= record_addr_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gather) begin
      second_pair_reg <= shifted_reg[2*OUT_W+:2*OUT_W];
      if (!odd_word_reg) begin
        low_words_reg <= shifted_reg;
      end
    end
  end

  // The pair count runs past the last pair in a build with an odd count,
  // so the second write of that word is dropped
  wire second_present = (pair_reg < PAIR_COUNT);

  assign normalize_done = second_valid_reg && second_last_reg;
  assign est_write = gather || (second_valid_reg && second_present);
  assign est_write_half = half_reg;
  assign est_write_subband = subband_reg;
  assign est_write_pair = pair_reg[PAIR_W-1:0];
  assign est_write_data = gather ? shifted_reg[2*OUT_W-1:0] : second_pair_reg;
  assign record_write = gather && (odd_word_reg || gather_last);
  assign record_write_addr = record_addr_reg[RECORD_W-1:0];
  assign record_write_data = odd_word_reg ? {shifted_reg, low_words_reg} :
                                            {{(2 * 2 * OUT_W) {1'b0}}, shifted_reg};
  assign exponent = exponent_reg;

endmodule
