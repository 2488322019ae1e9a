// Coherent record drain

`include "bw_defs.vh"

module bw_coherent_drain #(
    parameter SLOTS = 16,

    // Derived
    parameter DIRS    = `BW_SCHED_STEPS,
    parameter ENTRIES = SLOTS * DIRS,
    parameter ADDR_W  = $clog2(DIRS) + `BW_WIN_INDEX_W - 3,
    parameter WORD_W  = 8 * 50,
    parameter REC_W   = `BW_REC_W
) (
    input wire clk,
    input wire rst,

    // Directions of every bank, entry s * DIRS + hi
    input  wire [      ENTRIES-1:0] done,
    input  wire [ENTRIES*REC_W-1:0] header,
    output wire [      ENTRIES-1:0] drained,

    // Bank read port
    input  wire [       SLOTS-1:0] port_free,
    output wire [       SLOTS-1:0] read_en,
    output wire [      ADDR_W-1:0] read_addr,
    input  wire [SLOTS*WORD_W-1:0] bank_rdata,

    // Coherent records
    output wire             m_coh_valid,
    input  wire             m_coh_ready,
    output wire             m_coh_first,
    output wire             m_coh_last,
    output wire [REC_W-1:0] m_coh_data
);

  localparam DIR_W = $clog2(DIRS);
  localparam SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam ENTRY_W = SLOT_W + DIR_W;
  localparam NUMBERS = `BW_DIRECTIONS;
  localparam NUMBER_W = `BW_DIR_W;
  localparam BEAT_W = 8;
  localparam [BEAT_W-1:0] BEAT_LAST = `BW_BODY_BEATS;
  localparam WORD_INDEX_W = ADDR_W - DIR_W;
  localparam COMPONENTS = WORD_W / 25;
  localparam ACC_W = 25;
  localparam OUT_W = 16;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam FIFO_W = REC_W + 2;
  localparam [FIFO_COUNT_W-1:0] FIFO_LIMIT = FIFO_DEPTH;

  function [NUMBER_W-1:0] lowest;
    input [NUMBERS-1:0] bits;
    integer bit_index;
    begin
      lowest = {NUMBER_W{1'b0}};
      for (bit_index = NUMBERS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (bits[bit_index]) begin
          lowest = bit_index[NUMBER_W-1:0];
        end
      end
    end
  endfunction

  // Order the ready directions by direction number 16 * hi + s
  wire [NUMBERS-1:0] ready_numbers;

  genvar number;
  generate
    for (number = 0; number < NUMBERS; number = number + 1) begin : g_number
      if ((number % 16) < SLOTS) begin : g_present
        assign ready_numbers[number] = done[(number%16)*DIRS+number/16];
      end else begin : g_absent
        assign ready_numbers[number] = 1'b0;
      end
    end
  endgenerate

  // Pick the first ready direction after the one sent last
  reg [NUMBER_W-1:0] last_number_reg;
  wire [ NUMBERS-1:0] after_last = ~(({{(NUMBERS - 1) {1'b0}}, 1'b1} << last_number_reg) |
                                    (({{(NUMBERS - 1) {1'b0}}, 1'b1} << last_number_reg) - 1'b1));
  wire [NUMBERS-1:0] ready_after = ready_numbers & after_last;
  wire [NUMBER_W-1:0] pick = (|ready_after) ? lowest(ready_after) : lowest(ready_numbers);

  // Record sequencer. A record runs from its start until its last beat is
  // accepted, and only then may the next one start.
  reg active_reg;
  reg header_wait_reg;
  reg header_now_reg;
  reg [ENTRY_W-1:0] entry_reg;
  reg [SLOTS-1:0] slot_select_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [3:0] k_reg;
  reg body1_reg;
  reg last1_reg;
  reg [SLOTS-1:0] slot1_reg;
  reg body2_reg;
  reg last2_reg;

  wire [FIFO_COUNT_W-1:0] fifo_count;
  wire fifo_ready;
  wire [FIFO_W-1:0] fifo_out;
  wire fifo_valid;
  wire accept_last = fifo_valid && !rst && m_coh_ready && fifo_out[REC_W];

  wire start = !active_reg && (|ready_numbers);
  wire [SLOT_W-1:0] pick_slot = pick[SLOT_W-1:0];
  wire [DIR_W-1:0] pick_dir = pick[NUMBER_W-1:NUMBER_W-DIR_W];

  // Issue a body beat when the output queue has room for everything in
  // flight and the bank port is free
  wire [FIFO_COUNT_W-1:0] claimed = fifo_count + {{(FIFO_COUNT_W - 1) {1'b0}}, body1_reg} +
                                    {{(FIFO_COUNT_W - 1) {1'b0}}, body2_reg} +
                                    {{(FIFO_COUNT_W - 1) {1'b0}}, header_wait_reg || header_now_reg};
  wire credit = fifo_ready && (claimed < FIFO_LIMIT);
  wire body_left = active_reg && (beat_reg != {BEAT_W{1'b0}}) && (beat_reg <= BEAT_LAST);
  wire [SLOTS-1:0] read_now = (body_left && credit) ? (slot_select_reg & port_free) : {SLOTS{1'b0}};
  wire issue = |read_now;

  integer slot_index;

  always @(posedge clk) begin
    if (rst) begin
      last_number_reg <= {NUMBER_W{1'b1}};
      active_reg      <= 1'b0;
      header_wait_reg <= 1'b0;
      header_now_reg  <= 1'b0;
      entry_reg       <= {ENTRY_W{1'b0}};
      slot_select_reg <= {SLOTS{1'b0}};
      beat_reg        <= {BEAT_W{1'b0}};
    end else begin
      header_wait_reg <= start;
      header_now_reg  <= header_wait_reg;

      if (start) begin
        last_number_reg <= pick;
        active_reg      <= 1'b1;
        entry_reg       <= {pick_slot, pick_dir};
        beat_reg        <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
        for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
          slot_select_reg[slot_index] <= (pick_slot == slot_index[SLOT_W-1:0]);
        end
      end else begin
        if (accept_last) begin
          active_reg <= 1'b0;
        end
        if (issue) begin
          beat_reg <= beat_reg + 1'b1;
        end
      end
    end
  end

  // Header of the record and its k. The header goes out one clock after the
  // first body read, so that the body follows it without a gap.
  wire [REC_W-1:0] header_of[0:(1<<ENTRY_W)-1];

  genvar entry;
  generate
    for (entry = 0; entry < (1 << ENTRY_W); entry = entry + 1) begin : g_header
      if (entry < ENTRIES) begin : g_present
        assign header_of[entry] = header[entry*REC_W+:REC_W];
      end else begin : g_absent
        assign header_of[entry] = {REC_W{1'b0}};
      end
    end
  endgenerate

  wire [REC_W-1:0] header_word = header_of[entry_reg];

  always @(posedge clk) begin
    if (header_wait_reg) begin
      k_reg <= header_word[`BW_COH_K];
    end
  end

  // Stage 1: the bank word arrives, shift each sum by k and keep the bit
  // below for rounding half up
  always @(posedge clk) begin
    if (rst) begin
      body1_reg <= 1'b0;
      body2_reg <= 1'b0;
    end else begin
      body1_reg <= issue;
      body2_reg <= body1_reg;
    end
  end

  always @(posedge clk) begin
    last1_reg <= (beat_reg == BEAT_LAST);
    slot1_reg <= slot_select_reg;
    last2_reg <= last1_reg;
  end

  reg [WORD_W-1:0] word;

  always @(*) begin
    word = {WORD_W{1'b0}};
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      word = word | (bank_rdata[slot_index*WORD_W+:WORD_W] & {WORD_W{slot1_reg[slot_index]}});
    end
  end

  reg [COMPONENTS*(ACC_W+1)-1:0] shifted_reg;

  genvar component;
  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_shift
      wire signed [ACC_W:0] extended = $signed({word[component*ACC_W+:ACC_W], 1'b0});
      wire signed [ACC_W:0] shifted = extended >>> k_reg;

      always @(posedge clk) begin
        shifted_reg[component*(ACC_W+1)+:ACC_W+1] <= $unsigned(shifted);
      end
    end
  endgenerate

  // Stage 2: add the rounding bit and limit to 16 bits
  wire [REC_W-1:0] body_word;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_round
      wire [ACC_W:0] value = shifted_reg[component*(ACC_W+1)+:ACC_W+1];
      wire [ACC_W:0] rounded = {value[ACC_W], value[ACC_W:1]} + {{ACC_W{1'b0}}, value[0]};
      wire           in_range = (rounded[ACC_W:OUT_W-1] == {(ACC_W - OUT_W + 2) {1'b0}}) ||
                                (rounded[ACC_W:OUT_W-1] == {(ACC_W - OUT_W + 2) {1'b1}});
      wire [OUT_W-1:0] limited = rounded[ACC_W] ? 16'h8000 : 16'h7fff;

      assign body_word[component*OUT_W+:OUT_W] = in_range ? rounded[OUT_W-1:0] : limited;
    end
  endgenerate

  // Output queue
  wire             push = body2_reg || header_now_reg;
  wire [REC_W-1:0] push_data = header_now_reg ? header_word : body_word;

  bw_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data ({header_now_reg, body2_reg && last2_reg, push_data}),
      .m_valid(fifo_valid),
      .m_ready(m_coh_ready),
      .m_data (fifo_out),
      .count  (fifo_count)
  );

  // Release the direction in the clock of its last accepted beat
  reg [ENTRIES-1:0] drained_now;

  integer entry_index;

  always @(*) begin
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
      drained_now[entry_index] = accept_last && (entry_reg == entry_index[ENTRY_W-1:0]);
    end
  end

  // Outputs
  assign drained     = drained_now;
  assign read_en     = read_now;
  assign read_addr   = {entry_reg[DIR_W-1:0], beat_reg[WORD_INDEX_W-1:0] - 1'b1};
  assign m_coh_valid = fifo_valid && !rst;
  assign m_coh_first = fifo_out[REC_W+1];
  assign m_coh_last  = fifo_out[REC_W];
  assign m_coh_data  = fifo_out[REC_W-1:0];

endmodule
