// Control bus interface of the testbench

interface bw_tb_axil_if (
    input bit clk
);

  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  longint      cycle;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready;
    output arvalid, araddr, arprot, rready;
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp, cycle;
    input awvalid_seen = awvalid, wvalid_seen = wvalid, arvalid_seen = arvalid;
  endclocking

endinterface
