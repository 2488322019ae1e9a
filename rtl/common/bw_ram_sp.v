// Single-port RAM

module bw_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam REG_MAX_BITS = 4096;

  // Macro kinds, numbered as in bw_ram_macro
  localparam KIND_256X256 = 0;
  localparam KIND_64X256 = 1;
  localparam KIND_2048X39 = 2;
  localparam KIND_256X32 = 3;

  // Footprint of each macro with its placement halo, in square microns
  localparam AREA_256X256 = 3278;
  localparam AREA_64X256 = 1892;
  localparam AREA_2048X39 = 4151;
  localparam AREA_256X32 = 569;

  function integer tile_count;
    input integer macro_depth;
    input integer macro_width;
    begin
      tile_count = ((DEPTH + macro_depth - 1) / macro_depth) *
                   ((WIDTH + macro_width - 1) / macro_width);
    end
  endfunction

  // Pick the macro with the smallest footprint, the first on a tie
  localparam COST_256X256 = tile_count(256, 256) * AREA_256X256;
  localparam COST_64X256 = tile_count(64, 256) * AREA_64X256;
  localparam COST_2048X39 = tile_count(2048, 39) * AREA_2048X39;
  localparam COST_256X32 = tile_count(256, 32) * AREA_256X32;

  localparam KIND =
      (COST_256X256 <= COST_64X256 && COST_256X256 <= COST_2048X39 &&
       COST_256X256 <= COST_256X32) ? KIND_256X256 :
      (COST_64X256 <= COST_2048X39 && COST_64X256 <= COST_256X32) ? KIND_64X256 :
      (COST_2048X39 <= COST_256X32) ? KIND_2048X39 : KIND_256X32;

  localparam MACRO_DEPTH = (KIND == KIND_64X256) ? 64 : (KIND == KIND_2048X39) ? 2048 : 256;
  localparam MACRO_WIDTH = (KIND == KIND_2048X39) ? 39 : (KIND == KIND_256X32) ? 32 : 256;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam ROW_W = SLICES * MACRO_WIDTH;
  localparam MUX_ROWS = (BANKS > 1) ? (1 << BANK_W) : 1;

  generate
    if (DEPTH * WIDTH > REG_MAX_BITS) begin : g_macros
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row_wdata;
      wire [       ROW_W-1:0] row_rdata  [0:MUX_ROWS-1];
      wire [      BANK_W-1:0] bank;

      // Split the address into bank and macro word
      if (BANKS > 1) begin : g_banks
        assign bank       = addr[ADDR_W-1:MACRO_ADDR_W];
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_full_bank
        assign bank       = 1'b0;
        assign macro_addr = addr;
      end else begin : g_short_bank
        assign bank       = 1'b0;
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      // Pad the word to whole slices
      if (ROW_W > WIDTH) begin : g_pad
        assign row_wdata = {{(ROW_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign row_wdata = wdata;
      end

      genvar bank_index, slice_index;
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_row
        wire bank_en = en && (bank == bank_index);

        for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin : g_slice
          bw_ram_macro #(
              .KIND  (KIND),
              .ADDR_W(MACRO_ADDR_W),
              .WIDTH (MACRO_WIDTH)
          ) u_tile (
              .clk  (clk),
              .en   (bank_en),
              .we   (we),
              .addr (macro_addr),
              .wdata(row_wdata[slice_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(row_rdata[bank_index][slice_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // Steer the bank that was read
      if (BANKS > 1) begin : g_bank_mux
        reg [BANK_W-1:0] read_bank_reg;

        for (
            bank_index = BANKS; bank_index < MUX_ROWS; bank_index = bank_index + 1
        ) begin : g_unused
          assign row_rdata[bank_index] = {ROW_W{1'b0}};
        end

        always @(posedge clk) begin
          if (en) begin
            read_bank_reg <= bank;
          end
        end

        assign rdata = row_rdata[read_bank_reg][WIDTH-1:0];
      end else begin : g_no_bank_mux
        assign rdata = row_rdata[0][WIDTH-1:0];
      end
    end else begin : g_registers
      localparam WORDS = 1 << ADDR_W;

      // The read decodes every address, so words beyond DEPTH read as zero
      // and keep the decoder within the array.
      wire [WIDTH-1:0] word     [0:WORDS-1];
      reg  [WIDTH-1:0] rdata_reg;

      genvar word_index;
      for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_word
        if (word_index < DEPTH) begin : g_stored
          localparam [ADDR_W-1:0] WORD_ADDR = word_index;
          reg [WIDTH-1:0] word_reg;

          always @(posedge clk) begin
            if (en && we && addr == WORD_ADDR) begin
              word_reg <= wdata;
            end
          end

          assign word[word_index] = word_reg;
        end else begin : g_absent
          assign word[word_index] = {WIDTH{1'b0}};
        end
      end

      // Read the old word, then write
      always @(posedge clk) begin
        if (en) begin
          rdata_reg <= word[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
