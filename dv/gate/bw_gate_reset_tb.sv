// Netlist reset from unknown state

`timescale 1ns / 1ps

module bw_gate_reset_tb;

  // Reduced build, as synthesized
  localparam int LANES = 4;
  localparam int RESET_CYCLES = 32;
  localparam int CHECK_CYCLES = 256;

  bit clk;
  always #1.176 clk = ~clk;

  logic                rst_n;
  logic [   LANES-1:0] s_lane_tvalid;
  logic [LANES*32-1:0] s_lane_tdata;
  wire  [   LANES-1:0] s_lane_tready;
  logic                trigger;
  logic [        63:0] trigger_timestamp;
  logic                s_axil_awvalid;
  wire                 s_axil_awready;
  logic [        15:0] s_axil_awaddr;
  logic [         2:0] s_axil_awprot;
  logic                s_axil_wvalid;
  wire                 s_axil_wready;
  logic [        31:0] s_axil_wdata;
  logic [         3:0] s_axil_wstrb;
  wire                 s_axil_bvalid;
  logic                s_axil_bready;
  wire  [         1:0] s_axil_bresp;
  logic                s_axil_arvalid;
  wire                 s_axil_arready;
  logic [        15:0] s_axil_araddr;
  logic [         2:0] s_axil_arprot;
  wire                 s_axil_rvalid;
  logic                s_axil_rready;
  wire  [        31:0] s_axil_rdata;
  wire  [         1:0] s_axil_rresp;
  wire                 irq;
  wire                 m_axi_awvalid;
  logic                m_axi_awready;
  wire  [         3:0] m_axi_awid;
  wire  [        63:0] m_axi_awaddr;
  wire  [         7:0] m_axi_awlen;
  wire  [         2:0] m_axi_awsize;
  wire  [         1:0] m_axi_awburst;
  wire  [         3:0] m_axi_awcache;
  wire  [         2:0] m_axi_awprot;
  wire                 m_axi_wvalid;
  logic                m_axi_wready;
  wire  [       255:0] m_axi_wdata;
  wire  [        31:0] m_axi_wstrb;
  wire                 m_axi_wlast;
  logic                m_axi_bvalid;
  wire                 m_axi_bready;
  logic [         3:0] m_axi_bid;
  logic [         1:0] m_axi_bresp;

  bw_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_lane_tvalid    (s_lane_tvalid),
      .s_lane_tdata     (s_lane_tdata),
      .s_lane_tready    (s_lane_tready),
      .trigger          (trigger),
      .trigger_timestamp(trigger_timestamp),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp)
  );

  // Control outputs, without the data payloads
  localparam int CONTROLS = 21;
  logic [CONTROLS-1:0] known;
  string names[CONTROLS] = '{
      "s_lane_tready", "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp",
      "s_axil_arready", "s_axil_rvalid", "s_axil_rresp", "irq", "m_axi_awvalid", "m_axi_awid",
      "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst", "m_axi_awcache",
      "m_axi_awprot", "m_axi_wvalid", "m_axi_wstrb", "m_axi_wlast", "m_axi_bready"
  };

  // Check every control output for unknown bits
  function automatic void sample_known();
    known[0]  = !$isunknown(s_lane_tready);
    known[1]  = !$isunknown(s_axil_awready);
    known[2]  = !$isunknown(s_axil_wready);
    known[3]  = !$isunknown(s_axil_bvalid);
    known[4]  = !$isunknown(s_axil_bresp);
    known[5]  = !$isunknown(s_axil_arready);
    known[6]  = !$isunknown(s_axil_rvalid);
    known[7]  = !$isunknown(s_axil_rresp);
    known[8]  = !$isunknown(irq);
    known[9]  = !$isunknown(m_axi_awvalid);
    known[10] = !$isunknown(m_axi_awid);
    known[11] = !$isunknown(m_axi_awaddr);
    known[12] = !$isunknown(m_axi_awlen);
    known[13] = !$isunknown(m_axi_awsize);
    known[14] = !$isunknown(m_axi_awburst);
    known[15] = !$isunknown(m_axi_awcache);
    known[16] = !$isunknown(m_axi_awprot);
    known[17] = !$isunknown(m_axi_wvalid);
    known[18] = !$isunknown(m_axi_wstrb);
    known[19] = !$isunknown(m_axi_wlast);
    known[20] = !$isunknown(m_axi_bready);
  endfunction

  int errors;
  int unknown_cycles[CONTROLS];

  initial begin
    // Hold the inputs idle and known
    rst_n = 1'b0;
    s_lane_tvalid = '0;
    s_lane_tdata = '0;
    trigger = 1'b0;
    trigger_timestamp = '0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    errors = 0;
    foreach (unknown_cycles[index]) unknown_cycles[index] = 0;

    $display("gate reset: holding rst_n low for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;
    $display("gate reset: released, checking %0d cycles", CHECK_CYCLES);

    // Check from the first edge after release
    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #0.5 sample_known();
      foreach (known[index]) if (!known[index]) unknown_cycles[index]++;
    end

    foreach (unknown_cycles[index]) begin
      if (unknown_cycles[index] > 0) begin
        $error("gate reset: %s unknown in %0d of %0d cycles after reset", names[index],
               unknown_cycles[index], CHECK_CYCLES);
        errors++;
      end
    end
    if (errors == 0) $display("gate reset: every control output known after reset");
    else $display("gate reset: %0d control outputs unknown after reset", errors);
    $finish;
  end

endmodule
