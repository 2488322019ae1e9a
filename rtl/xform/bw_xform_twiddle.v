// Twiddle lookup

module bw_xform_twiddle #(
    parameter SPAN   = 1024,
    parameter POS_W  = 12,
    parameter COPIES = 1
) (
    input  wire                   clk,
    input  wire [      POS_W-1:0] position,
    output reg  [16*COPIES-1:0] cosine,
    output reg  [16*COPIES-1:0] sine
);

  localparam SPAN_LOG2 = $clog2(SPAN);
  localparam EXP_W = 12;
  localparam STEP_LOG2 = 10 - SPAN_LOG2;
  localparam OFFSET_W = 9;
  localparam INDEX_W = 10;
  localparam OCTANT_W = 3;
  localparam [INDEX_W-1:0] OCTANT_SIZE = 10'd512;

  reg  [    EXP_W-1:0] exponent_reg;
  reg  [  INDEX_W-1:0] index_reg;
  reg  [ OCTANT_W-1:0] index_octant_reg;
  reg  [         31:0] table_word;
  reg  [         15:0] table_cosine_reg;
  reg  [         15:0] table_sine_reg;
  reg  [ OCTANT_W-1:0] table_octant_reg;

  wire [SPAN_LOG2-1:0] offset = position[SPAN_LOG2-1:0];
  wire                 upper_half = position[SPAN_LOG2];
  wire                 upper_block = position[SPAN_LOG2+1];
  wire [    EXP_W-1:0] offset_wide = {{(EXP_W - SPAN_LOG2) {1'b0}}, offset};
  reg  [    EXP_W-1:0] multiple;

  // Form m x (b_2D + 2 b_D) on the span's grid
  always @* begin
    case ({
      upper_half, upper_block
    })
      2'b00:   multiple = {EXP_W{1'b0}};
      2'b01:   multiple = offset_wide;
      2'b10:   multiple = offset_wide << 1;
      default: multiple = offset_wide + (offset_wide << 1);
    endcase
  end

  always @(posedge clk) begin
    exponent_reg <= multiple << STEP_LOG2;
  end

  // Fold into the first octant
  wire [OCTANT_W-1:0] octant = exponent_reg[EXP_W-1:OFFSET_W];
  wire [ INDEX_W-1:0] low = {1'b0, exponent_reg[OFFSET_W-1:0]};

  always @(posedge clk) begin
    index_reg        <= octant[0] ? (OCTANT_SIZE - low) : low;
    index_octant_reg <= octant;
  end

  // Read the octant table
  always @* begin
    case (index_reg)
      `include "bw_xform_twiddle_table.vh"
      default: table_word = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    table_cosine_reg <= table_word[15:0];
    table_sine_reg   <= table_word[31:16];
    table_octant_reg <= index_octant_reg;
  end

  // Unfold by symmetry
  wire signed [15:0] first = $signed(table_cosine_reg);
  wire signed [15:0] second = $signed(table_sine_reg);

  reg signed [15:0] unfold_cosine;
  reg signed [15:0] unfold_sine;

  always @* begin
    case (table_octant_reg)
      3'd0: begin
        unfold_cosine = first;
        unfold_sine   = second;
      end
      3'd1: begin
        unfold_cosine = second;
        unfold_sine   = first;
      end
      3'd2: begin
        unfold_cosine = -second;
        unfold_sine   = first;
      end
      3'd3: begin
        unfold_cosine = -first;
        unfold_sine   = second;
      end
      3'd4: begin
        unfold_cosine = -first;
        unfold_sine   = -second;
      end
      3'd5: begin
        unfold_cosine = -second;
        unfold_sine   = -first;
      end
      3'd6: begin
        unfold_cosine = second;
        unfold_sine   = -first;
      end
      default: begin
        unfold_cosine = first;
        unfold_sine   = -second;
      end
    endcase
  end

  // Register one copy per group of rotator lanes, to keep the fan-out of
  // each copy to a few multipliers
  integer copy;

  always @(posedge clk) begin
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      cosine[16*copy+:16] <= $unsigned(unfold_cosine);
      sine[16*copy+:16]   <= $unsigned(unfold_sine);
    end
  end

endmodule
