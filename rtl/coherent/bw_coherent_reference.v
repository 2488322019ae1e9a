// Long-term reference of one slot

module bw_coherent_reference #(
    parameter DIRS    = 4,
    parameter DIR_W   = 2,
    parameter INDEX_W = 10
) (
    input wire clk,
    input wire rst,

    // Bin one clock ahead of the detector input
    input wire [  DIR_W-1:0] look_dir,
    input wire [INDEX_W-1:0] look_index,

    // Bin at the detector input
    input  wire                      in_valid,
    input  wire                      in_clear,
    input  wire        [  DIR_W-1:0] in_dir,
    input  wire        [INDEX_W-1:0] in_index,
    input  wire        [        2:0] in_shift,
    input  wire signed [       15:0] in_a_i,
    input  wire signed [       15:0] in_a_q,
    output wire                      hit,
    output wire        [       15:0] hit_b_i,
    output wire        [       15:0] hit_b_q,

    // Gate of the stored sum, two clocks after the detector input
    input wire [15:0] threshold,
    input wire        gate_pass
);

  localparam ENTRIES_PER_DIR = 4;
  localparam ENTRY_W = 2;
  localparam ENTRIES = DIRS * ENTRIES_PER_DIR;
  localparam VALUE_W = 24;
  localparam DIFF_W = VALUE_W + 1;
  localparam COUNT_W = 3;
  localparam MAG_W = 17;
  localparam [COUNT_W-1:0] COUNT_MAX = 3'd7;

  // Entries
  reg                              used_reg     [0:ENTRIES-1];
  reg        [        INDEX_W-1:0] bin_reg      [0:ENTRIES-1];
  reg signed [        VALUE_W-1:0] value_i_reg  [0:ENTRIES-1];
  reg signed [        VALUE_W-1:0] value_q_reg  [0:ENTRIES-1];
  reg        [        COUNT_W-1:0] count_reg    [0:ENTRIES-1];

  // Look up the bin among the entries of its direction. An entry that the
  // bins still in flight change never holds this bin, so the lookup can run
  // ahead of the writes.
  reg        [ENTRIES_PER_DIR-1:0] look_match;
  reg        [        ENTRY_W-1:0] look_entry;
  reg signed [        VALUE_W-1:0] look_value_i;
  reg signed [        VALUE_W-1:0] look_value_q;
  reg        [        COUNT_W-1:0] look_count;

  integer                          way;

  always @(*) begin
    look_entry   = {ENTRY_W{1'b0}};
    look_value_i = {VALUE_W{1'b0}};
    look_value_q = {VALUE_W{1'b0}};
    look_count   = {COUNT_W{1'b0}};
    for (way = 0; way < ENTRIES_PER_DIR; way = way + 1) begin
      look_match[way] = used_reg[{look_dir, way[ENTRY_W-1:0]}] &&
                               (bin_reg[{look_dir, way[ENTRY_W-1:0]}] == look_index);
      if (look_match[way]) begin
        look_entry   = look_entry | way[ENTRY_W-1:0];
        look_value_i = look_value_i | value_i_reg[{look_dir, way[ENTRY_W-1:0]}];
        look_value_q = look_value_q | value_q_reg[{look_dir, way[ENTRY_W-1:0]}];
        look_count   = look_count | count_reg[{look_dir, way[ENTRY_W-1:0]}];
      end
    end
  end

  reg                      hit0_reg;
  reg        [ENTRY_W-1:0] entry0_reg;
  reg signed [VALUE_W-1:0] value0_i_reg;
  reg signed [VALUE_W-1:0] value0_q_reg;
  reg        [COUNT_W-1:0] count0_reg;

  always @(posedge clk) begin
    hit0_reg     <= |look_match;
    entry0_reg   <= look_entry;
    value0_i_reg <= look_value_i;
    value0_q_reg <= look_value_q;
    count0_reg   <= look_count;
  end

  // Difference to the bin and the step shift
  wire signed [DIFF_W-1:0] target_i = $signed({in_a_i[15], in_a_i, 8'd0});
  wire signed [DIFF_W-1:0] target_q = $signed({in_a_q[15], in_a_q, 8'd0});
  wire [COUNT_W-1:0] count_next = (count0_reg == COUNT_MAX) ? COUNT_MAX : count0_reg + 1'b1;
  wire [COUNT_W:0] count_step = {1'b0, count0_reg} + 1'b1;
  wire        [COUNT_W-1:0] shift_now = (count_step < {1'b0, in_shift}) ?
                                        count_step[COUNT_W-1:0] : in_shift;

  reg r1_valid_reg;
  reg r1_clear_reg;
  reg r1_hit_reg;
  reg [ENTRY_W-1:0] r1_entry_reg;
  reg [DIR_W-1:0] r1_dir_reg;
  reg [INDEX_W-1:0] r1_index_reg;
  reg [COUNT_W-1:0] r1_count_reg;
  reg [COUNT_W-1:0] r1_shift_i_reg;
  reg [COUNT_W-1:0] r1_shift_q_reg;
  reg signed [VALUE_W-1:0] r1_value_i_reg;
  reg signed [VALUE_W-1:0] r1_value_q_reg;
  reg signed [DIFF_W-1:0] r1_diff_i_reg;
  reg signed [DIFF_W-1:0] r1_diff_q_reg;
  reg signed [15:0] r1_a_i_reg;
  reg signed [15:0] r1_a_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
      r1_clear_reg <= 1'b0;
    end else begin
      r1_valid_reg <= in_valid;
      r1_clear_reg <= in_clear;
    end
  end

  always @(posedge clk) begin
    r1_hit_reg     <= hit0_reg;
    r1_entry_reg   <= entry0_reg;
    r1_dir_reg     <= in_dir;
    r1_index_reg   <= in_index;
    r1_count_reg   <= count_next;
    r1_shift_i_reg <= shift_now;
    r1_shift_q_reg <= shift_now;
    r1_value_i_reg <= value0_i_reg;
    r1_value_q_reg <= value0_q_reg;
    r1_diff_i_reg  <= target_i - $signed({value0_i_reg[VALUE_W-1], value0_i_reg});
    r1_diff_q_reg  <= target_q - $signed({value0_q_reg[VALUE_W-1], value0_q_reg});
    r1_a_i_reg     <= in_a_i;
    r1_a_q_reg     <= in_a_q;
  end

  // Move the entry towards the bin. The shift has a copy for each shifter,
  // and the add goes through a prefix adder, because a plain add after the
  // shifter misses the clock.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ DIFF_W-1:0] step_i = r1_diff_i_reg >>> r1_shift_i_reg;
  wire signed [ DIFF_W-1:0] step_q = r1_diff_q_reg >>> r1_shift_q_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire        [VALUE_W-1:0] moved_i;
  wire        [VALUE_W-1:0] moved_q;

  bw_sum #(
      .WIDTH(VALUE_W),
      .TERMS(2)
  ) u_moved_i (
      .terms({r1_value_i_reg, step_i[VALUE_W-1:0]}),
      .sum  (moved_i)
  );

  bw_sum #(
      .WIDTH(VALUE_W),
      .TERMS(2)
  ) u_moved_q (
      .terms({r1_value_q_reg, step_q[VALUE_W-1:0]}),
      .sum  (moved_q)
  );

  reg                      r2_valid_reg;
  reg                      r2_clear_reg;
  reg                      r2_hit_reg;
  reg        [ENTRY_W-1:0] r2_entry_reg;
  reg        [  DIR_W-1:0] r2_dir_reg;
  reg        [INDEX_W-1:0] r2_index_reg;
  reg        [COUNT_W-1:0] r2_count_reg;
  reg signed [VALUE_W-1:0] r2_value_i_reg;
  reg signed [VALUE_W-1:0] r2_value_q_reg;
  reg signed [       15:0] r2_a_i_reg;
  reg signed [       15:0] r2_a_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      r2_valid_reg <= 1'b0;
      r2_clear_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
      r2_clear_reg <= r1_clear_reg;
    end
  end

  always @(posedge clk) begin
    r2_hit_reg     <= r1_hit_reg;
    r2_entry_reg   <= r1_entry_reg;
    r2_dir_reg     <= r1_dir_reg;
    r2_index_reg   <= r1_index_reg;
    r2_count_reg   <= r1_count_reg;
    r2_value_i_reg <= $signed(moved_i);
    r2_value_q_reg <= $signed(moved_q);
    r2_a_i_reg     <= r1_a_i_reg;
    r2_a_q_reg     <= r1_a_q_reg;
  end

  // Take the magnitudes of the moved entry
  wire       [       15:0] moved_b_i = r2_value_i_reg[VALUE_W-1:8];
  wire       [       15:0] moved_b_q = r2_value_q_reg[VALUE_W-1:8];

  reg                      r3_valid_reg;
  reg                      r3_clear_reg;
  reg                      r3_hit_reg;
  reg                      r3_pass_reg;
  reg        [ENTRY_W-1:0] r3_entry_reg;
  reg        [  DIR_W-1:0] r3_dir_reg;
  reg        [INDEX_W-1:0] r3_index_reg;
  reg        [COUNT_W-1:0] r3_count_reg;
  reg signed [VALUE_W-1:0] r3_value_i_reg;
  reg signed [VALUE_W-1:0] r3_value_q_reg;
  reg signed [       15:0] r3_a_i_reg;
  reg signed [       15:0] r3_a_q_reg;
  reg        [  MAG_W-1:0] r3_mag_i_reg;
  reg        [  MAG_W-1:0] r3_mag_q_reg;
  reg        [       15:0] r3_threshold_reg;

  always @(posedge clk) begin
    if (rst) begin
      r3_valid_reg <= 1'b0;
      r3_clear_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
      r3_clear_reg <= r2_clear_reg;
    end
  end

  always @(posedge clk) begin
    r3_hit_reg       <= r2_hit_reg;
    r3_pass_reg      <= gate_pass;
    r3_entry_reg     <= r2_entry_reg;
    r3_dir_reg       <= r2_dir_reg;
    r3_index_reg     <= r2_index_reg;
    r3_count_reg     <= r2_count_reg;
    r3_value_i_reg   <= r2_value_i_reg;
    r3_value_q_reg   <= r2_value_q_reg;
    r3_a_i_reg       <= r2_a_i_reg;
    r3_a_q_reg       <= r2_a_q_reg;
    r3_mag_i_reg     <= moved_b_i[15] ? 17'd0 - {moved_b_i[15], moved_b_i} : {1'b0, moved_b_i};
    r3_mag_q_reg     <= moved_b_q[15] ? 17'd0 - {moved_b_q[15], moved_b_q} : {1'b0, moved_b_q};
    r3_threshold_reg <= threshold;
  end

  // Free an entry whose moved value falls below the gate
  wire [MAG_W:0] estimate_i = {1'b0, r3_mag_i_reg} + {2'b0, r3_mag_q_reg[MAG_W-1:1]};
  wire [MAG_W:0] estimate_q = {1'b0, r3_mag_q_reg} + {2'b0, r3_mag_i_reg[MAG_W-1:1]};
  wire keep = (estimate_i >= {2'b0, r3_threshold_reg}) || (estimate_q >= {2'b0, r3_threshold_reg});

  reg w_valid_reg;
  reg w_clear_reg;
  reg w_hit_reg;
  reg w_keep_reg;
  reg w_pass_reg;
  reg [ENTRY_W-1:0] w_entry_reg;
  reg [DIR_W-1:0] w_dir_reg;
  reg [INDEX_W-1:0] w_index_reg;
  reg [COUNT_W-1:0] w_count_reg;
  reg signed [VALUE_W-1:0] w_value_i_reg;
  reg signed [VALUE_W-1:0] w_value_q_reg;
  reg signed [15:0] w_a_i_reg;
  reg signed [15:0] w_a_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
      w_clear_reg <= 1'b0;
    end else begin
      w_valid_reg <= r3_valid_reg;
      w_clear_reg <= r3_clear_reg;
    end
  end

  always @(posedge clk) begin
    w_hit_reg     <= r3_hit_reg;
    w_keep_reg    <= keep;
    w_pass_reg    <= r3_pass_reg;
    w_entry_reg   <= r3_entry_reg;
    w_dir_reg     <= r3_dir_reg;
    w_index_reg   <= r3_index_reg;
    w_count_reg   <= r3_count_reg;
    w_value_i_reg <= r3_value_i_reg;
    w_value_q_reg <= r3_value_q_reg;
    w_a_i_reg     <= r3_a_i_reg;
    w_a_q_reg     <= r3_a_q_reg;
  end

  // Pick the lowest free entry of the direction, with the entries as the
  // bin before has left them
  reg [ENTRIES_PER_DIR-1:0] free_now;
  reg [        ENTRY_W-1:0] free_entry;
  reg                       free_any;

  always @(*) begin
    free_entry = {ENTRY_W{1'b0}};
    free_any   = 1'b0;
    for (way = ENTRIES_PER_DIR - 1; way >= 0; way = way - 1) begin
      free_now[way] = !used_reg[{w_dir_reg, way[ENTRY_W-1:0]}];
      if (free_now[way]) begin
        free_entry = way[ENTRY_W-1:0];
        free_any   = 1'b1;
      end
    end
  end

  wire                     update_now = w_valid_reg && w_hit_reg;
  wire                     take_now = w_valid_reg && !w_hit_reg && w_pass_reg && free_any;
  wire [      ENTRY_W-1:0] write_entry = w_hit_reg ? w_entry_reg : free_entry;
  wire [DIR_W+ENTRY_W-1:0] write_slot = {w_dir_reg, write_entry};

  // Write the updated or the taken entry
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire write_here = (update_now || take_now) && (write_slot == entry);

      always @(posedge clk) begin
        if (rst || w_clear_reg) begin
          used_reg[entry] <= 1'b0;
        end else if (write_here) begin
          used_reg[entry] <= take_now || w_keep_reg;
        end
      end

      always @(posedge clk) begin
        if (write_here) begin
          bin_reg[entry]     <= w_index_reg;
          value_i_reg[entry] <= take_now ? $signed({w_a_i_reg, 8'd0}) : w_value_i_reg;
          value_q_reg[entry] <= take_now ? $signed({w_a_q_reg, 8'd0}) : w_value_q_reg;
          count_reg[entry]   <= take_now ? {COUNT_W{1'b0}} : w_count_reg;
        end
      end
    end
  endgenerate

  // Outputs
  assign hit     = hit0_reg;
  assign hit_b_i = value0_i_reg[VALUE_W-1:8];
  assign hit_b_q = value0_q_reg[VALUE_W-1:8];

endmodule
