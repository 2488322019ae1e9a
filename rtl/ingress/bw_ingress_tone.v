// Ingress tone canceller control

`include "bw_defs.vh"

module bw_ingress_tone #(
    parameter LANES = 16
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire        [`BW_LOG2N_W-1:0] cfg_log2n,
    input  wire                          cfg_tone_enable,
    input  wire        [            3:0] cfg_tone_gain,
    input  wire        [           31:0] cfg_tone_release_level,
    input  wire        [            3:0] cfg_tone_release_periods,
    input  wire                          sop_in,
    input  wire                          tone_hint_valid,
    input  wire        [`BW_INDEX_W-1:0] tone_hint_bin,
    input  wire                          hint_overflow,
    input  wire        [           31:0] hint_freq,
    input  wire                          period_complete,
    input  wire                          period_estimate,
    input  wire                          period_update,
    input  wire        [      LANES-1:0] period_mask,
    input  wire        [      LANES-1:0] period_bad,
    input  wire        [   LANES*16-1:0] lane_z1_i,
    input  wire        [   LANES*16-1:0] lane_z1_q,
    input  wire        [   LANES*16-1:0] lane_z2_i,
    input  wire        [   LANES*16-1:0] lane_z2_q,
    input  wire        [    LANES*4-1:0] lane_shift,
    input  wire        [   LANES*17-1:0] lane_amp_i,
    input  wire        [   LANES*17-1:0] lane_amp_q,
    output wire signed [           15:0] nco_cos,
    output wire signed [           15:0] nco_sin,
    output wire signed [           15:0] cancel_cos,
    output wire signed [           15:0] cancel_sin,
    output wire                          estimate_write,
    output wire                          amp_clear,
    output wire        [            1:0] tone_state,
    output wire        [           31:0] tone_freq
);

  localparam IDX_W = `BW_INDEX_W;
  localparam AMP_W = 17;
  localparam SUM_W = 64;
  localparam POWER_SUM_W = 38;
  localparam CORDIC_W = 24;
  localparam COUNT_W = 7;
  localparam AGE_W = 14;
  localparam CANCEL_DELAY = 3;
  localparam Z_LOW_W = 25;
  localparam Z_HIGH_W = 24;
  localparam AMP_PART_W = AMP_W + 9;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam [6:0] LAST_FEED = LANES[6:0];

  // Canceller states
  localparam [1:0] STATE_OFF = 2'd0;
  localparam [1:0] STATE_ACQUIRING = 2'd1;
  localparam [1:0] STATE_LOCKED = 2'd2;

  // Sequence points, in clocks after the update
  localparam [COUNT_W-1:0] AT_NORMALIZE = 7'd22;
  localparam [COUNT_W-1:0] AT_CORDIC = 7'd24;
  localparam [COUNT_W-1:0] AT_STEP = 7'd49;
  localparam [COUNT_W-1:0] AT_COMMIT = 7'd58;

  localparam [15:0] LOCK_LIMIT = 16'd1024;
  localparam [15:0] UNLOCK_LIMIT = 16'd4096;

  reg [1:0] state_reg;
  reg [31:0] freq_reg;
  wire release_now;
  wire period_tracked;

  // Phase accumulator and table lookup
  reg [31:0] phase_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= 32'd0;
    end else begin
      phase_reg <= phase_reg + freq_reg;
    end
  end

  wire [9:0] sin_address = phase_reg[31:22];
  wire [9:0] cos_address = phase_reg[31:22] + 10'd256;
  wire [8:0] sin_index = sin_address[8] ? 9'd256 - {1'b0, sin_address[7:0]} : {1'b0, sin_address[7:0]};
  wire [8:0] cos_index = cos_address[8] ? 9'd256 - {1'b0, cos_address[7:0]} : {1'b0, cos_address[7:0]};
  wire [15:0] sin_magnitude;
  wire [15:0] cos_magnitude;

  bw_ingress_sine_rom u_sin_rom (
      .index(sin_index),
      .value(sin_magnitude)
  );

  bw_ingress_sine_rom u_cos_rom (
      .index(cos_index),
      .value(cos_magnitude)
  );

  reg signed [15:0] nco_cos_reg;
  reg signed [15:0] nco_sin_reg;
  reg        [31:0] nco_delay_reg[0:CANCEL_DELAY-1];
  integer           stage;

  always @(posedge clk) begin
    nco_sin_reg <= sin_address[9] ? -$signed(sin_magnitude) : $signed(sin_magnitude);
    nco_cos_reg <= cos_address[9] ? -$signed(cos_magnitude) : $signed(cos_magnitude);
    nco_delay_reg[0] <= {nco_sin_reg, nco_cos_reg};
    for (stage = 1; stage < CANCEL_DELAY; stage = stage + 1) begin
      nco_delay_reg[stage] <= nco_delay_reg[stage-1];
    end
  end

  assign nco_cos    = nco_cos_reg;
  assign nco_sin    = nco_sin_reg;
  assign cancel_cos = $signed(nco_delay_reg[CANCEL_DELAY-1][15:0]);
  assign cancel_sin = $signed(nco_delay_reg[CANCEL_DELAY-1][31:16]);

  // Hint history
  reg [AGE_W-1:0] hint_age_reg;
  reg hint_seen_reg;
  reg [IDX_W-1:0] hint_bin_reg;
  reg hint_overflow_reg;

  wire [IDX_W-1:0] bin_mask = (12'd1 << cfg_log2n) - 12'd1;
  wire [AGE_W-1:0] hint_window = (14'd3 << cfg_log2n) >> 1;
  wire [IDX_W-1:0] bin_step = (tone_hint_bin - hint_bin_reg) & bin_mask;
  wire step_same = bin_step == {IDX_W{1'b0}};
  wire step_up = bin_step == 12'd1;
  wire step_down = bin_step == bin_mask;
  wire [5:0] bin_shift = 6'd32 - {2'b00, cfg_log2n};
  wire [5:0] half_shift = 6'd31 - {2'b00, cfg_log2n};
  wire [31:0] start_same = {20'd0, tone_hint_bin} << bin_shift;
  wire [31:0] start_up = {19'd0, hint_bin_reg, 1'b1} << half_shift;
  wire [31:0] start_down = {19'd0, tone_hint_bin, 1'b1} << half_shift;
  wire either_overflow = hint_overflow || hint_overflow_reg;
  wire hint_qualifies = tone_hint_valid && hint_seen_reg && hint_age_reg <= hint_window &&
      (either_overflow || step_same || step_up || step_down) && state_reg == STATE_OFF &&
      cfg_tone_enable;

  always @(posedge clk) begin
    if (rst) begin
      hint_age_reg  <= {AGE_W{1'b0}};
      hint_seen_reg <= 1'b0;
      hint_bin_reg  <= {IDX_W{1'b0}};
      hint_overflow_reg <= 1'b0;
    end else if (tone_hint_valid) begin
      hint_age_reg  <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      hint_seen_reg <= 1'b1;
      hint_bin_reg  <= tone_hint_bin;
      hint_overflow_reg <= hint_overflow;
    end else if (hint_age_reg != {AGE_W{1'b1}}) begin
      hint_age_reg <= hint_age_reg + 1'b1;
    end
  end

  // Pending start
  reg start_pending_reg;
  reg [31:0] start_freq_reg;

  wire start_apply = sop_in && start_pending_reg && cfg_tone_enable && state_reg == STATE_OFF;

  always @(posedge clk) begin
    if (rst || !cfg_tone_enable || start_apply) begin
      start_pending_reg <= 1'b0;
    end else if (hint_qualifies) begin
      start_pending_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (hint_qualifies) begin
      if (either_overflow) begin
        start_freq_reg <= hint_freq;
      end else begin
        start_freq_reg <= step_same ? start_same : (step_up ? start_up : start_down);
      end
    end
  end

  // Sequence after each complete period
  reg  [COUNT_W-1:0] count_reg;
  reg                run_reg;
  reg                eligible_reg;
  reg  [  LANES-1:0] use_reg;

  wire               running = state_reg != STATE_OFF;
  wire               commit_point = run_reg && count_reg == AT_COMMIT;

  always @(posedge clk) begin
    if (rst || !cfg_tone_enable || start_apply) begin
      run_reg   <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else if (period_tracked) begin
      run_reg   <= 1'b1;
      count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (run_reg) begin
      count_reg <= count_reg + 1'b1;
      if (commit_point) begin
        run_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (period_estimate) begin
      eligible_reg <= (period_bad & ~period_mask) == {LANES{1'b0}};
      use_reg <= ~period_mask;
    end
  end

  // Track only periods that opened with the canceller on
  reg tracked_reg;
  reg tracked_end_reg;

  always @(posedge clk) begin
    if (rst) begin
      tracked_reg <= 1'b0;
    end else if (sop_in) begin
      tracked_reg <= (running && cfg_tone_enable && !release_now) || start_apply;
    end else if (amp_clear) begin
      tracked_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tracked_end_reg <= 1'b0;
    end else if (period_complete) begin
      tracked_end_reg <= tracked_reg && !amp_clear;
    end else if (amp_clear) begin
      tracked_end_reg <= 1'b0;
    end
  end

  assign period_tracked = period_update && running && tracked_end_reg;

  assign estimate_write = period_tracked;

  // Select one lane per clock
  wire lane_feed = run_reg && count_reg >= 7'd1 && count_reg <= LAST_FEED;
  wire [COUNT_W-1:0] lane_number = count_reg - 7'd1;
  wire [LANE_W-1:0] lane_select = lane_number[LANE_W-1:0];

  wire [15:0] unpack_z1_i[0:LANES-1];
  wire [15:0] unpack_z1_q[0:LANES-1];
  wire [15:0] unpack_z2_i[0:LANES-1];
  wire [15:0] unpack_z2_q[0:LANES-1];
  wire [3:0] unpack_shift[0:LANES-1];
  wire [AMP_W-1:0] unpack_amp_i[0:LANES-1];
  wire [AMP_W-1:0] unpack_amp_q[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_unpack
      assign unpack_z1_i[lane]  = lane_z1_i[lane*16+:16];
      assign unpack_z1_q[lane]  = lane_z1_q[lane*16+:16];
      assign unpack_z2_i[lane]  = lane_z2_i[lane*16+:16];
      assign unpack_z2_q[lane]  = lane_z2_q[lane*16+:16];
      assign unpack_shift[lane] = lane_shift[lane*4+:4];
      assign unpack_amp_i[lane] = lane_amp_i[lane*AMP_W+:AMP_W];
      assign unpack_amp_q[lane] = lane_amp_q[lane*AMP_W+:AMP_W];
    end
  endgenerate

  // Keep a second copy of the half sums for the cross products
  reg signed [15:0] a_z1_i_reg;
  reg signed [15:0] a_z1_q_reg;
  reg signed [15:0] a_z2_i_reg;
  reg signed [15:0] a_z2_q_reg;
  reg [3:0] a_shift_reg;
  reg signed [15:0] a_z1_i_cross_reg;
  reg signed [15:0] a_z1_q_cross_reg;
  reg signed [15:0] a_z2_i_cross_reg;
  reg signed [15:0] a_z2_q_cross_reg;
  reg signed [AMP_W-1:0] a_amp_i_reg;
  reg signed [AMP_W-1:0] a_amp_q_reg;
  reg a_valid_reg;

  always @(posedge clk) begin
    a_z1_i_reg  <= $signed(unpack_z1_i[lane_select]);
    a_z1_q_reg  <= $signed(unpack_z1_q[lane_select]);
    a_z2_i_reg  <= $signed(unpack_z2_i[lane_select]);
    a_z2_q_reg  <= $signed(unpack_z2_q[lane_select]);
    a_z1_i_cross_reg <= $signed(unpack_z1_i[lane_select]);
    a_z1_q_cross_reg <= $signed(unpack_z1_q[lane_select]);
    a_z2_i_cross_reg <= $signed(unpack_z2_i[lane_select]);
    a_z2_q_cross_reg <= $signed(unpack_z2_q[lane_select]);
    a_shift_reg <= unpack_shift[lane_select];
    a_amp_i_reg <= $signed(unpack_amp_i[lane_select]);
    a_amp_q_reg <= $signed(unpack_amp_q[lane_select]);
  end

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= lane_feed && use_reg[lane_select];
    end
  end

  // Multiply the drift and power terms in partial products of the low and
  // high bytes of one operand
  reg signed [Z_LOW_W-1:0] b_rr_low_reg;
  reg signed [Z_LOW_W-1:0] b_qq_low_reg;
  reg signed [Z_LOW_W-1:0] b_qi_low_reg;
  reg signed [Z_LOW_W-1:0] b_iq_low_reg;
  reg signed [Z_HIGH_W-1:0] b_rr_high_reg;
  reg signed [Z_HIGH_W-1:0] b_qq_high_reg;
  reg signed [Z_HIGH_W-1:0] b_qi_high_reg;
  reg signed [Z_HIGH_W-1:0] b_iq_high_reg;
  reg signed [AMP_PART_W-1:0] b_power_i_low_reg;
  reg signed [AMP_PART_W-1:0] b_power_q_low_reg;
  reg signed [AMP_PART_W-1:0] b_power_i_high_reg;
  reg signed [AMP_PART_W-1:0] b_power_q_high_reg;
  reg [3:0] b_shift_reg;
  reg b_valid_reg;

  wire signed [15:0] z1_i_low = $signed({8'd0, a_z1_i_reg[7:0]});
  wire signed [15:0] z1_q_low = $signed({8'd0, a_z1_q_reg[7:0]});
  wire signed [15:0] z1_i_cross_low = $signed({8'd0, a_z1_i_cross_reg[7:0]});
  wire signed [15:0] z1_q_cross_low = $signed({8'd0, a_z1_q_cross_reg[7:0]});
  wire signed [15:0] z1_i_high = $signed({{8{a_z1_i_reg[15]}}, a_z1_i_reg[15:8]});
  wire signed [15:0] z1_q_high = $signed({{8{a_z1_q_reg[15]}}, a_z1_q_reg[15:8]});
  wire signed [15:0] z1_i_cross_high = $signed({{8{a_z1_i_cross_reg[15]}}, a_z1_i_cross_reg[15:8]});
  wire signed [15:0] z1_q_cross_high = $signed({{8{a_z1_q_cross_reg[15]}}, a_z1_q_cross_reg[15:8]});
  wire signed [AMP_W-1:0] amp_i_low = $signed({{(AMP_W - 8) {1'b0}}, a_amp_i_reg[7:0]});
  wire signed [AMP_W-1:0] amp_q_low = $signed({{(AMP_W - 8) {1'b0}}, a_amp_q_reg[7:0]});
  wire signed [AMP_W-1:0] amp_i_high = $signed({{8{a_amp_i_reg[AMP_W-1]}}, a_amp_i_reg[AMP_W-1:8]});
  wire signed [AMP_W-1:0] amp_q_high = $signed({{8{a_amp_q_reg[AMP_W-1]}}, a_amp_q_reg[AMP_W-1:8]});

  always @(posedge clk) begin
    b_rr_low_reg       <= a_z2_i_reg * z1_i_low;
    b_rr_high_reg      <= a_z2_i_reg * z1_i_high;
    b_qq_low_reg       <= a_z2_q_reg * z1_q_low;
    b_qq_high_reg      <= a_z2_q_reg * z1_q_high;
    b_qi_low_reg       <= a_z2_q_cross_reg * z1_i_cross_low;
    b_qi_high_reg      <= a_z2_q_cross_reg * z1_i_cross_high;
    b_iq_low_reg       <= a_z2_i_cross_reg * z1_q_cross_low;
    b_iq_high_reg      <= a_z2_i_cross_reg * z1_q_cross_high;
    b_power_i_low_reg  <= a_amp_i_reg * amp_i_low;
    b_power_i_high_reg <= a_amp_i_reg * amp_i_high;
    b_power_q_low_reg  <= a_amp_q_reg * amp_q_low;
    b_power_q_high_reg <= a_amp_q_reg * amp_q_high;
    b_shift_reg        <= a_shift_reg;
  end

  // Add the partial products
  reg signed [32:0] c_real_reg;
  reg signed [32:0] c_imag_reg;
  reg [2*AMP_W:0] c_power_reg;
  reg [4:0] c_shift_reg;
  reg c_valid_reg;

  wire [33-1:0] b_rr_low_wide = {{(33 - Z_LOW_W) {b_rr_low_reg[Z_LOW_W-1]}}, b_rr_low_reg};
  wire [33-1:0] b_rr_high_wide = {{(33 - Z_HIGH_W) {b_rr_high_reg[Z_HIGH_W-1]}}, b_rr_high_reg};
  wire [33-1:0] b_qq_low_wide = {{(33 - Z_LOW_W) {b_qq_low_reg[Z_LOW_W-1]}}, b_qq_low_reg};
  wire [33-1:0] b_qq_high_wide = {{(33 - Z_HIGH_W) {b_qq_high_reg[Z_HIGH_W-1]}}, b_qq_high_reg};
  wire [33-1:0] b_qi_low_wide = {{(33 - Z_LOW_W) {b_qi_low_reg[Z_LOW_W-1]}}, b_qi_low_reg};
  wire [33-1:0] b_qi_high_wide = {{(33 - Z_HIGH_W) {b_qi_high_reg[Z_HIGH_W-1]}}, b_qi_high_reg};
  wire [33-1:0] b_iq_low_wide = {{(33 - Z_LOW_W) {b_iq_low_reg[Z_LOW_W-1]}}, b_iq_low_reg};
  wire [33-1:0] b_iq_high_wide = {{(33 - Z_HIGH_W) {b_iq_high_reg[Z_HIGH_W-1]}}, b_iq_high_reg};
  wire [2 * AMP_W + 1-1:0] b_power_i_low_wide = {{(2 * AMP_W + 1 - AMP_PART_W) {b_power_i_low_reg[AMP_PART_W-1]}}, b_power_i_low_reg};
  wire [2 * AMP_W + 1-1:0] b_power_i_high_wide = {{(2 * AMP_W + 1 - AMP_PART_W) {b_power_i_high_reg[AMP_PART_W-1]}}, b_power_i_high_reg};
  wire [2 * AMP_W + 1-1:0] b_power_q_low_wide = {{(2 * AMP_W + 1 - AMP_PART_W) {b_power_q_low_reg[AMP_PART_W-1]}}, b_power_q_low_reg};
  wire [2 * AMP_W + 1-1:0] b_power_q_high_wide = {{(2 * AMP_W + 1 - AMP_PART_W) {b_power_q_high_reg[AMP_PART_W-1]}}, b_power_q_high_reg};
  wire [32:0] c_real_sum;
  wire [32:0] c_imag_sum;
  wire [2*AMP_W:0] c_power_sum;

  bw_sum #(
      .WIDTH(33),
      .TERMS(4)
  ) u_real_sum (
      .terms({b_rr_high_wide << 8, b_rr_low_wide, b_qq_high_wide << 8, b_qq_low_wide}),
      .sum  (c_real_sum)
  );

  // Subtract the second product as its complement plus one
  bw_sum #(
      .WIDTH(33),
      .TERMS(5)
  ) u_imag_sum (
      .terms({b_qi_high_wide << 8, b_qi_low_wide, ~(b_iq_high_wide << 8), ~b_iq_low_wide, 33'd2}),
      .sum  (c_imag_sum)
  );

  bw_sum #(
      .WIDTH(2 * AMP_W + 1),
      .TERMS(4)
  ) u_power_sum (
      .terms({
        b_power_i_high_wide << 8, b_power_i_low_wide, b_power_q_high_wide << 8, b_power_q_low_wide
      }),
      .sum(c_power_sum)
  );

  always @(posedge clk) begin
    c_real_reg  <= $signed(c_real_sum);
    c_imag_reg  <= $signed(c_imag_sum);
    c_power_reg <= c_power_sum;
    c_shift_reg <= {b_shift_reg, 1'b0};
  end

  // Restore the lane scale
  reg signed [SUM_W-1:0] d_real_reg;
  reg signed [SUM_W-1:0] d_imag_reg;
  reg [2*AMP_W:0] d_power_reg;
  reg d_valid_reg;

  wire signed [SUM_W-1:0] c_real_wide = $signed({{(SUM_W - 33) {c_real_reg[32]}}, c_real_reg});
  wire signed [SUM_W-1:0] c_imag_wide = $signed({{(SUM_W - 33) {c_imag_reg[32]}}, c_imag_reg});

  always @(posedge clk) begin
    d_real_reg  <= c_real_wide <<< c_shift_reg;
    d_imag_reg  <= c_imag_wide <<< c_shift_reg;
    d_power_reg <= c_power_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
      d_valid_reg <= c_valid_reg;
    end
  end

  // Sum over the unmasked lanes
  reg signed [      SUM_W-1:0] drift_real_reg;
  reg signed [      SUM_W-1:0] drift_imag_reg;
  reg        [POWER_SUM_W-1:0] power_sum_reg;

  wire [POWER_SUM_W-1:0] power_sum_next;

  bw_sum #(
      .WIDTH(POWER_SUM_W),
      .TERMS(2)
  ) u_power_total (
      .terms({power_sum_reg, {(POWER_SUM_W - 2 * AMP_W - 1) {1'b0}}, d_power_reg}),
      .sum  (power_sum_next)
  );

  always @(posedge clk) begin
    if (period_estimate) begin
      drift_real_reg <= {SUM_W{1'b0}};
      drift_imag_reg <= {SUM_W{1'b0}};
      power_sum_reg  <= {POWER_SUM_W{1'b0}};
    end else if (d_valid_reg) begin
      drift_real_reg <= drift_real_reg + d_real_reg;
      drift_imag_reg <= drift_imag_reg + d_imag_reg;
      power_sum_reg  <= power_sum_next;
    end
  end

  // Normalize the drift for the CORDIC
  wire [SUM_W-2:0] drift_mag = (drift_real_reg[SUM_W-2:0] ^ {(SUM_W - 1) {drift_real_reg[SUM_W-1]}}) |
      (drift_imag_reg[SUM_W-2:0] ^ {(SUM_W - 1) {drift_imag_reg[SUM_W-1]}});
  reg [5:0] drift_shift;
  integer bit_index;

  always @(*) begin
    drift_shift = 6'd0;
    for (bit_index = CORDIC_W - 2; bit_index < SUM_W - 1; bit_index = bit_index + 1) begin
      if (drift_mag[bit_index]) begin
        drift_shift = bit_index[5:0] - 6'd21;
      end
    end
  end

  reg [5:0] drift_shift_reg;
  reg drift_zero_reg;
  reg signed [CORDIC_W-1:0] cordic_x_reg;
  reg signed [CORDIC_W-1:0] cordic_y_reg;

  wire signed [SUM_W-1:0] drift_real_scaled = drift_real_reg >>> drift_shift_reg;
  wire signed [SUM_W-1:0] drift_imag_scaled = drift_imag_reg >>> drift_shift_reg;

  always @(posedge clk) begin
    if (count_reg == AT_NORMALIZE) begin
      drift_shift_reg <= drift_shift;
      drift_zero_reg  <= !(|drift_real_reg) && !(|drift_imag_reg);
    end
    if (count_reg == AT_NORMALIZE + 7'd1) begin
      cordic_x_reg <= $signed(drift_real_scaled[CORDIC_W-1:0]);
      cordic_y_reg <= $signed(drift_imag_scaled[CORDIC_W-1:0]);
    end
  end

  // Angle of the drift
  wire signed [15:0] drift_angle;

  bw_ingress_cordic #(
      .IN_W(CORDIC_W)
  ) u_cordic (
      .clk  (clk),
      .rst  (rst),
      .start(run_reg && count_reg == AT_CORDIC),
      .x_in (cordic_x_reg),
      .y_in (cordic_y_reg),
      .angle(drift_angle)
  );

  // Frequency step
  reg signed [31:0] step_reg;
  reg [15:0] angle_size_reg;

  wire signed [31:0] angle_wide = $signed({{16{drift_angle[15]}}, drift_angle});
  wire signed [31:0] angle_scaled = angle_wide <<< (5'd17 - {1'b0, cfg_log2n});

  always @(posedge clk) begin
    if (count_reg == AT_STEP) begin
      step_reg <= angle_scaled >>> cfg_tone_gain;
      angle_size_reg <= $unsigned(drift_angle[15] ? -drift_angle : drift_angle);
    end
  end

  // Release test
  reg [3:0] release_count_reg;

  wire [31:0] power_sat = (power_sum_reg[POWER_SUM_W-1:32] != {(POWER_SUM_W - 32) {1'b0}}) ?
      32'hffff_ffff : power_sum_reg[31:0];
  wire power_low = power_sat < cfg_tone_release_level;
  wire [3:0] release_next = power_low ? ((release_count_reg == 4'hf) ? 4'hf : release_count_reg + 4'd1) : 4'd0;
  wire [3:0] release_target = (cfg_tone_release_periods == 4'd0) ? 4'd1 : cfg_tone_release_periods;
  wire commit = commit_point && eligible_reg && running;
  assign release_now = commit && release_next >= release_target;

  // Canceller state
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_OFF;
      freq_reg <= 32'd0;
      release_count_reg <= 4'd0;
    end else if (!cfg_tone_enable) begin
      state_reg <= STATE_OFF;
    end else if (start_apply) begin
      state_reg <= STATE_ACQUIRING;
      freq_reg <= start_freq_reg;
      release_count_reg <= 4'd0;
    end else if (commit) begin
      release_count_reg <= release_next;
      if (!drift_zero_reg) begin
        freq_reg <= freq_reg + $unsigned(step_reg);
      end
      if (release_now) begin
        state_reg <= STATE_OFF;
      end else if (!drift_zero_reg && angle_size_reg < LOCK_LIMIT) begin
        state_reg <= STATE_LOCKED;
      end else if (!drift_zero_reg && angle_size_reg >= UNLOCK_LIMIT) begin
        state_reg <= STATE_ACQUIRING;
      end
    end
  end

  assign amp_clear  = !cfg_tone_enable || start_apply || release_now;
  assign tone_state = state_reg;
  assign tone_freq  = freq_reg;

endmodule
