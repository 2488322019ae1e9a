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
localparam [15:0] A_COH_CTRL = 16'h180;
localparam [15:0] A_COH_SEED = 16'h184;
localparam [15:0] A_COH_LOOP = 16'h188;
localparam [15:0] A_COH_LOCK = 16'h18C;
localparam [15:0] A_COH_GATE = 16'h1B4;
localparam [15:0] A_COH_LOOP_LOCKED = 16'h1B8;
localparam [15:0] A_COV_CTRL = 16'h1C0;
localparam [15:0] A_COV_QUIET = 16'h1C4;
localparam [15:0] A_RING = 16'h200;

// Ring register words
localparam [2:0] RING_BASE_LO = 3'd0;
localparam [2:0] RING_BASE_HI = 3'd1;
localparam [2:0] RING_SIZE = 3'd2;
localparam [2:0] RING_READ = 3'd3;

// Channel of a ring address, at 0x200 + 0x20 c for the first three and one
// row higher for the coherent and covariance channels, because 0x260 holds
// DMA_ERROR. The page is addr[15:5] and the row addr[7:5].
function [2:0] ring_channel;
  input [2:0] row;
  begin
    ring_channel = row[2] ? row - 3'd1 : row;
  end
endfunction

function ring_hit;
  input [10:0] page;
  input [2:0] channel_count;
  begin
    ring_hit = (page[10:3] == A_RING[15:8]) && (page[2:0] != 3'd3) && (page[2:0] <= 3'd5) &&
               (ring_channel(page[2:0]) < channel_count);
  end
endfunction
