// Zadoff-Chu reference generator

`include "bw_defs.vh"

module bw_zc_phase #(
    parameter LOG2N_MAX = 12
) (
    input  wire                   clk,
    input  wire [`BW_LOG2N_W-1:0] log2n,
    input  wire [`BW_INDEX_W-1:0] index,
    input  wire [           11:0] root,
    input  wire [           11:0] nzc,
    input  wire [           11:0] first_bin,
    input  wire [           12:0] length,
    input  wire [           11:0] cyclic_shift,
    input  wire [           25:0] recip,
    input  wire [           15:0] amplitude,
    output wire [           15:0] reference_i,
    output wire [           15:0] reference_q
);

  localparam INDEX_W = LOG2N_MAX;
  localparam SEQUENCE_W = 13;
  localparam TRIANGLE_W = 23;
  localparam PHASE_PRODUCT_W = 24;
  localparam ADDRESS_SCALE = 13;

  // Stage latencies, a split dividend adds one clock
  localparam INDEX_LATENCY = (SEQUENCE_W > 13) ? 5 : 4;
  localparam TRIANGLE_LATENCY = (TRIANGLE_W > 13) ? 5 : 4;
  localparam PHASE_LATENCY = (PHASE_PRODUCT_W > 13) ? 5 : 4;
  localparam ADDRESS_LATENCY = 4;
  localparam ROOT_DELAY = INDEX_LATENCY + 1 + TRIANGLE_LATENCY;
  localparam AMPLITUDE_DELAY = ROOT_DELAY + 1 + PHASE_LATENCY + ADDRESS_LATENCY + 2;
  localparam OCCUPIED_DELAY = AMPLITUDE_DELAY + 1;

  // Place the bin in the occupied band
  wire [INDEX_W-1:0] bin_mask;
  wire [INDEX_W-1:0] offset;

  localparam [31:0] LOG2N_TOP = LOG2N_MAX;

  wire full_size = ({{(32 - `BW_LOG2N_W) {1'b0}}, log2n} >= LOG2N_TOP);

  assign bin_mask = full_size ? {INDEX_W{1'b1}} : ~({INDEX_W{1'b1}} << log2n);
  assign offset   = (index[INDEX_W-1:0] - first_bin[INDEX_W-1:0]) & bin_mask;

  reg [SEQUENCE_W-1:0] sequence_reg;
  (* keep *) reg [SEQUENCE_W-1:0] sequence_copy_reg;
  reg                  occupied_reg;
  reg [          11:0] root_reg;
  reg [          15:0] amplitude_reg;
  reg [          11:0] nzc_reg;
  reg [          25:0] recip_reg;

  always @(posedge clk) begin
    sequence_reg      <= {{(SEQUENCE_W - INDEX_W) {1'b0}}, offset} + {1'b0, cyclic_shift};
    sequence_copy_reg <= {{(SEQUENCE_W - INDEX_W) {1'b0}}, offset} + {1'b0, cyclic_shift};
    occupied_reg      <= ({{(13 - INDEX_W) {1'b0}}, offset} < length) && (nzc != 12'd0);
    root_reg          <= root;
    amplitude_reg     <= amplitude;
    nzc_reg           <= nzc;
    recip_reg         <= recip;
  end

  // Each reduction's quotient, remainder, modulus, reciprocal and a second
  // copy of the remainder
  localparam QUOTIENT_LSB = 0;
  localparam REMAINDER_LSB = 13;
  localparam MODULUS_LSB = 25;
  localparam RECIP_LSB = 37;
  localparam COPY_LSB = 63;
  localparam RESULT_W = 75;

  // Reduce the sequence index
  wire [RESULT_W-1:0] index_result;
  wire [        11:0] index_mod = index_result[REMAINDER_LSB+:12];
  wire [        11:0] index_copy = index_result[COPY_LSB+:12];
  wire [        11:0] index_modulus = index_result[MODULUS_LSB+:12];
  wire [        25:0] index_recip = index_result[RECIP_LSB+:26];

  bw_zc_mod #(
      .DIVIDEND_W(SEQUENCE_W),
      .SCALE     (0)
  ) u_index_mod (
      .clk           (clk),
      .dividend      (sequence_reg),
      .dividend_copy (sequence_copy_reg),
      .modulus       (nzc_reg),
      .recip         (recip_reg),
      .recip_copy    (recip_reg),
      .quotient      (index_result[QUOTIENT_LSB+:13]),
      .remainder     (index_result[REMAINDER_LSB+:12]),
      .remainder_copy(index_result[COPY_LSB+:12]),
      .modulus_out   (index_result[MODULUS_LSB+:12]),
      .recip_out     (index_result[RECIP_LSB+:26])
  );

  // Form the triangle number m (m + 1) / 2
  reg  [TRIANGLE_W-1:0] triangle_reg;
  (* keep *) reg  [TRIANGLE_W-1:0] triangle_copy_reg;
  reg  [          11:0] triangle_modulus_reg;
  reg  [          25:0] triangle_recip_reg;
  (* keep *) reg  [          25:0] triangle_recip_copy_reg;
  wire [  TRIANGLE_W:0] index_wide = {12'd0, index_mod};
  wire [  TRIANGLE_W:0] square_sum = index_wide * index_wide + index_wide;
  wire [  TRIANGLE_W:0] copy_wide = {12'd0, index_copy};
  wire [  TRIANGLE_W:0] copy_sum = copy_wide * copy_wide + copy_wide;

  always @(posedge clk) begin
    triangle_reg            <= square_sum[TRIANGLE_W:1];
    triangle_copy_reg       <= copy_sum[TRIANGLE_W:1];
    triangle_modulus_reg    <= index_modulus;
    triangle_recip_reg      <= index_recip;
    triangle_recip_copy_reg <= index_recip;
  end

  wire [RESULT_W-1:0] triangle_result;
  wire [        11:0] triangle_mod = triangle_result[REMAINDER_LSB+:12];
  wire [        11:0] triangle_copy = triangle_result[COPY_LSB+:12];
  wire [        11:0] triangle_modulus = triangle_result[MODULUS_LSB+:12];
  wire [        25:0] triangle_recip = triangle_result[RECIP_LSB+:26];

  bw_zc_mod #(
      .DIVIDEND_W(TRIANGLE_W),
      .SCALE     (0)
  ) u_triangle_mod (
      .clk           (clk),
      .dividend      (triangle_reg),
      .dividend_copy (triangle_copy_reg),
      .modulus       (triangle_modulus_reg),
      .recip         (triangle_recip_reg),
      .recip_copy    (triangle_recip_copy_reg),
      .quotient      (triangle_result[QUOTIENT_LSB+:13]),
      .remainder     (triangle_result[REMAINDER_LSB+:12]),
      .remainder_copy(triangle_result[COPY_LSB+:12]),
      .modulus_out   (triangle_result[MODULUS_LSB+:12]),
      .recip_out     (triangle_result[RECIP_LSB+:26])
  );

  // Multiply by the root
  wire [11:0] root_delayed;

  bw_zc_delay #(
      .WIDTH(12),
      .DEPTH(ROOT_DELAY)
  ) u_root_delay (
      .clk(clk),
      .in (root_reg),
      .out(root_delayed)
  );

  reg [PHASE_PRODUCT_W-1:0] phase_product_reg;
  (* keep *) reg [PHASE_PRODUCT_W-1:0] phase_product_copy_reg;
  reg [               11:0] phase_modulus_reg;
  reg [               25:0] phase_recip_reg;
  (* keep *) reg [               25:0] phase_recip_copy_reg;

  always @(posedge clk) begin
    phase_product_reg      <= {12'd0, root_delayed} * {12'd0, triangle_mod};
    phase_product_copy_reg <= {12'd0, root_delayed} * {12'd0, triangle_copy};
    phase_modulus_reg      <= triangle_modulus;
    phase_recip_reg        <= triangle_recip;
    phase_recip_copy_reg   <= triangle_recip;
  end

  wire [RESULT_W-1:0] phase_result;
  wire [        11:0] phase = phase_result[REMAINDER_LSB+:12];
  wire [        11:0] phase_copy = phase_result[COPY_LSB+:12];
  wire [        11:0] phase_modulus = phase_result[MODULUS_LSB+:12];
  wire [        25:0] phase_recip = phase_result[RECIP_LSB+:26];

  bw_zc_mod #(
      .DIVIDEND_W(PHASE_PRODUCT_W),
      .SCALE     (0)
  ) u_phase_mod (
      .clk           (clk),
      .dividend      (phase_product_reg),
      .dividend_copy (phase_product_copy_reg),
      .modulus       (phase_modulus_reg),
      .recip         (phase_recip_reg),
      .recip_copy    (phase_recip_copy_reg),
      .quotient      (phase_result[QUOTIENT_LSB+:13]),
      .remainder     (phase_result[REMAINDER_LSB+:12]),
      .remainder_copy(phase_result[COPY_LSB+:12]),
      .modulus_out   (phase_result[MODULUS_LSB+:12]),
      .recip_out     (phase_result[RECIP_LSB+:26])
  );

  // Scale the phase to 8192 steps of the circle
  wire [RESULT_W-1:0] address_result;
  wire [        12:0] half_steps = address_result[QUOTIENT_LSB+:13];

  bw_zc_mod #(
      .DIVIDEND_W(12),
      .SCALE     (ADDRESS_SCALE)
  ) u_address_mod (
      .clk           (clk),
      .dividend      (phase),
      .dividend_copy (phase_copy),
      .modulus       (phase_modulus),
      .recip         (phase_recip),
      .recip_copy    (phase_recip),
      .quotient      (address_result[QUOTIENT_LSB+:13]),
      .remainder     (address_result[REMAINDER_LSB+:12]),
      .remainder_copy(address_result[COPY_LSB+:12]),
      .modulus_out   (address_result[MODULUS_LSB+:12]),
      .recip_out     (address_result[RECIP_LSB+:26])
  );

  // Round to 4096 steps and look up the quarter wave
  wire [13:0] rounded_steps = {1'b0, half_steps} + 14'd1;
  wire [11:0] address = rounded_steps[12:1];
  wire [15:0] table_cosine;
  wire [15:0] table_sine;

  bw_zc_sincos u_sincos (
      .offset(address[9:0]),
      .cosine(table_cosine),
      .sine  (table_sine)
  );

  reg [ 1:0] quarter_reg;
  reg [15:0] table_cosine_reg;
  reg [15:0] table_sine_reg;

  always @(posedge clk) begin
    quarter_reg      <= address[11:10];
    table_cosine_reg <= table_cosine;
    table_sine_reg   <= table_sine;
  end

  // Rotate into the quarter
  localparam [1:0] QUARTER_0 = 2'd0;
  localparam [1:0] QUARTER_1 = 2'd1;
  localparam [1:0] QUARTER_2 = 2'd2;

  reg [15:0] cosine_reg;
  reg [15:0] sine_reg;

  always @(posedge clk) begin
    case (quarter_reg)
      QUARTER_0: begin
        cosine_reg <= table_cosine_reg;
        sine_reg   <= table_sine_reg;
      end
      QUARTER_1: begin
        cosine_reg <= -table_sine_reg;
        sine_reg   <= table_cosine_reg;
      end
      QUARTER_2: begin
        cosine_reg <= -table_cosine_reg;
        sine_reg   <= -table_sine_reg;
      end
      default: begin
        cosine_reg <= table_sine_reg;
        sine_reg   <= -table_cosine_reg;
      end
    endcase
  end

  // Scale by the amplitude
  wire [15:0] amplitude_delayed;
  wire        occupied_delayed;

  bw_zc_delay #(
      .WIDTH(16),
      .DEPTH(AMPLITUDE_DELAY)
  ) u_amplitude_delay (
      .clk(clk),
      .in (amplitude_reg),
      .out(amplitude_delayed)
  );

  bw_zc_delay #(
      .WIDTH(1),
      .DEPTH(OCCUPIED_DELAY)
  ) u_occupied_delay (
      .clk(clk),
      .in (occupied_reg),
      .out(occupied_delayed)
  );

  // Multiply by the upper and lower bytes of the table value apart, because a
  // full 16 by 16 product does not fit one clock at the slow corner
  reg signed [24:0] upper_i_reg;
  reg signed [24:0] upper_q_reg;
  reg        [23:0] lower_i_reg;
  reg        [23:0] lower_q_reg;

  always @(posedge clk) begin
    upper_i_reg <= $signed({9'd0, amplitude_delayed}) * $signed({{17{cosine_reg[15]}}, cosine_reg[15:8]});
    upper_q_reg <= $signed({9'd0, amplitude_delayed}) * $signed({{17{sine_reg[15]}}, sine_reg[15:8]});
    lower_i_reg <= {8'd0, amplitude_delayed} * {16'd0, cosine_reg[7:0]};
    lower_q_reg <= {8'd0, amplitude_delayed} * {16'd0, sine_reg[7:0]};
  end

  // Join the bytes, round, and zero the guard bins
  localparam signed [32:0] SCALE_HALF = 33'sd32768;

  wire signed [32:0] rounded_i = ($signed({{8{upper_i_reg[24]}}, upper_i_reg}) <<< 8) +
      $signed({9'd0, lower_i_reg}) + SCALE_HALF;
  wire signed [32:0] rounded_q = ($signed({{8{upper_q_reg[24]}}, upper_q_reg}) <<< 8) +
      $signed({9'd0, lower_q_reg}) + SCALE_HALF;

  reg [15:0] reference_i_reg;
  reg [15:0] reference_q_reg;

  always @(posedge clk) begin
    reference_i_reg <= occupied_delayed ? rounded_i[31:16] : 16'd0;
    reference_q_reg <= occupied_delayed ? rounded_q[31:16] : 16'd0;
  end

  assign reference_i = reference_i_reg;
  assign reference_q = reference_q_reg;

endmodule
