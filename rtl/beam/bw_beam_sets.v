// Beamforming set banks of adapted weights

`include "bw_defs.vh"

module bw_beam_sets #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst,

    // Set writes from the solver
    input wire                               set_wr_valid,
    input wire                               set_wr_bank,
    input wire [           `BW_SUBBANDS-1:0] set_wr_enable,
    input wire [         `BW_SET_ADDR_W-1:0] set_wr_addr,
    input wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] set_wr_data,

    // Period loads
    input  wire                               load_read,
    input  wire                               load_bank,
    input  wire [`BW_DIR_W+$clog2(LANES)-1:0] load_addr,
    output wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] load_rdata,

    // Host reads of the applied set
    input  wire                               host_read,
    input  wire                               host_bank,
    input  wire [`BW_DIR_W+$clog2(LANES)-1:0] host_addr,
    output wire [`BW_SUBBANDS*`BW_CPLX_W-1:0] host_rdata
);

  localparam LANE_W = $clog2(LANES);
  localparam ADDR_W = `BW_DIR_W + LANE_W;
  localparam WORDS = `BW_DIRECTIONS * LANES;
  localparam SUBBANDS = `BW_SUBBANDS;
  localparam WEIGHT_W = `BW_CPLX_W;
  localparam WORD_W = SUBBANDS * WEIGHT_W;
  localparam BANKS = 2;

  // The set address is {direction, element}, and a build with fewer lanes
  // keeps the low element bits
  wire [ADDR_W-1:0] write_addr = {set_wr_addr[`BW_SET_ADDR_W-1:4], set_wr_addr[LANE_W-1:0]};

  // Register each write, with one copy of its enables and address per bank.
  // The write reaches the RAM a clock after set_wr_valid, so the bank decode
  // leaves the path from the solver's queue to the RAM address pins. The
  // solver writes only a bank that is not busy, and no read of that bank can
  // start in the next clock, so the delay is not seen at the ports.
  reg  [WORD_W-1:0] write_data_reg;

  always @(posedge clk) begin
    write_data_reg <= set_wr_data;
  end

  // Steer the bank that each reader read, with one copy of the load's bank
  // per subband for the data select
  (* keep *) reg [SUBBANDS-1:0] load_bank_reg;
  reg host_bank_reg;

  always @(posedge clk) begin
    if (rst) begin
      load_bank_reg <= {SUBBANDS{1'b0}};
      host_bank_reg <= 1'b0;
    end else begin
      if (load_read) begin
        load_bank_reg <= {SUBBANDS{load_bank}};
      end
      if (host_read) begin
        host_bank_reg <= host_bank;
      end
    end
  end

  wire [WORD_W-1:0] bank_rdata[0:BANKS-1];

  genvar bank, subband;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      (* keep *)reg [SUBBANDS-1:0] write_enable_reg;
      (* keep *)reg [  ADDR_W-1:0] write_addr_reg;

      always @(posedge clk) begin
        if (rst) begin
          write_enable_reg <= {SUBBANDS{1'b0}};
        end else begin
          write_enable_reg <= (set_wr_valid && (set_wr_bank == bank)) ? set_wr_enable :
                                                                         {SUBBANDS{1'b0}};
        end
      end

      always @(posedge clk) begin
        write_addr_reg <= write_addr;
      end

      // One RAM per bank and subband, so that a write of one subband leaves
      // the others untouched
      for (subband = 0; subband < SUBBANDS; subband = subband + 1) begin : g_subband
        wire write_here = write_enable_reg[subband];
        wire load_here = load_read && (load_bank == bank);
        wire host_here = host_read && (host_bank == bank);

        bw_ram_sp #(
            .DEPTH(WORDS),
            .WIDTH(WEIGHT_W)
        ) u_ram (
            .clk  (clk),
            .en   (!rst && (write_here || load_here || host_here)),
            .we   (write_here),
            .addr (write_here ? write_addr_reg : load_here ? load_addr : host_addr),
            .wdata(write_data_reg[subband*WEIGHT_W+:WEIGHT_W]),
            .rdata(bank_rdata[bank][subband*WEIGHT_W+:WEIGHT_W])
        );
      end
    end

    for (subband = 0; subband < SUBBANDS; subband = subband + 1) begin : g_load_rdata
      assign load_rdata[subband*WEIGHT_W+:WEIGHT_W] =
          bank_rdata[load_bank_reg[subband]][subband*WEIGHT_W+:WEIGHT_W];
    end
  endgenerate

  assign host_rdata = bank_rdata[host_bank_reg];

endmodule
