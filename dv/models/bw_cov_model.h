// Covariance estimation and nulling in the transaction model

#ifndef BW_COV_MODEL_H
#define BW_COV_MODEL_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "bw_dsp.h"
#include "bw_world.h"

namespace bw {

using Beat = std::array<uint32_t, 8>;
struct Period;
struct IrqEvent;

namespace cov {

constexpr uint32_t kCtrl = 0x1c0, kQuiet = 0x1c4, kSet = 0x1c8, kStatus = 0x1cc, kStarted = 0x1d0;
constexpr uint32_t kBlocks = 0x1d4, kAborted = 0x1d8, kWritten = 0x1dc, kTrained = 0x1e0, kQuietPeriods = 0x1e4;
constexpr uint32_t kSetsApplied = 0x1e8, kSetsDiscarded = 0x1ec, kFallback = 0x1f0, kSaturated = 0x1f4;
constexpr uint32_t kAdapted = 0x1f8, kSets = 0x1fc;
constexpr uint32_t kRoundsDropped = 0x2c0, kClamped = 0x2c4, kNonpositive = 0x2c8;
constexpr int kPairs = 136;
constexpr int kSubbands = 8;
constexpr int kRecordBeats = 35;
constexpr int kIrqSetApplied = 11;
constexpr int kIrqFallback = 12;

// Fields of COV_CTRL
inline bool estimate(uint32_t control) { return control & 1; }
inline bool nulling(uint32_t control) { return (control >> 1) & 1; }
inline bool hold(uint32_t control) { return (control >> 2) & 1; }
inline int mode(uint32_t control) { return int((control >> 3) & 1); }
inline int block_log2(uint32_t control) { return int((control >> 4) & 7); }
inline int loading(uint32_t control) { return int((control >> 8) & 15); }

// Pair number of elements i <= j in record order
inline int pair(int i, int j) { return 16 * i - i * (i - 1) / 2 + (j - i); }

}  // namespace cov

// Bank contents as the host wrote them, clock by clock
class CodebookHistory {
 public:
  void build(const World &world, long start_cycle);
  const std::vector<uint32_t> &bank_at(int bank, long clock);

 private:
  struct Write {
    long clock;
    int bank;
    uint32_t index;
    uint32_t data;
  };
  std::vector<Write> writes_;
  std::vector<uint32_t> cache_[2];
  size_t applied_[2] = {0, 0};
  long cache_clock_[2] = {-1, -1};
};

// One set of adapted weights and the round that it came from
struct WeightSet {
  enum State { kSolving, kWaiting, kApplied, kReleased, kDiscarded, kAbandoned, kDropped };
  State state = kSolving;
  uint32_t number = 0;
  int bank = 0;
  uint32_t mask = 0;
  int load = 0;
  long handover = 0;
  long complete = 0;
  long applied_at = -1;         // opening that applied it
  long ended_at = -1;           // clock of its release, discard or abandonment
  uint32_t last_training = 0;   // number of the round's last training period
  uint32_t first_used = 0;      // first period that used it
  std::vector<uint32_t> words;
  int fallbacks = 0;
  int saturated = 0;
  int clamped = 0;
  int nonpositive = 0;
  std::array<std::array<int32_t, 2 * cov::kPairs>, cov::kSubbands> estimates{};
  std::array<int, cov::kSubbands> exponents{};
  std::array<int, cov::kSubbands> records{};  // the blocks' covariance records, by index
};

class CovarianceModel {
 public:
  void begin(const World &world, long start_cycle);

  // Applied settings from a commit on, in clock order
  void note_applied(long clock, uint32_t control, uint32_t beam_bank);

  // Every opened period in order: first the decision, then the training with its bins after excision
  // (empty for a period that was cut), before the beams are formed
  void decide(Period &period);
  void train(const Period &period, bool clean, long end_clock);

  // Weights of a period, the applied set's or the codebook's at its opening
  const std::vector<uint32_t> &weights(const Period &period);

  // Close the run: events up to the end, counters, registers and interrupt events
  void finish(std::map<uint32_t, uint32_t> &registers, std::vector<IrqEvent> &irq_events,
              const std::vector<Period> &periods);

  bool active() const { return active_; }
  const std::vector<std::vector<Beat>> &records() const { return records_; }
  const std::vector<long> &record_clocks() const { return record_clocks_; }
  const std::vector<WeightSet> &sets() const { return sets_; }
  uint32_t rounds() const { return rounds_; }
  uint32_t handovers() const { return handovers_; }
  uint32_t rounds_dropped() const { return rounds_dropped_; }
  int solver_mismatches() const { return solver_mismatches_; }
  std::string notes;

 private:
  struct Block {
    int state = 0;  // 0 empty, 1 open, 2 complete
    int periods = 0;
    int log2_periods = 0;
    uint32_t first_number = 0, last_number = 0;
    uint64_t first_stamp = 0, last_stamp = 0;
    uint32_t mask = 0;
    int mode = 0;
    int log2n = 10;
    std::array<int64_t, 2 * cov::kPairs> sums{};
    std::array<int32_t, 2 * cov::kPairs> values{};
    int exponent = 0;
    int record = -1;
  };
  struct Applied {
    long clock;
    uint32_t control;
    uint32_t bank;
  };

  void abort_blocks();
  void complete_block(int subband, long clock);
  void advance(long clock);
  void discard(long clock, const char *why, bool applied_only = false);
  void complete_set(size_t index, long clock);
  uint32_t control_at(long clock) const;
  uint32_t bank_at(long clock) const;
  void solve(WeightSet &set);
  long solve_end(long handover);

  const World *world_ = nullptr;
  bool active_ = false;
  CodebookHistory codebook_;
  std::vector<Applied> applied_;
  std::array<Block, cov::kSubbands> blocks_;
  uint32_t training_count_ = 0;
  uint32_t previous_control_ = 0;   // COV_CTRL of the period opened before
  uint32_t previous_mask_ = 0;
  uint32_t previous_set_ = 0;
  uint32_t posted_mask_ = 0;        // mask of the last posted period
  uint32_t posted_mask_before_ = 0; // mask of the last period whose post is scheduled
  // Events by clock, and within a clock in the order of their kind
  enum EventKind { kCompletion, kCommitCheck, kPostCheck, kPost, kHandover };
  struct Event {
    uint32_t value = 0;
    uint32_t before = 0;
    size_t set = 0;
  };
  std::multimap<std::pair<long, int>, Event> events_;
  std::vector<WeightSet> sets_;     // every handed-over round, as a set or a dropped round
  int solving_ = -1, waiting_ = -1, applied_set_ = -1;
  uint32_t next_number_ = 1;
  std::vector<std::vector<Beat>> records_;
  std::vector<long> record_clocks_;
  std::vector<std::pair<long, long>> fallback_windows_;
  std::vector<long> applied_clocks_;
  uint32_t started_ = 0, completed_ = 0, aborted_ = 0, trained_ = 0, sets_applied_ = 0, sets_discarded_ = 0;
  uint32_t fallback_ = 0, saturated_ = 0, adapted_ = 0, sets_completed_ = 0;
  uint32_t clamped_ = 0, nonpositive_ = 0, rounds_ = 0, handovers_ = 0, rounds_dropped_ = 0;
  int solver_mismatches_ = 0;
  long last_solve_end_ = -(1l << 40);  // clock of the last set_done, or of a pulse that took its place
};

}  // namespace bw

#endif
