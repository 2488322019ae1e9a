// Port protocol checker of the top level

module bw_tb_port_checker #(
    parameter int LANES = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic [LANES-1:0] s_lane_tready,
    input logic             s_axil_awvalid,
    input logic             s_axil_awready,
    input logic             s_axil_wvalid,
    input logic             s_axil_wready,
    input logic             s_axil_bvalid,
    input logic             s_axil_bready,
    input logic [      1:0] s_axil_bresp,
    input logic             s_axil_arvalid,
    input logic             s_axil_arready,
    input logic             s_axil_rvalid,
    input logic             s_axil_rready,
    input logic [     31:0] s_axil_rdata,
    input logic [      1:0] s_axil_rresp,
    input logic             m_axi_awvalid,
    input logic             m_axi_awready,
    input logic [     63:0] m_axi_awaddr,
    input logic [      7:0] m_axi_awlen,
    input logic [      3:0] m_axi_awid,
    input logic [      2:0] m_axi_awsize,
    input logic [      1:0] m_axi_awburst,
    input logic [      3:0] m_axi_awcache,
    input logic [      2:0] m_axi_awprot,
    input logic             m_axi_wvalid,
    input logic             m_axi_wready,
    input logic             m_axi_wlast,
    input logic [     31:0] m_axi_wstrb,
    input logic             m_axi_bready,
    input logic             m_axi_bvalid,
    input logic [      1:0] m_axi_bresp
);

  // Track the synchronized reset, which ends on the second edge after rst_n rises. The properties
  // take it as an antecedent rather than in disable iff, which would see it after the edge.
  logic [1:0] release_count;
  logic       in_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= 2'd0;
    else if (release_count != 2'd2) release_count <= release_count + 2'd1;
  end
  assign in_reset = !rst_n || release_count != 2'd2;

  // Lane and control ports accept nothing in reset
  tready_reset :
  assert property (@(posedge clk) in_reset |-> s_lane_tready == '0);
  tready_running :
  assert property (@(posedge clk) !in_reset |-> s_lane_tready == '1);
  axil_ready_reset :
  assert property (@(posedge clk) in_reset |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // Slave responses hold until taken
  axil_b_hold :
  assert property (@(posedge clk) !in_reset && s_axil_bvalid && !s_axil_bready |=>
                   in_reset || (s_axil_bvalid && $stable(s_axil_bresp)));
  axil_r_hold :
  assert property (@(posedge clk) !in_reset && s_axil_rvalid && !s_axil_rready |=>
                   in_reset || (s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp)));

  // Master requests hold until taken, and stay low in reset
  master_reset :
  assert property (@(posedge clk) in_reset |-> !m_axi_awvalid && !m_axi_wvalid);
  master_aw_hold :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid && !m_axi_awready |=>
                   in_reset || (m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen) &&
                   $stable(m_axi_awid)));
  master_w_hold :
  assert property (@(posedge clk) !in_reset && m_axi_wvalid && !m_axi_wready |=>
                   in_reset || (m_axi_wvalid && $stable(m_axi_wlast)));

  // Fixed burst attributes of the record writer
  master_attributes :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'd1 &&
                   m_axi_awcache == 4'b0010 && m_axi_awprot == 3'b010 && m_axi_awid <= 4'd4 &&
                   m_axi_awlen <= 8'd15);
  master_strobes :
  assert property (@(posedge clk) !in_reset && m_axi_wvalid |-> m_axi_wstrb == '1);
  master_bready :
  assert property (@(posedge clk) !in_reset |-> m_axi_bready);

  // Cover the traffic that the tests must reach
  cover_aw_stall :
  cover property (@(posedge clk) !in_reset && m_axi_awvalid && !m_axi_awready);
  cover_w_stall :
  cover property (@(posedge clk) !in_reset && m_axi_wvalid && !m_axi_wready);
  cover_slave_error :
  cover property (@(posedge clk) !in_reset && s_axil_bvalid && s_axil_bresp == 2'b10);

  // Burst shapes per channel and the responses that the master has seen
  covergroup burst_shape_cg @(posedge clk);
    option.per_instance = 1;
    channel: coverpoint m_axi_awid iff (!in_reset && m_axi_awvalid && m_axi_awready) {
      bins path = {0}; bins drain = {1}; bins snapshot = {2}; bins coherent = {3};
    }
    length: coverpoint m_axi_awlen iff (!in_reset && m_axi_awvalid && m_axi_awready) {
      bins single = {0}; bins middle = {[1:14]}; bins full = {15};
    }
    shape: cross channel, length;
  endgroup

  covergroup response_cg @(posedge clk);
    option.per_instance = 1;
    response: coverpoint m_axi_bresp iff (!in_reset && m_axi_bvalid && m_axi_bready) {
      bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};
    }
  endgroup

  burst_shape_cg burst_shape = new();
  response_cg responses = new();

endmodule
