// Shadowed register fields

// Include this file inside the module body. It has no include guard because
// every module that includes it needs its own copy of the localparams.

// Field widths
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
localparam W_COH_K = 4;
localparam W_COH_MODE = 2;
localparam W_COH_SEED = 32;
localparam W_COH_SHIFT = 5;
localparam W_COH_THRESHOLD = 16;
localparam W_COH_COUNT = 8;
localparam W_COH_GATE = 20;
localparam W_COV_M = 3;
localparam W_COV_LOAD = 4;

// Field positions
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
localparam F_COH_ENABLE = F_EPOCH_LEN + W_EPOCH_LEN;
localparam F_COH_K = F_COH_ENABLE + 1;
localparam F_COH_MODE = F_COH_K + W_COH_K;
localparam F_COH_SEED = F_COH_MODE + W_COH_MODE;
localparam F_COH_KP = F_COH_SEED + W_COH_SEED;
localparam F_COH_KI = F_COH_KP + W_COH_SHIFT;
localparam F_COH_THRESHOLD = F_COH_KI + W_COH_SHIFT;
localparam F_COH_COUNT = F_COH_THRESHOLD + W_COH_THRESHOLD;
localparam F_COH_GATE = F_COH_COUNT + W_COH_COUNT;
localparam F_COH_LOCKED_ENABLE = F_COH_GATE + W_COH_GATE;
localparam F_COH_LOCKED_KP = F_COH_LOCKED_ENABLE + 1;
localparam F_COH_LOCKED_KI = F_COH_LOCKED_KP + W_COH_SHIFT;
localparam F_COV_ESTIMATE = F_COH_LOCKED_KI + W_COH_SHIFT;
localparam F_COV_NULL = F_COV_ESTIMATE + 1;
localparam F_COV_HOLD = F_COV_NULL + 1;
localparam F_COV_MODE = F_COV_HOLD + 1;
localparam F_COV_M = F_COV_MODE + 1;
localparam F_COV_LOAD = F_COV_M + W_COV_M;
localparam F_COV_QUIET = F_COV_LOAD + W_COV_LOAD;
localparam F_SCHED = F_COV_QUIET + 1;
