// Top-level testbench

`timescale 1ns / 1ps

module bw_tb #(
    parameter int LANES     = 4,
    parameter int SLOTS     = 4,
    parameter int LOG2N_MAX = 10
);

  import bw_tb_regs_pkg::*;
  import bw_tb_pkg::*;

  import "DPI-C" function void bw_stim_step(
    input longint cycle,
    output bit [511:0] data,
    output bit [15:0] valid,
    output bit trigger,
    output bit [63:0] timestamp
  );
  import "DPI-C" function void bw_dram_step(
    input longint cycle,
    input bit reset,
    input bit awvalid,
    input bit [3:0] awid,
    input bit [63:0] awaddr,
    input bit [7:0] awlen,
    input bit [2:0] awsize,
    input bit [1:0] awburst,
    input bit wvalid,
    input bit [255:0] wdata,
    input bit [31:0] wstrb,
    input bit wlast,
    input bit bready,
    output bit awready,
    output bit wready,
    output bit bvalid,
    output bit [3:0] bid,
    output bit [1:0] bresp
  );

  import "DPI-C" function int bw_coherent_dump(input int write_pointer);
  import "DPI-C" function void bw_note_irq(
    input longint cycle,
    input int level
  );

  // 425 MHz
  bit clk;
  always #1.176 clk = ~clk;

  logic             rst_n;
  longint           cycle;
  int               reset_release;
  logic [LANES-1:0] lane_tvalid;
  logic [LANES*32-1:0] lane_tdata;
  logic [LANES-1:0] lane_tready;
  logic             trigger;
  logic [63:0]      trigger_timestamp;
  logic             irq;

  logic             m_awvalid;
  logic             m_awready;
  logic [3:0]       m_awid;
  logic [63:0]      m_awaddr;
  logic [7:0]       m_awlen;
  logic [2:0]       m_awsize;
  logic [1:0]       m_awburst;
  logic [3:0]       m_awcache;
  logic [2:0]       m_awprot;
  logic             m_wvalid;
  logic             m_wready;
  logic [255:0]     m_wdata;
  logic [31:0]      m_wstrb;
  logic             m_wlast;
  logic             m_bvalid;
  logic             m_bready;
  logic [3:0]       m_bid;
  logic [1:0]       m_bresp;

  bw_tb_axil_if axil (.clk(clk));
  assign axil.cycle = cycle;

  bw_top #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_lane_tvalid    (lane_tvalid),
      .s_lane_tdata     (lane_tdata),
      .s_lane_tready    (lane_tready),
      .trigger          (trigger),
      .trigger_timestamp(trigger_timestamp),
      .s_axil_awvalid   (axil.awvalid),
      .s_axil_awready   (axil.awready),
      .s_axil_awaddr    (axil.awaddr),
      .s_axil_awprot    (axil.awprot),
      .s_axil_wvalid    (axil.wvalid),
      .s_axil_wready    (axil.wready),
      .s_axil_wdata     (axil.wdata),
      .s_axil_wstrb     (axil.wstrb),
      .s_axil_bvalid    (axil.bvalid),
      .s_axil_bready    (axil.bready),
      .s_axil_bresp     (axil.bresp),
      .s_axil_arvalid   (axil.arvalid),
      .s_axil_arready   (axil.arready),
      .s_axil_araddr    (axil.araddr),
      .s_axil_arprot    (axil.arprot),
      .s_axil_rvalid    (axil.rvalid),
      .s_axil_rready    (axil.rready),
      .s_axil_rdata     (axil.rdata),
      .s_axil_rresp     (axil.rresp),
      .irq              (irq),
      .m_axi_awvalid    (m_awvalid),
      .m_axi_awready    (m_awready),
      .m_axi_awid       (m_awid),
      .m_axi_awaddr     (m_awaddr),
      .m_axi_awlen      (m_awlen),
      .m_axi_awsize     (m_awsize),
      .m_axi_awburst    (m_awburst),
      .m_axi_awcache    (m_awcache),
      .m_axi_awprot     (m_awprot),
      .m_axi_wvalid     (m_wvalid),
      .m_axi_wready     (m_wready),
      .m_axi_wdata      (m_wdata),
      .m_axi_wstrb      (m_wstrb),
      .m_axi_wlast      (m_wlast),
      .m_axi_bvalid     (m_bvalid),
      .m_axi_bready     (m_bready),
      .m_axi_bid        (m_bid),
      .m_axi_bresp      (m_bresp)
  );

  bind bw_top bw_tb_port_checker #(
      .LANES(LANES)
  ) port_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_lane_tready (s_lane_tready),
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
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bresp   (m_axi_bresp)
  );

  // Count edges and the clocks since rst_n rose
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) reset_release <= 0;
    else if (reset_release < 1000) reset_release <= reset_release + 1;
  end

  // First clock after the synchronized reset ends, the second edge after rst_n rises
  longint first_clear_clock;
  always @(posedge clk) if (rst_n && reset_release == 1) first_clear_clock <= cycle + 1;

  // Drive the lanes and the strobe from the channel emulator
  always @(posedge clk) begin
    bit [511:0] data;
    bit [15:0] valid;
    bit strobe;
    bit [63:0] stamp;
    bw_stim_step(cycle, data, valid, strobe, stamp);
    lane_tdata <= data[LANES*32-1:0];
    lane_tvalid <= valid[LANES-1:0];
    trigger <= strobe;
    trigger_timestamp <= stamp;
  end

  // Answer the master from the memory model, and tell the model about reset
  always @(posedge clk) begin
    bit awready_next, wready_next, bvalid_next;
    bit [3:0] bid_next;
    bit [1:0] bresp_next;
    bit in_reset;
    in_reset = !rst_n || reset_release < 2;
    if (in_reset) bw_note_reset(cycle);
    bw_dram_step(cycle, in_reset, m_awvalid === 1'b1, m_awid, m_awaddr, m_awlen, m_awsize, m_awburst,
                 m_wvalid === 1'b1, m_wdata, m_wstrb, m_wlast === 1'b1, m_bready === 1'b1, awready_next,
                 wready_next, bvalid_next, bid_next, bresp_next);
    m_awready <= awready_next;
    m_wready <= wready_next;
    m_bvalid <= bvalid_next;
    m_bid <= bid_next;
    m_bresp <= bresp_next;
  end

  // Note the interrupt level of every clock, 2 for an unknown level
  always @(posedge clk) bw_note_irq(cycle, irq === 1'b1 ? 1 : (irq === 1'b0 ? 0 : 2));

  // Watchdog
  longint watchdog_limit;
  always @(posedge clk) begin
    if (watchdog_limit != 0 && cycle > watchdog_limit) $fatal(1, "FAIL: watchdog expired at cycle %0d", cycle);
  end

  Host host;
  string test_name;
  bit check_irq;

  // Compare the interrupt output with its registers once the block is quiet, then clear every bit
  task automatic check_interrupt();
    bit [31:0] status;
    bit [31:0] enable;
    host.read(IRQ_ENABLE, enable);
    host.read(IRQ_STATUS, status);
    repeat (2) @(posedge clk);
    $display("[tb] IRQ_STATUS 0x%03h, IRQ_ENABLE 0x%03h, irq %b", status, enable, irq);
    if (irq !== |(status & enable))
      host.fail($sformatf("irq is %b with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", irq, status, enable));
    host.write(IRQ_ENABLE, 0);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) host.fail("irq stays high with every interrupt disabled");
    host.write(IRQ_ENABLE, enable);
    host.write(IRQ_STATUS, 32'h1fff);
    host.read(IRQ_STATUS, status);
    if (status != 0) host.fail($sformatf("IRQ_STATUS reads 0x%03h after every bit was cleared", status));
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) host.fail("irq stays high after every bit was cleared");
    $display("[tb] interrupt output checked");
  endtask

  task automatic reset_block(int clocks);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Wait for a stream clock, keeping the control bus idle
  task automatic wait_stream(int time_point);
    while (bw_stim_time() < time_point) @(posedge clk);
  endtask

  // Read the tracker once a period, at a set offset after the period starts
  task automatic watch_tracker(int offset, int periods, string path);
    int file;
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "FAIL: cannot write %s", path);
    for (int period = 1; period <= periods; period++) begin
      bit [31:0] error, status, frequency, phase;
      longint read_cycle;
      wait_stream(bw_period_start(period) + offset);
      read_cycle = cycle;
      host.read(COH_ERROR, error);
      host.read(COH_STATUS, status);
      host.read(COH_FREQ, frequency);
      host.read(COH_PHASE, phase);
      $fdisplay(file, "%0d %0d %0d %0d %0d %0d %0d", period, $signed(error), status[0], $signed(frequency), phase,
                read_cycle, cycle);
      if (period % 8 == 0)
        $display("[coh] period %0d: error %0d, locked %0d, frequency %0d", period, $signed(error), status[0],
                 $signed(frequency));
    end
    $fclose(file);
  endtask

  // Run the scenario's host actions at their stream times
  task automatic run_events();
    int count = bw_scn_count("event");
    for (int i = 0; i < count; i++) begin
      int period, offset, argument, value, action;
      action = bw_scn_event(i, period, offset, argument, value);
      wait_stream(bw_period_start(period) + offset);
      $display("[tb] period %0d + %0d: action %0d (%0d, 0x%0h) at cycle %0d", period, offset, action, argument,
               value, cycle);
      case (action)
        0: host.write(16'(argument), value);
        1: host.commit();
        2: host.write(CTRL, 32'(host.enabled) | (32'b1 << CTRL_EPOCH_END));
        3: begin
          bit [31:0] data;
          bit [1:0] response;

          // Reset, then write in the first clock after the synchronized reset ends
          rst_n <= 1'b0;
          repeat (argument) @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          host.bus.write(TOLERANCE, 32'd7, response);
          if (response != RESP_OKAY) host.fail("first write after reset refused");
          host.read(TOLERANCE, data);
          if (data != 32'd7) host.fail($sformatf("first write after reset lost, TOLERANCE reads %0d", data));
          $display("[tb] first access after reset accepted");
          host.enabled = 1'b0;
          host.configure();
          host.enable(1'b1);
        end
        4: host.write(CTRL, 32'(host.enabled) | (32'b1 << (CTRL_RING_RESTART + argument)));
        5: begin
          bit used[64];
          for (int direction = 0; direction < 64; direction++)
            used[direction] = (direction % 16) < SLOTS || host.channels == 5;
          bw_world_set("codebook_variant", $sformatf("%0d", value));
          host.program_codebook(argument, used);
        end
        6: host.enable(argument != 0);
        7: host.consume(argument);
        8: begin
          bit [31:0] data;
          host.read(16'(argument), data);
          $display("[tb] register 0x%03h reads 0x%08h at cycle %0d", argument, data, cycle);
          if (value != 0 && data != value)
            host.fail($sformatf("read of 0x%04h gave 0x%08h, the scenario expects 0x%08h", argument, data, value));
        end
        9: host.check_burst(16'(argument), value);
        10: host.write(16'(argument), value, RESP_SLVERR);
        11: begin
          bit [31:0] data;
          bit [1:0] write_response;
          bit [1:0] read_response;
          bit ready_seen;

          // Reset, then offer a read and a write together in the first clock after the synchronized reset ends
          rst_n <= 1'b0;
          repeat (argument) @(posedge clk);
          rst_n <= 1'b1;
          while (reset_release != 1) @(posedge clk);
          fork
            host.bus.write(TOLERANCE, 32'd7, write_response);
            host.bus.read(ID, data, read_response);
            begin
              @(axil.cb);
              if (axil.cb.awvalid_seen || axil.cb.arvalid_seen) host.fail("the first accesses were offered during reset");
              @(axil.cb);
              ready_seen = axil.cb.awready && axil.cb.wready && axil.cb.arready;
              $display("[tb] first clock after reset ends at cycle %0d: awready %b, wready %b, arready %b",
                       axil.cb.cycle, axil.cb.awready, axil.cb.wready, axil.cb.arready);
              if (!(axil.cb.awvalid_seen && axil.cb.wvalid_seen && axil.cb.arvalid_seen) || axil.cb.cycle != first_clear_clock)
                host.fail("the first accesses were not offered in the first clock after reset");
            end
          join
          if (!ready_seen) host.fail("the control slave is not ready in the first clock after reset");
          if (write_response != RESP_OKAY) host.fail("first write after reset refused");
          if (read_response != RESP_OKAY || data != ID_VALUE)
            host.fail($sformatf("first read after reset answered %0d with 0x%08h", read_response, data));
          host.read(TOLERANCE, data);
          if (data != 32'd7) host.fail($sformatf("first write after reset lost, TOLERANCE reads %0d", data));
          $display("[tb] first read and write after reset accepted");
          host.enabled = 1'b0;
          host.configure();
          host.enable(1'b1);
        end
        12: begin
          bit [31:0] data;
          bit [1:0] response;

          // Take either answer, which the final check compares with the model
          host.bus_lock.get();
          host.bus.read(16'(argument), data, response);
          host.bus_lock.put();
          $display("[tb] register 0x%04h reads 0x%08h with response %0d at cycle %0d", argument, data, response,
                   cycle);
        end
        default: $fatal(1, "FAIL: unknown scenario action %0d", action);
      endcase
    end
  endtask

  initial begin
    string scenario;
    string output_dir;
    int mismatches;
    int triggers;
    int stream_end;
    int random_seed;
    int channel_seed;
    // Give the asynchronous reset a real falling edge before the first clock
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("SCN=%s", scenario)) $fatal(1, "FAIL: no +SCN=scenario");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "run";
    if (!$value$plusargs("OUT=%s", output_dir)) output_dir = ".";
    if ($value$plusargs("RANDOM=%d", random_seed)) bw_world_random(random_seed);
    if ($value$plusargs("CHANNEL_SEED=%d", channel_seed)) bw_world_channel_seed(channel_seed);
    $display("[tb] test %s, %0d lanes, %0d slots, N up to %0d", test_name, LANES, SLOTS, 1 << LOG2N_MAX);
    if (bw_world_init(scenario, LANES, SLOTS, LOG2N_MAX, output_dir) != 0) $fatal(1, "FAIL: scenario not loaded");
    watchdog_limit = longint'(bw_scn_int("watchdog", 0, 2000000));
    host = new(axil, LANES, SLOTS, LOG2N_MAX);
    check_irq = bw_scn_int("check_irq", 0, 0) != 0;
    host.bus.idle();
    host.check_register_map();

    // Reset and check the register map
    reset_block(8);
    $display("[tb] reset done at cycle %0d", cycle);
    if (bw_scn_int("check_reset_values", 0, 1)) begin
      host.check_reset_values();
      $display("[tb] reset values checked");
    end

    // Configure, enable and stream
    host.configure();
    if (bw_scn_count("spare_bank") != 0) host.program_spare(bw_scn_int("spare_bank", 0, 0));
    $display("[tb] configured at cycle %0d", cycle);
    host.enable(1'b1);
    bw_stim_start();
    fork
      run_events();
    join_none
    if (bw_scn_count("coh_watch") != 0) begin
      fork
        watch_tracker(bw_scn_int("coh_watch", 0, 512), bw_scn_int("periods", 0, 4), {output_dir, "/coh_watch.txt"});
      join_none
    end
    stream_end = bw_period_start(bw_scn_int("periods", 0, 4) + bw_scn_int("flush_periods", 0, 4));
    for (int period = 1; bw_stim_time() < stream_end; period++) begin
      wait_stream(bw_period_start(period));
      if (period % 4 == 0) $display("[tb] stream reached period %0d at cycle %0d", period, cycle);
    end
    wait fork;

    // Collect and compare once the record writer is idle
    host.wait_idle();
    $display("[tb] record writer idle at cycle %0d", cycle);
    host.collect_final();
    host.check_period_sum(triggers);
    if (host.channels == 5) host.check_covariance();
    if (host.channels == 4 || bw_scn_count("coh_ctrl") != 0) begin
      int unsigned coherent_pointer;
      host.check_coherent(coherent_pointer);
      void'(bw_coherent_dump(int'(coherent_pointer)));
    end
    mismatches = bw_check_run(test_name);
    if (check_irq) check_interrupt();
    if (bw_dram_violations(-1) != 0) host.fail($sformatf("%0d AXI rule violations", bw_dram_violations(-1)));
    if (mismatches != 0) host.fail($sformatf("%0d mismatches against the model", mismatches));
    if (host.failures == 0) $display("PASS: %s", test_name);
    else $fatal(1, "FAIL: %s, %0d failures", test_name, host.failures);
    $finish;
  end

endmodule
