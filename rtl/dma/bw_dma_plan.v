// Record writer burst planner

module bw_dma_plan #(
    parameter RECORD_BEATS = 1,
    parameter AVAIL_W      = 10
) (
    input  wire               clk,
    input  wire               rst,
    input  wire [       63:0] cfg_base,
    input  wire [       31:0] cfg_size,
    input  wire               restart_load,
    input  wire [       30:0] write_offset,
    input  wire               source_valid,
    input  wire [AVAIL_W-1:0] avail,
    input  wire [        4:0] avail_taken,
    output wire               cand_valid,
    output wire               planning,
    output wire [       58:0] cand_addr,
    output wire [        4:0] cand_len,
    output wire [        4:0] cand_records,
    input  wire               grant
);

  localparam ADDR_W = 59;
  localparam SUM_W = 32;
  localparam OFFSET_W = 31;
  localparam BEAT_SHIFT = 5;
  localparam LEFT_W = 9;
  localparam LOW_W = OFFSET_W - BEAT_SHIFT;
  localparam [SUM_W-1:0] RECORD_BYTES = RECORD_BEATS * 32;
  localparam [LEFT_W-1:0] RECORD_LEFT = RECORD_BEATS[LEFT_W-1:0];
  localparam [4:0] MAX_BURST = 5'd16;

  // Planner states
  localparam [1:0] STATE_START = 2'd0;
  localparam [1:0] STATE_PLAN = 2'd1;
  localparam [1:0] STATE_READY = 2'd2;

  reg  [       1:0] state_reg;
  reg  [ADDR_W-1:0] addr_reg;
  reg  [ SUM_W-1:0] issue_offset_reg;
  reg  [LEFT_W-1:0] left_reg;
  reg  [       4:0] len_reg;
  reg  [ADDR_W-8:0] page_next_reg;
  reg  [ADDR_W-1:0] base_reg;
  reg  [ADDR_W-LOW_W-1:0] base_high_next_reg;

  wire [ SUM_W-1:0] size_aligned;
  wire [ADDR_W-1:0] record_addr;
  wire [     LOW_W:0] record_low;
  wire [       7:0] to_boundary;
  wire [LEFT_W-1:0] limit_left;
  wire [       4:0] plan_len;
  wire [       4:0] issue_len;
  wire              waiting;
  wire [       7:0] page_sum;
  wire [ADDR_W-1:0] step_addr;

  assign size_aligned = {1'b0, cfg_size[30:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};

  // Register the base. It only changes while the ring is idle and a clock
  // before the next record arrives, so the copy is current when a burst
  // starts. The upper half is also kept incremented for the carry below.
  always @(posedge clk) begin
    base_reg           <= cfg_base[63:BEAT_SHIFT];
    base_high_next_reg <= cfg_base[63:OFFSET_W] + 1'b1;
  end

  // Add the record offset to the base in two halves
  assign record_low  = {1'b0, base_reg[LOW_W-1:0]} + {1'b0, issue_offset_reg[OFFSET_W-1:BEAT_SHIFT]};
  assign record_addr = {record_low[LOW_W] ? base_high_next_reg : base_reg[ADDR_W-1:LOW_W],
                        record_low[LOW_W-1:0]};

  // Plan only once a beat waits. Base and size can change while the ring is
  // idle, so an address taken before its record was admitted may be stale.
  // The count still holds the beats of a grant in the clock after it, which
  // the planner can only spend in START.
  assign waiting = source_valid && (avail != {{(AVAIL_W - 5) {1'b0}}, avail_taken});

  // Beats before the next 4 KB boundary, 1 to 128
  assign to_boundary = 8'd128 - {1'b0, addr_reg[6:0]};

  // Burst length limit, the smaller of the 4 KB and segment limits
  assign limit_left = ({1'b0, to_boundary} < left_reg) ? {1'b0, to_boundary} : left_reg;
  assign plan_len = (limit_left < {4'd0, MAX_BURST}) ? limit_left[4:0] : MAX_BURST;

  generate
    if (RECORD_BEATS == 1) begin : g_stream
      wire [SUM_W-1:0] ring_gap;
      wire [SUM_W-1:0] len_bytes;
      wire [SUM_W-1:0] issue_sum;

      // Records before the ring end
      assign ring_gap = size_aligned - issue_offset_reg;

      // Take every waiting record, up to the planned length
      assign issue_len = ({{(AVAIL_W - 5) {1'b0}}, len_reg} <= avail) ? len_reg : avail[4:0];
      assign cand_valid = (state_reg == STATE_READY) && source_valid && (avail != {AVAIL_W{1'b0}});
      assign cand_records = issue_len;
      assign len_bytes = {{(SUM_W - 5 - BEAT_SHIFT) {1'b0}}, issue_len, {BEAT_SHIFT{1'b0}}};
      assign issue_sum = issue_offset_reg + len_bytes;

      always @(posedge clk) begin
        if (rst) begin
          state_reg        <= STATE_START;
          issue_offset_reg <= {SUM_W{1'b0}};
          left_reg         <= {LEFT_W{1'b0}};
        end else if (restart_load) begin
          state_reg        <= STATE_START;
          issue_offset_reg <= {1'b0, write_offset};
        end else begin
          case (state_reg)
            STATE_START: begin
              left_reg <= (ring_gap[SUM_W-1:BEAT_SHIFT] > {{(SUM_W - BEAT_SHIFT - 5) {1'b0}}, MAX_BURST}) ?
                  {{(LEFT_W - 5) {1'b0}}, MAX_BURST} : ring_gap[BEAT_SHIFT+LEFT_W-1:BEAT_SHIFT];
              if (waiting) begin
                state_reg <= STATE_PLAN;
              end
            end
            STATE_PLAN: begin
              state_reg <= STATE_READY;
            end
            default: begin
              if (grant) begin
                issue_offset_reg <= (issue_sum == size_aligned) ? {SUM_W{1'b0}} : issue_sum;
                state_reg        <= STATE_START;
              end
            end
          endcase
        end
      end
    end else begin : g_block
      wire [SUM_W-1:0] issue_plus;
      wire             issue_at_end;

      assign issue_len = len_reg;
      assign cand_valid = (state_reg == STATE_READY) && source_valid &&
          ({{(AVAIL_W - 5) {1'b0}}, len_reg} <= avail);
      assign cand_records = (left_reg == {4'd0, len_reg}) ? 5'd1 : 5'd0;
      assign issue_plus = issue_offset_reg + RECORD_BYTES;
      assign issue_at_end = (issue_plus >= size_aligned);

      always @(posedge clk) begin
        if (rst) begin
          state_reg        <= STATE_START;
          issue_offset_reg <= {SUM_W{1'b0}};
          left_reg         <= {LEFT_W{1'b0}};
        end else if (restart_load) begin
          state_reg        <= STATE_START;
          issue_offset_reg <= {1'b0, write_offset};
        end else begin
          case (state_reg)
            STATE_START: begin
              left_reg <= RECORD_LEFT;
              if (waiting) begin
                state_reg <= STATE_PLAN;
              end
            end
            STATE_PLAN: begin
              state_reg <= STATE_READY;
            end
            default: begin
              if (grant) begin
                left_reg <= left_reg - {4'd0, len_reg};
                if (left_reg == {4'd0, len_reg}) begin
                  issue_offset_reg <= issue_at_end ? {SUM_W{1'b0}} : issue_plus;
                  state_reg        <= STATE_START;
                end else begin
                  state_reg <= STATE_PLAN;
                end
              end
            end
          endcase
        end
      end
    end
  endgenerate

  // Step the address within its 4 KB page. The page above is counted a clock
  // ahead, which holds because the planner always passes through PLAN between
  // a change of the address and the next grant. The long add is kept off the
  // grant path so that it doesn't share an adder with the record address.
  assign page_sum  = {1'b0, addr_reg[6:0]} + {3'd0, issue_len};
  assign step_addr = {page_sum[7] ? page_next_reg : addr_reg[ADDR_W-1:7], page_sum[6:0]};

  always @(posedge clk) begin
    page_next_reg <= addr_reg[ADDR_W-1:7] + 1'b1;
  end

  // Burst address and length
  always @(posedge clk) begin
    if (rst) begin
      addr_reg <= {ADDR_W{1'b0}};
      len_reg  <= 5'd0;
    end else begin
      if (state_reg == STATE_START) begin
        addr_reg <= record_addr;
      end else if ((state_reg == STATE_READY) && grant) begin
        addr_reg <= step_addr;
      end
      if (state_reg == STATE_PLAN) begin
        len_reg <= plan_len;
      end
    end
  end

  // A burst is being planned for beats that are already waiting
  assign planning  = (state_reg != STATE_READY) && waiting;

  assign cand_addr = addr_reg;
  assign cand_len  = issue_len;

endmodule
