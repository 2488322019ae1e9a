// Covariance record source

`include "bw_defs.vh"

module bw_cov_record #(
    parameter LANES = 16,

    // Derived
    parameter PRODUCTS  = LANES * (LANES + 1) / 2,
    parameter EST_WORDS = (PRODUCTS + 3) / 4,
    parameter RECORD_W  = $clog2(EST_WORDS)
) (
    input wire clk,
    input wire rst,

    // Block to send, one clock before its header leaves
    input wire                 start,
    input wire [`BW_REC_W-1:0] start_header,

    // Record buffer
    output wire                 read,
    output wire [ RECORD_W-1:0] read_addr,
    input  wire [`BW_REC_W-1:0] read_data,

    // Covariance records, one beat per clock
    output wire                 m_cov_valid,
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
  localparam BEAT_W = $clog2(BODY + 1);
  localparam integer LAST_BEAT_INDEX = BODY - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];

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

  // Buffer word of each body beat. In the shipped builds the pairs of one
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

  // Look up the word and the lanes of each beat
  wire [WORD_W-1:0] word_table[0:(1<<BEAT_W)-1];
  wire [4*LANE_W-1:0] lane_table[0:(1<<BEAT_W)-1];
  wire [(1<<BEAT_W)-1:0] read_table;

  genvar beat_index;
  generate
    for (beat_index = 0; beat_index < (1 << BEAT_W); beat_index = beat_index + 1) begin : g_beat
      if (beat_index < BODY) begin : g_body
        assign word_table[beat_index] = BEAT_WORDS[beat_index*WORD_W+:WORD_W];
        assign lane_table[beat_index] = BEAT_LANES[beat_index*4*LANE_W+:4*LANE_W];
        assign read_table[beat_index] = BEAT_READS[beat_index];
      end else begin : g_beyond
        assign word_table[beat_index] = {WORD_W{1'b0}};
        assign lane_table[beat_index] = {4 * LANE_W{1'b0}};
        assign read_table[beat_index] = 1'b0;
      end
    end
  endgenerate

  // Read one buffer word per body beat, from the clock of the start on
  reg               reading_reg;
  reg  [BEAT_W-1:0] beat_reg;
  reg               returning_reg;
  reg  [BEAT_W-1:0] returning_beat_reg;
  wire              reading = start || reading_reg;
  wire [BEAT_W-1:0] read_beat = start ? {BEAT_W{1'b0}} : beat_reg;

  always @(posedge clk) begin
    if (rst) begin
      reading_reg        <= 1'b0;
      beat_reg           <= {BEAT_W{1'b0}};
      returning_reg      <= 1'b0;
      returning_beat_reg <= {BEAT_W{1'b0}};
    end else begin
      reading_reg        <= reading && (read_beat != LAST_BEAT);
      beat_reg           <= read_beat + 1'b1;
      returning_reg      <= reading;
      returning_beat_reg <= read_beat;
    end
  end

  wire [RECORD_W+WORD_W-1:0] word_wide = {{RECORD_W{1'b0}}, word_table[read_beat]};

  assign read      = reading && read_table[read_beat];
  assign read_addr = word_wide[RECORD_W-1:0];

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

  // Send the header in the clock after the start, then the body beats
  reg             out_valid_reg;
  reg             out_first_reg;
  reg             out_last_reg;
  reg [REC_W-1:0] out_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      out_valid_reg <= start || returning_reg;
      out_first_reg <= start;
      out_last_reg  <= !start && returning_reg && (returning_beat_reg == LAST_BEAT);
    end
  end

  always @(posedge clk) begin
    out_data_reg <= start ? start_header : body_data;
  end

  assign m_cov_valid = out_valid_reg;
  assign m_cov_first = out_first_reg;
  assign m_cov_last  = out_last_reg;
  assign m_cov_data  = out_data_reg;

endmodule
