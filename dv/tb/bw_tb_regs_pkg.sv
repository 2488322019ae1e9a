// Register map of the testbench

package bw_tb_regs_pkg;

  // Control and status
  localparam bit [15:0] ID = 16'h000;
  localparam bit [15:0] PARAMS = 16'h004;
  localparam bit [15:0] CTRL = 16'h008;
  localparam bit [15:0] STATUS = 16'h00C;
  localparam bit [15:0] IRQ_STATUS = 16'h010;
  localparam bit [15:0] IRQ_ENABLE = 16'h014;
  localparam bit [15:0] FFT_SIZE = 16'h018;
  localparam bit [15:0] TOLERANCE = 16'h01C;
  localparam bit [15:0] FFT_SCALE = 16'h020;

  // Ingress
  localparam bit [15:0] DC_SHIFT = 16'h040;
  localparam bit [15:0] SAT_LIMIT = 16'h044;
  localparam bit [15:0] DROP_LIMIT = 16'h048;
  localparam bit [15:0] VAR_FLOOR = 16'h04C;
  localparam bit [15:0] TONE_CTRL = 16'h050;
  localparam bit [15:0] TONE_RELEASE = 16'h054;
  localparam bit [15:0] TONE_STATUS = 16'h058;
  localparam bit [15:0] TONE_FREQ = 16'h05C;
  localparam bit [15:0] LANE_MASK = 16'h060;
  localparam bit [15:0] LANE_UNMASK = 16'h064;

  // Excision and beams
  localparam bit [15:0] EXCISE_CTRL = 16'h080;
  localparam bit [15:0] EXCISE_RATIO = 16'h084;
  localparam bit [15:0] EXCISE_STAT = 16'h088;
  localparam bit [15:0] BEAM_BANK = 16'h0C0;
  localparam bit [15:0] BEAM_SHIFT = 16'h0C4;
  localparam bit [15:0] HOST_BANK = 16'h0C8;
  localparam bit [15:0] SCHED_LEN = 16'h0CC;
  localparam bit [15:0] SCHED_STEP_LO = 16'h0D0;
  localparam bit [15:0] SCHED_STEP_HI = 16'h0D4;

  // Reference
  localparam bit [15:0] ZC_ROOT = 16'h100;
  localparam bit [15:0] ZC_PRIME = 16'h104;
  localparam bit [15:0] ZC_K0 = 16'h108;
  localparam bit [15:0] ZC_LEN = 16'h10C;
  localparam bit [15:0] ZC_SHIFT = 16'h110;
  localparam bit [15:0] ZC_AMP = 16'h114;
  localparam bit [15:0] ZC_RECIP = 16'h118;

  // Window, detection, snapshots and epochs
  localparam bit [15:0] WIN_START = 16'h140;
  localparam bit [15:0] DET_CTRL = 16'h144;
  localparam bit [15:0] DET_THRESH = 16'h148;
  localparam bit [15:0] SNAP_SEL = 16'h14C;
  localparam bit [15:0] EPOCH_LEN = 16'h150;
  localparam bit [15:0] PATH_COUNT = 16'h154;
  localparam bit [15:0] EPOCH_COUNT = 16'h158;
  localparam bit [15:0] PDAP_SAT_COUNT = 16'h15C;

  // Coherent averaging
  localparam bit [15:0] COH_CTRL = 16'h180;
  localparam bit [15:0] COH_SEED = 16'h184;
  localparam bit [15:0] COH_LOOP = 16'h188;
  localparam bit [15:0] COH_LOCK = 16'h18C;
  localparam bit [15:0] COH_FREQ = 16'h190;
  localparam bit [15:0] COH_PHASE = 16'h194;
  localparam bit [15:0] COH_ERROR = 16'h198;
  localparam bit [15:0] COH_STATUS = 16'h19C;
  localparam bit [15:0] COH_BLOCKS = 16'h1A0;
  localparam bit [15:0] COH_OBSERVED = 16'h1A4;
  localparam bit [15:0] COH_SKIPPED = 16'h1A8;
  localparam bit [15:0] COH_ABORTED = 16'h1AC;
  localparam bit [15:0] COH_WRITTEN = 16'h1B0;
  localparam bit [15:0] COH_GATE = 16'h1B4;
  localparam bit [15:0] COH_LOOP_LOCKED = 16'h1B8;

  // Covariance estimation and nulling
  localparam bit [15:0] COV_CTRL = 16'h1C0;
  localparam bit [15:0] COV_QUIET = 16'h1C4;
  localparam bit [15:0] COV_SET = 16'h1C8;
  localparam bit [15:0] COV_STATUS = 16'h1CC;
  localparam bit [15:0] COV_STARTED = 16'h1D0;
  localparam bit [15:0] COV_BLOCKS = 16'h1D4;
  localparam bit [15:0] COV_ABORTED = 16'h1D8;
  localparam bit [15:0] COV_WRITTEN = 16'h1DC;
  localparam bit [15:0] COV_TRAINED = 16'h1E0;
  localparam bit [15:0] COV_QUIET_PERIODS = 16'h1E4;
  localparam bit [15:0] COV_SETS_APPLIED = 16'h1E8;
  localparam bit [15:0] COV_SETS_DISCARDED = 16'h1EC;
  localparam bit [15:0] COV_FALLBACK = 16'h1F0;
  localparam bit [15:0] COV_SATURATED = 16'h1F4;
  localparam bit [15:0] COV_ADAPTED = 16'h1F8;
  localparam bit [15:0] COV_SETS = 16'h1FC;
  localparam bit [15:0] COV_ROUNDS_DROPPED = 16'h2C0;
  localparam bit [15:0] COV_CLAMPED = 16'h2C4;
  localparam bit [15:0] COV_NONPOSITIVE = 16'h2C8;

  // Record rings, one block per channel, with channel 3 past DMA_ERROR
  localparam bit [15:0] RING = 16'h200;
  localparam bit [15:0] RING_STRIDE = 16'h020;
  localparam bit [15:0] COH_RING = 16'h280;
  localparam bit [15:0] COV_RING = 16'h2A0;
  localparam bit [15:0] RING_BASE_LO = 16'h00;
  localparam bit [15:0] RING_BASE_HI = 16'h04;
  localparam bit [15:0] RING_SIZE = 16'h08;
  localparam bit [15:0] RING_READ = 16'h0C;
  localparam bit [15:0] RING_WRITE = 16'h10;
  localparam bit [15:0] RING_ADMIT = 16'h14;
  localparam bit [15:0] RING_DROPS = 16'h18;
  localparam int CHANNEL_PATH = 0;
  localparam int CHANNEL_DRAIN = 1;
  localparam int CHANNEL_SNAP = 2;
  localparam int CHANNEL_COHERENT = 3;
  localparam int CHANNEL_COVARIANCE = 4;

  // Record error, counters and statistics
  localparam bit [15:0] DMA_ERROR = 16'h260;
  localparam bit [15:0] DMA_ERROR_ADDR_LO = 16'h264;
  localparam bit [15:0] DMA_ERROR_ADDR_HI = 16'h268;
  localparam bit [15:0] TRIGGERS = 16'h300;
  localparam bit [15:0] VALID = 16'h304;
  localparam bit [15:0] INVALID = 16'h308;
  localparam bit [15:0] PAUSED = 16'h30C;
  localparam bit [15:0] SLIPS = 16'h310;
  localparam bit [15:0] CANCELLED = 16'h314;
  localparam bit [15:0] TABLE_FULL = 16'h318;
  localparam bit [15:0] LAST_PERIOD = 16'h31C;
  localparam bit [15:0] LANE_POWER = 16'h400;
  localparam bit [15:0] LANE_VARIANCE = 16'h404;
  localparam bit [15:0] LANE_COUNTS = 16'h408;
  localparam bit [15:0] LANE_STRIDE = 16'h010;
  localparam bit [15:0] SLOT_FLOOR = 16'h500;
  localparam bit [15:0] CODEBOOK = 16'h8000;

  // Fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_COMMIT = 1;
  localparam int CTRL_EPOCH_END = 2;
  localparam int CTRL_RING_RESTART = 4;
  localparam int STATUS_LOCKED = 0;
  localparam int STATUS_TABLE_EMPTY = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_RECIP_BUSY = 3;
  localparam int STATUS_DRAINING = 4;
  localparam int STATUS_BANK_BUSY = 5;
  localparam int STATUS_RING_STOPPED = 8;
  localparam int STATUS_COV_RING_STOPPED = 14;
  localparam int IRQ_SLIP = 0;
  localparam int IRQ_CANCEL = 1;
  localparam int IRQ_TABLE_FULL = 2;
  localparam int IRQ_LANE_MASKED = 3;
  localparam int IRQ_IFFT_SATURATION = 4;
  localparam int IRQ_EPOCH_DRAINED = 5;
  localparam int IRQ_DMA_ERROR = 6;
  localparam int IRQ_COMMIT_APPLIED = 7;
  localparam int IRQ_WINDOW_REFUSED = 8;
  localparam int IRQ_EXCISE_OVER = 9;
  localparam int IRQ_COH_UNLOCK = 10;
  localparam int IRQ_SET_APPLIED = 11;
  localparam int IRQ_FALLBACK = 12;
  localparam int COH_CTRL_ENABLE = 0;
  localparam int COH_CTRL_K_LOG2 = 4;
  localparam int COH_CTRL_MODE = 8;
  localparam int COH_LOOP_KP = 0;
  localparam int COH_LOOP_KI = 8;
  localparam int COH_LOCK_THRESHOLD = 0;
  localparam int COH_LOCK_COUNT = 16;
  localparam int COH_STATUS_LOCKED = 0;
  localparam int HOST_BANK_ADAPTED = 1;
  localparam int COV_STATUS_WAITING = 1;
  localparam int COV_STATUS_OPEN = 4;
  localparam int COH_GATE_THRESHOLD = 0;
  localparam int COH_LOOP_LOCKED_KP = 0;
  localparam int COH_LOOP_LOCKED_KI = 8;
  localparam int COH_LOOP_LOCKED_ENABLE = 16;

  localparam bit [31:0] ID_VALUE = 32'h4257_0001;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

endpackage
