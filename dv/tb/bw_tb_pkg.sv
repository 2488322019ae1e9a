// Testbench classes and harness imports

package bw_tb_pkg;

  import bw_tb_regs_pkg::*;

  // Reset values of the coherent loop and lock settings
  localparam bit [31:0] COH_LOOP_RESET = 32'h0000_0302;
  localparam bit [31:0] COH_LOCK_RESET = 32'h0008_0222;
  localparam bit [31:0] COH_LOOP_LOCKED_RESET = 32'h0000_0302;

  // Harness
  import "DPI-C" function int bw_world_init(
    input string scenario_path,
    input int lanes,
    input int slots,
    input int log2n_max,
    input string output_dir
  );
  import "DPI-C" function void bw_world_set(input string key, input string value);
  import "DPI-C" function void bw_world_random(input int seed);
  import "DPI-C" function void bw_world_channel_seed(input int seed);
  import "DPI-C" function int bw_scn_int(input string key, input int index, input int fallback);
  import "DPI-C" function int bw_scn_count(input string key);
  import "DPI-C" function int bw_scn_line_int(input string key, input int line, input int index, input int fallback);
  import "DPI-C" function void bw_stim_start();
  import "DPI-C" function int bw_stim_time();
  import "DPI-C" function int bw_period_start(input int period);
  import "DPI-C" function int bw_trigger_count();
  import "DPI-C" function void bw_note_reset(input longint cycle);
  import "DPI-C" function void bw_note_access(
    input longint cycle,
    input int write,
    input int address,
    input int data,
    input int response
  );
  import "DPI-C" function void bw_note_final(input int address, input int value);
  import "DPI-C" function int bw_codebook_word(input int direction, input int element, input int subband);
  import "DPI-C" function int bw_dram_violations(input int rule);
  import "DPI-C" function int bw_check_run(input string test);
  import "DPI-C" function int bw_regmap_check(input string name, input int address);
  import "DPI-C" function int bw_scn_event(
    input int line,
    output int period,
    output int offset,
    output int argument,
    output int value
  );

  // AXI4-Lite master on the control slave
  class AxilMaster;
    virtual bw_tb_axil_if vif;
    int unsigned timeout = 2000;
    bit exact_clock;

    function new(virtual bw_tb_axil_if vif);
      this.vif = vif;
      this.exact_clock = bw_scn_int("exact_write_clock", 0, 0) != 0;
    endfunction

    // Clock in which a write took effect, the one before its response. When the
    // clocking event wakes a task, vif.cycle already counts the response clock's
    // closing edge and so names the response clock. Only the sampled count names
    // the clock before it, and the legacy count is kept for the scenarios that
    // were timed against it.
    function longint effect_clock();
      return exact_clock ? vif.cb.cycle - 1 : vif.cycle - 1;
    endfunction

    task idle();
      vif.cb.awvalid <= 1'b0;
      vif.cb.wvalid <= 1'b0;
      vif.cb.arvalid <= 1'b0;
      vif.cb.bready <= 1'b0;
      vif.cb.rready <= 1'b0;
      vif.cb.awprot <= 3'b000;
      vif.cb.arprot <= 3'b000;
      vif.cb.wstrb <= 4'hf;
    endtask

    // Write one word and return the response
    task write(input bit [15:0] address, input bit [31:0] data, output bit [1:0] response,
               input bit [3:0] strobe = 4'hf);
      bit address_done;
      bit data_done;
      int unsigned waited;

      // Start on a clocking event, so that a caller on the raw clock edge can't race the sampling
      @(vif.cb);
      vif.cb.awvalid <= 1'b1;
      vif.cb.awaddr <= address;
      vif.cb.wvalid <= 1'b1;
      vif.cb.wdata <= data;
      vif.cb.wstrb <= strobe;
      vif.cb.bready <= 1'b1;
      address_done = 1'b0;
      data_done = 1'b0;
      waited = 0;
      while (!(address_done && data_done)) begin
        @(vif.cb);
        if (vif.cb.awready && !address_done) begin
          address_done = 1'b1;
          vif.cb.awvalid <= 1'b0;
        end
        if (vif.cb.wready && !data_done) begin
          data_done = 1'b1;
          vif.cb.wvalid <= 1'b0;
        end
        if (++waited > timeout) $fatal(1, "FAIL: control write to 0x%04h never accepted", address);
      end
      do begin
        @(vif.cb);
        if (++waited > timeout) $fatal(1, "FAIL: control write to 0x%04h never answered", address);
      end while (!vif.cb.bvalid);
      response = vif.cb.bresp;
      vif.cb.bready <= 1'b0;

      bw_note_access(effect_clock(), 1, int'(address), int'(data & strobe_mask(strobe)), int'(response));
    endtask

    task read(input bit [15:0] address, output bit [31:0] data, output bit [1:0] response);
      int unsigned waited;
      @(vif.cb);
      vif.cb.arvalid <= 1'b1;
      vif.cb.araddr <= address;
      vif.cb.rready <= 1'b1;
      waited = 0;
      do begin
        @(vif.cb);
        if (++waited > timeout) $fatal(1, "FAIL: control read of 0x%04h never accepted", address);
      end while (!vif.cb.arready);
      vif.cb.arvalid <= 1'b0;
      while (!vif.cb.rvalid) begin
        @(vif.cb);
        if (++waited > timeout) $fatal(1, "FAIL: control read of 0x%04h never answered", address);
      end
      data = vif.cb.rdata;
      response = vif.cb.rresp;
      vif.cb.rready <= 1'b0;
      bw_note_access(vif.cycle, 0, int'(address), int'(data), int'(response));
    endtask

    // Read several registers with a new address offered in every clock and rready held high
    task read_burst(input bit [15:0] addresses[$], output bit [31:0] data[$], output bit [1:0] responses[$]);
      int issued;
      int answered;
      int unsigned waited;
      data.delete();
      responses.delete();
      @(vif.cb);
      vif.cb.arvalid <= 1'b1;
      vif.cb.araddr <= addresses[0];
      vif.cb.rready <= 1'b1;
      issued = 0;
      answered = 0;
      waited = 0;
      while (answered < addresses.size()) begin
        @(vif.cb);
        if (vif.cb.rvalid) begin
          data.push_back(vif.cb.rdata);
          responses.push_back(vif.cb.rresp);
          bw_note_access(vif.cycle, 0, int'(addresses[answered]), int'(vif.cb.rdata), int'(vif.cb.rresp));
          answered++;
        end
        if (issued < addresses.size() && vif.cb.arready) begin
          issued++;
          if (issued < addresses.size()) vif.cb.araddr <= addresses[issued];
          else vif.cb.arvalid <= 1'b0;
        end
        if (++waited > timeout) $fatal(1, "FAIL: burst of %0d control reads not finished", addresses.size());
      end
      vif.cb.rready <= 1'b0;
    endtask

    // Write several registers back to back with bready held high. The address
    // and data channels run on their own, and with data_first the data channel
    // starts one clock ahead of the address channel.
    task write_burst(input bit [15:0] addresses[$], input bit [31:0] values[$], input bit data_first,
                     output bit [1:0] responses[$]);
      int address_sent;
      int data_sent;
      int answered;
      bit address_on;
      int unsigned waited;
      responses.delete();
      @(vif.cb);
      vif.cb.wvalid <= 1'b1;
      vif.cb.wdata <= values[0];
      vif.cb.wstrb <= 4'hf;
      vif.cb.bready <= 1'b1;
      address_on = !data_first;
      if (address_on) begin
        vif.cb.awvalid <= 1'b1;
        vif.cb.awaddr <= addresses[0];
      end
      address_sent = 0;
      data_sent = 0;
      answered = 0;
      waited = 0;
      while (answered < addresses.size()) begin
        @(vif.cb);
        if (vif.cb.bvalid) begin
          responses.push_back(vif.cb.bresp);

          bw_note_access(effect_clock(), 1, int'(addresses[answered]), int'(values[answered]), int'(vif.cb.bresp));
          answered++;
        end
        if (data_sent < addresses.size() && vif.cb.wready) begin
          data_sent++;
          if (data_sent < addresses.size()) vif.cb.wdata <= values[data_sent];
          else vif.cb.wvalid <= 1'b0;
        end
        if (address_on && address_sent < addresses.size() && vif.cb.awready) begin
          address_sent++;
          if (address_sent < addresses.size()) vif.cb.awaddr <= addresses[address_sent];
          else vif.cb.awvalid <= 1'b0;
        end
        if (!address_on) begin
          address_on = 1'b1;
          vif.cb.awvalid <= 1'b1;
          vif.cb.awaddr <= addresses[0];
        end
        if (++waited > timeout) $fatal(1, "FAIL: burst of %0d control writes not finished", addresses.size());
      end
      vif.cb.bready <= 1'b0;
    endtask

    static function bit [31:0] strobe_mask(bit [3:0] strobe);
      return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    endfunction
  endclass

  // Host software model: configuration, rings and checks through the register map
  class Host;
    AxilMaster bus;
    virtual bw_tb_axil_if vif;
    int lanes;
    int slots;
    int log2n_max;
    int failures;
    longint unsigned ring_base[5];
    int unsigned ring_size[5];
    int channels;
    semaphore bus_lock;

    function new(virtual bw_tb_axil_if vif, int lanes, int slots, int log2n_max);
      this.vif = vif;
      this.bus = new(vif);
      this.lanes = lanes;
      this.slots = slots;
      this.log2n_max = log2n_max;
      this.channels = covariance() ? 5 : (coherent() ? 4 : 3);
      this.bus_lock = new(1);
    endfunction

    // A scenario with coherent settings or a fourth ring also runs channel 3
    static function bit coherent();
      return bw_scn_count("coh_ctrl") != 0 || bw_scn_count("ring") > 3;
    endfunction

    // A scenario with covariance settings or a fifth ring also runs channel 4
    static function bit covariance();
      return bw_scn_count("cov_ctrl") != 0 || bw_scn_count("ring") > 4;
    endfunction

    // Count a failure and go on, so that one run reports all of them
    function void fail(string message);
      failures++;
      $display("ERROR: %s", message);
    endfunction

    task clocks(int count);
      repeat (count) @(vif.cb);
    endtask

    task write(bit [15:0] address, bit [31:0] data, bit [1:0] expected = RESP_OKAY);
      bit [1:0] response;
      bus_lock.get();
      bus.write(address, data, response);
      bus_lock.put();
      if (response !== expected)
        fail($sformatf("write 0x%08h to 0x%04h answered %0d, expected %0d", data, address, response, expected));
    endtask

    task read(bit [15:0] address, output bit [31:0] data, input bit [1:0] expected = RESP_OKAY);
      bit [1:0] response;
      bus_lock.get();
      bus.read(address, data, response);
      bus_lock.put();
      if (response !== expected)
        fail($sformatf("read of 0x%04h answered %0d, expected %0d", address, response, expected));
    endtask

    task expect_value(bit [15:0] address, bit [31:0] expected, string name, bit [31:0] mask = '1);
      bit [31:0] data;
      read(address, data);
      if ((data & mask) !== (expected & mask))
        fail($sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h", name, address, data & mask, expected & mask));
    endtask

    // Check the testbench's addresses against the software header
    function void check_register_map();
      int errors;
      errors = bw_regmap_check("ID", ID) + bw_regmap_check("PARAMS", PARAMS) + bw_regmap_check("CTRL", CTRL) +
          bw_regmap_check("STATUS", STATUS) + bw_regmap_check("IRQ_STATUS", IRQ_STATUS) +
          bw_regmap_check("IRQ_ENABLE", IRQ_ENABLE) + bw_regmap_check("FFT_SIZE", FFT_SIZE) +
          bw_regmap_check("TOLERANCE", TOLERANCE) + bw_regmap_check("FFT_SCALE", FFT_SCALE) +
          bw_regmap_check("DC_SHIFT", DC_SHIFT) + bw_regmap_check("SAT_LIMIT", SAT_LIMIT) +
          bw_regmap_check("DROP_LIMIT", DROP_LIMIT) + bw_regmap_check("VAR_FLOOR", VAR_FLOOR) +
          bw_regmap_check("TONE_CTRL", TONE_CTRL) + bw_regmap_check("TONE_RELEASE", TONE_RELEASE) +
          bw_regmap_check("TONE_STATUS", TONE_STATUS) + bw_regmap_check("LANE_MASK", LANE_MASK) +
          bw_regmap_check("LANE_UNMASK", LANE_UNMASK) + bw_regmap_check("EXCISE_CTRL", EXCISE_CTRL) +
          bw_regmap_check("EXCISE_RATIO", EXCISE_RATIO) + bw_regmap_check("EXCISE_STAT", EXCISE_STAT) +
          bw_regmap_check("BEAM_BANK", BEAM_BANK) + bw_regmap_check("BEAM_SHIFT", BEAM_SHIFT) +
          bw_regmap_check("HOST_BANK", HOST_BANK) + bw_regmap_check("SCHED_LEN", SCHED_LEN) +
          bw_regmap_check("SCHED_STEP_LO", SCHED_STEP_LO) + bw_regmap_check("SCHED_STEP_HI", SCHED_STEP_HI) +
          bw_regmap_check("ZC_ROOT", ZC_ROOT) + bw_regmap_check("ZC_PRIME", ZC_PRIME) +
          bw_regmap_check("ZC_K0", ZC_K0) + bw_regmap_check("ZC_LEN", ZC_LEN) +
          bw_regmap_check("ZC_SHIFT", ZC_SHIFT) + bw_regmap_check("ZC_AMP", ZC_AMP) +
          bw_regmap_check("ZC_RECIP", ZC_RECIP) + bw_regmap_check("WIN_START", WIN_START) +
          bw_regmap_check("DET_CTRL", DET_CTRL) + bw_regmap_check("DET_THRESH", DET_THRESH) +
          bw_regmap_check("SNAP_SEL", SNAP_SEL) + bw_regmap_check("EPOCH_LEN", EPOCH_LEN) +
          bw_regmap_check("PATH_COUNT", PATH_COUNT) + bw_regmap_check("EPOCH_COUNT", EPOCH_COUNT) +
          bw_regmap_check("PDAP_SAT_COUNT", PDAP_SAT_COUNT) + bw_regmap_check("RING", RING) +
          bw_regmap_check("RING_STRIDE", RING_STRIDE) + bw_regmap_check("RING_WRITE", RING_WRITE) +
          bw_regmap_check("RING_DROPS", RING_DROPS) + bw_regmap_check("DMA_ERROR", DMA_ERROR) +
          bw_regmap_check("TRIGGERS", TRIGGERS) + bw_regmap_check("LAST_PERIOD", LAST_PERIOD) +
          bw_regmap_check("LANE_POWER", LANE_POWER) + bw_regmap_check("LANE_STRIDE", LANE_STRIDE) +
          bw_regmap_check("SLOT_FLOOR", SLOT_FLOOR) + bw_regmap_check("CODEBOOK", CODEBOOK) +
          bw_regmap_check("ID_VALUE", ID_VALUE) + bw_regmap_check("COH_CTRL", COH_CTRL) +
          bw_regmap_check("COH_SEED", COH_SEED) + bw_regmap_check("COH_LOOP", COH_LOOP) +
          bw_regmap_check("COH_LOCK", COH_LOCK) + bw_regmap_check("COH_FREQ", COH_FREQ) +
          bw_regmap_check("COH_PHASE", COH_PHASE) + bw_regmap_check("COH_ERROR", COH_ERROR) +
          bw_regmap_check("COH_STATUS", COH_STATUS) + bw_regmap_check("COH_BLOCKS", COH_BLOCKS) +
          bw_regmap_check("COH_OBSERVED", COH_OBSERVED) + bw_regmap_check("COH_SKIPPED", COH_SKIPPED) +
          bw_regmap_check("COH_ABORTED", COH_ABORTED) + bw_regmap_check("COH_WRITTEN", COH_WRITTEN) +
          bw_regmap_check("COH_GATE", COH_GATE) + bw_regmap_check("COH_LOOP_LOCKED", COH_LOOP_LOCKED) +
          bw_regmap_check("COH_RING", COH_RING);
      if (errors != 0) fail($sformatf("%0d testbench register addresses differ from the header", errors));
    endfunction

    // Check every reset value that the register map gives
    task check_reset_values();
      bit [31:0] params;
      params = 32'(lanes) | (32'(slots) << 8) | (32'(log2n_max) << 16) | (32'd8 << 20);
      expect_value(ID, ID_VALUE, "ID");
      expect_value(PARAMS, params, "PARAMS", 32'h00ff_ffff);
      expect_value(CTRL, 0, "CTRL");
      expect_value(STATUS, 32'h2, "STATUS");
      expect_value(IRQ_STATUS, 0, "IRQ_STATUS");
      expect_value(IRQ_ENABLE, 0, "IRQ_ENABLE");
      expect_value(FFT_SIZE, 32'(log2n_max), "FFT_SIZE");
      expect_value(TOLERANCE, 4, "TOLERANCE");
      expect_value(FFT_SCALE, fft_scale_reset(log2n_max), "FFT_SCALE");
      expect_value(DC_SHIFT, 8, "DC_SHIFT");
      expect_value(SAT_LIMIT, 32'hffff, "SAT_LIMIT");
      expect_value(DROP_LIMIT, 32'hffff, "DROP_LIMIT");
      expect_value(VAR_FLOOR, 0, "VAR_FLOOR");
      expect_value(TONE_CTRL, 0, "TONE_CTRL");
      expect_value(TONE_STATUS, 0, "TONE_STATUS");
      expect_value(LANE_MASK, 0, "LANE_MASK");
      expect_value(EXCISE_CTRL, 0, "EXCISE_CTRL");
      expect_value(EXCISE_RATIO, 0, "EXCISE_RATIO");
      expect_value(BEAM_BANK, 0, "BEAM_BANK");
      expect_value(BEAM_SHIFT, 0, "BEAM_SHIFT");
      expect_value(HOST_BANK, 1, "HOST_BANK");
      expect_value(SCHED_LEN, 1, "SCHED_LEN");
      expect_value(SCHED_STEP_LO, default_step(0), "SCHED_STEP_LO step 0");
      expect_value(SCHED_STEP_HI, default_step(8), "SCHED_STEP_HI step 0");
      for (int step = 1; step < 4; step++) begin
        expect_value(SCHED_STEP_LO + 16'(8 * step), 0, "SCHED_STEP_LO");
        expect_value(SCHED_STEP_HI + 16'(8 * step), 0, "SCHED_STEP_HI");
      end
      expect_value(ZC_ROOT, 0, "ZC_ROOT");
      expect_value(ZC_PRIME, 0, "ZC_PRIME");
      expect_value(ZC_AMP, 0, "ZC_AMP");
      expect_value(ZC_RECIP, 0, "ZC_RECIP");
      expect_value(WIN_START, 0, "WIN_START");
      expect_value(DET_CTRL, 0, "DET_CTRL");
      expect_value(SNAP_SEL, 0, "SNAP_SEL");
      expect_value(EPOCH_LEN, 0, "EPOCH_LEN");
      expect_value(PATH_COUNT, 0, "PATH_COUNT");
      expect_value(EPOCH_COUNT, 0, "EPOCH_COUNT");
      for (int channel = 0; channel < 4; channel++) begin
        expect_value(ring_register(channel, RING_WRITE), 0, "RING_WRITE");
        expect_value(ring_register(channel, RING_ADMIT), 0, "RING_ADMIT");
        expect_value(ring_register(channel, RING_DROPS), 0, "RING_DROPS");
      end
      for (int counter = 0; counter < 8; counter++)
        expect_value(TRIGGERS + 16'(4 * counter), 0, "period counter");
      expect_value(DMA_ERROR, 0, "DMA_ERROR");
      expect_value(COH_CTRL, 0, "COH_CTRL");
      expect_value(COH_SEED, 0, "COH_SEED");
      expect_value(COH_LOOP, COH_LOOP_RESET, "COH_LOOP");
      expect_value(COH_LOCK, COH_LOCK_RESET, "COH_LOCK");
      for (bit [15:0] address = COH_FREQ; address <= COH_WRITTEN; address += 4)
        expect_value(address, 0, "coherent status or counter");
      expect_value(COH_GATE, 0, "COH_GATE");
      expect_value(COH_LOOP_LOCKED, COH_LOOP_LOCKED_RESET, "COH_LOOP_LOCKED");
      expect_value(ring_register(CHANNEL_COHERENT, RING_BASE_LO), 0, "RING_BASE_LO of channel 3");
      expect_value(ring_register(CHANNEL_COHERENT, RING_SIZE), 0, "RING_SIZE of channel 3");

      // Refused writes answer SLVERR and change nothing
      write(ID, 32'h0, RESP_SLVERR);
      expect_value(ID, ID_VALUE, "ID after a refused write");
      write(FFT_SIZE, 32'd9, RESP_SLVERR);
      expect_value(FFT_SIZE, 32'(log2n_max), "FFT_SIZE after a refused size");
    endtask

    // FFT_SCALE halves every stage but the last five at the largest N
    static function bit [31:0] fft_scale_reset(int log2n_max);
      return (32'b1 << (log2n_max - 5)) - 1;
    endfunction

    function bit [31:0] default_step(int first_slot);
      bit [31:0] value = 0;
      for (int s = 0; s < 8; s++) if (first_slot + s < slots) value[4*s+:3] = 3'b100;
      return value;
    endfunction

    static function bit [15:0] ring_register(int channel, bit [15:0] offset);
      if (channel == CHANNEL_COHERENT) return COH_RING + offset;
      if (channel == CHANNEL_COVARIANCE) return COV_RING + offset;
      return RING + 16'(channel) * RING_STRIDE + offset;
    endfunction

    // Check a run of plain registers through back-to-back accesses. Every
    // register is read in one burst, and then written three times in bursts
    // that lead with the data: all ones to find its writable bits, every
    // writable bit flipped, and its old value. Single reads check each step.
    task check_burst(bit [15:0] first, int count);
      bit [15:0] addresses[$];
      bit [31:0] original[$];
      bit [31:0] ones[$];
      bit [31:0] mask[$];
      bit [31:0] flipped[$];
      bit [31:0] data;
      bit [1:0] responses[$];
      bit any_writable = 1'b0;
      for (int i = 0; i < count; i++) begin
        addresses.push_back(first + 16'(4 * i));
        ones.push_back('1);
      end
      $display("[host] %0d back-to-back accesses from 0x%03h", count, first);

      // Read back to back, then compare with single reads
      bus.read_burst(addresses, original, responses);
      foreach (addresses[i]) begin
        if (responses[i] !== RESP_OKAY) fail($sformatf("burst read of 0x%04h answered %0d", addresses[i], responses[i]));
        read(addresses[i], data);
        if (data !== original[i])
          fail($sformatf("burst read of 0x%04h gave 0x%08h, a single read 0x%08h", addresses[i], original[i], data));
      end

      // Find the writable bits
      bus.write_burst(addresses, ones, 1'b1, responses);
      check_burst_responses(addresses, responses);
      foreach (addresses[i]) begin
        read(addresses[i], data);
        mask.push_back(data);
        flipped.push_back(original[i] ^ data);
        if (data != 0) any_writable = 1'b1;
      end
      if (!any_writable) fail($sformatf("no writable bit from 0x%04h on", first));

      // Flip every writable bit, then restore
      bus.write_burst(addresses, flipped, 1'b1, responses);
      check_burst_responses(addresses, responses);
      foreach (addresses[i]) begin
        read(addresses[i], data);
        if (data !== flipped[i])
          fail($sformatf("burst write of 0x%08h to 0x%04h reads 0x%08h", flipped[i], addresses[i], data));
      end
      bus.write_burst(addresses, original, 1'b1, responses);
      check_burst_responses(addresses, responses);
      foreach (addresses[i]) begin
        read(addresses[i], data);
        if (data !== original[i])
          fail($sformatf("burst write of 0x%08h to 0x%04h reads 0x%08h", original[i], addresses[i], data));
      end
    endtask

    function void check_burst_responses(bit [15:0] addresses[$], bit [1:0] responses[$]);
      foreach (addresses[i])
        if (responses[i] !== RESP_OKAY)
          fail($sformatf("burst write to 0x%04h answered %0d", addresses[i], responses[i]));
    endfunction

    // Wait until the ZC reciprocal and any pending commit are done
    task wait_status_clear(int bit_index, string what, int limit = 20000);
      bit [31:0] status;
      for (int i = 0; i < limit; i++) begin
        read(STATUS, status);
        if (!status[bit_index]) return;
      end
      fail($sformatf("STATUS bit %0d (%s) never cleared", bit_index, what));
    endtask

    task commit();
      wait_status_clear(STATUS_RECIP_BUSY, "RECIP_BUSY");
      write(CTRL, read_ctrl_enable() | (32'b1 << CTRL_COMMIT));
    endtask

    bit enabled;
    function bit [31:0] read_ctrl_enable();
      return enabled ? 32'b1 : 32'b0;
    endfunction

    task enable(bit on);
      enabled = on;
      write(CTRL, on ? 32'b1 : 32'b0);
    endtask

    // Program the codebook bank that the window reaches
    task program_codebook(int bank, bit directions[64]);
      write(HOST_BANK, bank);
      for (int direction = 0; direction < 64; direction++) begin
        if (!directions[direction]) continue;
        for (int element = 0; element < lanes; element++)
          for (int subband = 0; subband < 8; subband++)
            write(CODEBOOK | 16'((direction << 9) | (element << 5) | (subband << 2)),
                  bw_codebook_word(direction, element, subband));
      end
    endtask

    // Program bank 0 with a variant of the weights before the stream, for a later swap to it. Bank 1 is
    // in use by then, and the variant is put back for the configurations after a reset.
    task program_spare(int variant);
      bit used[64];
      int previous;
      previous = bw_scn_int("codebook_variant", 0, 0);
      for (int direction = 0; direction < 64; direction++)
        used[direction] = (direction % 16) < slots || channels == 5;
      bw_world_set("codebook_variant", $sformatf("%0d", variant));
      program_codebook(0, used);
      bw_world_set("codebook_variant", $sformatf("%0d", previous));
      write(HOST_BANK, 0);
    endtask

    // Set up the rings from the scenario, line c of the ring key for channel c
    task program_rings();
      longint unsigned bases[5] = '{64'h1_0000_0000, 64'h2_0000_0000, 64'h3_0000_0000, 64'h4_0000_0000,
                                    64'h5_0000_0000};
      int unsigned sizes[5] = '{32'h10000, 32'd4128 * 64, 32'd4128 * 256, 32'd4128 * 256, 32'd1120 * 64};
      for (int channel = 0; channel < channels; channel++) begin
        ring_base[channel] = 64'(bw_scn_line_int("ring", channel, 1, int'(bases[channel][35:4]))) << 4;
        ring_size[channel] = bw_scn_line_int("ring", channel, 2, int'(sizes[channel]));
        write(ring_register(channel, RING_BASE_LO), ring_base[channel][31:0]);
        write(ring_register(channel, RING_BASE_HI), ring_base[channel][63:32]);
        write(ring_register(channel, RING_SIZE), ring_size[channel]);
        write(ring_register(channel, RING_READ), 0);
      end
    endtask

    // Consume every record of a ring, as host software does
    task consume(int channel);
      bit [31:0] pointer;
      read(ring_register(channel, RING_WRITE), pointer);
      write(ring_register(channel, RING_READ), pointer);
    endtask

    // Write every shadowed setting from the scenario and commit
    task configure();
      bit used[64];
      int steps;
      bit [31:0] step_lo[4];
      bit [31:0] step_hi[4];
      int log2n;
      log2n = bw_scn_int("log2n", 0, 10);
      write(FFT_SIZE, log2n);
      write(TOLERANCE, bw_scn_int("tolerance", 0, 4));
      if (bw_scn_count("fft_scale") != 0) write(FFT_SCALE, bw_scn_int("fft_scale", 0, 0));
      write(DC_SHIFT, bw_scn_int("dc_shift", 0, 8));
      write(SAT_LIMIT, bw_scn_int("sat_limit", 0, 'hffff));
      write(DROP_LIMIT, bw_scn_int("drop_limit", 0, 'hffff));
      write(VAR_FLOOR, bw_scn_int("var_floor", 0, 0));
      write(TONE_CTRL, bw_scn_int("tone_ctrl", 0, 0));
      write(TONE_RELEASE, bw_scn_int("tone_release", 0, 0));
      write(EXCISE_CTRL, bw_scn_int("excise_ratio", 0, 0) != 0);
      write(EXCISE_RATIO, bw_scn_int("excise_ratio", 0, 0));
      write(BEAM_SHIFT, bw_scn_int("beam_shift", 0, 0));

      // Sweep schedule, default one step with direction s in slot s
      steps = bw_scn_count("sched");
      if (steps == 0) begin
        step_lo[0] = default_step(0);
        step_hi[0] = default_step(8);
        steps = 1;
      end else begin
        for (int step = 0; step < steps; step++) begin
          step_lo[step] = 0;
          step_hi[step] = 0;
          for (int slot = 0; slot < 16; slot++) begin
            int entry = bw_scn_line_int("sched", step, slot, 0);
            if (slot < 8) step_lo[step][4*slot+:3] = 3'(entry);
            else step_hi[step][4*(slot-8)+:3] = 3'(entry);
          end
        end
      end
      write(SCHED_LEN, steps);
      for (int step = 0; step < steps; step++) begin
        write(SCHED_STEP_LO + 16'(8 * step), step_lo[step]);
        write(SCHED_STEP_HI + 16'(8 * step), step_hi[step]);
        for (int slot = 0; slot < slots; slot++) begin
          bit [2:0] entry = slot < 8 ? step_lo[step][4*slot+:3] : step_hi[step][4*(slot-8)+:3];
          used[16*entry[1:0]+slot] = 1'b1;
        end
      end

      write(ZC_ROOT, bw_scn_int("zc", 0, 1));
      write(ZC_PRIME, bw_scn_int("zc", 1, 1021));
      write(ZC_K0, bw_scn_int("zc", 2, 0));
      write(ZC_LEN, bw_scn_int("zc", 3, 1021));
      write(ZC_SHIFT, bw_scn_int("zc", 4, 0));
      write(ZC_AMP, bw_scn_int("zc_amp", 0, 'h7fff));
      write(WIN_START, bw_scn_int("win_start", 0, 0));
      write(DET_CTRL, bw_scn_int("det_ctrl", 0, 1));
      write(DET_THRESH, bw_scn_int("det_thresh", 0, 'h0400));
      write(SNAP_SEL, bw_scn_int("snap_sel", 0, 0));
      write(EPOCH_LEN, bw_scn_int("epoch_len", 0, 0));
      write(IRQ_ENABLE, bw_scn_int("irq_enable", 0, 'h3ff));

      // Coherent settings travel with the same commit
      if (channels >= 4) begin
        write(COH_SEED, bw_scn_int("coh_seed", 0, 0));
        write(COH_LOOP, bw_scn_int("coh_loop", 0, int'(COH_LOOP_RESET)));
        write(COH_LOCK, bw_scn_int("coh_lock", 0, int'(COH_LOCK_RESET)));
        write(COH_GATE, bw_scn_int("coh_gate", 0, 0));
        write(COH_LOOP_LOCKED, bw_scn_int("coh_loop_locked", 0, int'(COH_LOOP_LOCKED_RESET)));
        write(COH_CTRL, bw_scn_int("coh_ctrl", 0, 0));
      end

      // Covariance settings, with every direction programmed because the solver reads all 64
      if (channels == 5) begin
        write(COV_CTRL, bw_scn_int("cov_ctrl", 0, 0));
        write(COV_QUIET, bw_scn_int("cov_quiet", 0, 0));
        for (int direction = 0; direction < 64; direction++) used[direction] = 1'b1;
      end

      // Load the weights into bank 1 and switch the beams to it
      program_codebook(1, used);
      write(BEAM_BANK, 1);
      write(HOST_BANK, 0);
      program_rings();
      commit();
      wait_status_clear(STATUS_COMMIT_PENDING, "COMMIT_PENDING");
    endtask

    // Wait until every admitted record is in memory and no drain runs. Coherent
    // records are handed over one at a time, so channel 3 must also show the
    // same counts in two polls in a row.
    task wait_idle(int limit = 4000);
      bit [31:0] written, admitted, status, cov_status;
      bit [31:0] coherent_counts[2];
      bit [31:0] last_counts[2];
      bit was_idle;
      was_idle = 1'b0;
      for (int i = 0; i < limit; i++) begin
        bit busy;
        busy = 1'b0;
        read(STATUS, status);
        if (status[STATUS_DRAINING]) busy = 1'b1;
        for (int channel = 0; channel < channels; channel++) begin
          read(ring_register(channel, RING_WRITE), written);
          read(ring_register(channel, RING_ADMIT), admitted);
          if (written != admitted && !status[channel == CHANNEL_COVARIANCE ? STATUS_COV_RING_STOPPED :
                                                                               STATUS_RING_STOPPED + channel])
            busy = 1'b1;
        end
        if (channels == 3 && !busy) return;

        // A round still being solved changes the covariance counters
        if (channels == 5) begin
          read(COV_STATUS, cov_status);
          if (cov_status[0]) busy = 1'b1;
        end
        if (channels >= 4) begin
          read(COH_WRITTEN, coherent_counts[0]);
          read(ring_register(CHANNEL_COHERENT, RING_DROPS), coherent_counts[1]);
          if (!busy && was_idle && coherent_counts[0] == last_counts[0] && coherent_counts[1] == last_counts[1]) return;
          was_idle = !busy;
          last_counts = coherent_counts;
          clocks(256);
        end
        clocks(64);
      end
      fail("the record writer never went idle");
    endtask

    // Read the results that the final check compares with the model
    task collect_final();
      bit [31:0] data;
      bit [15:0] addresses[$];
      for (int counter = 0; counter < 8; counter++) addresses.push_back(TRIGGERS + 16'(4 * counter));
      for (int channel = 0; channel < channels; channel++) begin
        addresses.push_back(ring_register(channel, RING_WRITE));
        addresses.push_back(ring_register(channel, RING_ADMIT));
        addresses.push_back(ring_register(channel, RING_DROPS));
      end
      addresses.push_back(PATH_COUNT);
      addresses.push_back(EPOCH_COUNT);
      addresses.push_back(PDAP_SAT_COUNT);
      addresses.push_back(STATUS);
      addresses.push_back(IRQ_STATUS);
      addresses.push_back(LANE_MASK);
      addresses.push_back(TONE_STATUS);
      addresses.push_back(TONE_FREQ);
      addresses.push_back(EXCISE_STAT);
      addresses.push_back(DMA_ERROR);
      addresses.push_back(DMA_ERROR_ADDR_LO);
      addresses.push_back(DMA_ERROR_ADDR_HI);
      for (int lane = 0; lane < lanes; lane++) begin
        addresses.push_back(LANE_POWER + 16'(lane) * LANE_STRIDE);
        addresses.push_back(LANE_VARIANCE + 16'(lane) * LANE_STRIDE);
        addresses.push_back(LANE_COUNTS + 16'(lane) * LANE_STRIDE);
      end
      for (int slot = 0; slot < slots; slot++) addresses.push_back(SLOT_FLOOR + 16'(4 * slot));
      if (channels >= 4)
        for (bit [15:0] address = COH_FREQ; address <= COH_WRITTEN; address += 4) addresses.push_back(address);
      if (channels == 5) begin
        for (bit [15:0] address = COV_SET; address <= COV_SETS; address += 4) addresses.push_back(address);
        for (bit [15:0] address = COV_ROUNDS_DROPPED; address <= COV_NONPOSITIVE; address += 4) begin
          addresses.push_back(address);
        end
      end
      foreach (addresses[i]) begin
        read(addresses[i], data);
        bw_note_final(int'(addresses[i]), int'(data));
      end
    endtask

    // Check the block counts of coherent averaging. Every valid or paused
    // period adds one observation per enabled slot, unless the scenario states
    // the number of observations itself.
    task check_coherent(output int unsigned write_pointer);
      bit [31:0] valid, paused, observed, skipped, blocks, written, dropped, aborted;
      int per_period;
      bit uneven;
      int steps;
      longint observations;
      longint open;
      read(VALID, valid);
      read(PAUSED, paused);
      read(COH_OBSERVED, observed);
      read(COH_SKIPPED, skipped);
      read(COH_BLOCKS, blocks);
      read(COH_WRITTEN, written);
      read(COH_ABORTED, aborted);
      read(ring_register(CHANNEL_COHERENT, RING_DROPS), dropped);
      read(ring_register(CHANNEL_COHERENT, RING_WRITE), write_pointer);

      // Enabled slots per sweep step, which must agree across the steps
      per_period = -1;
      uneven = 1'b0;
      steps = bw_scn_count("sched");
      for (int step = 0; step < (steps == 0 ? 1 : steps); step++) begin
        int count = 0;
        for (int slot = 0; slot < slots; slot++)
          if (steps == 0 || (bw_scn_line_int("sched", step, slot, 0) & 4) != 0) count++;
        if (per_period >= 0 && per_period != count) uneven = 1'b1;
        per_period = count;
      end

      // A write of the schedule in mid-run changes the enabled slots from the period that it reaches
      for (int i = 0; i < bw_scn_count("event"); i++) begin
        int period, offset, address, value;
        if (bw_scn_event(i, period, offset, address, value) == 0 && address >= int'(SCHED_LEN) &&
            address <= int'(SCHED_STEP_HI) + 24)
          uneven = 1'b1;
      end
      if (bw_scn_count("coh_observations") != 0) observations = bw_scn_int("coh_observations", 0, 0);
      else if (!uneven) observations = longint'(valid + paused) * per_period;
      else observations = -1;

      $display("[coh] blocks %0d, observed %0d, skipped %0d, aborted %0d, written %0d, dropped %0d", blocks, observed,
               skipped, aborted, written, dropped);

      // The model counts the observations of an uneven schedule period by period
      if (observations < 0)
        $display("[coh] the sweep steps differ in enabled slots or change in mid-run, %s",
                 "the observations are left to the model");
      else if (longint'(observed) + skipped != observations)
        fail($sformatf("observed %0d + skipped %0d, expected %0d observations", observed, skipped, observations));
      else $display("[coh] observations %0d = observed %0d + skipped %0d", observations, observed, skipped);

      // Open blocks can only be held by directions that the schedule reaches
      open = longint'(blocks) - written - dropped - aborted;
      $display("[coh] blocks %0d = written %0d + dropped %0d + aborted %0d + open %0d", blocks, written, dropped,
               aborted, open);
      if (open < 0 || open > 4 * slots)
        fail($sformatf("%0d open blocks left by the block counts, at most %0d directions", open, 4 * slots));
      if (bw_scn_count("coh_open") != 0 && open != bw_scn_int("coh_open", 0, 0))
        fail($sformatf("%0d open blocks, the scenario expects %0d", open, bw_scn_int("coh_open", 0, 0)));
    endtask

    // Check the counting rules of covariance estimation and nulling once the block is idle
    task check_covariance();
      bit [31:0] started, blocks, aborted, written, dropped, status, sets, applied, discarded, quiet, invalid;
      int open;
      read(COV_STARTED, started);
      read(COV_BLOCKS, blocks);
      read(COV_ABORTED, aborted);
      read(COV_WRITTEN, written);
      read(ring_register(CHANNEL_COVARIANCE, RING_DROPS), dropped);
      read(COV_STATUS, status);
      read(COV_SETS, sets);
      read(COV_SETS_APPLIED, applied);
      read(COV_SETS_DISCARDED, discarded);
      read(COV_QUIET_PERIODS, quiet);
      read(INVALID, invalid);
      open = int'(status[COV_STATUS_OPEN+:4]);
      $display("[cov] blocks started %0d = completed %0d + aborted %0d + open %0d", started, blocks, aborted, open);
      if (longint'(started) != longint'(blocks) + aborted + open)
        fail($sformatf("COV_STARTED %0d, completed + aborted + open = %0d", started, blocks + aborted + open));
      $display("[cov] blocks completed %0d = written %0d + dropped %0d", blocks, written, dropped);
      if (blocks != written + dropped)
        fail($sformatf("COV_BLOCKS %0d, written + dropped = %0d", blocks, written + dropped));
      $display("[cov] sets %0d = applied %0d + discarded %0d + waiting %0d", sets, applied, discarded,
               status[COV_STATUS_WAITING]);
      if (sets != applied + discarded + status[COV_STATUS_WAITING])
        fail($sformatf("COV_SETS %0d, applied + discarded + waiting = %0d", sets,
                       applied + discarded + status[COV_STATUS_WAITING]));
      $display("[cov] quiet periods %0d of %0d invalid", quiet, invalid);
      if (quiet > invalid) fail($sformatf("%0d quiet periods but only %0d invalid periods", quiet, invalid));
      if (bw_scn_count("cov_quiet_periods") != 0 && quiet != bw_scn_int("cov_quiet_periods", 0, 0))
        fail($sformatf("%0d quiet periods, the scenario sends %0d", quiet, bw_scn_int("cov_quiet_periods", 0, 0)));
    endtask

    // Check that every trigger ended up in exactly one class
    task check_period_sum(output int triggers);
      bit [31:0] counts[4];
      for (int counter = 0; counter < 4; counter++) read(TRIGGERS + 16'(4 * counter), counts[counter]);
      triggers = counts[0];
      $display("[host] triggers %0d, valid %0d, invalid %0d, paused %0d", counts[0], counts[1], counts[2],
               counts[3]);
      if (counts[1] + counts[2] + counts[3] != counts[0])
        fail($sformatf("valid + invalid + paused = %0d, triggers = %0d", counts[1] + counts[2] + counts[3],
                       counts[0]));
    endtask
  endclass

endpackage
