// Control slave front end

`include "bw_defs.vh"

module bw_csr_axil (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        reg_write,
    output wire [13:0] reg_write_word,
    output wire [31:0] reg_write_data,
    output wire [ 3:0] reg_write_strb,
    input  wire        reg_write_error,
    output wire [13:0] reg_read_word,
    input  wire [31:0] reg_read_data,
    input  wire        reg_read_error,
    input  wire        host_bank,
    input  wire        window_open,
    input  wire        window_adapted,
    output wire        cb_valid,
    input  wire        cb_ready,
    output wire        cb_write,
    output wire        cb_bank,
    output wire        cb_adapted,
    output wire [12:0] cb_addr,
    output wire [31:0] cb_wdata,
    input  wire        cb_rsp_valid,
    input  wire [31:0] cb_rsp_rdata,
    input  wire        cb_rsp_error
);

  localparam ADDR_W = 16;
  localparam CB_ADDR_W = 13;
  localparam WINDOW_BIT = 15;
  localparam [3:0] FULL_STROBE = 4'hF;

  // Write holding registers
  reg aw_full_reg;
  reg [ADDR_W-1:0] aw_addr_reg;
  reg w_full_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;
  reg write_wait_reg;

  // Read side
  reg rvalid_reg;
  reg [31:0] rdata_reg;
  reg [1:0] rresp_reg;
  reg read_wait_reg;
  reg read_issued_reg;
  reg [CB_ADDR_W-1:0] read_cb_addr_reg;
  reg read_adapted_reg;

  // Codebook port
  reg cb_valid_reg;
  reg cb_busy_reg;
  reg cb_owner_write_reg;
  reg prefer_write_reg;
  reg cb_write_reg;
  reg cb_bank_reg;
  reg cb_adapted_reg;
  reg [CB_ADDR_W-1:0] cb_addr_reg;
  reg [31:0] cb_wdata_reg;

  // Pick the next codebook access
  wire b_free = ~bvalid_reg | s_axil_bready;
  wire write_to_window = aw_addr_reg[WINDOW_BIT] & (w_strb_reg == FULL_STROBE) & window_open &
                         ~window_adapted;
  wire write_present = aw_full_reg & w_full_reg & b_free & ~write_wait_reg;
  wire cb_write_want = write_present & write_to_window;
  wire cb_read_want = read_wait_reg & ~read_issued_reg;
  wire grant_read = ~cb_busy_reg & cb_read_want & (~cb_write_want | ~prefer_write_reg);
  wire grant_write = ~cb_busy_reg & cb_write_want & ~grant_read;

  // Execute the write
  wire write_go = write_present & (~write_to_window | grant_write);
  wire write_reg_go = write_present & ~write_to_window;

  // Accept the read
  wire r_free = ~rvalid_reg | s_axil_rready;
  wire ar_ready = ~rst & ~read_wait_reg & r_free;
  wire ar_take = s_axil_arvalid & ar_ready;
  wire read_to_window = s_axil_araddr[WINDOW_BIT] & (window_open | window_adapted);
  wire read_reg_go = ar_take & ~read_to_window;

  wire cb_answer_write = cb_rsp_valid & cb_owner_write_reg;
  wire cb_answer_read = cb_rsp_valid & ~cb_owner_write_reg;
  wire [1:0] cb_resp = cb_rsp_error ? `BW_RESP_SLVERR : `BW_RESP_OKAY;

  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg <= 1'b0;
      w_full_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      bresp_reg <= `BW_RESP_OKAY;
      write_wait_reg <= 1'b0;
    end else begin
      // Hold address and data until the write goes
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
      end else if (write_go) begin
        aw_full_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
      end else if (write_go) begin
        w_full_reg <= 1'b0;
      end

      // Answer the write
      if (write_reg_go) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= reg_write_error ? `BW_RESP_SLVERR : `BW_RESP_OKAY;
      end else if (cb_answer_write) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= cb_resp;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
      if (grant_write) begin
        write_wait_reg <= 1'b1;
      end else if (cb_answer_write) begin
        write_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rvalid_reg <= 1'b0;
      rresp_reg <= `BW_RESP_OKAY;
      read_wait_reg <= 1'b0;
      read_issued_reg <= 1'b0;
    end else begin
      // Answer the read
      if (read_reg_go) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= reg_read_error ? `BW_RESP_SLVERR : `BW_RESP_OKAY;
      end else if (cb_answer_read) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= cb_resp;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
      if (ar_take && read_to_window) begin
        read_wait_reg   <= 1'b1;
        read_issued_reg <= 1'b0;
      end else if (cb_answer_read) begin
        read_wait_reg <= 1'b0;
      end else if (grant_read) begin
        read_issued_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      read_cb_addr_reg <= s_axil_araddr[14:2];
      read_adapted_reg <= window_adapted;
    end
    if (read_reg_go) begin
      rdata_reg <= reg_read_data;
    end else if (cb_answer_read) begin
      rdata_reg <= cb_rsp_rdata;
    end
  end

  // Forward to the codebook
  always @(posedge clk) begin
    if (rst) begin
      cb_valid_reg <= 1'b0;
      cb_busy_reg <= 1'b0;
      cb_owner_write_reg <= 1'b0;
      prefer_write_reg <= 1'b0;
    end else begin
      if (grant_read || grant_write) begin
        cb_valid_reg <= 1'b1;
        cb_busy_reg <= 1'b1;
        cb_owner_write_reg <= grant_write;
        prefer_write_reg <= grant_read;
      end else begin
        if (cb_ready) begin
          cb_valid_reg <= 1'b0;
        end
        if (cb_rsp_valid) begin
          cb_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (grant_read || grant_write) begin
      cb_write_reg <= grant_write;
      cb_bank_reg <= host_bank;
      cb_adapted_reg <= ~grant_write & read_adapted_reg;
      cb_addr_reg <= grant_write ? aw_addr_reg[14:2] : read_cb_addr_reg;
      cb_wdata_reg <= w_data_reg;
    end
  end

  // Outputs
  assign s_axil_awready = ~rst & ~write_wait_reg & (~aw_full_reg | write_reg_go);
  assign s_axil_wready = ~rst & ~write_wait_reg & (~w_full_reg | write_reg_go);
  assign s_axil_bvalid = bvalid_reg & ~rst;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = ar_ready;
  assign s_axil_rvalid = rvalid_reg & ~rst;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign reg_write = write_reg_go;
  assign reg_write_word = aw_addr_reg[15:2];
  assign reg_write_data = w_data_reg;
  assign reg_write_strb = w_strb_reg;
  assign reg_read_word = s_axil_araddr[15:2];

  assign cb_valid = cb_valid_reg & ~rst;
  assign cb_write = cb_write_reg;
  assign cb_bank = cb_bank_reg;
  assign cb_adapted = cb_adapted_reg;
  assign cb_addr = cb_addr_reg;
  assign cb_wdata = cb_wdata_reg;

endmodule
