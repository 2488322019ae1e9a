// Covariance estimation and nulling in the transaction model

#include "bw_cov_model.h"

#include <algorithm>

#include "bw_latency.h"
#include "bw_model.h"
#include "bw_solver.h"

namespace bw {

namespace {

constexpr uint32_t kHostBank = 0x0c8, kCodebook = 0x8000;

int bit_length(uint64_t value) {
  int bits = 0;
  for (; value; value >>= 1) ++bits;
  return bits;
}

}  // namespace

// Replay the accepted codebook writes with the bank that HOST_BANK selected, as the model's registers do
void CodebookHistory::build(const World &world, long start_cycle) {
  writes_.clear();
  int host_bank = 1;
  for (const auto &access : world.accesses) {
    if (!access.write || access.response != 0 || access.cycle > start_cycle) continue;
    if (access.address == kHostBank) host_bank = int(access.data & 1);
    if (access.address >= kCodebook) writes_.push_back({-1, host_bank, (access.address - kCodebook) >> 2, access.data});
  }
  host_bank = 1;
  for (const auto &access : world.accesses) {
    const long clock = world.write_clock(access);
    if (!access.write || access.response != 0 || clock < start_cycle) continue;
    if (access.address == kHostBank) host_bank = int(access.data & 1);
    if (access.address >= kCodebook) writes_.push_back({clock, host_bank, (access.address - kCodebook) >> 2, access.data});
  }
  std::stable_sort(writes_.begin(), writes_.end(), [](const Write &a, const Write &b) { return a.clock < b.clock; });
  for (int bank = 0; bank < 2; ++bank) {
    cache_[bank].assign(64 * 16 * 8, 0);
    applied_[bank] = 0;
    cache_clock_[bank] = -1;
  }
}

// Contents of a bank at the end of a clock. Calls come in rising clock order except after a restart.
const std::vector<uint32_t> &CodebookHistory::bank_at(int bank, long clock) {
  if (clock < cache_clock_[bank]) {
    cache_[bank].assign(64 * 16 * 8, 0);
    applied_[bank] = 0;
  }
  for (; applied_[bank] < writes_.size() && writes_[applied_[bank]].clock <= clock; ++applied_[bank]) {
    const Write &write = writes_[applied_[bank]];
    if (write.bank == bank) cache_[bank][write.index] = write.data;
  }
  cache_clock_[bank] = clock;
  return cache_[bank];
}

void CovarianceModel::begin(const World &world, long start_cycle) {
  *this = CovarianceModel();
  world_ = &world;
  for (const auto &access : world.accesses)
    if (access.write && (access.address == cov::kCtrl || access.address == cov::kQuiet) && access.data != 0)
      active_ = true;
  codebook_.build(world, start_cycle);
  applied_.clear();
  applied_.push_back({start_cycle - 1, 0, 0});
}

void CovarianceModel::note_applied(long clock, uint32_t control, uint32_t beam_bank) {
  const Applied &last = applied_.back();

  // A bank swap or a nulling enable that clears discards the sets in the clock after the commit applies
  if (last.bank != beam_bank || (cov::nulling(last.control) && !cov::nulling(control)))
    events_.insert({{clock + 1, kCommitCheck}, {control, last.control, 0}});
  applied_.push_back({clock, control, beam_bank});
}

uint32_t CovarianceModel::control_at(long clock) const {
  uint32_t value = 0;
  for (const auto &change : applied_)
    if (change.clock <= clock) value = change.control;
  return value;
}

uint32_t CovarianceModel::bank_at(long clock) const {
  uint32_t value = 0;
  for (const auto &change : applied_)
    if (change.clock <= clock) value = change.bank;
  return value;
}

// Discard the applied set, a waiting set and the set being solved, or the applied set alone
void CovarianceModel::discard(long clock, const char *why, bool applied_only) {
  if (applied_set_ >= 0) {
    sets_[applied_set_].state = WeightSet::kReleased;
    sets_[applied_set_].ended_at = clock;
    notes += "cov: set " + std::to_string(sets_[applied_set_].number) + " released in clock " + std::to_string(clock) +
             " by " + why + "\n";
    applied_set_ = -1;
  }
  if (applied_only) return;
  if (waiting_ >= 0) {
    sets_[waiting_].state = WeightSet::kDiscarded;
    sets_[waiting_].ended_at = clock;
    ++sets_discarded_;
    waiting_ = -1;
  }
  if (solving_ >= 0) {
    // A pulse in the clock in which the set would complete holds round_ready low like set_done
    if (sets_[solving_].complete == clock + 1) last_solve_end_ = clock + 1;
    sets_[solving_].state = WeightSet::kAbandoned;
    sets_[solving_].ended_at = clock;
    notes += "cov: solve of the round handed over in clock " + std::to_string(sets_[solving_].handover) +
             " abandoned by " + why + "\n";
    solving_ = -1;
  }
}

void CovarianceModel::solve(WeightSet &set) {
  SolverRound round;
  for (int subband = 0; subband < cov::kSubbands; ++subband) {
    for (int entry = 0; entry < cov::kPairs; ++entry) {
      round.estimates[subband].real[entry] = set.estimates[subband][2 * entry];
      round.estimates[subband].imag[entry] = set.estimates[subband][2 * entry + 1];
    }
    round.estimates[subband].exponent = set.exponents[subband];
  }
  round.loading = set.load;
  round.lane_mask = set.mask;
  round.quiescent = codebook_.bank_at(set.bank, set.handover);
  SolverSet result;
  solver_round(round, result, world_->lanes);
  set.words = result.weights;
  set.fallbacks = result.fallbacks;
  set.saturated = result.saturated;
  set.clamped = result.clamped_subbands;
  set.nonpositive = result.nonpositive;
}

// Clock of set_done for a round handed over in a clock: 7,000 clocks later, or in the clock after the
// last set write if that is later. The last write depends on the period loads, which the model does
// not time, so a later set_done is taken from the solver's ports and checked against the rule.
long CovarianceModel::solve_end(long handover) {
  const long fixed = handover + latency::kSolve;
  const auto &events = world_->solver_events;
  bool taken = false;
  long last_write = -1;
  for (const auto &event : events) {
    if (event.first < handover) continue;
    if (event.first == handover && event.second == 0) {
      taken = true;
      continue;
    }
    // Count a handover in another clock, which no other top-level check would see
    if (!taken) {
      notes += "cov: MISMATCH no handover on the solver's port in clock " + std::to_string(handover) + "\n";
      ++solver_mismatches_;
      break;
    }
    if (event.second == 0 || event.second == 2) break;
    if (event.second == 1) last_write = event.first;
    if (event.second != 3) continue;
    const long expected = std::max(fixed, last_write + 1);
    if (event.first != expected) {
      notes += "cov: MISMATCH set_done of the round handed over in clock " + std::to_string(handover) + " in clock " +
               std::to_string(event.first) + ", the last write in clock " + std::to_string(last_write) + " gives " +
               std::to_string(expected) + "\n";
      ++solver_mismatches_;
    }
    if (expected > fixed)
      notes += "cov: the round handed over in clock " + std::to_string(handover) + " writes its last weight " +
               std::to_string(last_write - handover) + " clocks after it, so set_done comes in clock " +
               std::to_string(expected) + "\n";
    return expected;
  }
  return fixed;
}

// A set completes: it gets its number and waits, or is discarded at once
void CovarianceModel::complete_set(size_t index, long clock) {
  WeightSet &set = sets_[index];
  solving_ = -1;
  last_solve_end_ = clock;
  set.number = next_number_;
  next_number_ = next_number_ == 255 ? 1 : next_number_ + 1;
  ++sets_completed_;
  fallback_ += uint32_t(set.fallbacks);
  saturated_ += uint32_t(set.saturated);
  clamped_ += uint32_t(set.clamped);
  nonpositive_ += uint32_t(set.nonpositive);
  if (set.fallbacks) fallback_windows_.push_back({clock, clock});
  const uint32_t control = control_at(clock);
  const char *reason = nullptr;
  if (cov::hold(control)) reason = "hold";
  else if (!cov::nulling(control)) reason = "nulling disabled";
  else if (bank_at(clock) != uint32_t(set.bank)) reason = "another bank";
  else if (posted_mask_ != set.mask) reason = "another lane mask";
  notes += "cov: set " + std::to_string(set.number) + " from the round ending with period " +
           std::to_string(set.last_training) + " completes in clock " + std::to_string(clock) +
           (reason ? std::string(", discarded for ") + reason : std::string(", waits")) + ", " +
           std::to_string(set.fallbacks) + " fallbacks, " + std::to_string(set.saturated) + " saturated\n";
  if (reason) {
    set.state = WeightSet::kDiscarded;
    set.ended_at = clock;
    ++sets_discarded_;
    return;
  }
  if (waiting_ >= 0) {
    sets_[waiting_].state = WeightSet::kDiscarded;
    sets_[waiting_].ended_at = clock;
    ++sets_discarded_;
  }
  set.state = WeightSet::kWaiting;
  waiting_ = int(index);
}

// Run every event up to and including a clock
void CovarianceModel::advance(long clock) {
  while (!events_.empty() && events_.begin()->first.first <= clock) {
    const auto node = events_.begin();
    const long at = node->first.first;
    const int kind = node->first.second;
    const Event event = node->second;
    events_.erase(node);
    switch (kind) {
      case kCompletion:
        if (sets_[event.set].state == WeightSet::kSolving && solving_ == int(event.set)) complete_set(event.set, at);
        break;
      case kCommitCheck:
        discard(at, "a commit");
        break;
      case kPost:
        posted_mask_ = event.value;
        break;
      case kPostCheck:
        if (event.value != event.before) discard(at, "a lane mask post");
        else if (applied_set_ >= 0 && event.value != sets_[applied_set_].mask)
          discard(at, "a lane mask post that differs from the set's", true);
        break;
      case kHandover: {
        WeightSet &set = sets_[event.set];
        // round_ready is registered: low while a solve runs and in the two clocks from its set_done, and
        // in the clock after one with nulling disabled or a set waiting
        const uint32_t control = control_at(at);
        const bool busy = solving_ >= 0 || at <= last_solve_end_ + 1;
        const bool waited = waiting_ >= 0 && sets_[waiting_].complete < at;
        const bool enabled = cov::nulling(control_at(at - 1));
        if (busy || waited || !enabled) {
          set.state = WeightSet::kDropped;
          ++rounds_dropped_;
          notes += "cov: round ending with period " + std::to_string(set.last_training) + " in clock " +
                   std::to_string(at) + " dropped, " +
                   (busy ? "the solver is busy" : waited ? "a set waits" : "nulling is disabled") + "\n";
          break;
        }

        // A commit that clears nulling in the handover's own clock leaves the round unsolved and uncounted
        ++handovers_;
        if (!cov::nulling(control)) {
          set.state = WeightSet::kDropped;
          notes += "cov: round handed over in clock " + std::to_string(at) + " not solved, nulling is disabled\n";
          break;
        }
        set.bank = int(bank_at(at));
        set.load = cov::loading(control);
        solve(set);
        set.complete = solve_end(at);
        solving_ = int(event.set);
        events_.insert({{set.complete, kCompletion}, {0, 0, event.set}});
        break;
      }
      default:
        break;
    }
  }
}

void CovarianceModel::decide(Period &period) {
  const long open = period.open;
  advance(open);

  // A set that completed before this opening becomes the applied set
  if (waiting_ >= 0 && sets_[waiting_].complete < open) {
    if (applied_set_ >= 0) {
      sets_[applied_set_].state = WeightSet::kReleased;
      sets_[applied_set_].ended_at = open;
    }
    applied_set_ = waiting_;
    sets_[applied_set_].applied_at = open;
    waiting_ = -1;
    sets_[applied_set_].state = WeightSet::kApplied;
    ++sets_applied_;
    applied_clocks_.push_back(open);
  }

  // The period uses the applied set if its own settings match it and the set is neither gone nor
  // discarded in the clock of its lane mask post, where the decision is written
  const long post = open + latency::kFramer + latency::kMaskPost;
  period.set = 0;
  period.set_index = -1;
  if (applied_set_ >= 0) {
    const int candidate = applied_set_;
    const WeightSet &set = sets_[candidate];
    const bool match =
        cov::nulling(period.cfg.cov_ctrl) && period.cfg.beam_bank == uint32_t(set.bank) && period.mask == set.mask;
    if (match) advance(post);
    if (match && applied_set_ == candidate) {
      period.set = uint8_t(set.number);
      period.set_index = applied_set_;
      ++adapted_;
      if (sets_[candidate].first_used == 0) sets_[candidate].first_used = period.number;
    }
  }

  // A change of weights breaks coherent blocks like a commit
  if (period.set != previous_set_) period.break_flag = true;
  previous_set_ = period.set;

  // The period's lane mask is posted 40 clocks after its sop reaches bw_ingress, and a change acts at once
  events_.insert({{post, kPost}, {period.mask, 0, 0}});
  events_.insert({{post, kPostCheck}, {period.mask, posted_mask_before_, 0}});
  posted_mask_before_ = period.mask;
}

void CovarianceModel::abort_blocks() {
  for (auto &block : blocks_) {
    if (block.state == 1) ++aborted_;
    block.state = 0;
  }
  training_count_ = 0;
}

void CovarianceModel::complete_block(int subband, long clock) {
  Block &block = blocks_[subband];
  block.state = 2;
  ++completed_;

  // Scale by a power of two so that the largest diagonal sum fits 31 bits
  int64_t largest = 0;
  for (int e = 0; e < 16; ++e) largest = std::max(largest, block.sums[2 * cov::pair(e, e)]);
  block.exponent = largest < (int64_t(1) << 30) ? 0 : bit_length(uint64_t(largest)) - 30;
  for (int i = 0; i < 2 * cov::kPairs; ++i) {
    const int64_t sum = block.sums[i];
    block.values[i] = int32_t(block.exponent == 0 ? sum : (sum + (int64_t(1) << (block.exponent - 1))) >> block.exponent);
  }

  // Covariance record
  std::vector<Beat> record(cov::kRecordBeats, Beat{});
  Beat &header = record[0];
  beat_set(header, 3, 0, 5);
  beat_set(header, 6, 4, uint64_t(subband));
  beat_set(header, 10, 8, uint64_t(block.log2_periods));
  beat_set(header, 12, 12, uint64_t(block.mode));
  beat_set(header, 20, 16, uint64_t(block.exponent));
  beat_set(header, 27, 24, uint64_t(block.log2n));
  beat_set(header, 63, 32, block.first_number);
  beat_set(header, 95, 64, block.last_number);
  beat_set(header, 111, 96, block.mask);
  beat_set(header, 191, 128, block.first_stamp);
  beat_set(header, 255, 192, block.last_stamp);
  for (int n = 0; n < cov::kPairs; ++n) {
    Beat &body = record[1 + n / 4];
    body[2 * (n % 4)] = uint32_t(block.values[2 * n]);
    body[2 * (n % 4) + 1] = uint32_t(block.values[2 * n + 1]);
  }
  block.record = int(records_.size());
  records_.push_back(record);
  record_clocks_.push_back(clock);

  // The eighth block hands the round to the solver in the same clock
  for (const auto &other : blocks_)
    if (other.state != 2) return;
  WeightSet round;
  round.handover = clock;
  round.mask = block.mask;
  round.last_training = block.last_number;
  for (int b = 0; b < cov::kSubbands; ++b) {
    round.estimates[b] = blocks_[b].values;
    round.exponents[b] = blocks_[b].exponent;
    round.records[b] = blocks_[b].record;
    blocks_[b].state = 0;
  }
  sets_.push_back(round);
  ++rounds_;
  events_.insert({{clock, kHandover}, {0, 0, sets_.size() - 1}});
}

void CovarianceModel::train(const Period &period, bool clean, long end_clock) {
  const uint32_t control = period.cfg.cov_ctrl;
  const uint32_t mode_bits = control & 0x9;

  // Aborts act at the start of the period, before its own sums
  if (period.relock || mode_bits != (previous_control_ & 0x9) || period.mask != previous_mask_) abort_blocks();
  previous_control_ = control;
  previous_mask_ = period.mask;
  const bool quiet = period.cfg.cov_quiet & 1;
  if (!cov::estimate(control) || (cov::mode(control) == 1 && !quiet)) return;

  // One subband per training period, round robin since the last abort
  const int subband = int(training_count_ % cov::kSubbands);
  ++training_count_;
  Block &block = blocks_[subband];
  if (!clean || block.state == 2) return;
  if (block.state == 0) {
    block = Block{};
    block.state = 1;
    block.log2_periods = cov::block_log2(control);
    block.first_number = period.number;
    block.first_stamp = period.timestamp;
    ++started_;
  }

  // Exact sums of the trained bins, with masked and absent lanes taken as zero
  const int size = 1 << period.log2n;
  const int lanes = int(period.lanes.size());
  for (int p = 0; p < size; ++p) {
    if (int(bit_reverse(uint32_t(p), period.log2n) >> (period.log2n - 3)) != subband) continue;
    for (int i = 0; i < lanes; ++i) {
      if ((period.mask >> i) & 1) continue;
      const Sample &x = period.lanes[i][p];
      for (int j = i; j < lanes; ++j) {
        if ((period.mask >> j) & 1) continue;
        const Sample &y = period.lanes[j][p];
        const int n = cov::pair(i, j);
        block.sums[2 * n] += int64_t(x.i) * y.i + int64_t(x.q) * y.q;
        block.sums[2 * n + 1] += int64_t(x.q) * y.i - int64_t(x.i) * y.q;
      }
    }
  }
  ++block.periods;
  ++trained_;
  block.last_number = period.number;
  block.last_stamp = period.timestamp;
  block.mask = period.mask;
  block.mode = cov::mode(control);
  block.log2n = period.log2n;
  if (block.periods == (1 << block.log2_periods)) complete_block(subband, end_clock + latency::kCovDone);
}

const std::vector<uint32_t> &CovarianceModel::weights(const Period &period) {
  if (period.set_index >= 0) return sets_[period.set_index].words;
  return codebook_.bank_at(int(period.cfg.beam_bank & 1), period.open);
}

void CovarianceModel::finish(std::map<uint32_t, uint32_t> &registers, std::vector<IrqEvent> &irq_events,
                             const std::vector<Period> &periods) {
  advance(1l << 60);
  for (long clock : applied_clocks_) irq_events.push_back({cov::kIrqSetApplied, clock, clock + latency::kIrqSlack, clock,
                                                           clock + latency::kIrqSlack, true});
  for (const auto &window : fallback_windows_)
    irq_events.push_back({cov::kIrqFallback, window.first, window.second + latency::kIrqSlack, window.first,
                          window.second + latency::kIrqSlack, true});
  uint32_t quiet_periods = 0;
  for (const auto &period : periods)
    if (period.klass == kInvalid && (period.cfg.cov_quiet & 1)) ++quiet_periods;
  uint32_t open = 0, complete = 0;
  for (const auto &block : blocks_) {
    open += block.state == 1;
    complete += block.state == 2;
  }
  registers[cov::kSet] = applied_set_ >= 0 ? sets_[applied_set_].number : 0;
  registers[cov::kStatus] = uint32_t(solving_ >= 0) | (uint32_t(waiting_ >= 0) << 1) | (open << 4) | (complete << 8);
  registers[cov::kStarted] = started_;
  registers[cov::kBlocks] = completed_;
  registers[cov::kAborted] = aborted_;
  registers[cov::kTrained] = trained_;
  registers[cov::kQuietPeriods] = quiet_periods;
  registers[cov::kSetsApplied] = sets_applied_;
  registers[cov::kSetsDiscarded] = sets_discarded_;
  registers[cov::kFallback] = fallback_;
  registers[cov::kSaturated] = saturated_;
  registers[cov::kAdapted] = adapted_;
  registers[cov::kSets] = sets_completed_;
  registers[cov::kRoundsDropped] = rounds_dropped_;
  registers[cov::kClamped] = clamped_;
  registers[cov::kNonpositive] = nonpositive_;
}

}  // namespace bw
