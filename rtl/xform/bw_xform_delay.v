// Fixed delay line with sideband

module bw_xform_delay #(
    parameter DELAY  = 16,
    parameter CTRL_W = 2,
    parameter DATA_W = 32
) (
    input  wire              clk,
    input  wire              rst,
    input  wire [CTRL_W-1:0] in_ctrl,
    input  wire [DATA_W-1:0] in_data,
    output wire [CTRL_W-1:0] out_ctrl,
    output wire [DATA_W-1:0] out_data
);

  localparam WORD_W = CTRL_W + DATA_W;
  localparam REG_MAX_BITS = 4096;
  localparam USE_RAM = (DELAY >= 6) && (DELAY * WORD_W > REG_MAX_BITS);

  // A RAM line of DEPTH two-sample words delays by 2 DEPTH + 1, plus its output stages
  localparam OUT_STAGES = (DELAY % 2 == 0) ? 1 : 2;
  localparam DEPTH = (DELAY - 1 - OUT_STAGES) / 2;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  genvar stage;
  generate
    if (DELAY == 0) begin : g_wire
      assign out_ctrl = in_ctrl;
      assign out_data = in_data;
    end else if (!USE_RAM) begin : g_shift
      reg [CTRL_W-1:0] ctrl_reg[0:DELAY-1];
      reg [DATA_W-1:0] data_reg[0:DELAY-1];

      for (stage = 0; stage < DELAY; stage = stage + 1) begin : g_stage
        wire [CTRL_W-1:0] ctrl_in;
        wire [DATA_W-1:0] data_in;

        if (stage == 0) begin : g_first
          assign ctrl_in = in_ctrl;
          assign data_in = in_data;
        end else begin : g_next
          assign ctrl_in = ctrl_reg[stage-1];
          assign data_in = data_reg[stage-1];
        end

        always @(posedge clk) begin
          if (rst) begin
            ctrl_reg[stage] <= {CTRL_W{1'b0}};
          end else begin
            ctrl_reg[stage] <= ctrl_in;
          end
        end

        always @(posedge clk) begin
          data_reg[stage] <= data_in;
        end
      end

      assign out_ctrl = ctrl_reg[DELAY-1];
      assign out_data = data_reg[DELAY-1];
    end else begin : g_ram
      localparam [ADDR_W-1:0] LAST = DEPTH[ADDR_W-1:0] - 1'b1;

      reg                 write_phase_reg;
      reg  [  ADDR_W-1:0] address_reg;
      reg                 filled_reg;
      reg                 read_ok_reg;
      reg                 high_ok_reg;
      reg  [  WORD_W-1:0] hold_reg;
      reg  [  WORD_W-1:0] high_reg;
      wire [  WORD_W-1:0] in_word = {in_ctrl, in_data};
      wire [2*WORD_W-1:0] read_word;

      // Alternate reads and writes of the same address
      always @(posedge clk) begin
        if (rst) begin
          write_phase_reg <= 1'b0;
          address_reg     <= {ADDR_W{1'b0}};
          filled_reg      <= 1'b0;
        end else begin
          write_phase_reg <= !write_phase_reg;
          if (write_phase_reg) begin
            address_reg <= (address_reg == LAST) ? {ADDR_W{1'b0}} : address_reg + 1'b1;
            if (address_reg == LAST) begin
              filled_reg <= 1'b1;
            end
          end
        end
      end

      always @(posedge clk) begin
        hold_reg <= in_word;
      end

      // Keep the RAM idle in reset. The address counter holds an arbitrary value
      // until the first reset clock, and DEPTH is rarely a power of two.
      bw_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(2 * WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (!rst),
          .we   (write_phase_reg),
          .addr (address_reg),
          .wdata({in_word, hold_reg}),
          .rdata(read_word)
      );

      // A word read before the first pass after reset carries no sideband
      always @(posedge clk) begin
        if (rst) begin
          read_ok_reg <= 1'b0;
          high_ok_reg <= 1'b0;
        end else if (write_phase_reg) begin
          high_ok_reg <= read_ok_reg;
        end else begin
          read_ok_reg <= filled_reg;
        end
      end

      always @(posedge clk) begin
        if (write_phase_reg) begin
          high_reg <= read_word[2*WORD_W-1:WORD_W];
        end
      end

      // Low sample in the clock after the read, high sample one clock later
      wire [WORD_W-1:0] low_word = read_word[WORD_W-1:0];
      wire [CTRL_W-1:0] line_ctrl = write_phase_reg ?
          (read_ok_reg ? low_word[WORD_W-1:DATA_W] : {CTRL_W{1'b0}}) :
          (high_ok_reg ? high_reg[WORD_W-1:DATA_W] : {CTRL_W{1'b0}});
      wire [DATA_W-1:0] line_data = write_phase_reg ? low_word[DATA_W-1:0] : high_reg[DATA_W-1:0];

      reg [CTRL_W-1:0] out_ctrl_reg[0:OUT_STAGES-1];
      reg [DATA_W-1:0] out_data_reg[0:OUT_STAGES-1];

      for (stage = 0; stage < OUT_STAGES; stage = stage + 1) begin : g_out
        wire [CTRL_W-1:0] ctrl_in;
        wire [DATA_W-1:0] data_in;

        if (stage == 0) begin : g_first
          assign ctrl_in = line_ctrl;
          assign data_in = line_data;
        end else begin : g_next
          assign ctrl_in = out_ctrl_reg[stage-1];
          assign data_in = out_data_reg[stage-1];
        end

        always @(posedge clk) begin
          if (rst) begin
            out_ctrl_reg[stage] <= {CTRL_W{1'b0}};
          end else begin
            out_ctrl_reg[stage] <= ctrl_in;
          end
        end

        always @(posedge clk) begin
          out_data_reg[stage] <= data_in;
        end
      end

      assign out_ctrl = out_ctrl_reg[OUT_STAGES-1];
      assign out_data = out_data_reg[OUT_STAGES-1];
    end
  endgenerate

endmodule
