// Solver reciprocal and reciprocal square root

module bw_null_pivot (
    input  wire        clk,
    input  wire        rst,
    input  wire        cancel,
    input  wire        start_rsqrt,
    input  wire        start_recip,
    input  wire [53:0] pivot_sum,
    input  wire [45:0] form_p,
    input  wire [35:0] form_q,
    output wire        done,
    output wire        fail,
    output wire [23:0] result,
    output wire [ 4:0] pivot_k,
    output wire [ 7:0] scale_shift
);

  localparam SUM_W = 54;
  localparam MANTISSA_W = 24;
  localparam OPERAND_W = 25;
  localparam PRODUCT_W = 50;
  localparam [OPERAND_W-1:0] THREE_HALVES = 25'd12582912;
  localparam [OPERAND_W-1:0] TWO = 25'd8388608;

  // Fixed schedule, the same length for both functions
  localparam [4:0] STEP_IDLE = 5'd0;
  localparam [4:0] STEP_LAST = 5'd16;

  reg [4:0] step_reg;
  reg done_reg;
  reg mode_recip_reg;
  reg fail_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [45:0] p_reg;
  reg [35:0] q_reg;
  reg [5:0] p_msb_reg;
  reg [5:0] q_msb_reg;
  reg p_above_reg;
  reg q_above_reg;
  reg [5:0] p_down_reg;
  reg [5:0] q_down_reg;
  reg [4:0] p_up_reg;
  reg [4:0] q_up_reg;
  reg [4:0] k_reg;
  reg [7:0] shift_reg;
  reg [MANTISSA_W-1:0] mantissa_reg;
  reg [MANTISSA_W-1:0] mantissa_q_reg;
  reg [OPERAND_W-1:0] r_reg;
  reg [OPERAND_W-1:0] x_reg;
  reg [OPERAND_W-1:0] y_reg;
  reg [PRODUCT_W-1:0] product_reg;

  // Highest set bit
  function [5:0] msb;
    input [SUM_W-1:0] value;
    integer bit_index;
    begin
      msb = 6'd0;
      for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          msb = bit_index[5:0];
        end
      end
    end
  endfunction

  // Round right by shift (1 to 63), halves up
  function [SUM_W+9:0] round_right;
    input [SUM_W+9:0] value;
    input [5:0] shift;
    begin
      round_right = (value + ({{(SUM_W + 9) {1'b0}}, 1'b1} << (shift - 6'd1))) >> shift;
    end
  endfunction

  // Mantissa with its top bit at 23, clamped below 2^24, shifted right by
  // down or left by up. The right shift adds the last bit shifted out after
  // the shifter, so that the rounding carry runs through the 24 kept bits
  // and not through the whole word ahead of it.
  function [MANTISSA_W-1:0] normalize;
    input [SUM_W-1:0] value;
    input above;
    input [5:0] down;
    input [4:0] up;
    reg [  SUM_W:0] lowered;
    reg [SUM_W+9:0] raised;
    begin
      if (above) begin
        lowered = {value, 1'b0} >> down;
        if (lowered[SUM_W:MANTISSA_W+1] != 0 || &lowered[MANTISSA_W:0]) begin
          normalize = {MANTISSA_W{1'b1}};
        end else begin
          normalize = lowered[MANTISSA_W:1] + {{(MANTISSA_W - 1) {1'b0}}, lowered[0]};
        end
      end else begin
        raised = {10'd0, value} << up;
        normalize = (raised[SUM_W+9:MANTISSA_W] != 0) ? {MANTISSA_W{1'b1}} : raised[MANTISSA_W-1:0];
      end
    end
  endfunction

  // Round a product by a fixed shift
  function [OPERAND_W-1:0] round_product;
    input [PRODUCT_W-1:0] value;
    input [5:0] shift;
    reg [SUM_W+9:0] rounded;
    begin
      rounded = round_right({{(SUM_W + 10 - PRODUCT_W) {1'b0}}, value}, shift);
      round_product = rounded[OPERAND_W-1:0];
    end
  endfunction

  wire [5:0] sum_msb = msb(sum_reg);
  wire [5:0] p_top = msb({8'd0, p_reg});
  wire [5:0] q_top = msb({18'd0, q_reg});
  wire [5:0] k_wide = (6'd45 - sum_msb) >> 1;
  wire [4:0] k_value = (sum_msb >= 6'd44) ? 5'd0 : k_wide[4:0];
  wire [SUM_W+9:0] pivot_rounded = round_right({10'd0, sum_reg << (2 * k_reg)}, 6'd22);

  wire [23:0] rsqrt_seed;
  wire [23:0] recip_seed;

  bw_null_tables u_tables (
      .rsqrt_index(mantissa_reg[23:18]),
      .recip_index(mantissa_reg[22:17]),
      .rsqrt_seed (rsqrt_seed),
      .recip_seed (recip_seed)
  );

  wire [OPERAND_W-1:0] product_22 = round_product(product_reg, 6'd22);
  wire [OPERAND_W-1:0] product_23 = round_product(product_reg, 6'd23);
  wire [OPERAND_W-1:0] product_24 = round_product(product_reg, 6'd24);

  // Multiplier
  always @(posedge clk) begin
    product_reg <= x_reg * y_reg;
  end

  // Step counter
  always @(posedge clk) begin
    if (rst || cancel) begin
      step_reg <= STEP_IDLE;
      done_reg <= 1'b0;
    end else begin
      done_reg <= step_reg == STEP_LAST;
      if (start_rsqrt || start_recip) begin
        step_reg <= 5'd1;
      end else if (step_reg == STEP_LAST) begin
        step_reg <= STEP_IDLE;
      end else if (step_reg != STEP_IDLE) begin
        step_reg <= step_reg + 5'd1;
      end
    end
  end

  // Capture the operands
  always @(posedge clk) begin
    if (start_rsqrt || start_recip) begin
      mode_recip_reg <= start_recip;
      sum_reg        <= pivot_sum;
      p_reg          <= form_p;
      q_reg          <= form_q;
    end
  end

  // Reciprocal square root, or reciprocal and scale, on the fixed schedule
  always @(posedge clk) begin
    if (!mode_recip_reg) begin
      case (step_reg)
        5'd1: begin
          fail_reg <= $signed(sum_reg) <= 0;
          k_reg    <= k_value;
        end
        5'd2: begin
          mantissa_reg <= (pivot_rounded[SUM_W+9:MANTISSA_W] != 0) ? {MANTISSA_W{1'b1}} :
              pivot_rounded[MANTISSA_W-1:0];
        end
        5'd3: begin
          r_reg <= {1'b0, rsqrt_seed};
        end
        5'd4, 5'd10: begin
          x_reg <= (step_reg == 5'd4) ? r_reg : product_23;
          y_reg <= (step_reg == 5'd4) ? r_reg : product_23;
          if (step_reg == 5'd10) begin
            r_reg <= product_23;
          end
        end
        5'd6, 5'd12: begin
          x_reg <= {1'b0, mantissa_reg};
          y_reg <= product_22;
        end
        5'd8, 5'd14: begin
          x_reg <= r_reg;
          y_reg <= THREE_HALVES - product_24;
        end
        5'd16: begin
          r_reg <= product_23;
        end
        default: begin
        end
      endcase
    end else begin
      // Reciprocal and scale: normalize both forms, seed, two Newton steps, scale
      case (step_reg)
        5'd1: begin
          fail_reg  <= $signed(p_reg) <= 0;
          p_msb_reg <= p_top;
          q_msb_reg <= q_top;

          // Register the shifts of both normalizations to keep their
          // subtraction and its fan-out out of the next clock
          p_above_reg <= p_top > 6'd23;
          q_above_reg <= q_top > 6'd23;
          p_down_reg  <= p_top - 6'd23;
          q_down_reg  <= q_top - 6'd23;
          p_up_reg    <= 5'd23 - p_top[4:0];
          q_up_reg    <= 5'd23 - q_top[4:0];
        end
        5'd2: begin
          mantissa_reg   <= normalize({8'd0, p_reg}, p_above_reg, p_down_reg, p_up_reg);
          mantissa_q_reg <= normalize({18'd0, q_reg}, q_above_reg, q_down_reg, q_up_reg);
          shift_reg      <= {2'b00, p_msb_reg} - {2'b00, q_msb_reg} + 8'd22;
        end
        5'd3: begin
          r_reg <= {1'b0, recip_seed};
        end
        5'd4: begin
          x_reg <= {1'b0, mantissa_reg};
          y_reg <= r_reg;
        end
        5'd6, 5'd10: begin
          x_reg <= r_reg;
          y_reg <= TWO - product_24;
        end
        5'd8: begin
          r_reg <= product_22;
          x_reg <= {1'b0, mantissa_reg};
          y_reg <= product_22;
        end
        5'd12: begin
          r_reg <= product_22;
          x_reg <= {1'b0, mantissa_q_reg};
          y_reg <= product_22;
        end
        5'd14: begin
          r_reg <= product_24;
        end
        default: begin
        end
      endcase
    end
  end

  assign done        = done_reg;
  assign fail        = fail_reg;
  assign result      = r_reg[MANTISSA_W-1:0];
  assign pivot_k     = k_reg;
  assign scale_shift = shift_reg;

endmodule
