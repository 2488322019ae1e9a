// PDAP bank of one slot

module bw_pdap_bank #(
    parameter DIRS        = 4,
    parameter WINDOW_BINS = 1024,
    parameter WORD_BINS   = 8,
    parameter POWER_W     = 32,
    parameter PERIOD_W    = 32,
    parameter TS_W        = 64,

    // Derived
    parameter INDEX_W      = $clog2(WINDOW_BINS),
    parameter LANE_W       = $clog2(WORD_BINS),
    parameter WORD_INDEX_W = INDEX_W - LANE_W,
    parameter DIR_W        = $clog2(DIRS),
    parameter ADDR_W       = DIR_W + WORD_INDEX_W,
    parameter WORD_W       = WORD_BINS * POWER_W
) (
    input wire clk,
    input wire rst,

    // Power stream of this slot, first window bin carries the window's setup
    input wire                s_valid,
    input wire                s_sop,
    input wire [ INDEX_W-1:0] s_index,
    input wire [ POWER_W-1:0] s_power,
    input wire                s_add,
    input wire [   DIR_W-1:0] s_dir,
    input wire [PERIOD_W-1:0] s_period,
    input wire [    TS_W-1:0] s_timestamp,

    // Drain port
    input  wire              clear_all,
    input  wire              drain_en,
    input  wire [ADDR_W-1:0] drain_addr,
    output wire [WORD_W-1:0] drain_rdata,

    // Status
    output wire                     busy,
    output wire                     adding,
    output wire [         DIRS-1:0] empty,
    output wire [DIRS*PERIOD_W-1:0] meta_periods,
    output wire [DIRS*PERIOD_W-1:0] meta_last_period,
    output wire [    DIRS*TS_W-1:0] meta_timestamp,
    output wire                     saturated
);

  localparam DEPTH = DIRS * (WINDOW_BINS / WORD_BINS);
  localparam integer LANE_LAST_VALUE = WORD_BINS - 1;
  localparam [LANE_W-1:0] LANE_LAST = LANE_LAST_VALUE[LANE_W-1:0];
  localparam integer INDEX_LAST_VALUE = WINDOW_BINS - 1;
  localparam [INDEX_W-1:0] INDEX_LAST = INDEX_LAST_VALUE[INDEX_W-1:0];
  localparam [POWER_W-1:0] POWER_MAX = {POWER_W{1'b1}};
  localparam LOW_W = POWER_W / 2;
  localparam HIGH_W = POWER_W - LOW_W;

  // Window setup
  reg                       window_add_reg;
  reg  [         DIR_W-1:0] window_dir_reg;
  reg                       window_empty_reg;
  reg  [          DIRS-1:0] empty_reg;

  wire [         DIR_W-1:0] dir_now = s_sop ? s_dir : window_dir_reg;
  wire                      add_now = s_valid && (s_sop ? s_add : window_add_reg);
  wire                      empty_now = s_sop ? empty_reg[s_dir] : window_empty_reg;
  wire [        LANE_W-1:0] lane_now = s_index[LANE_W-1:0];
  wire [        ADDR_W-1:0] addr_now = {dir_now, s_index[INDEX_W-1:LANE_W]};

  // Read a word at its first bin unless the direction is empty
  wire                      read_now = add_now && (lane_now == {LANE_W{1'b0}}) && !empty_now;

  // Pipeline registers
  reg                       add2_reg;
  reg  [        LANE_W-1:0] lane2_reg;
  reg  [        ADDR_W-1:0] addr2_reg;
  reg                       empty2_reg;
  reg  [       POWER_W-1:0] power2_reg;
  reg                       add3_reg;
  reg  [        LANE_W-1:0] lane3_reg;
  reg  [        ADDR_W-1:0] addr3_reg;
  reg  [       POWER_W-1:0] power3_reg;
  reg                       add4_reg;
  reg  [        LANE_W-1:0] lane4_reg;
  reg  [        ADDR_W-1:0] addr4_reg;
  reg  [         LOW_W-1:0] sum_low4_reg;
  reg                       carry4_reg;
  reg  [        HIGH_W-1:0] old_high4_reg;
  reg  [        HIGH_W-1:0] power_high4_reg;

  reg  [        WORD_W-1:0] old_reg;
  reg  [WORD_W-POWER_W-1:0] acc_reg;
  reg  [        WORD_W-1:0] write_data_reg;
  reg  [        ADDR_W-1:0] write_addr_reg;
  reg                       write_pending_reg;
  reg                       saturated_reg;

  wire [        WORD_W-1:0] ram_rdata;

  // Write the finished word in the first clock without a read
  wire                      write_now = write_pending_reg && !read_now;

  // Window setup at the first bin
  always @(posedge clk) begin
    if (rst) begin
      window_add_reg   <= 1'b0;
      window_dir_reg   <= {DIR_W{1'b0}};
      window_empty_reg <= 1'b0;
      empty_reg        <= {DIRS{1'b1}};
    end else begin
      if (s_valid && s_sop) begin
        window_add_reg   <= s_add;
        window_dir_reg   <= s_dir;
        window_empty_reg <= empty_reg[s_dir];
      end else if (!s_valid || s_index == INDEX_LAST) begin
        window_add_reg <= 1'b0;
      end

      if (clear_all) begin
        empty_reg <= {DIRS{1'b1}};
      end else if (s_valid && s_sop && s_add) begin
        empty_reg[s_dir] <= 1'b0;
      end
    end
  end

  // Direction headers
  genvar dir;
  generate
    for (dir = 0; dir < DIRS; dir = dir + 1) begin : g_dir
      localparam [DIR_W-1:0] DIR_ID = dir;
      reg [PERIOD_W-1:0] periods_reg;
      reg [PERIOD_W-1:0] last_period_reg;
      reg [    TS_W-1:0] timestamp_reg;

      always @(posedge clk) begin
        if (rst) begin
          periods_reg     <= {PERIOD_W{1'b0}};
          last_period_reg <= {PERIOD_W{1'b0}};
          timestamp_reg   <= {TS_W{1'b0}};
        end else if (s_valid && s_sop && s_add && s_dir == DIR_ID) begin
          periods_reg     <= empty_reg[dir] ? {{(PERIOD_W - 1) {1'b0}}, 1'b1} : periods_reg + 1'b1;
          last_period_reg <= s_period;
          timestamp_reg   <= s_timestamp;
        end
      end

      assign meta_periods[dir*PERIOD_W+:PERIOD_W]     = periods_reg;
      assign meta_last_period[dir*PERIOD_W+:PERIOD_W] = last_period_reg;
      assign meta_timestamp[dir*TS_W+:TS_W]           = timestamp_reg;
    end
  endgenerate

  // Stage 2: read data arrives
  always @(posedge clk) begin
    if (rst) begin
      add2_reg <= 1'b0;
      add3_reg <= 1'b0;
    end else begin
      add2_reg <= add_now;
      add3_reg <= add2_reg;
    end
  end

  always @(posedge clk) begin
    lane2_reg  <= lane_now;
    addr2_reg  <= addr_now;
    empty2_reg <= empty_now;
    power2_reg <= s_power;
    lane3_reg  <= lane2_reg;
    addr3_reg  <= addr2_reg;
    power3_reg <= power2_reg;
  end

  // Take the old word, or the sum still waiting to be written, then move
  // the next old bin down to lane 0 after each add
  wire forward = write_pending_reg && (write_addr_reg == addr2_reg);
  wire old_load = add2_reg && (lane2_reg == {LANE_W{1'b0}});

  always @(posedge clk) begin
    if (old_load) begin
      if (empty2_reg) begin
        old_reg <= {WORD_W{1'b0}};
      end else if (forward) begin
        old_reg <= write_data_reg;
      end else begin
        old_reg <= ram_rdata;
      end
    end else if (add3_reg) begin
      old_reg <= {{POWER_W{1'b0}}, old_reg[WORD_W-1:POWER_W]};
    end
  end

  // Stage 3: low half of the add. The add is split over two stages because
  // one ripple through the whole width misses the clock after layout.
  wire [LOW_W:0] sum_low = {1'b0, old_reg[LOW_W-1:0]} + {1'b0, power3_reg[LOW_W-1:0]};

  always @(posedge clk) begin
    if (rst) begin
      add4_reg <= 1'b0;
    end else begin
      add4_reg <= add3_reg;
    end
  end

  always @(posedge clk) begin
    lane4_reg       <= lane3_reg;
    addr4_reg       <= addr3_reg;
    sum_low4_reg    <= sum_low[LOW_W-1:0];
    carry4_reg      <= sum_low[LOW_W];
    old_high4_reg   <= old_reg[POWER_W-1:LOW_W];
    power_high4_reg <= power3_reg[POWER_W-1:LOW_W];
  end

  // Stage 4: high half and saturation, each sum enters at the top lane and
  // moves down, so no lane select sits in front of the adder
  wire [ HIGH_W:0] sum_high = {1'b0, old_high4_reg} + {1'b0, power_high4_reg} +
                              {{HIGH_W{1'b0}}, carry4_reg};
  wire [  POWER_W:0] sum = {sum_high, sum_low4_reg};
  wire [POWER_W-1:0] sum_limited = sum[POWER_W] ? POWER_MAX : sum[POWER_W-1:0];
  wire [ WORD_W-1:0] word_next = {sum_limited, acc_reg};

  always @(posedge clk) begin
    if (add4_reg) begin
      acc_reg <= word_next[WORD_W-1:POWER_W];
    end
  end

  // Hold the finished word until the port is free
  wire word_done = add4_reg && (lane4_reg == LANE_LAST);

  always @(posedge clk) begin
    if (word_done) begin
      write_data_reg <= word_next;
      write_addr_reg <= addr4_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      write_pending_reg <= 1'b0;
      saturated_reg     <= 1'b0;
    end else begin
      write_pending_reg <= word_done || (write_pending_reg && !write_now);
      saturated_reg     <= add4_reg && sum[POWER_W];
    end
  end

  // Bank RAM
  wire              ram_en = read_now || write_now || drain_en;
  wire [ADDR_W-1:0] ram_addr = drain_en ? drain_addr : write_now ? write_addr_reg : addr_now;

  bw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (write_now),
      .addr (ram_addr),
      .wdata(write_data_reg),
      .rdata(ram_rdata)
  );

  assign drain_rdata = ram_rdata;
  assign adding      = window_add_reg || add2_reg || add3_reg || add4_reg;
  assign busy        = adding || write_pending_reg;
  assign empty       = empty_reg;
  assign saturated   = saturated_reg;

endmodule
