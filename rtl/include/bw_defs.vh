// Broadway-CS shared definitions

`ifndef BW_DEFS_VH
`define BW_DEFS_VH

// Sample and stream widths
`define BW_ADC_W        12
`define BW_SAMPLE_W     16
`define BW_CPLX_W       32
`define BW_TAG_W        3
`define BW_TABLE_DEPTH  8
`define BW_INDEX_W      12
`define BW_WIN_BINS     1024
`define BW_WIN_INDEX_W  10
`define BW_POWER_W      32
`define BW_TS_W         64
`define BW_PERIOD_W     32

// FFT sizes as log2 N
`define BW_LOG2N_W      4
`define BW_LOG2N_1K     4'd10
`define BW_LOG2N_2K     4'd11
`define BW_LOG2N_4K     4'd12

// Directions and sweep schedule
`define BW_DIRECTIONS   64
`define BW_DIR_W        6
`define BW_SUBBANDS     8
`define BW_SCHED_STEPS  4
`define BW_SWEEP_ENTRY_W 3

// Period configuration snapshot, one per period table entry
`define BW_CFG_FFT_SCALE     11:0
`define BW_CFG_EXCISE_EN     12
`define BW_CFG_EXCISE_RATIO  28:13
`define BW_CFG_BEAM_BANK     29
`define BW_CFG_BEAM_SHIFT    33:30
`define BW_CFG_SWEEP         81:34
`define BW_CFG_SWEEP_LSB     34
`define BW_CFG_ZC_ROOT       93:82
`define BW_CFG_ZC_NZC        105:94
`define BW_CFG_ZC_K0         117:106
`define BW_CFG_ZC_LEN        130:118
`define BW_CFG_ZC_SHIFT      142:131
`define BW_CFG_ZC_RECIP      174:143
`define BW_CFG_ZC_AMP        190:175
`define BW_CFG_WIN_START     202:191
`define BW_CFG_DET_TAIL      204:203
`define BW_CFG_DET_THRESH    220:205
`define BW_CFG_DET_EN        221
`define BW_CFG_SNAP          241:222
`define BW_CFG_SNAP_LSB      222
`define BW_CFG_COH_EN        242
`define BW_CFG_COH_K         246:243
`define BW_CFG_COH_MODE      248:247
`define BW_CFG_COH_KP        253:249
`define BW_CFG_COH_KI        258:254
`define BW_CFG_COH_SEED      290:259
`define BW_CFG_COH_GATE      306:291
`define BW_CFG_COH_LOCKED_EN 307
`define BW_CFG_COH_LOCKED_KP 312:308
`define BW_CFG_COH_LOCKED_KI 317:313
`define BW_CFG_COV_EST       318
`define BW_CFG_COV_NULL      319
`define BW_CFG_COV_MODE      320
`define BW_CFG_COV_QUIET     321
`define BW_CFG_COV_M         324:322
`define BW_CFG_COH_REF_EN    325
`define BW_CFG_COH_REF_SHIFT 328:326
`define BW_CFG_W             329

// Coherent tracker modes
`define BW_COH_MODE_OFF      2'd0
`define BW_COH_MODE_FIXED    2'd1
`define BW_COH_MODE_TRACK    2'd2
`define BW_COH_K_MAX         8

// Covariance estimation and nulling
`define BW_COV_PAIRS         136
`define BW_COV_PAIR_W        8
`define BW_COV_VALUE_W       32
`define BW_COV_EXP_W         5
`define BW_COV_M_W           3
`define BW_COV_LOAD_W        4
`define BW_COV_DONE_DELAY    384
`define BW_COV_RECORD_BEATS  35
`define BW_COV_BYTES         1120
`define BW_NULL_SOLVE_CLOCKS 7000
`define BW_SET_W             8
`define BW_SET_ADDR_W        10

// Sweep entry of one slot
`define BW_SWEEP_EN          2
`define BW_SWEEP_DIR_HI      1:0

// Snapshot selection entry, four per period
`define BW_SNAP_ENTRY_W      5
`define BW_SNAP_EN           4
`define BW_SNAP_SLOT         3:0
`define BW_SNAP_MAX          4

// Record types
`define BW_REC_W             256
`define BW_REC_TYPE          3:0
`define BW_REC_TYPE_PATH     4'd1
`define BW_REC_TYPE_DRAIN    4'd2
`define BW_REC_TYPE_SNAP     4'd3
`define BW_REC_TYPE_COH      4'd4
`define BW_REC_TYPE_COV      4'd5
`define BW_REC_SLOT          7:4
`define BW_REC_DIR           13:8

// Path record
`define BW_PATH_RANK         16:14
`define BW_PATH_PAUSED       17
`define BW_PATH_PERIOD       63:32
`define BW_PATH_TIMESTAMP    127:64
`define BW_PATH_BIN          137:128
`define BW_PATH_WIN_START    155:144
`define BW_PATH_POWER        191:160
`define BW_PATH_FLOOR        223:192
`define BW_PATH_COUNT        227:224
`define BW_PATH_SET          31:24

// Drain record header
`define BW_DRAIN_EPOCH       63:32
`define BW_DRAIN_PERIODS     95:64
`define BW_DRAIN_LAST_PERIOD 127:96
`define BW_DRAIN_TIMESTAMP   191:128

// Snapshot record header
`define BW_SNAP_PAUSED       17
`define BW_SNAP_PERIOD       63:32
`define BW_SNAP_TIMESTAMP    127:64
`define BW_SNAP_WIN_START    139:128
`define BW_SNAP_SET          31:24

// Coherent record header
`define BW_COH_MODE          15:14
`define BW_COH_K             19:16
`define BW_COH_LOCKED        20
`define BW_COH_SATURATED     31:21
`define BW_COH_FIRST_PERIOD  63:32
`define BW_COH_LAST_PERIOD   95:64
`define BW_COH_FIRST_TS      159:96
`define BW_COH_LAST_TS       223:160
`define BW_COH_FREQUENCY     255:224

// Covariance record header
`define BW_COV_SUBBAND       6:4
`define BW_COV_M             10:8
`define BW_COV_MODE          12
`define BW_COV_EXPONENT      20:16
`define BW_COV_LOG2N         27:24
`define BW_COV_FIRST_PERIOD  63:32
`define BW_COV_LAST_PERIOD   95:64
`define BW_COV_MASK          111:96
`define BW_COV_FIRST_TS      191:128
`define BW_COV_LAST_TS       255:192

// Record sizes in beats
`define BW_BODY_BEATS        128
`define BW_PATH_BYTES        32
`define BW_BLOCK_BYTES       4128

// DMA channels
`define BW_DMA_CHANNELS      5
`define BW_DMA_CH_PATH       2'd0
`define BW_DMA_CH_DRAIN      2'd1
`define BW_DMA_CH_SNAP       2'd2
`define BW_DMA_CH_COH        2'd3
`define BW_DMA_CH_COV        3'd4

// AXI responses
`define BW_RESP_OKAY         2'b00
`define BW_RESP_SLVERR       2'b10
`define BW_RESP_DECERR       2'b11

`endif
