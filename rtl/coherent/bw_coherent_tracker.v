// Carrier-offset tracker

`include "bw_defs.vh"

module bw_coherent_tracker #(
    parameter PHASOR_LATENCY = 8
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        window_start,
    input  wire [ 1:0] window_mode,
    input  wire [31:0] window_seed,
    input  wire [ 4:0] window_kp,
    input  wire [ 4:0] window_ki,
    input  wire        window_locked_en,
    input  wire [ 4:0] window_locked_kp,
    input  wire [ 4:0] window_locked_ki,
    input  wire        window_break,
    input  wire        window_parity,
    input  wire        sum_valid,
    input  wire        sum_parity,
    input  wire [47:0] sum_i,
    input  wire [47:0] sum_q,
    input  wire [15:0] cfg_lock_threshold,
    input  wire [ 7:0] cfg_lock_count,
    output wire [15:0] phasor_cos,
    output wire [15:0] phasor_sin,
    output wire [31:0] phase,
    output wire [31:0] frequency,
    output wire [15:0] error,
    output wire        locked,
    output wire        window_locked,
    output wire        event_unlock
);

  // The phasor path has a fixed depth, and a longer latency pads its output
  localparam BASE_LATENCY = 8;
  localparam PAD = PHASOR_LATENCY - BASE_LATENCY;
  localparam STATUS_DELAY = PHASOR_LATENCY - 1;
  localparam HOLD_W = 96;

  // A window's own sum needs its 1,024 bins, so a sum that comes this soon
  // after a window start of its parity belongs to the window before
  localparam [5:0] YOUNG_CLOCKS = 6'd63;

  // Window starts and errors waiting for them
  reg         prev_track_reg;
  reg  [ 1:0] slot_valid_reg;
  reg  [31:0] slot_error_reg;
  reg  [ 1:0] accept_reg;
  reg  [11:0] young_reg;
  reg  [ 1:0] window_track_reg;
  reg  [ 1:0] older_track_reg;

  // Error computation in flight
  reg         job_parity_reg;
  reg         job_live_reg;
  reg         job_track_reg;
  wire        cordic_done;
  wire [15:0] cordic_angle;

  // Error and lock
  reg  [15:0] error_reg;
  reg         locked_reg;
  reg         unlock_reg;
  reg  [ 7:0] below_run_reg;
  reg  [ 7:0] above_run_reg;

  // Classify the window start
  wire        track_mode = window_mode == `BW_COH_MODE_TRACK;
  wire        fixed_mode = window_mode == `BW_COH_MODE_FIXED;
  wire        first_track = track_mode & ~prev_track_reg;
  wire        error_waiting = window_parity ? slot_valid_reg[1] : slot_valid_reg[0];
  wire [15:0] error_waiting_value = window_parity ? slot_error_reg[31:16] : slot_error_reg[15:0];

  // An error is lost when its slot is taken by a later window or a break
  // discards every error that has not been applied
  wire        sum_young = sum_parity ? (young_reg[11:6] != 6'd0) : (young_reg[5:0] != 6'd0);
  wire        sum_accepted = sum_parity ? accept_reg[1] : accept_reg[0];
  wire        sum_cut = window_start & (window_break | (window_parity == sum_parity));
  wire        sum_live = sum_accepted & ~sum_young & ~sum_cut;
  wire        sum_track = sum_young ? older_track_reg[sum_parity] : window_track_reg[sum_parity];
  wire        job_cut = window_start & (window_break | (window_parity == job_parity_reg));

  // Phase error of the window sums
  bw_coherent_cordic u_cordic (
      .clk  (clk),
      .rst  (rst),
      .start(sum_valid),
      .sum_i(sum_i),
      .sum_q(sum_q),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  always @(posedge clk) begin
    if (rst) begin
      job_parity_reg <= 1'b0;
      job_live_reg   <= 1'b0;
      job_track_reg  <= 1'b0;
    end else if (sum_valid) begin
      job_parity_reg <= sum_parity;
      job_live_reg   <= sum_live;
      job_track_reg  <= sum_track;
    end else if (job_cut) begin
      job_live_reg <= 1'b0;
    end
  end

  // Keep the errors for the window start two starts later
  integer parity;
  always @(posedge clk) begin
    if (rst) begin
      prev_track_reg <= 1'b0;
      slot_valid_reg <= 2'b00;
      slot_error_reg <= 32'd0;
      accept_reg <= 2'b00;
      young_reg <= 12'd0;
      window_track_reg <= 2'b00;
      older_track_reg <= 2'b00;
    end else begin
      for (parity = 0; parity < 2; parity = parity + 1) begin
        if (window_start & (window_parity == parity[0])) begin
          slot_valid_reg[parity] <= 1'b0;
          accept_reg[parity] <= 1'b1;
          young_reg[parity*6+:6] <= YOUNG_CLOCKS;
          window_track_reg[parity] <= track_mode;
          older_track_reg[parity] <= window_track_reg[parity];
        end else begin
          if (window_start & window_break) begin
            slot_valid_reg[parity] <= 1'b0;
            accept_reg[parity] <= 1'b0;
          end else if (cordic_done & job_live_reg & (job_parity_reg == parity[0])) begin
            slot_valid_reg[parity] <= 1'b1;
            slot_error_reg[parity*16+:16] <= cordic_angle;
          end
          if (young_reg[parity*6+:6] != 6'd0) begin
            young_reg[parity*6+:6] <= young_reg[parity*6+:6] - 6'd1;
          end
        end
      end
      if (window_start) begin
        prev_track_reg <= track_mode;
      end
    end
  end

  // Count the lock runs on errors of tracking windows
  wire [16:0] error_magnitude = cordic_angle[15] ? 17'd0 - {1'b1, cordic_angle} :
                                                   {1'b0, cordic_angle};
  wire below = error_magnitude < {1'b0, cfg_lock_threshold};
  wire [7:0] run_limit = (cfg_lock_count == 8'd0) ? 8'd1 : cfg_lock_count;
  wire [7:0] below_run_next = below_run_reg + {7'd0, below_run_reg != 8'hFF};
  wire [7:0] above_run_next = above_run_reg + {7'd0, above_run_reg != 8'hFF};
  // Ignore an error that finishes in or after a window start out of tracking mode
  wire clear_lock = window_start & ~track_mode;
  wire lock_error = cordic_done & job_track_reg & prev_track_reg & ~clear_lock;
  wire lose_lock = lock_error & ~below & (above_run_next >= run_limit);

  always @(posedge clk) begin
    if (rst) begin
      error_reg <= 16'd0;
      locked_reg <= 1'b0;
      unlock_reg <= 1'b0;
      below_run_reg <= 8'd0;
      above_run_reg <= 8'd0;
    end else begin
      if (cordic_done) begin
        error_reg <= cordic_angle;
      end
      unlock_reg <= lose_lock & locked_reg;
      if (clear_lock) begin
        locked_reg <= 1'b0;
        below_run_reg <= 8'd0;
        above_run_reg <= 8'd0;
      end else if (lock_error & below) begin
        below_run_reg <= below_run_next;
        above_run_reg <= 8'd0;
        if (below_run_next >= run_limit) begin
          locked_reg <= 1'b1;
        end
      end else if (lock_error) begin
        above_run_reg <= above_run_next;
        below_run_reg <= 8'd0;
        if (lose_lock) begin
          locked_reg <= 1'b0;
        end
      end
    end
  end

  // Show the error and the lock state with the delay of the phasor
  reg [18*STATUS_DELAY-1:0] status_delay_reg;

  always @(posedge clk) begin
    if (rst) begin
      status_delay_reg <= {(18 * STATUS_DELAY) {1'b0}};
    end else begin
      status_delay_reg <= {
        status_delay_reg[18*(STATUS_DELAY-1)-1:0], unlock_reg, locked_reg, error_reg
      };
    end
  end

  // Stage 1: take the window start, the error waiting for it and the loop
  // shifts for the lock state before this clock
  wire narrow = window_locked_en & locked_reg;

  reg        valid_1_reg;
  reg        off_1_reg;
  reg        seed_1_reg;
  reg        apply_1_reg;
  reg [31:0] seed_value_1_reg;
  reg [ 4:0] kp_1_reg;
  reg [ 4:0] ki_1_reg;
  reg [15:0] error_1_reg;

  always @(posedge clk) begin
    if (window_start) begin
      off_1_reg <= ~track_mode & ~fixed_mode;
      seed_1_reg <= fixed_mode | first_track;
      apply_1_reg <= track_mode & ~first_track & error_waiting & ~window_break;
      seed_value_1_reg <= window_seed;
      kp_1_reg <= narrow ? window_locked_kp : window_kp;
      ki_1_reg <= narrow ? window_locked_ki : window_ki;
      error_1_reg <= error_waiting_value;
    end
  end

  // Stage 2: scale the error by the loop shifts
  reg                off_2_reg;
  reg                seed_2_reg;
  reg                apply_2_reg;
  reg         [31:0] seed_value_2_reg;
  reg         [31:0] integral_2_reg;
  reg         [31:0] proportional_2_reg;

  wire signed [31:0] error_wide = $signed({error_1_reg, 16'd0});

  always @(posedge clk) begin
    off_2_reg <= off_1_reg;
    seed_2_reg <= seed_1_reg;
    apply_2_reg <= apply_1_reg;
    seed_value_2_reg <= seed_value_1_reg;
    integral_2_reg <= $unsigned(error_wide >>> ki_1_reg);
    proportional_2_reg <= $unsigned(error_wide >>> kp_1_reg);
  end

  // Stage 3: sum the two corrections of the phase
  reg        off_3_reg;
  reg        seed_3_reg;
  reg [31:0] seed_value_3_reg;
  reg [31:0] frequency_step_3_reg;
  reg [31:0] phase_step_3_reg;

  always @(posedge clk) begin
    off_3_reg <= off_2_reg;
    seed_3_reg <= seed_2_reg;
    seed_value_3_reg <= seed_value_2_reg;
    frequency_step_3_reg <= apply_2_reg ? integral_2_reg : 32'd0;
    phase_step_3_reg <= apply_2_reg ? integral_2_reg + proportional_2_reg : 32'd0;
  end

  // Stage 4: advance the phase and the frequency
  reg         valid_2_reg;
  reg         valid_3_reg;
  reg  [31:0] theta_reg;
  reg  [31:0] frequency_reg;

  wire [31:0] theta_step = seed_3_reg ? seed_value_3_reg : frequency_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
      valid_3_reg <= 1'b0;
      theta_reg <= 32'd0;
      frequency_reg <= 32'd0;
    end else begin
      valid_1_reg <= window_start;
      valid_2_reg <= valid_1_reg;
      valid_3_reg <= valid_2_reg;
      if (valid_3_reg) begin
        theta_reg <= off_3_reg ? 32'd0 : theta_reg + theta_step + phase_step_3_reg;
        if (seed_3_reg) begin
          frequency_reg <= seed_value_3_reg;
        end else begin
          frequency_reg <= frequency_reg + frequency_step_3_reg;
        end
      end
    end
  end

  // Stage 5: round the phase to the 4,096-step circle
  reg [11:0] index_5_reg;
  reg [31:0] theta_5_reg;
  reg [31:0] frequency_5_reg;

  always @(posedge clk) begin
    index_5_reg <= theta_reg[31:20] + {11'd0, theta_reg[19]};
    theta_5_reg <= theta_reg;
    frequency_5_reg <= frequency_reg;
  end

  // Stage 6: look up the quarter wave
  wire [15:0] table_cosine;
  wire [15:0] table_sine;

  bw_zc_sincos u_sincos (
      .offset(index_5_reg[9:0]),
      .cosine(table_cosine),
      .sine  (table_sine)
  );

  reg [ 1:0] quarter_6_reg;
  reg [15:0] cosine_6_reg;
  reg [15:0] sine_6_reg;
  reg [31:0] theta_6_reg;
  reg [31:0] frequency_6_reg;

  always @(posedge clk) begin
    quarter_6_reg <= index_5_reg[11:10];
    cosine_6_reg <= table_cosine;
    sine_6_reg <= table_sine;
    theta_6_reg <= theta_5_reg;
    frequency_6_reg <= frequency_5_reg;
  end

  // Stage 7: rotate into the quarter
  reg [15:0] cosine_7_reg;
  reg [15:0] sine_7_reg;
  reg [31:0] theta_7_reg;
  reg [31:0] frequency_7_reg;

  always @(posedge clk) begin
    case (quarter_6_reg)
      2'd0: begin
        cosine_7_reg <= cosine_6_reg;
        sine_7_reg   <= sine_6_reg;
      end
      2'd1: begin
        cosine_7_reg <= -sine_6_reg;
        sine_7_reg   <= cosine_6_reg;
      end
      2'd2: begin
        cosine_7_reg <= -cosine_6_reg;
        sine_7_reg   <= -sine_6_reg;
      end
      default: begin
        cosine_7_reg <= sine_6_reg;
        sine_7_reg   <= -cosine_6_reg;
      end
    endcase
    theta_7_reg <= theta_6_reg;
    frequency_7_reg <= frequency_6_reg;
  end

  // Pad a longer latency, then hold the values of the latest window start
  reg  [PHASOR_LATENCY-2:0] valid_delay_reg;
  wire [        HOLD_W-1:0] hold_next;
  reg  [        HOLD_W-1:0] hold_reg;

  generate
    if (PAD > 0) begin : g_pad
      bw_zc_delay #(
          .WIDTH(HOLD_W),
          .DEPTH(PAD)
      ) u_pad (
          .clk(clk),
          .in ({cosine_7_reg, sine_7_reg, theta_7_reg, frequency_7_reg}),
          .out(hold_next)
      );
    end else begin : g_direct
      assign hold_next = {cosine_7_reg, sine_7_reg, theta_7_reg, frequency_7_reg};
    end
  endgenerate

  // Carry the lock state of each window start beside its phasor. It is taken
  // before the errors that become final in the window start's own clock, as
  // for the choice of the loop shifts.
  reg [PHASOR_LATENCY-2:0] lock_line_reg;
  reg                      window_locked_reg;

  always @(posedge clk) begin
    lock_line_reg <= {lock_line_reg[PHASOR_LATENCY-3:0], track_mode & locked_reg};
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_delay_reg <= {(PHASOR_LATENCY - 1) {1'b0}};
      hold_reg <= {16'h7FFF, 16'h0000, 32'd0, 32'd0};
      window_locked_reg <= 1'b0;
    end else begin
      valid_delay_reg <= {valid_delay_reg[PHASOR_LATENCY-3:0], window_start};
      if (valid_delay_reg[PHASOR_LATENCY-2]) begin
        hold_reg <= hold_next;
        window_locked_reg <= lock_line_reg[PHASOR_LATENCY-2];
      end
    end
  end

  assign phasor_cos = hold_reg[95:80];
  assign phasor_sin = hold_reg[79:64];
  assign phase = hold_reg[63:32];
  assign frequency = hold_reg[31:0];
  assign error = status_delay_reg[18*STATUS_DELAY-3-:16];
  assign locked = status_delay_reg[18*STATUS_DELAY-2];
  assign window_locked = window_locked_reg;
  assign event_unlock = status_delay_reg[18*STATUS_DELAY-1];

endmodule
