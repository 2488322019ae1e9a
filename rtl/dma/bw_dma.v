// Record writer

`include "bw_defs.vh"

module bw_dma #(
    parameter SLOTS       = 16,
    parameter PATH_DEPTH  = 128,
    parameter DRAIN_DEPTH = 256,
    parameter SNAP_DEPTH  = 512,
    parameter COH_DEPTH   = 256,
    parameter BODY_BEATS  = `BW_BODY_BEATS,
    parameter COV_BEATS   = `BW_COV_RECORD_BEATS
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire [         `BW_DMA_CHANNELS*64-1:0] cfg_ring_base,
    input  wire [         `BW_DMA_CHANNELS*32-1:0] cfg_ring_size,
    input  wire [         `BW_DMA_CHANNELS*32-1:0] cfg_ring_read,
    input  wire [            `BW_DMA_CHANNELS-1:0] cmd_ring_restart,
    input  wire [   `BW_TABLE_DEPTH*`BW_CFG_W-1:0] table_cfg,
    input  wire [    `BW_TABLE_DEPTH*`BW_TS_W-1:0] table_timestamp,
    input  wire [`BW_TABLE_DEPTH*`BW_PERIOD_W-1:0] table_period,
    input  wire [   `BW_TABLE_DEPTH*`BW_SET_W-1:0] table_set,
    input  wire [             `BW_TABLE_DEPTH-1:0] table_invalid,
    input  wire [             `BW_TABLE_DEPTH-1:0] table_paused,
    input  wire                                    s_path_valid,
    input  wire [                   `BW_REC_W-1:0] s_path_data,
    input  wire                                    s_drain_valid,
    output wire                                    s_drain_ready,
    input  wire                                    s_drain_first,
    input  wire                                    s_drain_last,
    input  wire [                   `BW_REC_W-1:0] s_drain_data,
    input  wire                                    s_coh_valid,
    output wire                                    s_coh_ready,
    input  wire                                    s_coh_first,
    input  wire                                    s_coh_last,
    input  wire [                   `BW_REC_W-1:0] s_coh_data,
    input  wire                                    s_cov_valid,
    input  wire                                    s_cov_first,
    input  wire                                    s_cov_last,
    input  wire [                   `BW_REC_W-1:0] s_cov_data,
    input  wire                                    s_win_valid,
    input  wire                                    s_win_sop,
    input  wire [                   `BW_TAG_W-1:0] s_win_tag,
    input  wire [             `BW_WIN_INDEX_W-1:0] s_win_index,
    input  wire [            SLOTS*`BW_CPLX_W-1:0] s_win_data,
    input  wire                                    s_win_done_valid,
    input  wire [                   `BW_TAG_W-1:0] s_win_done_tag,
    // An early end is found from the bin index, so the completion flag is unused
    input  wire                                    s_win_done_complete,
    output wire                                    release_valid,
    output wire [                   `BW_TAG_W-1:0] release_tag,
    output wire                                    m_axi_awvalid,
    input  wire                                    m_axi_awready,
    output wire [                             3:0] m_axi_awid,
    output wire [                            63:0] m_axi_awaddr,
    output wire [                             7:0] m_axi_awlen,
    output wire [                             2:0] m_axi_awsize,
    output wire [                             1:0] m_axi_awburst,
    output wire [                             3:0] m_axi_awcache,
    output wire [                             2:0] m_axi_awprot,
    output wire                                    m_axi_wvalid,
    input  wire                                    m_axi_wready,
    output wire [                           255:0] m_axi_wdata,
    output wire [                            31:0] m_axi_wstrb,
    output wire                                    m_axi_wlast,
    input  wire                                    m_axi_bvalid,
    output wire                                    m_axi_bready,
    input  wire [                             3:0] m_axi_bid,
    input  wire [                             1:0] m_axi_bresp,
    output wire [         `BW_DMA_CHANNELS*32-1:0] ring_write,
    output wire [         `BW_DMA_CHANNELS*32-1:0] ring_admit,
    output wire [         `BW_DMA_CHANNELS*32-1:0] ring_drops,
    output wire [            `BW_DMA_CHANNELS-1:0] ring_stopped,
    output wire [                            31:0] coh_written,
    output wire [                            31:0] cov_written,
    output wire                                    event_error,
    output wire [                             2:0] error_channel,
    output wire [                             1:0] error_resp,
    output wire [                            63:0] error_addr
);

  localparam CHANNELS = `BW_DMA_CHANNELS;
  localparam ENTRIES = `BW_SNAP_MAX;
  localparam SOURCES = 4 + ENTRIES;
  localparam REC_W = `BW_REC_W;
  localparam AVAIL_W = 10;
  localparam ORDER_DEPTH = 16;
  localparam RECORD_BEATS = BODY_BEATS + 1;
  localparam PATH_COUNT_W = $clog2(PATH_DEPTH + 1);
  localparam DRAIN_COUNT_W = $clog2(DRAIN_DEPTH + 1);
  localparam SNAP_COUNT_W = $clog2(SNAP_DEPTH + 1);
  localparam COH_COUNT_W = $clog2(COH_DEPTH + 1);
  // The covariance FIFO is built a power of two deep and the admission rule
  // keeps it to two records. At another depth the address of the RAM FIFO
  // can leave the RAM in the first clock of reset.
  localparam COV_DEPTH = 1 << $clog2(2 * COV_BEATS);
  localparam COV_COUNT_W = $clog2(COV_DEPTH + 1);
  localparam ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  // Wide enough for every record that a ring below 2^31 bytes holds
  localparam OPEN_W = 33 - $clog2(RECORD_BEATS * 32);
  localparam COV_OPEN_W = 33 - $clog2(COV_BEATS * 32);

  localparam CH_PATH = 0;
  localparam CH_DRAIN = 1;
  localparam CH_SNAP = 2;
  localparam CH_COH = 3;
  localparam CH_COV = 4;
  localparam SNAP_FIRST = 2;
  localparam COH_SOURCE = SOURCES - 2;
  localparam COV_SOURCE = SOURCES - 1;
  localparam SNAP_SHORT = 18;

  integer                     source;

  wire    [     CHANNELS-1:0] running;
  wire    [     CHANNELS-1:0] stopped;
  wire    [     CHANNELS-1:0] flush;
  wire    [     CHANNELS-1:0] discard;
  wire    [     CHANNELS-1:0] channel_empty;
  wire    [      SOURCES-1:0] bus_pop;
  wire    [     CHANNELS-1:0] room;
  wire    [     CHANNELS-1:0] admit;
  wire    [     CHANNELS-1:0] drop;
  wire    [     CHANNELS-1:0] grant;
  wire    [     CHANNELS-1:0] commit_valid;
  wire    [   CHANNELS*5-1:0] commit_records;
  wire    [  CHANNELS*32-1:0] admit_ptr;
  wire    [  CHANNELS*32-1:0] write_ptr;
  wire    [     CHANNELS-1:0] cand_valid;
  wire    [     CHANNELS-1:0] cand_planning;
  wire    [  CHANNELS*59-1:0] cand_addr;
  wire    [   CHANNELS*5-1:0] cand_len;
  wire    [   CHANNELS*5-1:0] cand_records;
  wire    [   CHANNELS*3-1:0] cand_source;
  wire    [      SOURCES-1:0] discard_source;

  wire    [      SOURCES-1:0] fifo_push;
  wire    [      SOURCES-1:0] fifo_ready;
  wire    [      SOURCES-1:0] fifo_valid;
  wire    [      SOURCES-1:0] fifo_pop;
  wire    [SOURCES*REC_W-1:0] fifo_out;

  reg     [      AVAIL_W-1:0] avail_reg       [ 0:SOURCES-1];
  reg     [              4:0] taken_reg       [ 0:SOURCES-1];
  reg     [             31:0] drops_reg       [0:CHANNELS-1];

  // Open coherent records
  wire    [       OPEN_W-1:0] coh_open_reg;
  wire                        coh_counted_reg;
  wire    [             31:0] coh_written_reg;
  wire                        coh_commit;
  wire                        coh_stop;
  wire    [       OPEN_W-1:0] coh_lost;

  // Open covariance records
  wire    [   COV_OPEN_W-1:0] cov_open;
  wire                        cov_counted;
  wire                        cov_commit;
  wire                        cov_stop;
  wire    [   COV_OPEN_W-1:0] cov_lost;
  wire                        cov_ready;

  // Path input
  reg                         path_valid_reg;
  reg     [        REC_W-1:0] path_data_reg;

  // FIFO levels
  wire    [ PATH_COUNT_W-1:0] path_count;
  wire    [DRAIN_COUNT_W-1:0] drain_count;
  wire    [  COH_COUNT_W-1:0] coh_count;
  wire    [  COV_COUNT_W-1:0] cov_count;
  wire    [ORDER_COUNT_W-1:0] order_count;
  wire    [      ENTRIES-1:0] snap_empty;
  wire                        order_ready;

  // Snapshot order
  wire                        order_valid;
  wire    [              1:0] order_entry;
  wire                        order_pop;
  wire                        snap_admit;
  wire                        snap_drop;
  wire    [              1:0] snap_entry;
  wire    [      ENTRIES-1:0] snap_write;
  wire    [ENTRIES*REC_W-1:0] snap_data;
  wire    [      ENTRIES-1:0] snap_final;
  wire    [      ENTRIES-1:0] snap_short;
  reg     [SOURCES*REC_W-1:0] bus_data;

  // Channel of each FIFO
  function integer owner;
    input integer source_index;
    begin
      if (source_index < SNAP_FIRST) begin
        owner = source_index;
      end else if (source_index == COH_SOURCE) begin
        owner = CH_COH;
      end else if (source_index == COV_SOURCE) begin
        owner = CH_COV;
      end else begin
        owner = CH_SNAP;
      end
    end
  endfunction

  // Register the path records
  always @(posedge clk) begin
    if (rst) begin
      path_valid_reg <= 1'b0;
    end else begin
      path_valid_reg <= s_path_valid;
    end
  end

  always @(posedge clk) begin
    path_data_reg <= s_path_data;
  end

  assign admit[CH_PATH] = path_valid_reg && running[CH_PATH] && fifo_ready[0] && room[CH_PATH];
  assign drop[CH_PATH]  = path_valid_reg && !admit[CH_PATH];
  assign fifo_push[0]   = admit[CH_PATH];

  // Drain and coherent records, decided at their first beats
  bw_dma_stream #(
      .WIDTH(REC_W),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain (
      .clk       (clk),
      .rst       (rst),
      .running   (running[CH_DRAIN]),
      .room      (room[CH_DRAIN]),
      .s_valid   (s_drain_valid),
      .s_ready   (s_drain_ready),
      .s_first   (s_drain_first),
      .s_last    (s_drain_last),
      .s_data    (s_drain_data),
      .admit     (admit[CH_DRAIN]),
      .drop      (drop[CH_DRAIN]),
      .fifo_push (fifo_push[1]),
      .fifo_ready(fifo_ready[1]),
      .m_valid   (fifo_valid[1]),
      .m_ready   (fifo_pop[1]),
      .m_data    (fifo_out[1*REC_W+:REC_W]),
      .count     (drain_count)
  );

  bw_dma_stream #(
      .WIDTH(REC_W),
      .DEPTH(COH_DEPTH)
  ) u_coh (
      .clk       (clk),
      .rst       (rst),
      .running   (running[CH_COH]),
      .room      (room[CH_COH]),
      .s_valid   (s_coh_valid),
      .s_ready   (s_coh_ready),
      .s_first   (s_coh_first),
      .s_last    (s_coh_last),
      .s_data    (s_coh_data),
      .admit     (admit[CH_COH]),
      .drop      (drop[CH_COH]),
      .fifo_push (fifo_push[COH_SOURCE]),
      .fifo_ready(fifo_ready[COH_SOURCE]),
      .m_valid   (fifo_valid[COH_SOURCE]),
      .m_ready   (fifo_pop[COH_SOURCE]),
      .m_data    (fifo_out[COH_SOURCE*REC_W+:REC_W]),
      .count     (coh_count)
  );

  // Covariance records never wait, so each is admitted only with room for all of it
  bw_dma_stream #(
      .WIDTH      (REC_W),
      .DEPTH      (COV_DEPTH),
      .ADMIT_LIMIT(COV_BEATS)
  ) u_cov (
      .clk       (clk),
      .rst       (rst),
      .running   (running[CH_COV]),
      .room      (room[CH_COV]),
      .s_valid   (s_cov_valid),
      .s_ready   (cov_ready),
      .s_first   (s_cov_first),
      .s_last    (s_cov_last),
      .s_data    (s_cov_data),
      .admit     (admit[CH_COV]),
      .drop      (drop[CH_COV]),
      .fifo_push (fifo_push[COV_SOURCE]),
      .fifo_ready(fifo_ready[COV_SOURCE]),
      .m_valid   (fifo_valid[COV_SOURCE]),
      .m_ready   (fifo_pop[COV_SOURCE]),
      .m_data    (fifo_out[COV_SOURCE*REC_W+:REC_W]),
      .count     (cov_count)
  );

  // Snapshots
  bw_dma_snap #(
      .SLOTS     (SLOTS),
      .BODY_BEATS(BODY_BEATS),
      .FIFO_DEPTH(SNAP_DEPTH)
  ) u_snap (
      .clk             (clk),
      .rst             (rst),
      .table_cfg       (table_cfg),
      .table_timestamp (table_timestamp),
      .table_period    (table_period),
      .table_set       (table_set),
      .table_invalid   (table_invalid),
      .table_paused    (table_paused),
      .s_win_valid     (s_win_valid),
      .s_win_sop       (s_win_sop),
      .s_win_tag       (s_win_tag),
      .s_win_index     (s_win_index),
      .s_win_data      (s_win_data),
      .s_win_done_valid(s_win_done_valid),
      .s_win_done_tag  (s_win_done_tag),
      .release_valid   (release_valid),
      .release_tag     (release_tag),
      .running         (running[CH_SNAP]),
      .abandon         (cmd_ring_restart[CH_SNAP]),
      .flush           (flush[CH_SNAP]),
      .room            (room[CH_SNAP]),
      .order_room      (order_ready),
      .admit           (snap_admit),
      .drop            (snap_drop),
      .admit_entry     (snap_entry),
      .fifo_pop        (fifo_pop[COH_SOURCE-1:SNAP_FIRST] & fifo_valid[COH_SOURCE-1:SNAP_FIRST]),
      .fifo_write      (snap_write),
      .fifo_data       (snap_data),
      .order_pop       (order_pop && order_valid),
      .order_entry     (order_entry),
      .record_final    (snap_final),
      .header_short    (snap_short)
  );

  assign admit[CH_SNAP] = snap_admit;
  assign drop[CH_SNAP] = snap_drop;
  assign fifo_push[COH_SOURCE-1:SNAP_FIRST] = snap_write;

  // Record FIFOs

  bw_fifo #(
      .WIDTH(REC_W),
      .DEPTH(PATH_DEPTH)
  ) u_path_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fifo_push[0]),
      .s_ready(fifo_ready[0]),
      .s_data (path_data_reg),
      .m_valid(fifo_valid[0]),
      .m_ready(fifo_pop[0]),
      .m_data (fifo_out[0*REC_W+:REC_W]),
      .count  (path_count)
  );

  genvar index;
  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_snap_fifo
      wire [SNAP_COUNT_W-1:0] count;

      bw_fifo #(
          .WIDTH(REC_W),
          .DEPTH(SNAP_DEPTH)
      ) u_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(fifo_push[2+index]),
          .s_ready(fifo_ready[2+index]),
          .s_data (snap_data[index*REC_W+:REC_W]),
          .m_valid(fifo_valid[2+index]),
          .m_ready(fifo_pop[2+index]),
          .m_data (fifo_out[(2+index)*REC_W+:REC_W]),
          .count  (count)
      );

      assign snap_empty[index] = (count == {SNAP_COUNT_W{1'b0}});
    end
  endgenerate

  // Entry order of admitted snapshots

  bw_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(snap_admit),
      .s_ready(order_ready),
      .s_data (snap_entry),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_entry),
      .count  (order_count)
  );

  assign order_pop = (grant[CH_SNAP] && (cand_records[CH_SNAP*5+:5] != 5'd0)) || discard[CH_SNAP];

  // Empty the FIFOs of a restarting channel before it runs again
  assign channel_empty[CH_PATH] = (path_count == {PATH_COUNT_W{1'b0}});
  assign channel_empty[CH_DRAIN] = (drain_count == {DRAIN_COUNT_W{1'b0}});
  assign channel_empty[CH_SNAP] = (&snap_empty) && (order_count == {ORDER_COUNT_W{1'b0}});
  assign channel_empty[CH_COH] = (coh_count == {COH_COUNT_W{1'b0}});
  assign channel_empty[CH_COV] = (cov_count == {COV_COUNT_W{1'b0}});
  assign discard_source = {
    discard[CH_COV],
    discard[CH_COH],
    {ENTRIES{discard[CH_SNAP]}},
    discard[CH_DRAIN],
    discard[CH_PATH]
  };
  assign fifo_pop = bus_pop | discard_source;

  // Beats in each FIFO not yet given to a burst. A grant is taken off a clock
  // later, to keep the subtraction off the grant path, so the count reads
  // high by the taken beats in the clock after a grant. The planner then
  // only asks whether any beat is left, which it compares against them.
  always @(posedge clk) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (rst || flush[owner(source)]) begin
        avail_reg[source] <= {AVAIL_W{1'b0}};
        taken_reg[source] <= 5'd0;
      end else begin
        avail_reg[source] <= avail_reg[source] + {{(AVAIL_W - 1) {1'b0}}, fifo_push[source]} -
            {{(AVAIL_W - 5) {1'b0}}, taken_reg[source]};
        taken_reg[source] <= (grant[owner(
            source
        )] && (cand_source[owner(
            source
        )*3+:3] == source[2:0])) ? cand_len[owner(
            source
        )*5+:5] : 5'd0;
      end
    end
  end

  // Rings and burst planners
  generate
    for (index = 0; index < CHANNELS; index = index + 1) begin : g_channel
      localparam CHANNEL_BEATS = (index == CH_PATH) ? 1 : ((index == CH_COV) ? COV_BEATS :
          RECORD_BEATS);

      wire               source_valid;
      wire [AVAIL_W-1:0] source_avail;
      wire [        4:0] source_taken;

      bw_dma_ring #(
          .RECORD_BEATS(CHANNEL_BEATS)
      ) u_ring (
          .clk           (clk),
          .rst           (rst),
          .cfg_size      (cfg_ring_size[index*32+:32]),
          .cfg_read      (cfg_ring_read[index*32+:32]),
          .admit         (admit[index]),
          .room          (room[index]),
          .commit_valid  (commit_valid[index]),
          .commit_records(commit_records[index*5+:5]),
          .restart_load  (flush[index]),
          .admit_ptr     (admit_ptr[index*32+:32]),
          .write_ptr     (write_ptr[index*32+:32])
      );

      // Hold a snapshot until its window has ended
      if (index == CH_SNAP) begin : g_snap_source
        assign source_valid = order_valid && snap_final[order_entry];
        assign source_avail = avail_reg[3'd2+{1'b0, order_entry}];
        assign source_taken = taken_reg[3'd2+{1'b0, order_entry}];
        assign cand_source[index*3+:3] = 3'd2 + {1'b0, order_entry};
      end else if (index == CH_COH) begin : g_coh_source
        assign source_valid = 1'b1;
        assign source_avail = avail_reg[COH_SOURCE];
        assign source_taken = taken_reg[COH_SOURCE];
        assign cand_source[index*3+:3] = COH_SOURCE;
      end else if (index == CH_COV) begin : g_cov_source
        assign source_valid = 1'b1;
        assign source_avail = avail_reg[COV_SOURCE];
        assign source_taken = taken_reg[COV_SOURCE];
        assign cand_source[index*3+:3] = COV_SOURCE;
      end else begin : g_source
        assign source_valid = 1'b1;
        assign source_avail = avail_reg[index];
        assign source_taken = taken_reg[index];
        assign cand_source[index*3+:3] = index;
      end

      bw_dma_plan #(
          .RECORD_BEATS(CHANNEL_BEATS),
          .AVAIL_W     (AVAIL_W)
      ) u_plan (
          .clk         (clk),
          .rst         (rst),
          .cfg_base    (cfg_ring_base[index*64+:64]),
          .cfg_size    (cfg_ring_size[index*32+:32]),
          .restart_load(flush[index]),
          .write_offset(write_ptr[index*32+:31]),
          .source_valid(source_valid),
          .avail       (source_avail),
          .avail_taken (source_taken),
          .cand_valid  (cand_valid[index]),
          .planning    (cand_planning[index]),
          .cand_addr   (cand_addr[index*59+:59]),
          .cand_len    (cand_len[index*5+:5]),
          .cand_records(cand_records[index*5+:5]),
          .grant       (grant[index])
      );
    end
  endgenerate

  // Set the short bit of a snapshot header as it leaves
  always @(*) begin
    bus_data = fifo_out;
    for (source = SNAP_FIRST; source < COH_SOURCE; source = source + 1) begin
      bus_data[source*REC_W+SNAP_SHORT] = fifo_out[source*REC_W+SNAP_SHORT] ||
          snap_short[source-SNAP_FIRST];
    end
  end

  // Bursts onto the bus
  bw_dma_axi #(
      .SOURCES(SOURCES)
  ) u_axi (
      .clk           (clk),
      .rst           (rst),
      .cmd_restart   (cmd_ring_restart),
      .cand_valid    (cand_valid),
      .cand_planning (cand_planning),
      .cand_addr     (cand_addr),
      .cand_len      (cand_len),
      .cand_records  (cand_records),
      .cand_source   (cand_source),
      .grant         (grant),
      .src_valid     (fifo_valid),
      .src_data      (bus_data),
      .src_ready     (bus_pop),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .commit_valid  (commit_valid),
      .commit_records(commit_records),
      .running       (running),
      .stopped       (stopped),
      .channel_empty (channel_empty),
      .discard       (discard),
      .flush         (flush),
      .event_error   (event_error),
      .error_channel (error_channel),
      .error_resp    (error_resp),
      .error_addr    (error_addr)
  );

  // Count the open records of channels 3 and 4, admitted and not yet passed by
  // the write pointer
  assign coh_commit = commit_valid[CH_COH] && (commit_records[CH_COH*5+:5] != 5'd0);
  assign coh_stop = event_error && (error_channel == {1'b0, `BW_DMA_CH_COH});

  bw_dma_open #(
      .OPEN_W(OPEN_W)
  ) u_coh_open (
      .clk    (clk),
      .rst    (rst),
      .admit  (admit[CH_COH]),
      .commit (coh_commit),
      .stop   (coh_stop),
      .flush  (flush[CH_COH]),
      .open   (coh_open_reg),
      .counted(coh_counted_reg),
      .lost   (coh_lost),
      .written(coh_written_reg)
  );

  assign cov_commit = commit_valid[CH_COV] && (commit_records[CH_COV*5+:5] != 5'd0);
  assign cov_stop = event_error && (error_channel == `BW_DMA_CH_COV);

  bw_dma_open #(
      .OPEN_W(COV_OPEN_W)
  ) u_cov_open (
      .clk    (clk),
      .rst    (rst),
      .admit  (admit[CH_COV]),
      .commit (cov_commit),
      .stop   (cov_stop),
      .flush  (flush[CH_COV]),
      .open   (cov_open),
      .counted(cov_counted),
      .lost   (cov_lost),
      .written(cov_written)
  );

  // Count dropped records. The upper count steps at most once every 16
  // drops, so its increment is prepared a clock ahead and the late drop
  // decision only selects it.
  generate
    for (index = 0; index < CHANNELS; index = index + 1) begin : g_status
      if ((index == CH_COH) || (index == CH_COV)) begin : g_lost
        wire [31:0] drops_lost;

        // The lost count comes from registers, so only the drop bit is late
        assign drops_lost = drops_reg[index] + ((index == CH_COH) ?
            {{(32 - OPEN_W) {1'b0}}, coh_lost} : {{(32 - COV_OPEN_W) {1'b0}}, cov_lost});

        always @(posedge clk) begin
          if (rst) begin
            drops_reg[index] <= 32'd0;
          end else begin
            drops_reg[index] <= drops_lost + {31'd0, drop[index]};
          end
        end
      end else begin : g_plain
        reg  [27:0] drops_high_next_reg;
        wire [ 4:0] drops_low_sum;

        assign drops_low_sum = {1'b0, drops_reg[index][3:0]} + {4'd0, drop[index]};

        always @(posedge clk) begin
          drops_high_next_reg <= drops_reg[index][31:4] + 28'd1;
          if (rst) begin
            drops_reg[index] <= 32'd0;
          end else begin
            drops_reg[index] <= {
              drops_low_sum[4] ? drops_high_next_reg : drops_reg[index][31:4], drops_low_sum[3:0]
            };
          end
        end
      end

      assign ring_drops[index*32+:32] = drops_reg[index];
    end
  endgenerate

  assign ring_write   = write_ptr;
  assign ring_admit   = admit_ptr;
  assign ring_stopped = stopped;
  assign coh_written  = coh_written_reg;

endmodule
