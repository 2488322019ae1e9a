// Writable registers of the register map

// Include this file inside the module body. It has no include guard because
// every module that includes it needs its own copy of the localparams.

// Register addresses
localparam [15:0] A_CTRL = 16'h008;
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
localparam [15:0] A_LANE_UNMASK = 16'h064;
localparam [15:0] A_EXCISE_CTRL = 16'h080;
localparam [15:0] A_EXCISE_RATIO = 16'h084;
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
localparam [15:0] A_WIN_START = 16'h140;
localparam [15:0] A_DET_CTRL = 16'h144;
localparam [15:0] A_DET_THRESH = 16'h148;
localparam [15:0] A_SNAP_SEL = 16'h14C;
localparam [15:0] A_EPOCH_LEN = 16'h150;
localparam [15:0] A_RING = 16'h200;

// Ring register words
localparam [2:0] RING_BASE_LO = 3'd0;
localparam [2:0] RING_BASE_HI = 3'd1;
localparam [2:0] RING_SIZE = 3'd2;
localparam [2:0] RING_READ = 3'd3;
