// Transaction model of the block

#ifndef BW_MODEL_H
#define BW_MODEL_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "bw_cov_model.h"
#include "bw_dsp.h"
#include "bw_world.h"

namespace bw {

using Beat = std::array<uint32_t, 8>;

// Reset value of FFT_SCALE, which halves every stage but the last five at N = 2^LOG2N_MAX
inline uint32_t fft_scale_reset(int log2n_max) { return (1u << (log2n_max - 5)) - 1; }

// Applied settings that a period copies into its table entry
struct PeriodConfig {
  uint32_t tolerance = 4;
  uint32_t fft_scale = 0;
  uint32_t dc_shift = 8;
  uint32_t sat_limit = 0xffff;
  uint32_t drop_limit = 0xffff;
  uint32_t var_floor = 0;
  uint32_t tone_ctrl = 0;
  uint32_t tone_release = 0;
  uint32_t excise_enable = 0;
  uint32_t excise_ratio = 0;
  uint32_t beam_bank = 0;
  uint32_t beam_shift = 0;
  uint32_t sched_len = 1;
  uint32_t sched[4][2] = {{0, 0}, {0, 0}, {0, 0}, {0, 0}};
  ZcSetting zc;
  uint32_t win_start = 0;
  uint32_t det_ctrl = 0;
  uint32_t det_thresh = 0;
  uint32_t snap_sel = 0;
  uint32_t epoch_len = 0;
  uint32_t coh_ctrl = 0;
  uint32_t coh_seed = 0;
  uint32_t coh_loop = 2 | (3 << 8);
  uint32_t coh_lock = 546 | (8 << 16);
  uint32_t cov_ctrl = 0;
  uint32_t cov_quiet = 0;
  uint32_t coh_gate = 0;
  uint32_t coh_loop_locked = 2 | (3 << 8);
};

enum PeriodClass { kValid, kInvalid, kPaused, kUncounted };

struct LaneStats {
  int64_t sum_i = 0, sum_q = 0;
  uint64_t power = 0;
  uint32_t sat = 0, drop = 0;
};

struct Period {
  uint32_t number = 0;
  int tag = 0;                // period table entry
  long open = 0;              // clock of sample 0
  int log2n = 10;
  int samples = 0;
  bool triggered = false;
  uint64_t timestamp = 0;
  bool slip_mark = false;
  bool break_flag = false;    // opened with a lock, a slip or a commit of a break setting
  bool relock = false;        // opened with a lock or a slip
  bool cut = false;
  bool cancelled = false;
  bool fft_exact = true;
  PeriodConfig cfg;
  uint32_t step = 0;
  uint8_t sweep[16] = {0};    // resolved entry of every slot
  uint32_t mask = 0;
  uint8_t set = 0;            // number of the set of adapted weights in use, 0 for the codebook
  int set_index = -1;
  uint32_t dropout = 0, saturation = 0, overflow = 0;
  bool beam_saturation = false, zc_saturation = false;
  bool ifft_saturation = false;
  bool paused = false;
  bool paused_uncertain = false;
  PeriodClass klass = kUncounted;
  std::vector<std::vector<Sample>> lanes;  // conditioned samples, then bins
  std::vector<std::vector<Sample>> conditioned;  // copy of the conditioned samples, kept on request
  std::vector<std::vector<Sample>> window; // per slot, 1,024 bins
  std::vector<LaneStats> stats;
  bool complete() const { return !cut && !cancelled && samples == (1 << log2n); }
  long first_window_bin = 0;  // clock at bw_pdap
  bool invalid() const;
};

// An event that sets an IRQ_STATUS bit. Its first effect falls at the end of a clock from lo to
// first_hi and its last effect in a clock from last_lo to hi, which is one clock for a single event
// and two for a run of events. An event that is not certain may not happen at all.
struct IrqEvent {
  int bit = 0;
  long lo = 0, first_hi = 0, last_lo = 0, hi = 0;
  bool certain = true;
};

// An epoch drain as the model places it, for the clock of its completion
struct DrainSpan {
  long decided = 0;
  long earliest = 0;   // completion with no wait on the record writer
  long unstalled = 0;  // latest completion with no wait on the record writer
  int directions = 0;
};

struct Expected {
  std::vector<Beat> path;              // one beat a record
  std::vector<long> path_period_end;   // clock of the period's last sample
  std::vector<std::vector<Beat>> drain;
  std::vector<std::vector<Beat>> snap;
  std::vector<int> snap_period_index;
  std::vector<std::vector<Beat>> coherent;
  std::vector<Beat> coherent_mask;     // header bits that the model can't decide
  std::map<uint32_t, uint32_t> registers;
  std::map<uint32_t, uint32_t> register_mask;  // bits that the model predicts
};

// Lane conditioning state carried from period to period, including the tone canceller
struct IngressState {
  std::vector<int64_t> dc_i, dc_q;
  std::vector<int64_t> amp_i, amp_q;     // stored amplitudes in use
  int state = 0;                         // 0 off, 1 acquiring, 2 locked
  uint32_t frequency = 0;
  uint32_t phase_ref = 0;
  long phase_clock = 0;
  uint32_t release_count = 0;
  bool have_hint = false;
  uint32_t hint_bin = 0;
  long hint_clock = 0;
  bool hint_overflow = false;
  bool start_coarse = false;             // the pending start takes the coarse frequency
  int start_tag = 0;
  bool start_pending = false;
  uint32_t start_frequency = 0;
  long start_hint_clock = 0;
  long pending_change_clock = -1;        // frequency loop result of the last period
  uint32_t pending_frequency = 0;
  int pending_state = 0;
  bool pending_clear = false;
  uint32_t previous_ref = 0;
  long previous_clock = 0;
  uint32_t previous_frequency = 0;

  // A clock before the last change still runs on the frequency it had then
  uint32_t phase(long clock) const {
    if (clock < phase_clock) return previous_ref + uint32_t(clock - previous_clock) * previous_frequency;
    return phase_ref + uint32_t(clock - phase_clock) * frequency;
  }
  void set_frequency(long clock, uint32_t value) {
    previous_ref = phase_ref;
    previous_clock = phase_clock;
    previous_frequency = frequency;
    phase_ref = phase(clock);
    phase_clock = clock;
    frequency = value;
  }
};

class Model {
 public:
  explicit Model(const World &world) : world_(world) {}
  void run();
  const Expected &expected() const { return expected_; }
  const std::vector<Period> &periods() const { return periods_; }
  const std::vector<uint32_t> &codebook(int bank) const { return codebook_[bank]; }
  int triggers() const { return triggers_; }
  void set_observed_paused(const std::map<uint32_t, bool> &observed) { observed_paused_ = observed; }

  // Drain records in ring 1, the latest last period of each epoch number
  void set_observed_drains(const std::map<uint32_t, uint32_t> &observed) { observed_drains_ = observed; }

  // Coherent records in ring 3 by direction and first period, with the clock of the data of their last burst
  void set_observed_coherent(const std::map<std::pair<int, uint32_t>, long> &observed, bool stopped,
                             bool all_written) {
    observed_coherent_ = observed;
    coherent_stopped_ = stopped;
    coherent_all_written_ = all_written;
  }
  std::string notes;
  int undecided = 0;  // table decisions that fall within a release spread
  std::vector<long> commit_clocks;  // clocks in which a commit applied
  std::vector<IrqEvent> irq_events;
  std::vector<DrainSpan> drain_spans;
  CovarianceModel covariance;

  // Canceller starts as they take effect, for the notes and the self-test
  struct ToneStart {
    long clock = 0;          // input clock S of the sop
    long hint_clock = 0;
    int tag = 0;             // tag of the hint that set the start frequency
    uint32_t frequency = 0;
    bool coarse = false;
  };
  std::vector<ToneStart> tone_starts;

  // Per-tag value of the canceller from a clock on
  struct TagValue {
    long clock;
    int tag;
    uint32_t value;
    bool known;
  };

  // Keep a copy of every period's conditioned samples
  bool keep_conditioned = false;

  // Coarse frequency and overflow bit of a period tag as they stand in an input clock
  uint32_t coarse_at(int tag, long clock, bool *stored = nullptr) const;
  bool overflow_at(int tag, long clock, bool *known = nullptr) const;

  // Coherent averaging results beyond the registers
  struct CoherentCounts {
    uint32_t observations = 0, blocks = 0, observed = 0, skipped = 0, aborted = 0, records = 0, open = 0;
    int guesses = 0;       // skip decisions that neither the ring nor the clocks decide
    bool lock_doubt = false;
    bool lock_doubt_at_start = false;  // the lock state at the latest window start is open
  } coherent_counts;

 private:
  void frame_periods();
  void release_span(const Period &period, long &earliest, long &latest) const;
  int window_bins_seen(size_t index) const;
  bool tone_enabled_at(long clock) const;
  static constexpr int kTableEntries = 8;
  void condition(Period &period);
  void tone_hint(long clock, uint32_t bin, int log2n, bool enabled, int tag);
  struct Hint {
    long clock;
    uint32_t bin;
    int log2n;
    bool enabled;
    int tag;
  };
  std::vector<Hint> hints_;

  std::vector<TagValue> coarse_posts_;
  std::vector<TagValue> overflow_posts_;
  bool frame_exact(size_t index) const;
  void transform(Period &period);
  void excise(Period &period, bool complete);
  void beams(Period &period);
  void detect_and_accumulate();
  void coherent();
  void finish_registers();
  void irq_at(int bit, long clock, long early = 0, bool certain = true);
  void irq_exact(int bit, long clock);
  void irq_run(int bit, long first, long last, bool certain);

  const World &world_;
  long start_cycle_ = 0;
  std::vector<Period> periods_;
  Expected expected_;
  std::vector<uint32_t> codebook_[2];
  std::map<uint32_t, bool> observed_paused_;
  std::map<uint32_t, uint32_t> observed_drains_;
  std::map<std::pair<int, uint32_t>, long> observed_coherent_;
  bool coherent_stopped_ = false;  // channel 3 stopped or restarted during the run
  bool coherent_all_written_ = false;  // channel 3 wrote every record that it took
  std::vector<std::pair<long, uint32_t>> coherent_locks_;  // applied COH_LOCK from a clock on
  int triggers_ = 0;
  uint32_t counters_[8] = {0};
  std::vector<uint32_t> prior_list_;
  uint32_t excise_stat_ = 0;
  uint32_t lane_mask_final_ = 0;
  std::vector<uint32_t> floors_;
  uint32_t path_count_ = 0;
  uint32_t epoch_count_ = 0;
  uint32_t pdap_saturations_ = 0;
  IngressState ingress_;
  uint32_t breach_history_ = 0;
  struct MaskEvent {
    long cycle;
    uint32_t set;
    uint32_t clear;
  };
  std::vector<MaskEvent> mask_events_;
  std::vector<long> unmask_cycles_;
  std::vector<uint32_t> unmask_lanes_;
  std::vector<long> epoch_commands_;
  std::vector<std::pair<long, uint32_t>> epoch_lengths_;  // applied EPOCH_LEN from a clock on
  std::vector<std::pair<long, uint32_t>> tone_controls_;  // applied TONE_CTRL from a clock on
  std::vector<std::pair<long, uint32_t>> dc_shifts_;      // DC_SHIFT applied while disabled
  long last_sample_clock_ = -1;                           // last input clock of the previous period
};

// Pack record fields into a beat
void beat_set(Beat &beat, int high, int low, uint64_t value);
uint64_t beat_get(const Beat &beat, int high, int low);

}  // namespace bw

#endif
