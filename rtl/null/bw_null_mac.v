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
  localparam SPLIT_W = VALUE_W / 2;
  localparam PART_W = VALUE_W + SPLIT_W;
  localparam TERMS = 6;

  // Ones of the two's complements of the negated partial products
  localparam [SUM_W-1:0] TWO = 2;
  localparam [SUM_W-1:0] FOUR = 4;

  // Operand stage. Every operand is registered once per multiplier, so that
  // no operand net fans out to the partial products of two multipliers.
  reg                      operand_valid_reg;
  reg                      operand_first_reg;
  reg                      operand_last_reg;
  reg                      operand_conj_reg;
  reg signed [VALUE_W-1:0] ac_a_re_reg;
  reg        [VALUE_W-1:0] ac_b_re_reg;
  reg signed [VALUE_W-1:0] bd_a_im_reg;
  reg        [VALUE_W-1:0] bd_b_im_reg;
  reg signed [VALUE_W-1:0] ad_a_re_reg;
  reg        [VALUE_W-1:0] ad_b_im_reg;
  reg signed [VALUE_W-1:0] bc_a_im_reg;
  reg        [VALUE_W-1:0] bc_b_re_reg;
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
    ac_b_re_reg       <= b_re;
    bd_a_im_reg       <= $signed(a_im);
    bd_b_im_reg       <= b_im;
    ad_a_re_reg       <= $signed(a_re);
    ad_b_im_reg       <= b_im;
    bc_a_im_reg       <= $signed(a_im);
    bc_b_re_reg       <= b_re;
    init_re_reg       <= init_re;
    init_im_reg       <= init_im;
    operand_r_reg     <= pivot_r;
    operand_k_reg     <= pivot_k;
  end

  // Multiply a by each half of b
  reg               product_valid_reg;
  reg               product_first_reg;
  reg               product_last_reg;
  reg [        3:0] product_conj_reg;
  reg [ PART_W-1:0] ac_low_reg;
  reg [ PART_W-1:0] ac_high_reg;
  reg [ PART_W-1:0] bd_low_reg;
  reg [ PART_W-1:0] bd_high_reg;
  reg [ PART_W-1:0] ad_low_reg;
  reg [ PART_W-1:0] ad_high_reg;
  reg [ PART_W-1:0] bc_low_reg;
  reg [ PART_W-1:0] bc_high_reg;
  reg [  SUM_W-1:0] product_init_re_reg;
  reg [  SUM_W-1:0] product_init_im_reg;
  reg [VALUE_W-1:0] product_r_reg;
  reg [        4:0] product_k_reg;

  // Multiply by a half of b, widened to the width of a. The widened bits
  // are zeros or copies of the sign, which synthesis takes out of the array.
  function [PART_W-1:0] multiply_low;
    input signed [VALUE_W-1:0] a;
    input [SPLIT_W-1:0] b;
    reg signed [PART_W-1:0] product;
    begin
      product      = a * $signed({{(VALUE_W - SPLIT_W) {1'b0}}, b});
      multiply_low = $unsigned(product);
    end
  endfunction

  function [PART_W-1:0] multiply_high;
    input signed [VALUE_W-1:0] a;
    input [SPLIT_W-1:0] b;
    reg signed [PART_W-1:0] product;
    begin
      product       = a * $signed({{(VALUE_W - SPLIT_W) {b[SPLIT_W-1]}}, b});
      multiply_high = $unsigned(product);
    end
  endfunction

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
    product_conj_reg    <= {4{operand_conj_reg}};
    ac_low_reg          <= multiply_low(ac_a_re_reg, ac_b_re_reg[SPLIT_W-1:0]);
    ac_high_reg         <= multiply_high(ac_a_re_reg, ac_b_re_reg[VALUE_W-1:SPLIT_W]);
    bd_low_reg          <= multiply_low(bd_a_im_reg, bd_b_im_reg[SPLIT_W-1:0]);
    bd_high_reg         <= multiply_high(bd_a_im_reg, bd_b_im_reg[VALUE_W-1:SPLIT_W]);
    ad_low_reg          <= multiply_low(ad_a_re_reg, ad_b_im_reg[SPLIT_W-1:0]);
    ad_high_reg         <= multiply_high(ad_a_re_reg, ad_b_im_reg[VALUE_W-1:SPLIT_W]);
    bc_low_reg          <= multiply_low(bc_a_im_reg, bc_b_re_reg[SPLIT_W-1:0]);
    bc_high_reg         <= multiply_high(bc_a_im_reg, bc_b_re_reg[VALUE_W-1:SPLIT_W]);
    product_init_re_reg <= operand_first_reg ? init_re_reg : {SUM_W{1'b0}};
    product_init_im_reg <= operand_first_reg ? init_im_reg : {SUM_W{1'b0}};
    product_r_reg       <= operand_r_reg;
    product_k_reg       <= operand_k_reg;
  end

  // Reduce the negated product and the initial term to carry-save form.
  // A negated term is inverted, and its one is added in the constant term.
  function [SUM_W-1:0] align_low;
    input [PART_W-1:0] part;
    begin
      align_low = {{(SUM_W - PART_W) {part[PART_W-1]}}, part};
    end
  endfunction

  function [SUM_W-1:0] align_high;
    input [PART_W-1:0] part;
    begin
      align_high = {{(SUM_W - PART_W - SPLIT_W) {part[PART_W-1]}}, part, {SPLIT_W{1'b0}}};
    end
  endfunction

  wire [SUM_W-1:0] conj_re_mask = {SUM_W{product_conj_reg[0]}};
  wire [SUM_W-1:0] conj_im_mask = {SUM_W{product_conj_reg[2]}};
  wire [TERMS*SUM_W-1:0] combine_re_terms = {
    product_conj_reg[1] ? FOUR : TWO,
    align_high(bd_high_reg) ^ conj_re_mask,
    align_low(bd_low_reg) ^ conj_re_mask,
    ~align_high(ac_high_reg),
    ~align_low(ac_low_reg),
    product_init_re_reg
  };
  wire [TERMS*SUM_W-1:0] combine_im_terms = {
    product_conj_reg[3] ? TWO : FOUR,
    align_high(ad_high_reg) ^ ~conj_im_mask,
    align_low(ad_low_reg) ^ ~conj_im_mask,
    ~align_high(bc_high_reg),
    ~align_low(bc_low_reg),
    product_init_im_reg
  };
  wire [2*SUM_W-1:0] combine_re_pair;
  wire [2*SUM_W-1:0] combine_im_pair;

  bw_csa #(
      .TERMS(TERMS),
      .WIDTH(SUM_W)
  ) u_combine_re (
      .terms(combine_re_terms),
      .pair (combine_re_pair)
  );

  bw_csa #(
      .TERMS(TERMS),
      .WIDTH(SUM_W)
  ) u_combine_im (
      .terms(combine_im_terms),
      .pair (combine_im_pair)
  );

  reg               combine_valid_reg;
  reg [        3:0] combine_first_reg;
  reg               combine_last_reg;
  reg [2*SUM_W-1:0] combine_re_reg;
  reg [2*SUM_W-1:0] combine_im_reg;
  reg [VALUE_W-1:0] combine_r_reg;
  reg [        4:0] combine_k_reg;

  always @(posedge clk) begin
    if (rst) begin
      combine_valid_reg <= 1'b0;
    end else begin
      combine_valid_reg <= product_valid_reg;
    end
  end

  always @(posedge clk) begin
    combine_first_reg <= {4{product_first_reg}};
    combine_last_reg  <= product_last_reg;
    combine_re_reg    <= combine_re_pair;
    combine_im_reg    <= combine_im_pair;
    combine_r_reg     <= product_r_reg;
    combine_k_reg     <= product_k_reg;
  end

  // Accumulate. The carry out of the low half is held in a register of its
  // own and taken by the high half in the next clock, to keep each carry
  // chain to 27 bits. A first product starts from the combined words alone,
  // which hold the initial term.
  reg sum_valid_reg;
  reg [LOW_W-1:0] acc_re_low_reg;
  reg [HIGH_W-1:0] acc_re_high_reg;
  reg acc_re_carry_reg;
  reg [LOW_W-1:0] acc_im_low_reg;
  reg [HIGH_W-1:0] acc_im_high_reg;
  reg acc_im_carry_reg;
  reg [VALUE_W-1:0] sum_r_reg;
  reg [4:0] sum_k_reg;

  wire [SUM_W-1:0] base_re = {
    combine_first_reg[1] ? {HIGH_W{1'b0}} : acc_re_high_reg,
    combine_first_reg[0] ? {LOW_W{1'b0}} : acc_re_low_reg
  };
  wire [SUM_W-1:0] base_im = {
    combine_first_reg[3] ? {HIGH_W{1'b0}} : acc_im_high_reg,
    combine_first_reg[2] ? {LOW_W{1'b0}} : acc_im_low_reg
  };
  wire carry_re = !combine_first_reg[1] && acc_re_carry_reg;
  wire carry_im = !combine_first_reg[3] && acc_im_carry_reg;
  wire [2*SUM_W-1:0] acc_re_pair;
  wire [2*SUM_W-1:0] acc_im_pair;

  bw_csa #(
      .TERMS(3),
      .WIDTH(SUM_W)
  ) u_acc_re (
      .terms({combine_re_reg, base_re}),
      .pair (acc_re_pair)
  );

  bw_csa #(
      .TERMS(3),
      .WIDTH(SUM_W)
  ) u_acc_im (
      .terms({combine_im_reg, base_im}),
      .pair (acc_im_pair)
  );

  wire [LOW_W:0] acc_re_low = {1'b0, acc_re_pair[LOW_W-1:0]} + {1'b0, acc_re_pair[SUM_W+:LOW_W]};
  wire [LOW_W:0] acc_im_low = {1'b0, acc_im_pair[LOW_W-1:0]} + {1'b0, acc_im_pair[SUM_W+:LOW_W]};
  wire [HIGH_W-1:0] acc_re_high = acc_re_pair[LOW_W+:HIGH_W] + acc_re_pair[SUM_W+LOW_W+:HIGH_W] +
      {{(HIGH_W - 1) {1'b0}}, carry_re};
  wire [HIGH_W-1:0] acc_im_high = acc_im_pair[LOW_W+:HIGH_W] + acc_im_pair[SUM_W+LOW_W+:HIGH_W] +
      {{(HIGH_W - 1) {1'b0}}, carry_im};

  always @(posedge clk) begin
    if (rst) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= combine_valid_reg & combine_last_reg;
    end
  end

  always @(posedge clk) begin
    if (combine_valid_reg) begin
      acc_re_low_reg   <= acc_re_low[LOW_W-1:0];
      acc_re_carry_reg <= acc_re_low[LOW_W];
      acc_re_high_reg  <= acc_re_high;
      acc_im_low_reg   <= acc_im_low[LOW_W-1:0];
      acc_im_carry_reg <= acc_im_low[LOW_W];
      acc_im_high_reg  <= acc_im_high;
    end
    if (combine_valid_reg & combine_last_reg) begin
      sum_r_reg <= combine_r_reg;
      sum_k_reg <= combine_k_reg;
    end
  end

  // Resolve the pending carry of the accumulator
  wire signed [SUM_W-1:0] acc_re = $signed(
      {acc_re_high_reg + {{(HIGH_W - 1) {1'b0}}, acc_re_carry_reg}, acc_re_low_reg}
  );
  wire signed [SUM_W-1:0] acc_im = $signed(
      {acc_im_high_reg + {{(HIGH_W - 1) {1'b0}}, acc_im_carry_reg}, acc_im_low_reg}
  );

  // Shift by the pivot exponent, one bit short of the rounding
  reg shift_valid_reg;
  reg signed [SHIFT_W-1:0] shift_re_reg;
  reg signed [SHIFT_W-1:0] shift_im_reg;
  reg [VALUE_W-1:0] shift_r_reg;

  wire [4:0] shift_amount = 5'd22 - sum_k_reg;
  wire signed [SUM_W-1:0] shifted_re = acc_re >>> shift_amount;
  wire signed [SUM_W-1:0] shifted_im = acc_im >>> shift_amount;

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

  // Multiply by the reciprocal square root in two halves
  reg              pivot_valid_reg;
  reg [PART_W-1:0] pivot_re_low_reg;
  reg [PART_W-1:0] pivot_re_high_reg;
  reg [PART_W-1:0] pivot_im_low_reg;
  reg [PART_W-1:0] pivot_im_high_reg;
  reg              pivot_clamped_reg;

  always @(posedge clk) begin
    if (rst) begin
      pivot_valid_reg <= 1'b0;
    end else begin
      pivot_valid_reg <= round_valid_reg;
    end
  end

  always @(posedge clk) begin
    pivot_re_low_reg  <= multiply_low(round_re_reg, round_r_re_reg[SPLIT_W-1:0]);
    pivot_re_high_reg <= multiply_low(round_re_reg, round_r_re_reg[VALUE_W-1:SPLIT_W]);
    pivot_im_low_reg  <= multiply_low(round_im_reg, round_r_im_reg[SPLIT_W-1:0]);
    pivot_im_high_reg <= multiply_low(round_im_reg, round_r_im_reg[VALUE_W-1:SPLIT_W]);
    pivot_clamped_reg <= round_clamped_reg;
  end

  // Round by 22 bits and saturate
  localparam PIVOT_W = PRODUCT_W + 1;
  localparam [PIVOT_W-1:0] PIVOT_HALF = 1 << 21;

  reg               scaled_valid_reg;
  reg [VALUE_W-1:0] scaled_re_reg;
  reg [VALUE_W-1:0] scaled_im_reg;
  reg               scaled_clamped_reg;

  function [PIVOT_W-1:0] pivot_low;
    input [PART_W-1:0] part;
    begin
      pivot_low = {{(PIVOT_W - PART_W) {part[PART_W-1]}}, part};
    end
  endfunction

  function [PIVOT_W-1:0] pivot_high;
    input [PART_W-1:0] part;
    begin
      pivot_high = {{(PIVOT_W - PART_W - SPLIT_W) {part[PART_W-1]}}, part, {SPLIT_W{1'b0}}};
    end
  endfunction

  // Return the clamp flag above the value
  function [VALUE_W:0] limit_pivot;
    input [PIVOT_W-1:0] value;
    reg [PIVOT_W-1:0] rounded;
    begin
      rounded = $unsigned($signed(value) >>> 22);
      if (&rounded[PIVOT_W-1:VALUE_W-1] || ~|rounded[PIVOT_W-1:VALUE_W-1]) begin
        limit_pivot = {1'b0, rounded[VALUE_W-1:0]};
      end else if (rounded[PIVOT_W-1]) begin
        limit_pivot = {2'b11, {(VALUE_W - 1) {1'b0}}};
      end else begin
        limit_pivot = {2'b10, {(VALUE_W - 1) {1'b1}}};
      end
    end
  endfunction

  wire [2*PIVOT_W-1:0] pivot_re_pair;
  wire [2*PIVOT_W-1:0] pivot_im_pair;

  bw_csa #(
      .TERMS(3),
      .WIDTH(PIVOT_W)
  ) u_pivot_re (
      .terms({PIVOT_HALF, pivot_high(pivot_re_high_reg), pivot_low(pivot_re_low_reg)}),
      .pair (pivot_re_pair)
  );

  bw_csa #(
      .TERMS(3),
      .WIDTH(PIVOT_W)
  ) u_pivot_im (
      .terms({PIVOT_HALF, pivot_high(pivot_im_high_reg), pivot_low(pivot_im_low_reg)}),
      .pair (pivot_im_pair)
  );

  wire [PIVOT_W-1:0] pivot_re = pivot_re_pair[PIVOT_W-1:0] + pivot_re_pair[PIVOT_W+:PIVOT_W];
  wire [PIVOT_W-1:0] pivot_im = pivot_im_pair[PIVOT_W-1:0] + pivot_im_pair[PIVOT_W+:PIVOT_W];
  wire [  VALUE_W:0] limited_re = limit_pivot(pivot_re);
  wire [  VALUE_W:0] limited_im = limit_pivot(pivot_im);

  always @(posedge clk) begin
    if (rst) begin
      scaled_valid_reg <= 1'b0;
    end else begin
      scaled_valid_reg <= pivot_valid_reg;
    end
  end

  always @(posedge clk) begin
    scaled_re_reg      <= limited_re[VALUE_W-1:0];
    scaled_im_reg      <= limited_im[VALUE_W-1:0];
    scaled_clamped_reg <= pivot_clamped_reg || limited_re[VALUE_W] || limited_im[VALUE_W];
  end

  assign sum_re         = $unsigned(acc_re);
  assign scaled_valid   = scaled_valid_reg;
  assign scaled_re      = scaled_re_reg;
  assign scaled_im      = scaled_im_reg;
  assign scaled_clamped = scaled_clamped_reg;

endmodule
