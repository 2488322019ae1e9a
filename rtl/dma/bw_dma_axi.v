// Record writer AXI4 master

module bw_dma_axi #(
    parameter SOURCES = 8
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [            4:0] cmd_restart,
    input  wire [            4:0] cand_valid,
    input  wire [            4:0] cand_planning,
    input  wire [       5*59-1:0] cand_addr,
    input  wire [        5*5-1:0] cand_len,
    input  wire [        5*5-1:0] cand_records,
    input  wire [        5*3-1:0] cand_source,
    output reg  [            4:0] grant,
    input  wire [    SOURCES-1:0] src_valid,
    input  wire [SOURCES*256-1:0] src_data,
    output reg  [    SOURCES-1:0] src_ready,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [            3:0] m_axi_awid,
    output wire [           63:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    output wire [          255:0] m_axi_wdata,
    output wire [           31:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    input  wire [            3:0] m_axi_bid,
    input  wire [            1:0] m_axi_bresp,
    output reg  [            4:0] commit_valid,
    output wire [        5*5-1:0] commit_records,
    output wire [            4:0] running,
    output wire [            4:0] stopped,
    input  wire [            4:0] channel_empty,
    output wire [            4:0] discard,
    output wire [            4:0] flush,
    output wire                   event_error,
    output wire [            2:0] error_channel,
    output wire [            1:0] error_resp,
    output wire [           63:0] error_addr
);

  localparam CHANNELS = 5;
  localparam SOURCE_SLOTS = 8;
  localparam ADDR_W = 59;
  localparam OUTSTANDING = 8;
  localparam TRACK_PTR_W = 3;
  localparam COUNT_W = 4;
  localparam TRACK_W = ADDR_W + 5;
  localparam WQ_DEPTH = 8;
  localparam WQ_PTR_W = 3;
  localparam WQ_W = 3 + 4;
  localparam [COUNT_W-1:0] COUNT_FULL = OUTSTANDING;
  localparam [COUNT_W-1:0] WQ_FULL = WQ_DEPTH;
  localparam [2:0] SNAP_FIRST = 3'd2;
  localparam integer COH_INDEX = SOURCES - 2;
  localparam integer COV_INDEX = SOURCES - 1;
  localparam [2:0] COH_SOURCE = COH_INDEX[2:0];
  localparam [2:0] COV_SOURCE = COV_INDEX[2:0];

  // Fixed burst attributes
  localparam [2:0] AXI_SIZE_32 = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0010;
  localparam [2:0] AXI_PROT = 3'b010;

  // Channel modes
  localparam [1:0] MODE_RUN = 2'd0;
  localparam [1:0] MODE_WAIT = 2'd1;
  localparam [1:0] MODE_FLUSH = 2'd2;
  localparam [1:0] MODE_RESUME = 2'd3;

  integer                    channel;

  reg     [             1:0] mode_reg            [    0:CHANNELS-1];
  reg     [    CHANNELS-1:0] stopped_reg;
  reg     [     COUNT_W-1:0] outstanding_reg     [    0:CHANNELS-1];
  reg     [     COUNT_W-1:0] data_pending_reg    [    0:CHANNELS-1];
  reg     [     TRACK_W-1:0] track_mem           [    0:CHANNELS-1] [0:OUTSTANDING-1];
  reg     [ TRACK_PTR_W-1:0] track_head_reg      [    0:CHANNELS-1];
  reg     [ TRACK_PTR_W-1:0] track_tail_reg      [    0:CHANNELS-1];

  reg                        awvalid_reg;
  reg     [      ADDR_W-1:0] awaddr_reg;
  reg     [             3:0] awlen_reg;
  reg     [             2:0] awid_reg;

  reg     [        WQ_W-1:0] wq_mem              [    0:WQ_DEPTH-1];
  reg     [    WQ_PTR_W-1:0] wq_head_reg;
  reg     [    WQ_PTR_W-1:0] wq_tail_reg;
  reg     [     COUNT_W-1:0] wq_count_reg;
  reg     [             3:0] beat_reg;
  reg                        wvalid_reg;
  reg     [           255:0] wdata_reg;
  reg                        wlast_reg;

  reg                        b_valid_reg;
  reg     [             2:0] b_id_reg;
  reg                        b_id_high_reg;
  reg     [             1:0] b_resp_reg;

  reg                        event_error_reg;
  reg     [             2:0] error_channel_reg;
  reg     [             1:0] error_resp_reg;
  reg     [      ADDR_W-1:0] error_addr_reg;

  reg     [             2:0] grant_channel;
  reg                        grant_any;
  reg     [    CHANNELS-1:0] eligible;
  reg     [    CHANNELS-1:0] pending;
  reg     [  CHANNELS*5-1:0] commit_records_next;

  wire    [      ADDR_W-1:0] channel_addr        [    0:CHANNELS-1];
  wire    [             4:0] channel_len         [    0:CHANNELS-1];
  wire    [             4:0] channel_records     [    0:CHANNELS-1];
  wire    [             2:0] channel_source      [    0:CHANNELS-1];
  wire    [           255:0] source_data         [0:SOURCE_SLOTS-1];
  wire    [SOURCE_SLOTS-1:0] source_valid;
  wire    [             2:0] w_channel;
  wire                       aw_free;
  wire                       wq_free;
  wire    [        WQ_W-1:0] wq_head;
  wire    [             2:0] w_source;
  wire    [             3:0] w_last_beat;
  wire                       w_source_valid;
  wire                       w_load;
  wire                       w_done;
  wire                       b_fire;
  wire                       b_ok;
  wire    [     TRACK_W-1:0] b_track;

  // Channel status
  genvar index;
  generate
    for (index = 0; index < CHANNELS; index = index + 1) begin : g_status
      assign running[index] = (mode_reg[index] == MODE_RUN) && !stopped_reg[index];
      assign discard[index] = (mode_reg[index] == MODE_FLUSH);
      assign flush[index]   = (mode_reg[index] == MODE_FLUSH) && channel_empty[index];
    end
  endgenerate

  assign stopped = stopped_reg;

  // Unpack the candidates and the FIFO outputs
  generate
    for (index = 0; index < CHANNELS; index = index + 1) begin : g_candidate
      assign channel_addr[index]    = cand_addr[index*ADDR_W+:ADDR_W];
      assign channel_len[index]     = cand_len[index*5+:5];
      assign channel_records[index] = cand_records[index*5+:5];
      assign channel_source[index]  = cand_source[index*3+:3];
    end
    for (index = 0; index < SOURCE_SLOTS; index = index + 1) begin : g_source
      if (index < SOURCES) begin : g_present
        assign source_data[index]  = src_data[index*256+:256];
        assign source_valid[index] = src_valid[index];
      end else begin : g_absent
        assign source_data[index]  = 256'd0;
        assign source_valid[index] = 1'b0;
      end
    end
  endgenerate

  // Pick one burst: path, covariance, drain, coherent, then snapshot
  assign aw_free = !awvalid_reg || m_axi_awready;
  assign wq_free = (wq_count_reg != WQ_FULL);

  // A channel that plans a burst for waiting beats holds off the lower ones,
  // so that its planning clocks do not let them in
  always @(*) begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      pending[channel] = (cand_valid[channel] || cand_planning[channel]) && running[channel] &&
          (outstanding_reg[channel] != COUNT_FULL);
    end
    eligible[0] = cand_valid[0] && pending[0];
    eligible[4] = cand_valid[4] && pending[4] && !pending[0];
    eligible[1] = cand_valid[1] && pending[1] && !pending[0] && !pending[4];
    eligible[3] = cand_valid[3] && pending[3] && !pending[0] && !pending[4] && !pending[1];
    eligible[2] = cand_valid[2] && pending[2] && !pending[0] && !pending[4] && !pending[1] &&
        !pending[3];
    grant_any = aw_free && wq_free && (eligible != {CHANNELS{1'b0}});
    grant_channel = eligible[0] ? 3'd0 : (eligible[4] ? 3'd4 : (eligible[1] ? 3'd1 :
                    (eligible[3] ? 3'd3 : 3'd2)));
    grant         = {CHANNELS{1'b0}};
    if (grant_any) begin
      grant[grant_channel] = 1'b1;
    end
  end

  // Address channel
  always @(posedge clk) begin
    if (rst) begin
      awvalid_reg <= 1'b0;
      awaddr_reg  <= {ADDR_W{1'b0}};
      awlen_reg   <= 4'd0;
      awid_reg    <= 3'd0;
    end else if (grant_any) begin
      awvalid_reg <= 1'b1;
      awaddr_reg  <= channel_addr[grant_channel];
      awlen_reg   <= channel_len[grant_channel][3:0] - 4'd1;
      awid_reg    <= grant_channel;
    end else if (m_axi_awready) begin
      awvalid_reg <= 1'b0;
    end
  end

  // Queue the data of every granted burst in address order
  assign wq_head = wq_mem[wq_head_reg];
  assign w_source = wq_head[6:4];
  assign w_last_beat = wq_head[3:0];
  assign w_source_valid = source_valid[w_source];
  assign w_load = (wq_count_reg != {COUNT_W{1'b0}}) && w_source_valid &&
      (!wvalid_reg || m_axi_wready);
  assign w_done = w_load && (beat_reg == w_last_beat);
  assign w_channel = (w_source < SNAP_FIRST) ? w_source :
      ((w_source == COV_SOURCE) ? 3'd4 : ((w_source == COH_SOURCE) ? 3'd3 : 3'd2));

  always @(posedge clk) begin
    if (grant_any) begin
      wq_mem[wq_tail_reg] <= {
        channel_source[grant_channel], channel_len[grant_channel][3:0] - 4'd1
      };
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wq_head_reg  <= {WQ_PTR_W{1'b0}};
      wq_tail_reg  <= {WQ_PTR_W{1'b0}};
      wq_count_reg <= {COUNT_W{1'b0}};
      beat_reg     <= 4'd0;
    end else begin
      if (grant_any) begin
        wq_tail_reg <= wq_tail_reg + 1'b1;
      end
      if (w_done) begin
        wq_head_reg <= wq_head_reg + 1'b1;
      end
      wq_count_reg <= wq_count_reg + {{(COUNT_W - 1) {1'b0}}, grant_any} -
          {{(COUNT_W - 1) {1'b0}}, w_done};
      if (w_load) begin
        beat_reg <= w_done ? 4'd0 : beat_reg + 4'd1;
      end
    end
  end

  always @(*) begin
    src_ready = {SOURCES{1'b0}};
    if (w_load) begin
      src_ready[w_source] = 1'b1;
    end
  end

  // Data channel
  always @(posedge clk) begin
    if (rst) begin
      wvalid_reg <= 1'b0;
      wlast_reg  <= 1'b0;
    end else if (w_load) begin
      wvalid_reg <= 1'b1;
      wlast_reg  <= (beat_reg == w_last_beat);
    end else if (m_axi_wready) begin
      wvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      wdata_reg <= source_data[w_source];
    end
  end

  // Register the response channel
  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg   <= 1'b0;
      b_id_reg      <= 3'd0;
      b_id_high_reg <= 1'b0;
      b_resp_reg    <= 2'b00;
    end else begin
      b_valid_reg   <= m_axi_bvalid;
      b_id_reg      <= m_axi_bid[2:0];
      b_id_high_reg <= m_axi_bid[3] || (m_axi_bid[2:0] > 3'd4);
      b_resp_reg    <= m_axi_bresp;
    end
  end

  // Retire the oldest burst of the responding channel
  assign b_fire  = b_valid_reg && !b_id_high_reg;
  assign b_ok    = !b_resp_reg[1];
  assign b_track = track_mem[b_id_reg][track_head_reg[b_id_reg]];

  always @(posedge clk) begin
    if (grant_any) begin
      track_mem[grant_channel][track_tail_reg[grant_channel]] <= {
        channel_addr[grant_channel], channel_records[grant_channel]
      };
    end
  end

  always @(*) begin
    commit_valid        = {CHANNELS{1'b0}};
    commit_records_next = {CHANNELS * 5{1'b0}};
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      commit_records_next[channel*5+:5] = b_track[4:0];
    end
    if (b_fire && b_ok && !stopped_reg[b_id_reg]) begin
      commit_valid[b_id_reg] = 1'b1;
    end
  end

  assign commit_records = commit_records_next;

  // Outstanding bursts and channel modes
  always @(posedge clk) begin
    if (rst) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        track_head_reg[channel] <= {TRACK_PTR_W{1'b0}};
        track_tail_reg[channel] <= {TRACK_PTR_W{1'b0}};
      end
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        mode_reg[channel]         <= MODE_RUN;
        outstanding_reg[channel]  <= {COUNT_W{1'b0}};
        data_pending_reg[channel] <= {COUNT_W{1'b0}};
      end
      stopped_reg <= {CHANNELS{1'b0}};
    end else begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        outstanding_reg[channel] <= outstanding_reg[channel] +
            {{(COUNT_W - 1) {1'b0}}, grant[channel]} -
            {{(COUNT_W - 1) {1'b0}}, (b_fire && (b_id_reg == channel[2:0]))};
        data_pending_reg[channel] <= data_pending_reg[channel] +
            {{(COUNT_W - 1) {1'b0}}, grant[channel]} -
            {{(COUNT_W - 1) {1'b0}}, (w_done && (w_channel == channel[2:0]))};
        if (grant[channel]) begin
          track_tail_reg[channel] <= track_tail_reg[channel] + 1'b1;
        end
        if (b_fire && (b_id_reg == channel[2:0])) begin
          track_head_reg[channel] <= track_head_reg[channel] + 1'b1;
        end

        case (mode_reg[channel])
          MODE_RUN: begin
            if (cmd_restart[channel]) begin
              mode_reg[channel] <= MODE_WAIT;
            end
          end
          MODE_WAIT: begin
            if ((outstanding_reg[channel] == {COUNT_W{1'b0}}) &&
                (data_pending_reg[channel] == {COUNT_W{1'b0}})) begin
              mode_reg[channel] <= MODE_FLUSH;
            end
          end
          MODE_FLUSH: begin
            if (channel_empty[channel]) begin
              mode_reg[channel]    <= MODE_RESUME;
              stopped_reg[channel] <= 1'b0;
            end
          end
          default: begin
            mode_reg[channel] <= MODE_RUN;
          end
        endcase
      end

      if (b_fire && !b_ok && !stopped_reg[b_id_reg]) begin
        stopped_reg[b_id_reg] <= 1'b1;
      end
    end
  end

  // Report the first failing burst of a channel
  always @(posedge clk) begin
    if (rst) begin
      event_error_reg   <= 1'b0;
      error_channel_reg <= 3'd0;
      error_resp_reg    <= 2'b00;
      error_addr_reg    <= {ADDR_W{1'b0}};
    end else begin
      event_error_reg <= b_fire && !b_ok && !stopped_reg[b_id_reg];
      if (b_fire && !b_ok && !stopped_reg[b_id_reg]) begin
        error_channel_reg <= b_id_reg;
        error_resp_reg    <= b_resp_reg;
        error_addr_reg    <= b_track[TRACK_W-1:5];
      end
    end
  end

  // Reset is asserted asynchronously, so gate the valids in its first clock
  assign m_axi_awvalid = awvalid_reg && !rst;
  assign m_axi_awid    = {1'b0, awid_reg};
  assign m_axi_awaddr  = {awaddr_reg, 5'd0};
  assign m_axi_awlen   = {4'd0, awlen_reg};
  assign m_axi_awsize  = AXI_SIZE_32;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;
  assign m_axi_wvalid  = wvalid_reg && !rst;
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wstrb   = {32{1'b1}};
  assign m_axi_wlast   = wlast_reg;
  assign m_axi_bready  = !rst;

  assign event_error   = event_error_reg;
  assign error_channel = error_channel_reg;
  assign error_resp    = error_resp_reg;
  assign error_addr    = {error_addr_reg, 5'd0};

endmodule
