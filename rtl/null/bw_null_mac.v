// Solver multiply-accumulate lane

module bw_null_mac (
    input  wire        clk,
    input  wire        rst,
    input  wire        op_valid,
    input  wire        op_first,
    input  wire        op_last,
    input  wire        op_conj,
    input  wire [53:0] init_re,
    input  wire [53:0] init_im,
    input  wire [23:0] a_re,
    input  wire [23:0] a_im,
    input  wire [23:0] b_re,
    input  wire [23:0] b_im,
    input  wire [23:0] pivot_r,
    input  wire [ 4:0] pivot_k,
    output wire [53:0] sum_re,
    output wire        scaled_valid,
    output wire [23:0] scaled_re,
    output wire [23:0] scaled_im,
    output wire        scaled_clamped
);

  localparam VALUE_W = 24;
  localparam PRODUCT_W = 48;
  localparam SUM_W = 54;
  localparam SHIFT_W = 34;
  localparam LOW_W = SUM_W / 2;
  localparam HIGH_W = SUM_W - LOW_W;

  // Add with a carry in, by halves, with the upper half summed for both
  // carries of the lower one. The combine and accumulate stages use it, so
  // that their longest carry chain is half the word whichever adder synthesis
  // picks to save area. The extra low bit of each half gives it its carry in.
  function [SUM_W-1:0] add_split;
    input [SUM_W-1:0] augend;
    input [SUM_W-1:0] addend;
    input carry;
    reg [LOW_W+1:0] low;
    reg [ HIGH_W:0] high_plain;
    reg [ HIGH_W:0] high_carried;
    begin
      low          = {1'b0, augend[LOW_W-1:0], carry} + {1'b0, addend[LOW_W-1:0], carry};
      high_plain   = {augend[SUM_W-1:LOW_W], 1'b0} + {addend[SUM_W-1:LOW_W], 1'b0};
      high_carried = {augend[SUM_W-1:LOW_W], 1'b1} + {addend[SUM_W-1:LOW_W], 1'b1};
      add_split    = {low[LOW_W+1] ? high_carried[HIGH_W:1] : high_plain[HIGH_W:1], low[LOW_W:1]};
    end
  endfunction

  // Operand stage. Every operand is registered once per multiplier, so that
  // no operand net fans out to the partial products of two multipliers.
  reg                      operand_valid_reg;
  reg                      operand_first_reg;
  reg                      operand_last_reg;
  reg                      operand_conj_reg;
  reg signed [VALUE_W-1:0] ac_a_re_reg;
  reg signed [VALUE_W-1:0] ac_b_re_reg;
  reg signed [VALUE_W-1:0] bd_a_im_reg;
  reg signed [VALUE_W-1:0] bd_b_im_reg;
  reg signed [VALUE_W-1:0] ad_a_re_reg;
  reg signed [VALUE_W-1:0] ad_b_im_reg;
  reg signed [VALUE_W-1:0] bc_a_im_reg;
  reg signed [VALUE_W-1:0] bc_b_re_reg;
  reg        [  SUM_W-1:0] init_re_reg;
  reg        [  SUM_W-1:0] init_im_reg;
  reg        [VALUE_W-1:0] operand_r_reg;
  reg        [        4:0] operand_k_reg;

  always @(posedge clk) begin
    if (rst) begin
      operand_valid_reg <= 1'b0;
    end else begin
      operand_valid_reg <= op_valid;
    end
  end

  always @(posedge clk) begin
    operand_first_reg <= op_first;
    operand_last_reg  <= op_last;
    operand_conj_reg  <= op_conj;
    ac_a_re_reg       <= $signed(a_re);
    ac_b_re_reg       <= $signed(b_re);
    bd_a_im_reg       <= $signed(a_im);
    bd_b_im_reg       <= $signed(b_im);
    ad_a_re_reg       <= $signed(a_re);
    ad_b_im_reg       <= $signed(b_im);
    bc_a_im_reg       <= $signed(a_im);
    bc_b_re_reg       <= $signed(b_re);
    init_re_reg       <= init_re;
    init_im_reg       <= init_im;
    operand_r_reg     <= pivot_r;
    operand_k_reg     <= pivot_k;
  end

  // Product stage
  reg                        product_valid_reg;
  reg                        product_first_reg;
  reg                        product_last_reg;
  reg                        product_conj_re_reg;
  reg                        product_conj_im_reg;
  reg signed [PRODUCT_W-1:0] ac_reg;
  reg signed [PRODUCT_W-1:0] bd_reg;
  reg signed [PRODUCT_W-1:0] ad_reg;
  reg signed [PRODUCT_W-1:0] bc_reg;
  reg        [    SUM_W-1:0] product_init_re_reg;
  reg        [    SUM_W-1:0] product_init_im_reg;
  reg        [  VALUE_W-1:0] product_r_reg;
  reg        [          4:0] product_k_reg;

  always @(posedge clk) begin
    if (rst) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= operand_valid_reg;
    end
  end

  always @(posedge clk) begin
    product_first_reg   <= operand_first_reg;
    product_last_reg    <= operand_last_reg;
    product_conj_re_reg <= operand_conj_reg;
    product_conj_im_reg <= operand_conj_reg;
    ac_reg              <= ac_a_re_reg * ac_b_re_reg;
    bd_reg              <= bd_a_im_reg * bd_b_im_reg;
    ad_reg              <= ad_a_re_reg * ad_b_im_reg;
    bc_reg              <= bc_a_im_reg * bc_b_re_reg;
    product_init_re_reg <= init_re_reg;
    product_init_im_reg <= init_im_reg;
    product_r_reg       <= operand_r_reg;
    product_k_reg       <= operand_k_reg;
  end

  // Combine into a complex product, conjugating b on request
  reg combine_valid_reg;
  reg combine_first_re_reg;
  reg combine_first_im_reg;
  reg combine_last_reg;
  reg signed [SUM_W-1:0] combine_re_reg;
  reg signed [SUM_W-1:0] combine_im_reg;
  reg [SUM_W-1:0] combine_init_re_reg;
  reg [SUM_W-1:0] combine_init_im_reg;
  reg [VALUE_W-1:0] combine_r_reg;
  reg [4:0] combine_k_reg;

  wire signed [SUM_W-1:0] ac_wide = $signed({{(SUM_W - PRODUCT_W) {ac_reg[PRODUCT_W-1]}}, ac_reg});
  wire signed [SUM_W-1:0] bd_wide = $signed({{(SUM_W - PRODUCT_W) {bd_reg[PRODUCT_W-1]}}, bd_reg});
  wire signed [SUM_W-1:0] ad_wide = $signed({{(SUM_W - PRODUCT_W) {ad_reg[PRODUCT_W-1]}}, ad_reg});
  wire signed [SUM_W-1:0] bc_wide = $signed({{(SUM_W - PRODUCT_W) {bc_reg[PRODUCT_W-1]}}, bc_reg});
  wire [SUM_W-1:0] bd_term = product_conj_re_reg ? $unsigned(bd_wide) : ~$unsigned(bd_wide);
  wire [SUM_W-1:0] ad_term = product_conj_im_reg ? ~$unsigned(ad_wide) : $unsigned(ad_wide);
  wire [SUM_W-1:0] combine_re = add_split($unsigned(ac_wide), bd_term, ~product_conj_re_reg);
  wire [SUM_W-1:0] combine_im = add_split($unsigned(bc_wide), ad_term, product_conj_im_reg);

  always @(posedge clk) begin
    if (rst) begin
      combine_valid_reg <= 1'b0;
    end else begin
      combine_valid_reg <= product_valid_reg;
    end
  end

  always @(posedge clk) begin
    combine_first_re_reg <= product_first_reg;
    combine_first_im_reg <= product_first_reg;
    combine_last_reg     <= product_last_reg;
    combine_re_reg       <= $signed(combine_re);
    combine_im_reg       <= $signed(combine_im);
    combine_init_re_reg  <= product_init_re_reg;
    combine_init_im_reg  <= product_init_im_reg;
    combine_r_reg        <= product_r_reg;
    combine_k_reg        <= product_k_reg;
  end

  // Accumulate, restarting from the initial term on the first product
  reg sum_valid_reg;
  reg signed [SUM_W-1:0] acc_re_reg;
  reg signed [SUM_W-1:0] acc_im_reg;
  reg [VALUE_W-1:0] sum_r_reg;
  reg [4:0] sum_k_reg;

  // Keep one restart flag per component, because a single flag selecting all
  // 108 accumulator bits was the slowest path of the unit. The conjugate flag
  // is split the same way for the same reason.
  wire signed [SUM_W-1:0] base_re = combine_first_re_reg ? $signed(
      combine_init_re_reg
  ) : acc_re_reg;
  wire signed [SUM_W-1:0] base_im = combine_first_im_reg ? $signed(
      combine_init_im_reg
  ) : acc_im_reg;
  wire [SUM_W-1:0] acc_re_next = add_split($unsigned(base_re), ~$unsigned(combine_re_reg), 1'b1);
  wire [SUM_W-1:0] acc_im_next = add_split($unsigned(base_im), ~$unsigned(combine_im_reg), 1'b1);

  always @(posedge clk) begin
    if (rst) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= combine_valid_reg & combine_last_reg;
    end
  end

  always @(posedge clk) begin
    if (combine_valid_reg) begin
      acc_re_reg <= $signed(acc_re_next);
      acc_im_reg <= $signed(acc_im_next);
    end
    if (combine_valid_reg & combine_last_reg) begin
      sum_r_reg <= combine_r_reg;
      sum_k_reg <= combine_k_reg;
    end
  end

  // Shift by the pivot exponent, one bit short of the rounding
  reg                       shift_valid_reg;
  reg signed  [SHIFT_W-1:0] shift_re_reg;
  reg signed  [SHIFT_W-1:0] shift_im_reg;
  reg         [VALUE_W-1:0] shift_r_reg;

  wire        [        4:0] shift_amount = 5'd22 - sum_k_reg;
  wire signed [  SUM_W-1:0] shifted_re = acc_re_reg >>> shift_amount;
  wire signed [  SUM_W-1:0] shifted_im = acc_im_reg >>> shift_amount;

  function [SHIFT_W-1:0] clamp_shifted;
    input [SUM_W-1:0] value;
    begin
      if (&value[SUM_W-1:SHIFT_W-1] || ~|value[SUM_W-1:SHIFT_W-1]) begin
        clamp_shifted = value[SHIFT_W-1:0];
      end else if (value[SUM_W-1]) begin
        clamp_shifted = {1'b1, {(SHIFT_W - 1) {1'b0}}};
      end else begin
        clamp_shifted = {1'b0, {(SHIFT_W - 1) {1'b1}}};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      shift_valid_reg <= 1'b0;
    end else begin
      shift_valid_reg <= sum_valid_reg;
    end
  end

  always @(posedge clk) begin
    shift_re_reg <= $signed(clamp_shifted($unsigned(shifted_re)));
    shift_im_reg <= $signed(clamp_shifted($unsigned(shifted_im)));
    shift_r_reg  <= sum_r_reg;
  end

  // Round half up and saturate to 24 bits
  reg                      round_valid_reg;
  reg signed [VALUE_W-1:0] round_re_reg;
  reg signed [VALUE_W-1:0] round_im_reg;
  reg        [VALUE_W-1:0] round_r_re_reg;
  reg        [VALUE_W-1:0] round_r_im_reg;
  reg                      round_clamped_reg;

  // Return the clamp flag above the value
  function [VALUE_W:0] round_saturate;
    input [SHIFT_W-1:0] value;
    reg [SHIFT_W-1:0] rounded;
    begin
      rounded = $unsigned($signed(value + {{(SHIFT_W - 1) {1'b0}}, 1'b1}) >>> 1);
      if (value == {1'b0, {(SHIFT_W - 1) {1'b1}}}) begin
        rounded = {2'b00, {(SHIFT_W - 2) {1'b1}}};
      end
      if (&rounded[SHIFT_W-1:VALUE_W-1] || ~|rounded[SHIFT_W-1:VALUE_W-1]) begin
        round_saturate = {1'b0, rounded[VALUE_W-1:0]};
      end else if (rounded[SHIFT_W-1]) begin
        round_saturate = {2'b11, {(VALUE_W - 1) {1'b0}}};
      end else begin
        round_saturate = {2'b10, {(VALUE_W - 1) {1'b1}}};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      round_valid_reg <= 1'b0;
    end else begin
      round_valid_reg <= shift_valid_reg;
    end
  end

  wire [VALUE_W:0] round_re = round_saturate($unsigned(shift_re_reg));
  wire [VALUE_W:0] round_im = round_saturate($unsigned(shift_im_reg));

  always @(posedge clk) begin
    round_re_reg      <= $signed(round_re[VALUE_W-1:0]);
    round_im_reg      <= $signed(round_im[VALUE_W-1:0]);
    round_r_re_reg    <= shift_r_reg;
    round_r_im_reg    <= shift_r_reg;
    round_clamped_reg <= round_re[VALUE_W] || round_im[VALUE_W];
  end

  // Multiply by the reciprocal square root, with a copy of it for each of
  // the two multipliers
  reg                       pivot_valid_reg;
  reg signed  [PRODUCT_W:0] pivot_re_reg;
  reg signed  [PRODUCT_W:0] pivot_im_reg;
  reg                       pivot_clamped_reg;

  wire signed [  VALUE_W:0] r_re_signed = $signed({1'b0, round_r_re_reg});
  wire signed [  VALUE_W:0] r_im_signed = $signed({1'b0, round_r_im_reg});

  always @(posedge clk) begin
    if (rst) begin
      pivot_valid_reg <= 1'b0;
    end else begin
      pivot_valid_reg <= round_valid_reg;
    end
  end

  always @(posedge clk) begin
    pivot_re_reg <= $signed({round_re_reg[VALUE_W-1], round_re_reg}) * r_re_signed;
    pivot_im_reg <= $signed({round_im_reg[VALUE_W-1], round_im_reg}) * r_im_signed;
    pivot_clamped_reg <= round_clamped_reg;
  end

  // Round by 22 bits and saturate
  reg               scaled_valid_reg;
  reg [VALUE_W-1:0] scaled_re_reg;
  reg [VALUE_W-1:0] scaled_im_reg;
  reg               scaled_clamped_reg;

  function [VALUE_W:0] round_pivot;
    input [PRODUCT_W:0] value;
    reg [PRODUCT_W:0] rounded;
    begin
      rounded = $unsigned($signed(value + {{(PRODUCT_W - 21) {1'b0}}, 1'b1, 21'd0}) >>> 22);
      if (&rounded[PRODUCT_W:VALUE_W-1] || ~|rounded[PRODUCT_W:VALUE_W-1]) begin
        round_pivot = {1'b0, rounded[VALUE_W-1:0]};
      end else if (rounded[PRODUCT_W]) begin
        round_pivot = {2'b11, {(VALUE_W - 1) {1'b0}}};
      end else begin
        round_pivot = {2'b10, {(VALUE_W - 1) {1'b1}}};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      scaled_valid_reg <= 1'b0;
    end else begin
      scaled_valid_reg <= pivot_valid_reg;
    end
  end

  wire [VALUE_W:0] limited_re = round_pivot($unsigned(pivot_re_reg));
  wire [VALUE_W:0] limited_im = round_pivot($unsigned(pivot_im_reg));

  always @(posedge clk) begin
    scaled_re_reg      <= limited_re[VALUE_W-1:0];
    scaled_im_reg      <= limited_im[VALUE_W-1:0];
    scaled_clamped_reg <= pivot_clamped_reg || limited_re[VALUE_W] || limited_im[VALUE_W];
  end

  assign sum_re         = $unsigned(acc_re_reg);
  assign scaled_valid   = scaled_valid_reg;
  assign scaled_re      = scaled_re_reg;
  assign scaled_im      = scaled_im_reg;
  assign scaled_clamped = scaled_clamped_reg;

endmodule
