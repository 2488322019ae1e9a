// Beamforming adapted weights testbench

`timescale 1ns / 1ps

`include "bw_defs.vh"

module tb_bw_beam_sets;

  parameter LANES = 4;
  parameter SLOTS = 4;
  parameter LOG2N_MAX = 10;

  localparam int DEPTH = `BW_TABLE_DEPTH;
  localparam int CFG_W = `BW_CFG_W;
  localparam int LATENCY = 7;
  localparam int BINS = 64;

  // Clock and ports
  logic                       clk = 1'b0;
  logic                       rst;
  logic [                3:0] cfg_log2n;
  logic                       cfg_bank;
  logic [          DEPTH-1:0] table_open;
  logic [    DEPTH*CFG_W-1:0] table_cfg;
  logic [    DEPTH*LANES-1:0] table_mask;
  logic [DEPTH*`BW_SET_W-1:0] table_set;
  logic [          DEPTH-1:0] table_set_bank;
  logic [          DEPTH-1:0] table_set_ready;
  logic                       s_valid;
  logic                       s_sop;
  logic [                2:0] s_tag;
  logic [               11:0] s_index;
  logic [       LANES*32-1:0] s_data;
  logic                       m_valid;
  logic                       m_sop;
  logic [                2:0] m_tag;
  logic [               11:0] m_index;
  logic [       SLOTS*32-1:0] m_data;
  logic                       flag_valid;
  logic [                2:0] flag_tag;
  logic                       flag_saturation;
  logic [                1:0] bank_busy;
  logic                       cb_valid;
  logic                       cb_ready;
  logic                       cb_write;
  logic                       cb_bank;
  logic                       cb_adapted;
  logic [               12:0] cb_addr;
  logic [               31:0] cb_wdata;
  logic                       cb_rsp_valid;
  logic [               31:0] cb_rsp_rdata;
  logic                       cb_rsp_error;
  logic                       set_applied_valid;
  logic                       set_applied_bank;
  logic                       set_wr_valid;
  logic                       set_wr_bank;
  logic [                7:0] set_wr_enable;
  logic [                9:0] set_wr_addr;
  logic [              255:0] set_wr_data;
  logic [                1:0] set_bank_busy;
  logic                       null_cb_valid;
  logic                       null_cb_ready;
  logic                       null_cb_bank;
  logic [                9:0] null_cb_addr;
  logic                       null_cb_rvalid;
  logic [              255:0] null_cb_rdata;

  always #1 clk = ~clk;

  bw_beam #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cfg_log2n        (cfg_log2n),
      .cfg_bank         (cfg_bank),
      .table_open       (table_open),
      .table_cfg        (table_cfg),
      .table_mask       (table_mask),
      .table_set        (table_set),
      .table_set_bank   (table_set_bank),
      .table_set_ready  (table_set_ready),
      .s_valid          (s_valid),
      .s_sop            (s_sop),
      .s_tag            (s_tag),
      .s_index          (s_index),
      .s_data           (s_data),
      .m_valid          (m_valid),
      .m_sop            (m_sop),
      .m_tag            (m_tag),
      .m_index          (m_index),
      .m_data           (m_data),
      .flag_valid       (flag_valid),
      .flag_tag         (flag_tag),
      .flag_saturation  (flag_saturation),
      .bank_busy        (bank_busy),
      .cb_valid         (cb_valid),
      .cb_ready         (cb_ready),
      .cb_write         (cb_write),
      .cb_bank          (cb_bank),
      .cb_adapted       (cb_adapted),
      .cb_addr          (cb_addr),
      .cb_wdata         (cb_wdata),
      .cb_rsp_valid     (cb_rsp_valid),
      .cb_rsp_rdata     (cb_rsp_rdata),
      .cb_rsp_error     (cb_rsp_error),
      .set_applied_valid(set_applied_valid),
      .set_applied_bank (set_applied_bank),
      .set_wr_valid     (set_wr_valid),
      .set_wr_bank      (set_wr_bank),
      .set_wr_enable    (set_wr_enable),
      .set_wr_addr      (set_wr_addr),
      .set_wr_data      (set_wr_data),
      .set_bank_busy    (set_bank_busy),
      .null_cb_valid    (null_cb_valid),
      .null_cb_ready    (null_cb_ready),
      .null_cb_bank     (null_cb_bank),
      .null_cb_addr     (null_cb_addr),
      .null_cb_rvalid   (null_cb_rvalid),
      .null_cb_rdata    (null_cb_rdata)
  );

  // Reference copies of the codebook and the set banks
  bit     [31:0] codebook[2][64][16][8];
  bit     [31:0] sets    [2][64][16][8];
  int            errors;
  longint        cycle;
  int            seed;

  task automatic fail(string what);
    errors++;
    if (errors <= 40) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  task automatic tick();
    @(posedge clk);
    #0.1;
    cycle++;
  endtask

  // One host access, returning the response
  task automatic host(bit write, bit adapted, bit bank, int direction, int element, int subband,
                      bit [31:0] wdata, output bit error, output bit [31:0] rdata);
    longint accepted;
    cb_valid = 1'b1;
    cb_write = write;
    cb_adapted = adapted;
    cb_bank = bank;
    cb_addr = {6'(direction), 4'(element), 3'(subband)};
    cb_wdata = wdata;
    while (!cb_ready) tick();
    accepted = cycle;
    tick();
    cb_valid = 1'b0;
    while (!cb_rsp_valid) tick();
    error = cb_rsp_error;
    rdata = cb_rsp_rdata;
    if (cycle - accepted != (error ? 2 : 3))
      fail($sformatf("host answer after %0d clocks", cycle - accepted));
    tick();
  endtask

  // A set write of chosen subbands of one direction and element
  task automatic set_write(bit bank, int direction, int element, bit [7:0] enable);
    set_wr_valid  = 1'b1;
    set_wr_bank   = bank;
    set_wr_enable = enable;
    set_wr_addr   = {6'(direction), 4'(element)};
    for (int subband = 0; subband < 8; subband++) begin
      set_wr_data[32*subband+:32] = $urandom;
      if (enable[subband]) sets[bank][direction][element][subband] = set_wr_data[32*subband+:32];
    end
    tick();
    set_wr_valid = 1'b0;
  endtask

  // Solver reads run beside everything else and are checked three clocks on
  int             null_on;
  longint         null_due   [$];
  bit     [255:0] null_word  [$];
  int             null_reads;
  int             null_held;

  always @(posedge clk) begin
    #0.2;
    if (!rst) begin
      if (null_cb_rvalid) begin
        if (null_due.size() == 0 || null_due[0] != cycle) begin
          fail("solver word at an unexpected clock");
        end else begin
          bit [255:0] expected;
          expected = null_word.pop_front();
          void'(null_due.pop_front());
          if (null_cb_rdata !== expected) fail("solver word differs from the codebook");
          null_reads++;
        end
      end
      null_cb_valid = null_on && ($urandom_range(0, 1) == 0);
      null_cb_bank  = 1'b0;
      null_cb_addr  = {6'($urandom), 4'($urandom_range(0, LANES - 1))};
      #0.05;
      if (null_cb_valid && null_cb_ready) begin
        bit [255:0] word;
        for (int subband = 0; subband < 8; subband++)
        word[32*subband+:32] = codebook[null_cb_bank][null_cb_addr[9:4]][null_cb_addr[3:0]][subband];
        null_due.push_back(cycle + 3);
        null_word.push_back(word);
      end else if (null_cb_valid) begin
        null_held++;
      end
    end
  end

  // Expected beams: only lane 0 carries 0.5, so each slot shows half the
  // weight of its direction at lane 0
  bit     [SLOTS*32-1:0] expected_beams[$];
  longint                expected_clock[$];

  always @(posedge clk) begin
    #0.3;
    if (expected_clock.size() > 0 && expected_clock[0] == cycle) begin
      bit [SLOTS*32-1:0] expected;
      expected = expected_beams.pop_front();
      void'(expected_clock.pop_front());
      if (!m_valid) fail("beam missing");
      else if (m_data !== expected) fail($sformatf("beams %h, expected %h", m_data, expected));
    end
  end

  function automatic bit [31:0] half_weight(bit [31:0] weight);
    longint real_part = (longint'($signed(weight[15:0])) * 16384 + 16384) >>> 15;
    longint imag_part = (longint'($signed(weight[31:16])) * 16384 + 16384) >>> 15;
    return {16'(imag_part), 16'(real_part)};
  endfunction

  // One period from the chosen weights: open its entry, let it load, send
  // its bins and expect every slot's beam
  task automatic period(int tag, bit use_set, bit bank, int set_number, bit [2:0] hi);
    bit [CFG_W-1:0] cfg = '0;
    cfg[`BW_CFG_BEAM_BANK]  = 1'b0;
    cfg[`BW_CFG_BEAM_SHIFT] = 4'd0;
    for (int slot = 0; slot < 16; slot++) cfg[`BW_CFG_SWEEP_LSB+3*slot+:3] = {1'b1, hi[1:0]};
    table_cfg[tag*CFG_W+:CFG_W] = cfg;
    table_mask[tag*LANES+:LANES] = '0;
    table_set[tag*8+:8] = use_set ? 8'(set_number) : 8'd0;
    table_set_bank[tag] = bank;
    table_set_ready[tag] = 1'b0;
    table_open[tag] = 1'b1;
    repeat (3) tick();

    // The decision comes late, as at a lane mask post, and the set's bank is
    // busy until the load has read it
    table_set_ready[tag] = 1'b1;
    tick();
    if (use_set && !set_bank_busy[bank]) fail("set bank of a waiting load not busy");
    repeat (SLOTS * LANES + 40) tick();
    for (int position = 0; position < BINS; position++) begin
      int k = position * (1 << (10 - 6));
      int subband = k >> 7;
      bit [SLOTS*32-1:0] expected;
      s_valid = 1'b1;
      s_sop = (position == 0);
      s_tag = 3'(tag);
      s_index = 12'(k);
      s_data = '0;
      s_data[15:0] = 16'h4000;
      for (int slot = 0; slot < SLOTS; slot++) begin
        int direction = 16 * hi[1:0] + slot;
        bit [31:0] weight = use_set ? sets[bank][direction][0][subband] : codebook[0][direction][0][subband];
        expected[32*slot+:32] = half_weight(weight);
      end
      expected_beams.push_back(expected);
      expected_clock.push_back(cycle + LATENCY);
      tick();
    end
    s_valid = 1'b0;
    s_sop   = 1'b0;
    repeat (LATENCY + 2) tick();
  endtask

  initial begin
    bit        error;
    bit [31:0] rdata;
    int        periods;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("beam sets: seed %0d, %0d lanes, %0d slots", seed, LANES, SLOTS);
    cycle = 0;
    cfg_log2n = 4'd10;
    cfg_bank = 1'b0;
    table_open = '0;
    table_cfg = '0;
    table_mask = '0;
    table_set = '0;
    table_set_bank = '0;
    table_set_ready = '0;
    s_valid = 1'b0;
    s_sop = 1'b0;
    s_tag = 3'd0;
    s_index = 12'd0;
    s_data = '0;
    cb_valid = 1'b0;
    cb_write = 1'b0;
    cb_adapted = 1'b0;
    cb_bank = 1'b0;
    cb_addr = '0;
    cb_wdata = '0;
    set_applied_valid = 1'b0;
    set_applied_bank = 1'b0;
    set_wr_valid = 1'b0;
    set_wr_bank = 1'b0;
    set_wr_enable = '0;
    set_wr_addr = '0;
    set_wr_data = '0;
    null_on = 0;
    null_cb_valid = 1'b0;
    null_cb_bank = 1'b0;
    null_cb_addr = '0;
    rst = 1'b1;
    repeat (4) tick();
    rst = 1'b0;
    tick();

    // Fill codebook bank 0 through the host port
    $display("cycle %0d: filling codebook bank 0", cycle);
    for (int direction = 0; direction < 64; direction++) begin
      for (int element = 0; element < LANES; element++) begin
        for (int subband = 0; subband < 8; subband++) begin
          bit [31:0] weight = $urandom;
          host(1'b1, 1'b0, 1'b0, direction, element, subband, weight, error, rdata);
          if (error) fail("codebook write refused");
          codebook[0][direction][element][subband] = weight;
        end
      end
    end

    // Fill both set banks a subband at a time, each write leaving the
    // other subbands of the word untouched
    $display("cycle %0d: writing both set banks subband by subband", cycle);
    for (int bank = 0; bank < 2; bank++) begin
      for (int direction = 0; direction < 64; direction++) begin
        for (int element = 0; element < LANES; element++) begin
          for (int subband = 0; subband < 8; subband++)
          set_write(1'(bank), direction, element, 8'(1 << subband));
        end
      end
    end
    if (set_bank_busy != 2'b00) fail("set bank busy with nothing applied");

    // No set applied: an adapted read is refused
    host(1'b0, 1'b1, 1'b0, 5, 0, 3, 32'd0, error, rdata);
    if (!error) fail("adapted read with no set applied not refused");

    // Apply set bank 1 and read it back through the window
    set_applied_valid = 1'b1;
    set_applied_bank  = 1'b1;
    tick();
    if (set_bank_busy != 2'b10) fail("applied set bank not busy");
    $display("cycle %0d: reading the applied set through the window", cycle);
    for (int check = 0; check < 64; check++) begin
      int direction = $urandom_range(0, 63);
      int element = $urandom_range(0, LANES - 1);
      int subband = $urandom_range(0, 7);
      host(1'b0, 1'b1, 1'b0, direction, element, subband, 32'd0, error, rdata);
      if (error || rdata !== sets[1][direction][element][subband])
        fail($sformatf("adapted read of %0d/%0d/%0d", direction, element, subband));
    end

    // A write to the window of the applied set is refused and changes nothing
    host(1'b1, 1'b1, 1'b0, 9, 1, 2, 32'h1234_5678, error, rdata);
    if (!error) fail("write to the applied set not refused");
    host(1'b0, 1'b1, 1'b0, 9, 1, 2, 32'd0, error, rdata);
    if (error || rdata !== sets[1][9][1][2]) fail("refused write changed the applied set");

    // Periods alternate between quiescent weights and both set banks while
    // the solver reads the codebook beside them
    null_on = 1;
    set_applied_valid = 1'b0;
    periods = 0;
    $display("cycle %0d: periods from the codebook and the set banks", cycle);
    period(0, 1'b0, 1'b0, 0, 3'd0);
    period(1, 1'b1, 1'b1, 7, 3'd1);
    period(2, 1'b1, 1'b0, 8, 3'd2);
    period(3, 1'b0, 1'b0, 0, 3'd3);
    period(4, 1'b1, 1'b1, 9, 3'd0);
    null_on = 0;
    repeat (8) tick();
    if (expected_clock.size() != 0) fail("beams still expected");
    if (null_reads < 100) fail($sformatf("only %0d solver reads", null_reads));
    if (null_held == 0) fail("no solver read was held off by a load");
    $display("%0d solver reads, %0d clocks held off", null_reads, null_held);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * 2000000);
    $display("FAIL: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
