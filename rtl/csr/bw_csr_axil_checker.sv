// Control slave front end checker

`include "bw_defs.vh"

module bw_csr_axil_checker (
    input logic        clk,
    input logic        rst,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        cb_valid,
    input logic        cb_ready,
    input logic        cb_write,
    input logic        cb_bank,
    input logic [12:0] cb_addr,
    input logic [31:0] cb_wdata,
    input logic        cb_rsp_valid,
    input logic        cb_busy
);

  // Count the accesses in flight
  logic [2:0] writes_open;
  logic [2:0] reads_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      writes_open <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + 3'(s_axil_awvalid && s_axil_awready) -
          3'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + 3'(s_axil_arvalid && s_axil_arready) -
          3'(s_axil_rvalid && s_axil_rready);
    end
  end

  // No handshake in reset
  reset_quiet :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !cb_valid);

  // Responses hold until taken
  b_holds :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  r_holds :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  cb_request_holds :
  assert property (@(posedge clk) disable iff (rst) cb_valid && !cb_ready |=> cb_valid && $stable(
      cb_write
  ) && $stable(
      cb_bank
  ) && $stable(
      cb_addr
  ) && $stable(
      cb_wdata
  ));

  // Responses follow requests
  one_read_open :
  assert property (@(posedge clk) disable iff (rst) reads_open <= 3'd1);

  writes_bounded :
  assert property (@(posedge clk) disable iff (rst) writes_open <= 3'd2);

  no_stray_b :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> writes_open != 3'd0);

  no_stray_r :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> reads_open != 3'd0);

  cb_answer_expected :
  assert property (@(posedge clk) disable iff (rst) cb_rsp_valid |-> cb_busy);

  cb_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst) cb_valid |-> cb_busy);

  // Coverage
  back_to_back_reads :
  cover property (@(posedge clk) disable iff (rst) (s_axil_arvalid && s_axil_arready) [* 4]);

  write_data_first :
  cover property (@(posedge clk) disable iff (rst) s_axil_wvalid && s_axil_wready &&
      !s_axil_awvalid);

  back_to_back_writes :
  cover property (@(posedge clk) disable iff (rst) (s_axil_awvalid && s_axil_awready) [* 4]);

endmodule

bind bw_csr_axil bw_csr_axil_checker u_axil_checker (
    .clk           (clk),
    .rst           (rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .cb_valid      (cb_valid),
    .cb_ready      (cb_ready),
    .cb_write      (cb_write),
    .cb_bank       (cb_bank),
    .cb_addr       (cb_addr),
    .cb_wdata      (cb_wdata),
    .cb_rsp_valid  (cb_rsp_valid),
    .cb_busy       (cb_busy_reg)
);
