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
  localparam HALF_W = VALUE_W / 2;
  localparam PART_W = VALUE_W + 1;
  localparam PARTS = 4;
  localparam TERMS = 2 * PARTS + 2;

  // Ones of the two's complements of the negated partial products
  localparam [SUM_W-1:0] FOUR = 4;
  localparam [SUM_W-1:0] EIGHT = 8;

  // Multiply two halves, each widened by its sign or by a zero
  function [PART_W-1:0] multiply_half;
    input [HALF_W-1:0] x;
    input x_signed;
    input [HALF_W-1:0] y;
    input y_signed;
    reg signed [  HALF_W:0] x_wide;
    reg signed [  HALF_W:0] y_wide;
    reg signed [PART_W-1:0] result;
    begin
      x_wide        = $signed({x_signed & x[HALF_W-1], x});
      y_wide        = $signed({y_signed & y[HALF_W-1], y});
      result        = x_wide * y_wide;
      multiply_half = $unsigned(result);
    end
  endfunction

  // Place a partial product of halves in the sum
  function [SUM_W-1:0] align_part;
    input [PART_W-1:0] value;
    input integer quarter;
    reg [SUM_W-1:0] wide;
    begin
      wide       = {{(SUM_W - PART_W) {value[PART_W-1]}}, value};
      align_part = wide << (HALF_W * ((quarter / 2) + (quarter % 2)));
    end
  endfunction

  // Operand stage
  reg               operand_valid_reg;
  reg               operand_first_reg;
  reg               operand_last_reg;
  reg               operand_conj_reg;
  reg [  SUM_W-1:0] init_re_reg;
  reg [  SUM_W-1:0] init_im_reg;
  reg [VALUE_W-1:0] operand_r_reg;
  reg [        4:0] operand_k_reg;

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
    init_re_reg       <= init_re;
    init_im_reg       <= init_im;
    operand_r_reg     <= pivot_r;
    operand_k_reg     <= pivot_k;
  end

  // Product stage
  reg               product_valid_reg;
  reg               product_first_reg;
  reg               product_last_reg;
  reg [2*PARTS+1:0] product_conj_reg;
  reg [  SUM_W-1:0] product_init_re_reg;
  reg [  SUM_W-1:0] product_init_im_reg;
  reg [VALUE_W-1:0] product_r_reg;
  reg [        4:0] product_k_reg;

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
    product_conj_reg    <= {(2 * PARTS + 2) {operand_conj_reg}};
    product_init_re_reg <= operand_first_reg ? init_re_reg : {SUM_W{1'b0}};
    product_init_im_reg <= operand_first_reg ? init_im_reg : {SUM_W{1'b0}};
    product_r_reg       <= operand_r_reg;
    product_k_reg       <= operand_k_reg;
  end

  // Form the products ac, bd, ad and bc from four multiplies of halves
  // each. Every multiply has its own copy of its two halves, so that no
  // operand bit drives more than one array of 12 x 12.
  wire [VALUE_W-1:0] multiplicand[0:3];
  wire [VALUE_W-1:0] multiplier[0:3];
  wire [PART_W-1:0] part[0:4*PARTS-1];

  assign multiplicand[0] = a_re;
  assign multiplier[0]   = b_re;
  assign multiplicand[1] = a_im;
  assign multiplier[1]   = b_im;
  assign multiplicand[2] = a_re;
  assign multiplier[2]   = b_im;
  assign multiplicand[3] = a_im;
  assign multiplier[3]   = b_re;

  genvar product, quadrant;
  generate
    for (product = 0; product < 4; product = product + 1) begin : g_product
      for (quadrant = 0; quadrant < PARTS; quadrant = quadrant + 1) begin : g_quadrant
        localparam X_HIGH = quadrant / 2;
        localparam Y_HIGH = quadrant % 2;
        reg [HALF_W-1:0] x_reg;
        reg [HALF_W-1:0] y_reg;
        reg [PART_W-1:0] part_reg;

        always @(posedge clk) begin
          x_reg    <= multiplicand[product][X_HIGH*HALF_W+:HALF_W];
          y_reg    <= multiplier[product][Y_HIGH*HALF_W+:HALF_W];
          part_reg <= multiply_half(x_reg, X_HIGH != 0, y_reg, Y_HIGH != 0);
        end

        assign part[PARTS*product+quadrant] = part_reg;
      end
    end
  endgenerate

  // Reduce the negated complex product, conjugating b on request, and the
  // initial term to carry-save form. A negated term is inverted, and its one
  // is added in the constant term.
  wire [TERMS*SUM_W-1:0] combine_re_terms;
  wire [TERMS*SUM_W-1:0] combine_im_terms;

  assign combine_re_terms[0+:SUM_W] = product_init_re_reg;
  assign combine_re_terms[SUM_W+:SUM_W] = product_conj_reg[PARTS] ? EIGHT : FOUR;
  assign combine_im_terms[0+:SUM_W] = product_init_im_reg;
  assign combine_im_terms[SUM_W+:SUM_W] = product_conj_reg[2*PARTS+1] ? FOUR : EIGHT;

  generate
    for (quadrant = 0; quadrant < PARTS; quadrant = quadrant + 1) begin : g_terms
      wire [SUM_W-1:0] conj_re_mask = {SUM_W{product_conj_reg[quadrant]}};
      wire [SUM_W-1:0] conj_im_mask = {SUM_W{product_conj_reg[PARTS+1+quadrant]}};

      assign combine_re_terms[(2+2*quadrant)*SUM_W+:SUM_W] = ~align_part(part[quadrant], quadrant);
      assign combine_re_terms[(3+2*quadrant)*SUM_W+:SUM_W] = align_part(
          part[PARTS+quadrant], quadrant
      ) ^ conj_re_mask;
      assign combine_im_terms[(2+2*quadrant)*SUM_W+:SUM_W] = ~align_part(
          part[3*PARTS+quadrant], quadrant
      );
      assign combine_im_terms[(3+2*quadrant)*SUM_W+:SUM_W] = align_part(
          part[2*PARTS+quadrant], quadrant
      ) ^ ~conj_im_mask;
    end
  endgenerate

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
  reg round_valid_reg;
  reg round_clamped_reg;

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
    round_clamped_reg <= round_re[VALUE_W] || round_im[VALUE_W];
  end

  // Multiply each component by the reciprocal square root in four multiplies
  // of halves, with a copy of both halves for each
  localparam PIVOT_W = PRODUCT_W + 1;
  localparam [PIVOT_W-1:0] PIVOT_HALF = 1 << 21;

  reg pivot_valid_reg;
  reg pivot_clamped_reg;

  function [PIVOT_W-1:0] align_pivot;
    input [PART_W-1:0] value;
    input integer quarter;
    reg [PIVOT_W-1:0] wide;
    begin
      wide        = {{(PIVOT_W - PART_W) {value[PART_W-1]}}, value};
      align_pivot = wide << (HALF_W * ((quarter / 2) + (quarter % 2)));
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      pivot_valid_reg <= 1'b0;
    end else begin
      pivot_valid_reg <= round_valid_reg;
    end
  end

  always @(posedge clk) begin
    pivot_clamped_reg <= round_clamped_reg;
  end

  wire [  VALUE_W-1:0] round_value[0:1];
  wire [2*PIVOT_W-1:0] pivot_pair [0:1];

  assign round_value[0] = round_re[VALUE_W-1:0];
  assign round_value[1] = round_im[VALUE_W-1:0];

  genvar component;
  generate
    for (component = 0; component < 2; component = component + 1) begin : g_pivot
      wire [(PARTS+1)*PIVOT_W-1:0] terms;

      for (quadrant = 0; quadrant < PARTS; quadrant = quadrant + 1) begin : g_quadrant
        localparam X_HIGH = quadrant / 2;
        localparam Y_HIGH = quadrant % 2;
        reg  [ HALF_W-1:0] x_reg;
        reg  [ HALF_W-1:0] y_reg;
        reg  [ PART_W-1:0] part_reg;
        wire [PIVOT_W-1:0] aligned = align_pivot(part_reg, quadrant);

        always @(posedge clk) begin
          x_reg    <= round_value[component][X_HIGH*HALF_W+:HALF_W];
          y_reg    <= shift_r_reg[Y_HIGH*HALF_W+:HALF_W];
          part_reg <= multiply_half(x_reg, X_HIGH != 0, y_reg, 1'b0);
        end

        assign terms[quadrant*PIVOT_W+:PIVOT_W] = aligned;
      end

      assign terms[PARTS*PIVOT_W+:PIVOT_W] = PIVOT_HALF;

      bw_csa #(
          .TERMS(PARTS + 1),
          .WIDTH(PIVOT_W)
      ) u_csa (
          .terms(terms),
          .pair (pivot_pair[component])
      );
    end
  endgenerate

  // Round by 22 bits and saturate
  reg               scaled_valid_reg;
  reg [VALUE_W-1:0] scaled_re_reg;
  reg [VALUE_W-1:0] scaled_im_reg;
  reg               scaled_clamped_reg;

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

  wire [PIVOT_W-1:0] pivot_re = pivot_pair[0][0+:PIVOT_W] + pivot_pair[0][PIVOT_W+:PIVOT_W];
  wire [PIVOT_W-1:0] pivot_im = pivot_pair[1][0+:PIVOT_W] + pivot_pair[1][PIVOT_W+:PIVOT_W];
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
