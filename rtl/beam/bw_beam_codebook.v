// Beamforming codebook banks and host access

`include "bw_defs.vh"

module bw_beam_codebook #(
    parameter LANES = 16
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               host_hold,
    input  wire [                        1:0] bank_busy,
    input  wire                               cb_valid,
    output wire                               cb_ready,
    input  wire                               cb_write,
    input  wire                               cb_bank,
    input  wire                               cb_adapted,
    input  wire [                       12:0] cb_addr,
    input  wire [                       31:0] cb_wdata,
    output wire                               cb_rsp_valid,
    output wire [                       31:0] cb_rsp_rdata,
    output wire                               cb_rsp_error,
    output wire [                        1:0] host_active,
    input  wire                               load_read,
    input  wire                               load_bank,
    input  wire [`BW_DIR_W+$clog2(LANES)-1:0] load_addr,
    output wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] load_rdata,
    input  wire                               set_applied_valid,
    input  wire                               set_applied_bank,
    output wire [                        1:0] set_host_active,
    output wire                               set_host_read,
    output wire                               set_host_bank,
    output wire [`BW_DIR_W+$clog2(LANES)-1:0] set_host_addr,
    input  wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] set_host_rdata,
    input  wire                               null_cb_valid,
    output wire                               null_cb_ready,
    input  wire                               null_cb_bank,
    input  wire [         `BW_SET_ADDR_W-1:0] null_cb_addr,
    output wire                               null_cb_rvalid,
    output wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] null_cb_rdata
);

  localparam LANE_W = $clog2(LANES);
  localparam [31:0] LANE_COUNT = LANES;
  localparam ADDR_W = `BW_DIR_W + LANE_W;
  localparam WORDS = `BW_DIRECTIONS * LANES;
  localparam WORD_W = `BW_SUBBANDS * `BW_CPLX_W;
  localparam BANKS = 2;

  // Host access states
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_READ = 2'd1;
  localparam [1:0] STATE_MERGE = 2'd2;
  localparam [1:0] STATE_RESPOND = 2'd3;

  reg  [       1:0] state_reg;
  reg               write_reg;
  reg               adapted_reg;
  reg               bank_reg;
  reg  [ADDR_W-1:0] word_reg;
  reg  [       2:0] subband_reg;
  reg  [      31:0] wdata_reg;
  reg               error_reg;
  reg  [      31:0] rdata_reg;

  wire [       3:0] element = cb_addr[6:3];
  wire              element_missing = ({28'd0, element} >= LANE_COUNT);
  wire              accept = cb_valid && cb_ready;

  assign cb_ready = !rst && (state_reg == STATE_IDLE) && !host_hold;

  // Take one request and check its bank
  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= STATE_IDLE;
      write_reg   <= 1'b0;
      adapted_reg <= 1'b0;
      bank_reg    <= 1'b0;
      word_reg    <= {ADDR_W{1'b0}};
      subband_reg <= 3'd0;
      wdata_reg   <= 32'd0;
      error_reg   <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            state_reg <= STATE_READ;
            write_reg <= cb_write;
            adapted_reg <= cb_adapted;
            bank_reg <= cb_adapted ? set_applied_bank : cb_bank;
            word_reg <= {cb_addr[12:7], element[LANE_W-1:0]};
            subband_reg <= cb_addr[2:0];
            wdata_reg <= cb_wdata;
            error_reg   <= element_missing ||
                (cb_adapted ? (!set_applied_valid || cb_write) : bank_busy[cb_bank]);
          end
        end
        STATE_READ: begin
          state_reg <= error_reg ? STATE_RESPOND : STATE_MERGE;
        end
        STATE_MERGE: begin
          state_reg <= STATE_RESPOND;
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Drive the banks, host first
  wire host_read = (state_reg == STATE_READ) && !error_reg && !adapted_reg;
  wire host_write = (state_reg == STATE_MERGE) && write_reg && !adapted_reg;

  // Take a solver read in a clock that no load or host access of its bank
  // uses, so the period loads never wait
  wire              null_blocked = (load_read && (load_bank == null_cb_bank)) ||
                                   ((host_read || host_write) && (bank_reg == null_cb_bank));
  wire null_accept = null_cb_valid && null_cb_ready;
  wire [ADDR_W-1:0] null_addr = {null_cb_addr[`BW_SET_ADDR_W-1:4], null_cb_addr[LANE_W-1:0]};

  assign null_cb_ready = !rst && !null_blocked;

  wire [WORD_W-1:0] bank_rdata[0:BANKS-1];
  wire [WORD_W-1:0] host_rdata = adapted_reg ? set_host_rdata : bank_rdata[bank_reg];
  wire [WORD_W-1:0] merged;
  wire [31:0] host_weight[0:`BW_SUBBANDS-1];

  // Replace one weight of the word that was read
  genvar subband;
  generate
    for (subband = 0; subband < `BW_SUBBANDS; subband = subband + 1) begin : g_subband
      assign host_weight[subband] = host_rdata[subband*`BW_CPLX_W+:`BW_CPLX_W];
      assign merged[subband*`BW_CPLX_W+:`BW_CPLX_W] =
          (subband_reg == subband) ? wdata_reg : host_weight[subband];
    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire host_here = (host_read || host_write) && (bank_reg == bank);
      wire load_here = load_read && (load_bank == bank);
      wire null_here = null_accept && (null_cb_bank == bank);

      bw_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (host_here || load_here || null_here),
          .we   (host_here && host_write),
          .addr (host_here ? word_reg : load_here ? load_addr : null_addr),
          .wdata(merged),
          .rdata(bank_rdata[bank])
      );

      assign host_active[bank] = (state_reg != STATE_IDLE) && !error_reg && !adapted_reg &&
          (bank_reg == bank);
      assign set_host_active[bank] = (state_reg != STATE_IDLE) && !error_reg && adapted_reg &&
          (bank_reg == bank);
    end
  endgenerate

  // Return the weight that was read
  always @(posedge clk) begin
    if (rst) begin
      rdata_reg <= 32'd0;
    end else if (state_reg == STATE_MERGE) begin
      rdata_reg <= write_reg ? 32'd0 : host_weight[subband_reg];
    end else if (state_reg == STATE_READ) begin
      rdata_reg <= 32'd0;
    end
  end

  // Steer the loader's bank
  reg load_bank_reg;

  always @(posedge clk) begin
    if (load_read) begin
      load_bank_reg <= load_bank;
    end
  end

  assign load_rdata = bank_rdata[load_bank_reg];

  // Return a solver word three clocks after its accept
  reg [       2:0] null_valid_reg;
  reg              null_bank_reg;
  reg [WORD_W-1:0] null_word_reg;
  reg [WORD_W-1:0] null_rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      null_valid_reg <= 3'd0;
      null_bank_reg  <= 1'b0;
    end else begin
      null_valid_reg <= {null_valid_reg[1:0], null_accept};
      if (null_accept) begin
        null_bank_reg <= null_cb_bank;
      end
    end
  end

  always @(posedge clk) begin
    null_word_reg  <= bank_rdata[null_bank_reg];
    null_rdata_reg <= null_word_reg;
  end

  assign null_cb_rvalid = null_valid_reg[2];
  assign null_cb_rdata  = null_rdata_reg;

  // Read the applied set for an adapted host read
  assign set_host_read  = (state_reg == STATE_READ) && !error_reg && adapted_reg;
  assign set_host_bank  = bank_reg;
  assign set_host_addr  = word_reg;
  assign cb_rsp_valid   = (state_reg == STATE_RESPOND);
  assign cb_rsp_rdata   = rdata_reg;
  assign cb_rsp_error   = (state_reg == STATE_RESPOND) && error_reg;

endmodule
