// Register map of bw_csr

  // Each part of the register block uses only its own share of the map
  /* verilator lint_off UNUSEDPARAM */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-parameter"
`pragma diagnostic ignore="-Wunused-subroutine"
  localparam CH = `BW_DMA_CHANNELS;
  localparam ENTRY_W = `BW_SWEEP_ENTRY_W;
  localparam STEPS = `BW_SCHED_STEPS;
  localparam SCHED_W = STEPS * SLOTS * ENTRY_W;
  localparam IRQ_W = 10;
  localparam DEPTH = `BW_TABLE_DEPTH;
  localparam [4:0] LANE_COUNT = LANES[4:0];
  localparam [4:0] SLOT_COUNT = SLOTS[4:0];
  localparam [1:0] CHANNEL_COUNT = CH[1:0];
  localparam [`BW_LOG2N_W-1:0] LOG2N_LIMIT = LOG2N_MAX[`BW_LOG2N_W-1:0];
  localparam [15:0] ID_VALUE_HI = 16'h4257;
  localparam [15:0] ID_VALUE_LO = 16'h0001;

  // Register addresses
  localparam [15:0] A_ID = 16'h000;
  localparam [15:0] A_PARAMS = 16'h004;
  localparam [15:0] A_CTRL = 16'h008;
  localparam [15:0] A_STATUS = 16'h00C;
  localparam [15:0] A_IRQ_STATUS = 16'h010;
  localparam [15:0] A_IRQ_ENABLE = 16'h014;
  localparam [15:0] A_FFT_SIZE = 16'h018;
  localparam [15:0] A_TOLERANCE = 16'h01C;
  localparam [15:0] A_FFT_SCALE = 16'h020;
  localparam [15:0] A_DC_SHIFT = 16'h040;
  localparam [15:0] A_SAT_LIMIT = 16'h044;
  localparam [15:0] A_DROP_LIMIT = 16'h048;
  localparam [15:0] A_VAR_FLOOR = 16'h04C;
  localparam [15:0] A_TONE_CTRL = 16'h050;
  localparam [15:0] A_TONE_RELEASE = 16'h054;
  localparam [15:0] A_TONE_STATUS = 16'h058;
  localparam [15:0] A_TONE_FREQ = 16'h05C;
  localparam [15:0] A_LANE_MASK = 16'h060;
  localparam [15:0] A_LANE_UNMASK = 16'h064;
  localparam [15:0] A_EXCISE_CTRL = 16'h080;
  localparam [15:0] A_EXCISE_RATIO = 16'h084;
  localparam [15:0] A_EXCISE_STAT = 16'h088;
  localparam [15:0] A_BEAM_BANK = 16'h0C0;
  localparam [15:0] A_BEAM_SHIFT = 16'h0C4;
  localparam [15:0] A_HOST_BANK = 16'h0C8;
  localparam [15:0] A_SCHED_LEN = 16'h0CC;
  localparam [15:0] A_SCHED_STEP = 16'h0D0;
  localparam [15:0] A_ZC_ROOT = 16'h100;
  localparam [15:0] A_ZC_PRIME = 16'h104;
  localparam [15:0] A_ZC_K0 = 16'h108;
  localparam [15:0] A_ZC_LEN = 16'h10C;
  localparam [15:0] A_ZC_SHIFT = 16'h110;
  localparam [15:0] A_ZC_AMP = 16'h114;
  localparam [15:0] A_ZC_RECIP = 16'h118;
  localparam [15:0] A_WIN_START = 16'h140;
  localparam [15:0] A_DET_CTRL = 16'h144;
  localparam [15:0] A_DET_THRESH = 16'h148;
  localparam [15:0] A_SNAP_SEL = 16'h14C;
  localparam [15:0] A_EPOCH_LEN = 16'h150;
  localparam [15:0] A_PATH_COUNT = 16'h154;
  localparam [15:0] A_EPOCH_COUNT = 16'h158;
  localparam [15:0] A_PDAP_SAT_COUNT = 16'h15C;
  localparam [15:0] A_RING = 16'h200;
  localparam [15:0] A_DMA_ERROR = 16'h260;
  localparam [15:0] A_DMA_ERROR_ADDR_LO = 16'h264;
  localparam [15:0] A_DMA_ERROR_ADDR_HI = 16'h268;
  localparam [15:0] A_COUNTERS = 16'h300;
  localparam [15:0] A_LANE_STATS = 16'h400;
  localparam [15:0] A_SLOT_FLOOR = 16'h500;

  // Ring register words
  localparam [2:0] RING_BASE_LO = 3'd0;
  localparam [2:0] RING_BASE_HI = 3'd1;
  localparam [2:0] RING_SIZE = 3'd2;
  localparam [2:0] RING_READ = 3'd3;
  localparam [2:0] RING_WRITE = 3'd4;
  localparam [2:0] RING_ADMIT = 3'd5;
  localparam [2:0] RING_DROPS = 3'd6;

  // Lane statistic words
  localparam [1:0] LANE_POWER = 2'd0;
  localparam [1:0] LANE_VARIANCE = 2'd1;
  localparam [1:0] LANE_COUNTS = 2'd2;

  // Control bits
  localparam CTRL_ENABLE = 0;
  localparam CTRL_COMMIT = 1;
  localparam CTRL_EPOCH_END = 2;
  localparam CTRL_RESTART = 4;

  // Interrupt bits
  localparam IRQ_SLIP = 0;
  localparam IRQ_CANCEL = 1;
  localparam IRQ_TABLE_FULL = 2;
  localparam IRQ_LANE_MASKED = 3;
  localparam IRQ_IFFT_SATURATION = 4;
  localparam IRQ_EPOCH_DRAINED = 5;
  localparam IRQ_DMA_ERROR = 6;
  localparam IRQ_COMMIT_APPLIED = 7;
  localparam IRQ_WINDOW_REFUSED = 8;
  localparam IRQ_EXCISE_OVER = 9;

  // Shadowed fields, widths and positions
  localparam W_TOLERANCE = 8;
  localparam W_FFT_SCALE = 12;
  localparam W_DC_SHIFT = 4;
  localparam W_SAT_LIMIT = 16;
  localparam W_DROP_LIMIT = 16;
  localparam W_VAR_FLOOR = 32;
  localparam W_TONE_GAIN = 4;
  localparam W_TONE_PERIODS = 4;
  localparam W_TONE_LEVEL = 32;
  localparam W_EXCISE_RATIO = 16;
  localparam W_BEAM_SHIFT = 4;
  localparam W_SCHED_LEN = 3;
  localparam W_ZC = 12;
  localparam W_ZC_LEN = 13;
  localparam W_ZC_AMP = 16;
  localparam W_WIN_START = 12;
  localparam W_DET_TAIL = 2;
  localparam W_DET_THRESH = 16;
  localparam W_SNAP = 20;
  localparam W_EPOCH_LEN = 16;

  localparam F_TOLERANCE = 0;
  localparam F_FFT_SCALE = F_TOLERANCE + W_TOLERANCE;
  localparam F_DC_SHIFT = F_FFT_SCALE + W_FFT_SCALE;
  localparam F_SAT_LIMIT = F_DC_SHIFT + W_DC_SHIFT;
  localparam F_DROP_LIMIT = F_SAT_LIMIT + W_SAT_LIMIT;
  localparam F_VAR_FLOOR = F_DROP_LIMIT + W_DROP_LIMIT;
  localparam F_TONE_ENABLE = F_VAR_FLOOR + W_VAR_FLOOR;
  localparam F_TONE_GAIN = F_TONE_ENABLE + 1;
  localparam F_TONE_PERIODS = F_TONE_GAIN + W_TONE_GAIN;
  localparam F_TONE_LEVEL = F_TONE_PERIODS + W_TONE_PERIODS;
  localparam F_EXCISE_ENABLE = F_TONE_LEVEL + W_TONE_LEVEL;
  localparam F_EXCISE_RATIO = F_EXCISE_ENABLE + 1;
  localparam F_BEAM_BANK = F_EXCISE_RATIO + W_EXCISE_RATIO;
  localparam F_BEAM_SHIFT = F_BEAM_BANK + 1;
  localparam F_SCHED_LEN = F_BEAM_SHIFT + W_BEAM_SHIFT;
  localparam F_ZC_ROOT = F_SCHED_LEN + W_SCHED_LEN;
  localparam F_ZC_PRIME = F_ZC_ROOT + W_ZC;
  localparam F_ZC_K0 = F_ZC_PRIME + W_ZC;
  localparam F_ZC_LEN = F_ZC_K0 + W_ZC;
  localparam F_ZC_SHIFT = F_ZC_LEN + W_ZC_LEN;
  localparam F_ZC_AMP = F_ZC_SHIFT + W_ZC;
  localparam F_WIN_START = F_ZC_AMP + W_ZC_AMP;
  localparam F_DET_ENABLE = F_WIN_START + W_WIN_START;
  localparam F_DET_TAIL = F_DET_ENABLE + 1;
  localparam F_DET_THRESH = F_DET_TAIL + W_DET_TAIL;
  localparam F_SNAP = F_DET_THRESH + W_DET_THRESH;
  localparam F_EPOCH_LEN = F_SNAP + W_SNAP;
  localparam F_SCHED = F_EPOCH_LEN + W_EPOCH_LEN;

  // Byte-strobe merge
  function [31:0] blend;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    begin
      blend = (old & ~mask) | (data & mask);
    end
  endfunction
`pragma diagnostic pop
  /* verilator lint_on UNUSEDPARAM */
