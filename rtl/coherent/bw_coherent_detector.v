// Phase detector of one slot

module bw_coherent_detector #(
    parameter PD_W    = 43,
    parameter DIRS    = 4,
    parameter DIR_W   = 2,
    parameter INDEX_W = 10
) (
    input wire clk,
    input wire rst,

    // Gate threshold, taken at the slot's window start
    input wire        window_start,
    input wire [15:0] threshold,

    // Bins of a contributing observation, at the accumulate stage
    input wire               in_valid,
    input wire               in_sop,
    input wire               in_last,
    input wire        [ 3:0] in_q,
    // verilator lint_off UNUSEDSIGNAL
    input wire signed [16:0] rot_i,
    input wire signed [16:0] rot_q,
    // verilator lint_on UNUSEDSIGNAL
    input wire signed [24:0] old_i,
    input wire signed [24:0] old_q,

    // Long-term reference: the bin one clock ahead, then the bin and its
    // window's settings beside the inputs above
    input wire [  DIR_W-1:0] look_dir,
    input wire [INDEX_W-1:0] look_index,
    input wire               in_clear,
    input wire               in_ref,
    input wire [        2:0] in_shift,
    input wire [  DIR_W-1:0] in_dir,
    input wire [INDEX_W-1:0] in_index,

    // Window sums
    output wire            pd_valid,
    output wire [PD_W-1:0] pd_sum_i,
    output wire [PD_W-1:0] pd_sum_q
);

  localparam ACC_W = 25;
  localparam PROD_W = 33;
  localparam MAG_W = 17;
  localparam LOW_W = 21;
  localparam HIGH_W = PD_W - LOW_W;

  // Scale a = r >> 1 and b = w >> (q + 2), w the sum before the add
  wire        [      4:0] pd_shift = {1'b0, in_q} + 5'd2;
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACC_W-1:0] b_i_full = old_i >>> pd_shift;
  wire signed [ACC_W-1:0] b_q_full = old_q >>> pd_shift;
  // verilator lint_on UNUSEDSIGNAL

  // Compare with the entry that holds the bin when the reference is on
  wire                    entry_hit;
  wire        [     15:0] entry_b_i;
  wire        [     15:0] entry_b_q;
  wire                    gate_pass;

  reg                     pd1_valid_reg;
  reg                     pd1_sop_reg;
  reg                     pd1_last_reg;
  reg                     pd1_ref_reg;
  reg                     pd1_hit_reg;
  reg signed  [     15:0] a_i_reg;
  reg signed  [     15:0] a_q_reg;
  reg signed  [     15:0] b_i_reg;
  reg signed  [     15:0] b_q_reg;
  reg signed  [     15:0] gate_i_reg;
  reg signed  [     15:0] gate_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      pd1_valid_reg <= 1'b0;
    end else begin
      pd1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    pd1_sop_reg  <= in_sop;
    pd1_last_reg <= in_last;
    pd1_ref_reg  <= in_ref;
    pd1_hit_reg  <= entry_hit;
    a_i_reg      <= $signed(rot_i[16:1]);
    a_q_reg      <= $signed(rot_q[16:1]);
    b_i_reg      <= in_ref ? $signed(entry_b_i) : $signed(b_i_full[15:0]);
    b_q_reg      <= in_ref ? $signed(entry_b_q) : $signed(b_q_full[15:0]);
    gate_i_reg   <= $signed(b_i_full[15:0]);
    gate_q_reg   <= $signed(b_q_full[15:0]);
  end

  // Hold the threshold from the window start until the window's first bin
  // leaves this stage, because at N = 1,024 the next window start comes
  // while the last bins of this one are still in the pipeline
  reg [15:0] threshold_start_reg;
  reg [15:0] threshold_reg;

  always @(posedge clk) begin
    if (window_start) begin
      threshold_start_reg <= threshold;
    end
    if (pd1_valid_reg && pd1_sop_reg) begin
      threshold_reg <= threshold_start_reg;
    end
  end

  // Form the products of a x conj(b) and the magnitudes of b
  wire [2*PROD_W-1:0] pd_pair_i;
  wire [2*PROD_W-1:0] pd_pair_q;

  bw_coherent_product #(
      .WIDTH   (PROD_W),
      .SUBTRACT(0)
  ) u_product_i (
      .first_x ($unsigned(a_i_reg)),
      .first_y ($unsigned(b_i_reg)),
      .second_x($unsigned(a_q_reg)),
      .second_y($unsigned(b_q_reg)),
      .pair    (pd_pair_i)
  );

  bw_coherent_product #(
      .WIDTH   (PROD_W),
      .SUBTRACT(1)
  ) u_product_q (
      .first_x ($unsigned(a_q_reg)),
      .first_y ($unsigned(b_i_reg)),
      .second_x($unsigned(a_i_reg)),
      .second_y($unsigned(b_q_reg)),
      .pair    (pd_pair_q)
  );

  reg                pd2_valid_reg;
  reg                pd2_sop_reg;
  reg                pd2_last_reg;
  reg                pd2_ref_reg;
  reg                pd2_hit_reg;
  reg [2*PROD_W-1:0] pd_pair_i_reg;
  reg [2*PROD_W-1:0] pd_pair_q_reg;
  reg [   MAG_W-1:0] mag_i_reg;
  reg [   MAG_W-1:0] mag_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      pd2_valid_reg <= 1'b0;
    end else begin
      pd2_valid_reg <= pd1_valid_reg;
    end
  end

  always @(posedge clk) begin
    pd2_sop_reg  <= pd1_sop_reg;
    pd2_last_reg <= pd1_last_reg;
    pd2_ref_reg  <= pd1_ref_reg;
    pd2_hit_reg  <= pd1_hit_reg;
    pd_pair_i_reg <= pd_pair_i;
    pd_pair_q_reg <= pd_pair_q;
    mag_i_reg    <= gate_i_reg[15] ? 17'd0 - {gate_i_reg[15], gate_i_reg} : {1'b0, gate_i_reg};
    mag_q_reg    <= gate_q_reg[15] ? 17'd0 - {gate_q_reg[15], gate_q_reg} : {1'b0, gate_q_reg};
  end

  // Compare max + min / 2 of the magnitudes with the threshold
  wire [MAG_W:0] estimate_i = {1'b0, mag_i_reg} + {2'b0, mag_q_reg[MAG_W-1:1]};
  wire [MAG_W:0] estimate_q = {1'b0, mag_q_reg} + {2'b0, mag_i_reg[MAG_W-1:1]};
  wire pass = (estimate_i >= {2'b0, threshold_reg}) || (estimate_q >= {2'b0, threshold_reg});

  assign gate_pass = pass;

  // With the reference on, only the bins held by an entry pass
  wire                    bin_pass = pd2_ref_reg ? pd2_hit_reg : pass;

  // Add up the bin terms P_I and P_Q
  reg                     pd3_valid_reg;
  reg                     pd3_sop_reg;
  reg                     pd3_last_reg;
  reg                     pd3_pass_reg;
  reg signed [PROD_W-1:0] term_i_reg;
  reg signed [PROD_W-1:0] term_q_reg;

  // Add the carry-save pairs with prefix adders, because synthesis builds a
  // carry chain here that misses the clock once wires are counted
  wire       [PROD_W-1:0] term_i;
  wire       [PROD_W-1:0] term_q;

  bw_sum #(
      .WIDTH(PROD_W),
      .TERMS(2)
  ) u_term_i (
      .terms(pd_pair_i_reg),
      .sum  (term_i)
  );

  bw_sum #(
      .WIDTH(PROD_W),
      .TERMS(2)
  ) u_term_q (
      .terms(pd_pair_q_reg),
      .sum  (term_q)
  );

  always @(posedge clk) begin
    if (rst) begin
      pd3_valid_reg <= 1'b0;
    end else begin
      pd3_valid_reg <= pd2_valid_reg;
    end
  end

  always @(posedge clk) begin
    pd3_sop_reg  <= pd2_sop_reg;
    pd3_last_reg <= pd2_last_reg;
    pd3_pass_reg <= bin_pass;
    term_i_reg   <= $signed(term_i);
    term_q_reg   <= $signed(term_q);
  end

  // Sum the window in a low and a high part, with the carry applied one
  // clock late to keep the adders short. A bin that fails the gate adds zero.
  reg [LOW_W-1:0] low_i_reg;
  reg [LOW_W-1:0] low_q_reg;
  reg [HIGH_W-1:0] high_i_reg;
  reg [HIGH_W-1:0] high_q_reg;
  reg carry_i_reg;
  reg carry_q_reg;
  reg passed_reg;
  reg pd4_done_reg;

  wire [PROD_W-1:0] gated_i = pd3_pass_reg ? $unsigned(term_i_reg) : {PROD_W{1'b0}};
  wire [PROD_W-1:0] gated_q = pd3_pass_reg ? $unsigned(term_q_reg) : {PROD_W{1'b0}};
  wire [   LOW_W:0] low_i_sum = {1'b0, pd3_sop_reg ? {LOW_W{1'b0}} : low_i_reg} +
                                {1'b0, gated_i[LOW_W-1:0]};
  wire [   LOW_W:0] low_q_sum = {1'b0, pd3_sop_reg ? {LOW_W{1'b0}} : low_q_reg} +
                                {1'b0, gated_q[LOW_W-1:0]};
  wire [HIGH_W-1:0] high_i_sum = (pd3_sop_reg ? {HIGH_W{1'b0}} : high_i_reg) +
                                 {{(HIGH_W - PROD_W + LOW_W) {gated_i[PROD_W-1]}},
                                  gated_i[PROD_W-1:LOW_W]} +
                                 {{(HIGH_W - 1) {1'b0}}, carry_i_reg && !pd3_sop_reg};
  wire [HIGH_W-1:0] high_q_sum = (pd3_sop_reg ? {HIGH_W{1'b0}} : high_q_reg) +
                                 {{(HIGH_W - PROD_W + LOW_W) {gated_q[PROD_W-1]}},
                                  gated_q[PROD_W-1:LOW_W]} +
                                 {{(HIGH_W - 1) {1'b0}}, carry_q_reg && !pd3_sop_reg};

  always @(posedge clk) begin
    if (rst) begin
      pd4_done_reg <= 1'b0;
    end else begin
      pd4_done_reg <= pd3_valid_reg && pd3_last_reg;
    end
  end

  always @(posedge clk) begin
    if (pd3_valid_reg) begin
      low_i_reg   <= low_i_sum[LOW_W-1:0];
      low_q_reg   <= low_q_sum[LOW_W-1:0];
      carry_i_reg <= low_i_sum[LOW_W];
      carry_q_reg <= low_q_sum[LOW_W];
      high_i_reg  <= high_i_sum;
      high_q_reg  <= high_q_sum;
      passed_reg  <= (passed_reg && !pd3_sop_reg) || pd3_pass_reg;
    end
  end

  // Send the sums of a window in which a bin passed, and zero in every other
  // clock so that the unit adds them without a select
  reg            pd_valid_reg;
  reg [PD_W-1:0] pd_sum_i_reg;
  reg [PD_W-1:0] pd_sum_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      pd_valid_reg <= 1'b0;
    end else begin
      pd_valid_reg <= pd4_done_reg && passed_reg;
    end
  end

  always @(posedge clk) begin
    if (pd4_done_reg) begin
      pd_sum_i_reg <= {high_i_reg + {{(HIGH_W - 1) {1'b0}}, carry_i_reg}, low_i_reg};
      pd_sum_q_reg <= {high_q_reg + {{(HIGH_W - 1) {1'b0}}, carry_q_reg}, low_q_reg};
    end else begin
      pd_sum_i_reg <= {PD_W{1'b0}};
      pd_sum_q_reg <= {PD_W{1'b0}};
    end
  end

  bw_coherent_reference #(
      .DIRS   (DIRS),
      .DIR_W  (DIR_W),
      .INDEX_W(INDEX_W)
  ) u_reference (
      .clk       (clk),
      .rst       (rst),
      .look_dir  (look_dir),
      .look_index(look_index),
      .in_valid  (in_valid && in_ref),
      .in_clear  (in_clear),
      .in_dir    (in_dir),
      .in_index  (in_index),
      .in_shift  (in_shift),
      .in_a_i    ($signed(rot_i[16:1])),
      .in_a_q    ($signed(rot_q[16:1])),
      .hit       (entry_hit),
      .hit_b_i   (entry_b_i),
      .hit_b_q   (entry_b_q),
      .threshold (threshold_reg),
      .gate_pass (gate_pass)
  );

  assign pd_valid = pd_valid_reg;
  assign pd_sum_i = pd_sum_i_reg;
  assign pd_sum_q = pd_sum_q_reg;

endmodule
