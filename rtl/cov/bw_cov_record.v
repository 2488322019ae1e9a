// Covariance record source

`include "bw_defs.vh"

module bw_cov_record #(
    parameter LANES = 16,

    // Derived
    parameter PRODUCTS   = LANES * (LANES + 1) / 2,
    parameter EST_WORDS  = (PRODUCTS + 3) / 4,
    parameter EST_ADDR_W = $clog2(`BW_SUBBANDS * EST_WORDS)
) (
    input wire clk,
    input wire rst,

    // Block to send
    input wire                 start,
    input wire                 start_slot,
    input wire [          2:0] start_subband,
    input wire [`BW_REC_W-1:0] start_header,

    // Estimate words, granted when the port is free
    output wire                  read,
    input  wire                  read_grant,
    output wire                  read_slot,
    output wire [EST_ADDR_W-1:0] read_addr,
    input  wire [ `BW_REC_W-1:0] read_data,

    // Covariance records
    output wire                 m_cov_valid,
    input  wire                 m_cov_ready,
    output wire                 m_cov_first,
    output wire                 m_cov_last,
    output wire [`BW_REC_W-1:0] m_cov_data
);

  localparam REC_W = `BW_REC_W;
  localparam ENTRY_W = 2 * `BW_COV_VALUE_W;
  localparam ELEMENTS = 16;
  localparam PAIRS = `BW_COV_PAIRS;
  localparam BODY = PAIRS / 4;
  localparam WORD_W = 6;
  localparam LANE_W = 3;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_W = REC_W + 2;
  localparam COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam BEAT_W = $clog2(BODY + 1);
  localparam [COUNT_W-1:0] FIFO_LIMIT = FIFO_DEPTH;
  localparam integer LAST_BEAT_INDEX = BODY - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];
  localparam integer EST_WORDS_INDEX = EST_WORDS;
  localparam [EST_ADDR_W-1:0] EST_WORDS_PER_SUBBAND = EST_WORDS_INDEX[EST_ADDR_W-1:0];

  // Place of pair n of the record among the pairs of this build, or -1 for
  // a pair with an element that the build does not have
  function integer place_of;
    input integer pair;
    input integer lanes;
    integer row, base, column;
    begin
      place_of = -1;
      base     = 0;
      for (row = 0; row < ELEMENTS; row = row + 1) begin
        if (pair >= base && pair < base + ELEMENTS - row) begin
          column = row + pair - base;
          if (column < lanes) begin
            place_of = row * lanes - row * (row - 1) / 2 + column - row;
          end
        end
        base = base + ELEMENTS - row;
      end
    end
  endfunction

  // Estimate word of each body beat. In the shipped builds the pairs of one
  // beat always lie in one word.
  function [BODY-1:0] beat_reads;
    input integer lanes;
    integer beat, slot;
    begin
      beat_reads = {BODY{1'b0}};
      for (beat = 0; beat < BODY; beat = beat + 1) begin
        for (slot = 0; slot < 4; slot = slot + 1) begin
          if (place_of(4 * beat + slot, lanes) >= 0) begin
            beat_reads[beat] = 1'b1;
          end
        end
      end
    end
  endfunction

  function [BODY*WORD_W-1:0] beat_words;
    input integer lanes;
    integer beat, slot, place;
    begin
      beat_words = {BODY * WORD_W{1'b0}};
      for (beat = 0; beat < BODY; beat = beat + 1) begin
        for (slot = 3; slot >= 0; slot = slot - 1) begin
          place = place_of(4 * beat + slot, lanes);
          if (place >= 0) begin
            beat_words[beat*WORD_W+:WORD_W] = place[WORD_W+1:2];
          end
        end
      end
    end
  endfunction

  function [BODY*4*LANE_W-1:0] beat_lanes;
    input integer lanes;
    integer beat, slot, place;
    begin
      beat_lanes = {BODY * 4 * LANE_W{1'b0}};
      for (beat = 0; beat < BODY; beat = beat + 1) begin
        for (slot = 0; slot < 4; slot = slot + 1) begin
          place = place_of(4 * beat + slot, lanes);
          beat_lanes[(beat*4+slot)*LANE_W+:LANE_W] = (place >= 0) ? {1'b0, place[1:0]} : 3'd4;
        end
      end
    end
  endfunction

  localparam [BODY-1:0] BEAT_READS = beat_reads(LANES);
  localparam [BODY*WORD_W-1:0] BEAT_WORDS = beat_words(LANES);
  localparam [BODY*4*LANE_W-1:0] BEAT_LANES = beat_lanes(LANES);

  // Source states
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_HEADER = 2'd1;
  localparam [1:0] STATE_BODY = 2'd2;
  localparam [1:0] STATE_FINISH = 2'd3;

  reg [1:0] state_reg;
  reg slot_reg;
  reg [REC_W-1:0] header_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [EST_ADDR_W-1:0] base_reg;
  reg returning_reg;
  reg returning_last_reg;
  reg [BEAT_W-1:0] returning_beat_reg;

  wire fifo_ready;
  wire [COUNT_W-1:0] fifo_count;
  wire room = fifo_ready && (fifo_count + {{(COUNT_W - 1) {1'b0}}, returning_reg}) < FIFO_LIMIT;
  wire beat_reads_word = BEAT_READS[beat_reg];
  wire header_push = (state_reg == STATE_HEADER) && room;
  wire body_read = (state_reg == STATE_BODY) && room && beat_reads_word;
  wire zero_push = (state_reg == STATE_BODY) && room && !beat_reads_word && !returning_reg;
  wire beat_done = (body_read && read_grant) || zero_push;
  wire body_last = (beat_reg == LAST_BEAT);
  wire [WORD_W-1:0] beat_word;

  // Send the header, then the body beats in order
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_HEADER;
          end
        end
        STATE_HEADER: begin
          if (header_push) begin
            state_reg <= STATE_BODY;
          end
        end
        STATE_BODY: begin
          if (beat_done && body_last) begin
            state_reg <= STATE_FINISH;
          end
        end
        default: begin
          if (!returning_reg) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_reg   <= 1'b0;
      header_reg <= {REC_W{1'b0}};
      beat_reg   <= {BEAT_W{1'b0}};
      base_reg   <= {EST_ADDR_W{1'b0}};
    end else if (state_reg == STATE_IDLE && start) begin
      slot_reg   <= start_slot;
      header_reg <= start_header;
      beat_reg   <= {BEAT_W{1'b0}};
      base_reg   <= EST_WORDS_PER_SUBBAND * {{(EST_ADDR_W - 3) {1'b0}}, start_subband};
    end else if (beat_done) begin
      beat_reg <= beat_reg + 1'b1;
    end
  end

  // A word returns in the clock after its read
  always @(posedge clk) begin
    if (rst) begin
      returning_reg      <= 1'b0;
      returning_last_reg <= 1'b0;
      returning_beat_reg <= {BEAT_W{1'b0}};
    end else begin
      returning_reg      <= body_read && read_grant;
      returning_last_reg <= body_last;
      returning_beat_reg <= beat_reg;
    end
  end

  assign read      = body_read;
  assign read_slot = slot_reg;
  wire [EST_ADDR_W+WORD_W-1:0] beat_offset = {{EST_ADDR_W{1'b0}}, beat_word};

  assign read_addr = base_reg + beat_offset[EST_ADDR_W-1:0];

  // Look up the word and the lanes of each beat
  wire [  WORD_W-1:0] word_table[0:(1<<BEAT_W)-1];
  wire [4*LANE_W-1:0] lane_table[0:(1<<BEAT_W)-1];

  genvar beat_index;
  generate
    for (beat_index = 0; beat_index < (1 << BEAT_W); beat_index = beat_index + 1) begin : g_beat
      if (beat_index < BODY) begin : g_body
        assign word_table[beat_index] = BEAT_WORDS[beat_index*WORD_W+:WORD_W];
        assign lane_table[beat_index] = BEAT_LANES[beat_index*4*LANE_W+:4*LANE_W];
      end else begin : g_beyond
        assign word_table[beat_index] = {WORD_W{1'b0}};
        assign lane_table[beat_index] = {4 * LANE_W{1'b0}};
      end
    end
  endgenerate

  assign beat_word = word_table[beat_reg];

  // Place the pairs of the word, zero for absent elements
  wire [4*LANE_W-1:0] returning_lanes = lane_table[returning_beat_reg];
  wire [   REC_W-1:0] body_data;
  wire [ ENTRY_W-1:0] word_entry                                       [0:3];

  genvar position;
  generate
    for (position = 0; position < 4; position = position + 1) begin : g_position
      wire [LANE_W-1:0] source = returning_lanes[position*LANE_W+:LANE_W];

      assign word_entry[position] = read_data[position*ENTRY_W+:ENTRY_W];
      assign body_data[position*ENTRY_W+:ENTRY_W] = source[2] ? {ENTRY_W{1'b0}} : word_entry[source[1:0]];
    end
  endgenerate

  // Queue the beats
  wire fifo_push = header_push || returning_reg || zero_push;
  wire [FIFO_W-1:0] fifo_in = header_push ? {1'b1, 1'b0, header_reg} :
                              returning_reg ? {1'b0, returning_last_reg, body_data} :
                                              {1'b0, body_last, {REC_W{1'b0}}};
  wire [FIFO_W-1:0] fifo_out;

  bw_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fifo_push),
      .s_ready(fifo_ready),
      .s_data (fifo_in),
      .m_valid(m_cov_valid),
      .m_ready(m_cov_ready),
      .m_data (fifo_out),
      .count  (fifo_count)
  );

  assign m_cov_first = fifo_out[FIFO_W-1];
  assign m_cov_last  = fifo_out[FIFO_W-2];
  assign m_cov_data  = fifo_out[REC_W-1:0];

endmodule
