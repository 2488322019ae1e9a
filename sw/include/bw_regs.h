/* Broadway-CS register map */

#ifndef BW_REGS_H
#define BW_REGS_H

#include <stdint.h>

/* Control and status */
#define BW_ID                    0x0000u
#define BW_PARAMS                0x0004u
#define BW_CTRL                  0x0008u
#define BW_STATUS                0x000Cu
#define BW_IRQ_STATUS            0x0010u
#define BW_IRQ_ENABLE            0x0014u
#define BW_FFT_SIZE              0x0018u
#define BW_TOLERANCE             0x001Cu
#define BW_FFT_SCALE             0x0020u

/* Ingress */
#define BW_DC_SHIFT              0x0040u
#define BW_SAT_LIMIT             0x0044u
#define BW_DROP_LIMIT            0x0048u
#define BW_VAR_FLOOR             0x004Cu
#define BW_TONE_CTRL             0x0050u
#define BW_TONE_RELEASE          0x0054u
#define BW_TONE_STATUS           0x0058u
#define BW_TONE_FREQ             0x005Cu
#define BW_LANE_MASK             0x0060u
#define BW_LANE_UNMASK           0x0064u

/* Excision and beamforming */
#define BW_EXCISE_CTRL           0x0080u
#define BW_EXCISE_RATIO          0x0084u
#define BW_EXCISE_STAT           0x0088u
#define BW_BEAM_BANK             0x00C0u
#define BW_BEAM_SHIFT            0x00C4u
#define BW_HOST_BANK             0x00C8u
#define BW_SCHED_LEN             0x00CCu
#define BW_SCHED_STEP_LO(step)   (0x00D0u + 8u * (uint32_t)(step))
#define BW_SCHED_STEP_HI(step)   (0x00D4u + 8u * (uint32_t)(step))

/* Zadoff-Chu reference */
#define BW_ZC_ROOT               0x0100u
#define BW_ZC_PRIME              0x0104u
#define BW_ZC_K0                 0x0108u
#define BW_ZC_LEN                0x010Cu
#define BW_ZC_SHIFT              0x0110u
#define BW_ZC_AMP                0x0114u
#define BW_ZC_RECIP              0x0118u

/* Window, detection, snapshots and epochs */
#define BW_WIN_START             0x0140u
#define BW_DET_CTRL              0x0144u
#define BW_DET_THRESH            0x0148u
#define BW_SNAP_SEL              0x014Cu
#define BW_EPOCH_LEN             0x0150u
#define BW_PATH_COUNT            0x0154u
#define BW_EPOCH_COUNT           0x0158u
#define BW_PDAP_SAT_COUNT        0x015Cu

/* Coherent averaging */
#define BW_COH_CTRL              0x0180u
#define BW_COH_SEED              0x0184u
#define BW_COH_LOOP              0x0188u
#define BW_COH_LOCK              0x018Cu
#define BW_COH_FREQ              0x0190u
#define BW_COH_PHASE             0x0194u
#define BW_COH_ERROR             0x0198u
#define BW_COH_STATUS            0x019Cu
#define BW_COH_BLOCKS            0x01A0u
#define BW_COH_OBSERVED          0x01A4u
#define BW_COH_SKIPPED           0x01A8u
#define BW_COH_ABORTED           0x01ACu
#define BW_COH_WRITTEN           0x01B0u
#define BW_COH_GATE              0x01B4u
#define BW_COH_LOOP_LOCKED       0x01B8u

/* Covariance estimation and nulling */
#define BW_COV_CTRL              0x01C0u
#define BW_COV_QUIET             0x01C4u
#define BW_COV_SET               0x01C8u
#define BW_COV_STATUS            0x01CCu
#define BW_COV_STARTED           0x01D0u
#define BW_COV_BLOCKS            0x01D4u
#define BW_COV_ABORTED           0x01D8u
#define BW_COV_WRITTEN           0x01DCu
#define BW_COV_TRAINED           0x01E0u
#define BW_COV_QUIET_PERIODS     0x01E4u
#define BW_COV_SETS_APPLIED      0x01E8u
#define BW_COV_SETS_DISCARDED    0x01ECu
#define BW_COV_FALLBACK          0x01F0u
#define BW_COV_SATURATED         0x01F4u
#define BW_COV_ADAPTED           0x01F8u
#define BW_COV_SETS              0x01FCu
#define BW_COV_ROUNDS_DROPPED    0x02C0u
#define BW_COV_CLAMPED           0x02C4u
#define BW_COV_NONPOSITIVE       0x02C8u

/* Record rings, channel 0 path, 1 drain, 2 snapshot, 3 coherent, 4 covariance.
   Channels 3 and 4 sit one row higher because DMA_ERROR takes 0x0260. */
#define BW_CH_PATH               0u
#define BW_CH_DRAIN              1u
#define BW_CH_SNAP               2u
#define BW_CH_COH                3u
#define BW_CH_COV                4u
#define BW_RING(ch)              ((uint32_t)(ch) >= BW_CH_COH ? 0x0220u + 0x20u * (uint32_t)(ch) : \
                                  0x0200u + 0x20u * (uint32_t)(ch))
#define BW_RING_BASE_LO(ch)      (BW_RING(ch) + 0x00u)
#define BW_RING_BASE_HI(ch)      (BW_RING(ch) + 0x04u)
#define BW_RING_SIZE(ch)         (BW_RING(ch) + 0x08u)
#define BW_RING_READ(ch)         (BW_RING(ch) + 0x0Cu)
#define BW_RING_WRITE(ch)        (BW_RING(ch) + 0x10u)
#define BW_RING_ADMIT(ch)        (BW_RING(ch) + 0x14u)
#define BW_RING_DROPS(ch)        (BW_RING(ch) + 0x18u)
#define BW_DMA_ERROR             0x0260u
#define BW_DMA_ERROR_ADDR_LO     0x0264u
#define BW_DMA_ERROR_ADDR_HI     0x0268u

/* Period counters */
#define BW_TRIGGERS              0x0300u
#define BW_VALID                 0x0304u
#define BW_INVALID               0x0308u
#define BW_PAUSED                0x030Cu
#define BW_SLIPS                 0x0310u
#define BW_CANCELLED             0x0314u
#define BW_TABLE_FULL            0x0318u
#define BW_LAST_PERIOD           0x031Cu

/* Lane statistics and slot floors */
#define BW_LANE_POWER(lane)      (0x0400u + 0x10u * (uint32_t)(lane))
#define BW_LANE_VARIANCE(lane)   (0x0404u + 0x10u * (uint32_t)(lane))
#define BW_LANE_COUNTS(lane)     (0x0408u + 0x10u * (uint32_t)(lane))
#define BW_SLOT_FLOOR(slot)      (0x0500u + 4u * (uint32_t)(slot))

/* Codebook window, one weight {Q, I} per word */
#define BW_CODEBOOK              0x8000u
#define BW_CODEBOOK_WEIGHT(direction, element, subband) \
  (BW_CODEBOOK + 4u * ((((uint32_t)(direction) & 0x3Fu) << 7) | \
                       (((uint32_t)(element) & 0xFu) << 3) | ((uint32_t)(subband) & 0x7u)))

/* Field helpers */
#define BW_FIELD(value, shift, width) \
  (((uint32_t)(value) >> (shift)) & ((width) >= 32 ? 0xFFFFFFFFu : ((1u << (width)) - 1u)))

/* ID and PARAMS */
#define BW_ID_VALUE              0x42570001u
#define BW_PARAMS_LANES(v)       BW_FIELD(v, 0, 8)
#define BW_PARAMS_SLOTS(v)       BW_FIELD(v, 8, 8)
#define BW_PARAMS_LOG2N_MAX(v)   BW_FIELD(v, 16, 4)
#define BW_PARAMS_DEPTH(v)       BW_FIELD(v, 20, 4)

/* CTRL */
#define BW_CTRL_ENABLE           (1u << 0)
#define BW_CTRL_COMMIT           (1u << 1)
#define BW_CTRL_EPOCH_END        (1u << 2)
#define BW_CTRL_RING_RESTART(ch) (1u << (4 + (ch)))  /* channels 0 to 4 */

/* STATUS */
#define BW_STATUS_LOCKED         (1u << 0)
#define BW_STATUS_TABLE_EMPTY    (1u << 1)
#define BW_STATUS_COMMIT_PENDING (1u << 2)
#define BW_STATUS_RECIP_BUSY     (1u << 3)
#define BW_STATUS_DRAINING       (1u << 4)
#define BW_STATUS_BANK_BUSY(bank) (1u << (5 + (bank)))
#define BW_STATUS_RING_STOPPED(ch) ((uint32_t)(ch) == BW_CH_COV ? (1u << 14) : (1u << (8 + (ch))))
#define BW_STATUS_TONE_STATE(v)  BW_FIELD(v, 12, 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define BW_IRQ_SLIP              (1u << 0)
#define BW_IRQ_CANCEL            (1u << 1)
#define BW_IRQ_TABLE_FULL        (1u << 2)
#define BW_IRQ_LANE_MASKED       (1u << 3)
#define BW_IRQ_IFFT_SATURATION   (1u << 4)
#define BW_IRQ_EPOCH_DRAINED     (1u << 5)
#define BW_IRQ_DMA_ERROR         (1u << 6)
#define BW_IRQ_COMMIT_APPLIED    (1u << 7)
#define BW_IRQ_WINDOW_REFUSED    (1u << 8)
#define BW_IRQ_EXCISE_OVER       (1u << 9)
#define BW_IRQ_COH_UNLOCK        (1u << 10)
#define BW_IRQ_SET_APPLIED       (1u << 11)
#define BW_IRQ_FALLBACK          (1u << 12)
#define BW_IRQ_ALL               0x1FFFu

/* FFT_SIZE values */
#define BW_LOG2N_1K              10u
#define BW_LOG2N_2K              11u
#define BW_LOG2N_4K              12u

/* FFT_SCALE schedule that halves all stages but the last five, also the reset value at LOG2N_MAX */
#define BW_FFT_SCALE_FOR(log2n)  ((1u << ((uint32_t)(log2n) - 5u)) - 1u)

/* TONE_CTRL and TONE_STATUS */
#define BW_TONE_CTRL_ENABLE      (1u << 0)
#define BW_TONE_CTRL_GAIN(g)     (((uint32_t)(g) & 0xFu) << 4)
#define BW_TONE_CTRL_RELEASE(n)  (((uint32_t)(n) & 0xFu) << 8)
#define BW_TONE_OFF              0u
#define BW_TONE_ACQUIRING        1u
#define BW_TONE_LOCKED           2u

/* EXCISE_CTRL and EXCISE_STAT */
#define BW_EXCISE_CTRL_ENABLE    (1u << 0)
#define BW_EXCISE_STAT_ZEROED(v) BW_FIELD(v, 0, 5)
#define BW_EXCISE_STAT_OVER(v)   BW_FIELD(v, 16, 12)

/* Sweep entry of slot s in SCHED_STEP_LO (s < 8) or SCHED_STEP_HI (s - 8) */
#define BW_SWEEP_ENABLE          0x4u
#define BW_SWEEP_ENTRY(slot, dir_hi) \
  ((BW_SWEEP_ENABLE | ((uint32_t)(dir_hi) & 0x3u)) << (4u * ((uint32_t)(slot) & 0x7u)))

/* DET_CTRL */
#define BW_DET_CTRL_ENABLE       (1u << 0)
#define BW_DET_CTRL_TAIL(t)      (((uint32_t)(t) & 0x3u) << 4)

/* SNAP_SEL entry k: {enable, slot} */
#define BW_SNAP_ENTRY(k, slot)   ((0x10u | ((uint32_t)(slot) & 0xFu)) << (5u * (uint32_t)(k)))

/* COH_CTRL, COH_LOOP, COH_LOCK, COH_STATUS, COH_GATE and COH_LOOP_LOCKED */
#define BW_COH_CTRL_ENABLE       (1u << 0)
#define BW_COH_CTRL_K_LOG2(k)    (((uint32_t)(k) & 0xFu) << 4)
#define BW_COH_CTRL_MODE(m)      (((uint32_t)(m) & 0x3u) << 8)
#define BW_COH_MODE_OFF          0u
#define BW_COH_MODE_FIXED        1u
#define BW_COH_MODE_TRACK        2u
#define BW_COH_LOOP_KP(shift)    ((uint32_t)(shift) & 0x1Fu)
#define BW_COH_LOOP_KI(shift)    (((uint32_t)(shift) & 0x1Fu) << 8)
#define BW_COH_LOCK_THRESHOLD(t) ((uint32_t)(t) & 0xFFFFu)
#define BW_COH_LOCK_COUNT(c)     (((uint32_t)(c) & 0xFFu) << 16)
#define BW_COH_STATUS_LOCKED     (1u << 0)
#define BW_COH_GATE_THRESHOLD(t) ((uint32_t)(t) & 0xFFFFu)
#define BW_COH_GATE_REF_ENABLE   (1u << 16)
#define BW_COH_GATE_REF_SHIFT(l) (((uint32_t)(l) & 0x7u) << 17)
#define BW_COH_LOOP_LOCKED_KP(shift) ((uint32_t)(shift) & 0x1Fu)
#define BW_COH_LOOP_LOCKED_KI(shift) (((uint32_t)(shift) & 0x1Fu) << 8)
#define BW_COH_LOOP_LOCKED_ENABLE (1u << 16)

/* HOST_BANK */
#define BW_HOST_BANK_BANK(b)     ((uint32_t)(b) & 0x1u)
#define BW_HOST_BANK_ADAPTED     (1u << 1)

/* COV_CTRL, COV_QUIET, COV_SET and COV_STATUS */
#define BW_COV_CTRL_ESTIMATE     (1u << 0)
#define BW_COV_CTRL_NULL         (1u << 1)
#define BW_COV_CTRL_HOLD         (1u << 2)
#define BW_COV_CTRL_MODE_QUIET   (1u << 3)
#define BW_COV_CTRL_M(m)         (((uint32_t)(m) & 0x7u) << 4)
#define BW_COV_CTRL_LOAD(l)      (((uint32_t)(l) & 0xFu) << 8)
#define BW_COV_QUIET_QUIET       (1u << 0)
#define BW_COV_SET_NUMBER(v)     BW_FIELD(v, 0, 8)
#define BW_COV_STATUS_SOLVING    (1u << 0)
#define BW_COV_STATUS_WAITING    (1u << 1)
#define BW_COV_STATUS_OPEN(v)    BW_FIELD(v, 4, 4)
#define BW_COV_STATUS_COMPLETE(v) BW_FIELD(v, 8, 4)

/* Record header, first 32-bit word */
#define BW_REC_TYPE(v)           BW_FIELD(v, 0, 4)
#define BW_REC_SLOT(v)           BW_FIELD(v, 4, 4)
#define BW_REC_DIRECTION(v)      BW_FIELD(v, 8, 6)
#define BW_REC_TYPE_PATH         1u
#define BW_REC_TYPE_DRAIN        2u
#define BW_REC_TYPE_SNAP         3u
#define BW_REC_TYPE_COH          4u
#define BW_REC_TYPE_COV          5u
#define BW_PATH_HDR_SET(v)       BW_FIELD(v, 24, 8)
#define BW_SNAP_HDR_SET(v)       BW_FIELD(v, 24, 8)
#define BW_COV_HDR_SUBBAND(v)    BW_FIELD(v, 4, 3)
#define BW_COV_HDR_M(v)          BW_FIELD(v, 8, 3)
#define BW_COV_HDR_MODE(v)       BW_FIELD(v, 12, 1)
#define BW_COV_HDR_EXPONENT(v)   BW_FIELD(v, 16, 5)
#define BW_COV_HDR_LOG2N(v)      BW_FIELD(v, 24, 4)
#define BW_COV_RECORD_BYTES      1120u
#define BW_COV_PAIRS             136u
/* Pair number of elements i <= j in a covariance record body */
#define BW_COV_PAIR(i, j)        (16u * (uint32_t)(i) - (uint32_t)(i) * ((uint32_t)(i) - 1u) / 2u + \
                                  ((uint32_t)(j) - (uint32_t)(i)))
#define BW_SNAP_HDR_PAUSED       (1u << 17)
#define BW_SNAP_HDR_SHORT        (1u << 18)
#define BW_COH_HDR_MODE(v)       BW_FIELD(v, 14, 2)
#define BW_COH_HDR_K(v)          BW_FIELD(v, 16, 4)
#define BW_COH_HDR_LOCKED        (1u << 20)
#define BW_COH_HDR_SATURATED(v)  BW_FIELD(v, 21, 11)

/* DMA_ERROR */
#define BW_DMA_ERROR_CHANNEL(v)  BW_FIELD(v, 0, 3)
#define BW_DMA_ERROR_RESP(v)     BW_FIELD(v, 4, 2)

/* LANE_COUNTS */
#define BW_LANE_SAT(v)           BW_FIELD(v, 0, 16)
#define BW_LANE_DROP(v)          BW_FIELD(v, 16, 16)

#endif /* BW_REGS_H */
