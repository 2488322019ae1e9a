// Record writer block stream input

module bw_dma_stream #(
    parameter WIDTH       = 256,
    parameter DEPTH       = 256,
    parameter ADMIT_LIMIT = DEPTH
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       running,
    input  wire                       room,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire                       s_first,
    input  wire                       s_last,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       admit,
    output wire                       drop,
    output wire                       fifo_push,
    output wire                       fifo_ready,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  // Input states
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_PASS = 2'd1;
  localparam [1:0] STATE_DISCARD = 2'd2;

  reg  [1:0] state_reg;
  reg        ready;
  wire       fire;
  wire       open;

  // Decide a record at its first beat. A source that never waits is admitted
  // only while the FIFO holds at most ADMIT_LIMIT beats, which leaves room
  // for its whole record, so that every beat is taken. Its record is dropped
  // when the FIFO is not ready, as in the first clock after reset, because
  // that beat could not be taken either.
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] LIMIT = ADMIT_LIMIT;

  assign open = running && room &&
      ((ADMIT_LIMIT >= DEPTH) || ((count <= LIMIT) && fifo_ready));

  always @(*) begin
    case (state_reg)
      STATE_IDLE: ready = (s_first && open) ? fifo_ready : 1'b1;
      STATE_PASS: ready = running ? fifo_ready : 1'b1;
      default:    ready = 1'b1;
    endcase
  end

  assign s_ready = ready;
  assign fire = s_valid && ready;
  assign admit = fire && (state_reg == STATE_IDLE) && s_first && open;
  assign drop = fire && (state_reg == STATE_IDLE) && s_first && !open;
  assign fifo_push = admit || (fire && (state_reg == STATE_PASS) && running);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (fire && s_first && !s_last) begin
            state_reg <= open ? STATE_PASS : STATE_DISCARD;
          end
        end
        STATE_PASS: begin
          if (fire && s_last) begin
            state_reg <= STATE_IDLE;
          end else if (!running) begin
            state_reg <= STATE_DISCARD;
          end
        end
        default: begin
          if (fire && s_last) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // Record FIFO
  bw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fifo_push),
      .s_ready(fifo_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

endmodule
