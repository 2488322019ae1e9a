// Transaction model of the block

#include "bw_model.h"

#include <algorithm>
#include <cmath>
#include <cstring>

#include "bw_latency.h"

namespace bw {

namespace reg {
constexpr uint32_t kCtrl = 0x008, kFftSize = 0x018, kTolerance = 0x01c, kFftScale = 0x020;
constexpr uint32_t kDcShift = 0x040, kSatLimit = 0x044, kDropLimit = 0x048, kVarFloor = 0x04c;
constexpr uint32_t kToneCtrl = 0x050, kToneRelease = 0x054, kToneStatus = 0x058, kToneFreq = 0x05c;
constexpr uint32_t kLaneMask = 0x060, kLaneUnmask = 0x064;
constexpr uint32_t kExciseCtrl = 0x080, kExciseRatio = 0x084, kExciseStat = 0x088;
constexpr uint32_t kBeamBank = 0x0c0, kBeamShift = 0x0c4, kHostBank = 0x0c8, kSchedLen = 0x0cc, kSched = 0x0d0;
constexpr uint32_t kZcRoot = 0x100, kZcPrime = 0x104, kZcK0 = 0x108, kZcLen = 0x10c, kZcShift = 0x110;
constexpr uint32_t kZcAmp = 0x114;
constexpr uint32_t kWinStart = 0x140, kDetCtrl = 0x144, kDetThresh = 0x148, kSnapSel = 0x14c, kEpochLen = 0x150;
constexpr uint32_t kPathCount = 0x154, kEpochCount = 0x158, kPdapSat = 0x15c;
constexpr uint32_t kCohCtrl = 0x180, kCohSeed = 0x184, kCohLoop = 0x188, kCohLock = 0x18c, kCohFreq = 0x190;
constexpr uint32_t kCohPhase = 0x194, kCohError = 0x198, kCohStatus = 0x19c, kCohBlocks = 0x1a0;
constexpr uint32_t kCohGate = 0x1b4, kCohLoopLocked = 0x1b8;
constexpr uint32_t kTriggers = 0x300, kLastPeriod = 0x31c;
constexpr uint32_t kLanePower = 0x400, kSlotFloor = 0x500, kCodebook = 0x8000;
}  // namespace reg

void beat_set(Beat &beat, int high, int low, uint64_t value) {
  for (int bit = low; bit <= high; ++bit) {
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> (bit - low)) & 1) beat[bit / 32] |= mask;
    else beat[bit / 32] &= ~mask;
  }
}

uint64_t beat_get(const Beat &beat, int high, int low) {
  uint64_t value = 0;
  for (int bit = high; bit >= low; --bit) value = (value << 1) | ((beat[bit / 32] >> (bit % 32)) & 1);
  return value;
}

// A commit breaks coherent blocks only when it changes the applied value of a break setting
static bool changes_break_setting(const PeriodConfig &before, const PeriodConfig &after) {
  bool changed = before.fft_scale != after.fft_scale || before.excise_enable != after.excise_enable ||
                 before.excise_ratio != after.excise_ratio || before.beam_bank != after.beam_bank ||
                 before.beam_shift != after.beam_shift || before.sched_len != after.sched_len ||
                 before.win_start != after.win_start || before.coh_ctrl != after.coh_ctrl ||
                 before.coh_seed != after.coh_seed;
  for (int step = 0; step < 4; ++step)
    for (int half = 0; half < 2; ++half) changed = changed || before.sched[step][half] != after.sched[step][half];
  const ZcSetting &old_zc = before.zc, &new_zc = after.zc;
  return changed || old_zc.root != new_zc.root || old_zc.prime != new_zc.prime ||
         old_zc.first_bin != new_zc.first_bin || old_zc.length != new_zc.length || old_zc.shift != new_zc.shift ||
         old_zc.amplitude != new_zc.amplitude;
}

bool Period::invalid() const {
  return slip_mark || cut || cancelled || !fft_exact || ((dropout | saturation | overflow) & ~mask) != 0 ||
         beam_saturation || zc_saturation || mask == 0xffffu >> (16 - int(lanes.size())) || (cfg.cov_quiet & 1);
}

// Clocks in which the last release of a period's entry can arrive. bw_ifft ends a complete window
// with a done event in the clock after bin 1,023, and a shorter frame in the clock after its last
// position, whether or not its window started.
void Model::release_span(const Period &period, long &earliest, long &latest) const {
  const long window_end = long(period.cfg.win_start) + 1024;
  const long positions = period.samples >= window_end ? window_end : period.samples;
  const long done = latency::window_bin(period.open, period.log2n, world_.lanes, positions);
  earliest = done + latency::kReleaseFirst;
  latest = done + latency::kReleaseLast;
}

// Window bins of a period that reach bw_dma before its window is cut, by the done event of its own
// short frame or by the first bin of the next window, and 1,024 for a whole window
int Model::window_bins_seen(size_t index) const {
  const Period &period = periods_[index];
  const long w0 = period.cfg.win_start;
  const long first = latency::window_bin(period.open, period.log2n, world_.lanes, w0);
  long bins = std::min<long>(1024, std::max<long>(0, period.samples - w0));
  for (size_t next = index + 1; next < periods_.size(); ++next) {
    const Period &later = periods_[next];
    const long start = later.cfg.win_start;
    if (later.samples <= start) continue;
    bins = std::min(bins, latency::window_bin(later.open, later.log2n, world_.lanes, start) - first);
    break;
  }
  return int(bins);
}

void Model::irq_at(int bit, long clock, long early, bool certain) {
  irq_events.push_back({bit, clock - early, clock + latency::kIrqSlack, clock - early, clock + latency::kIrqSlack,
                        certain});
}

void Model::irq_exact(int bit, long clock) { irq_events.push_back({bit, clock, clock, clock, clock, true}); }

void Model::irq_run(int bit, long first, long last, bool certain) {
  irq_events.push_back({bit, first, first + latency::kIrqSlack, last, last + latency::kIrqSlack, certain});
}

// The held copy of bw_ingress equals the applied settings in every input clock, because a commit
// applies at the edge before the input clock of a period's sop
bool Model::tone_enabled_at(long clock) const {
  uint32_t control = 0;
  for (const auto &change : tone_controls_)
    if (change.first <= clock) control = change.second;
  return (control & 1) != 0;
}

// Registers, flywheel and period table
void Model::frame_periods() {
  const int lanes = world_.lanes;
  start_cycle_ = world_.reset_cycle + 1;
  covariance.begin(world_, start_cycle_);
  codebook_[0].assign(64 * 16 * 8, 0);
  codebook_[1].assign(64 * 16 * 8, 0);

  PeriodConfig shadow, applied;
  shadow.fft_scale = fft_scale_reset(world_.log2n_max);
  for (int slot = 0; slot < world_.slots; ++slot) shadow.sched[0][slot / 8] |= 4u << (4 * (slot % 8));
  applied = shadow;
  int log2n = world_.log2n_max;
  bool enabled = false;
  long commit_cycle = -1;
  long reciprocal_ready = 0;
  uint32_t host_bank = 1;

  // Codebook writes before the last reset persist
  for (const auto &access : world_.accesses) {
    if (!access.write || access.response != 0) continue;
    if (access.cycle <= start_cycle_ && access.address == reg::kHostBank) host_bank = access.data & 1;
    if (access.cycle <= start_cycle_ && access.address >= reg::kCodebook)
      codebook_[host_bank][(access.address - reg::kCodebook) >> 2] = access.data;
  }
  host_bank = 1;

  // Take every write at the clock at whose end it takes effect
  std::vector<long> write_clocks;
  for (const auto &access : world_.accesses) write_clocks.push_back(world_.write_clock(access));
  size_t next_access = 0;
  while (next_access < world_.accesses.size() && write_clocks[next_access] < start_cycle_) ++next_access;

  bool locked = false;
  int index = 0;
  int running = -1;
  bool waiting = false;
  bool early_pending = false;
  uint64_t early_stamp = 0;
  bool relock_is_slip = false;
  uint32_t number = 0;
  uint32_t step = 0;
  const bool show_table = world_.scenario.integer("show_periods", 0) != 0;

  auto open_period = [&](long clock, bool triggered, uint64_t stamp, bool slip) {
    Period period;
    period.number = ++number;
    period.tag = int(periods_.size() % kTableEntries);
    period.open = clock;
    period.log2n = log2n;
    period.triggered = triggered;
    period.timestamp = triggered ? stamp : 0;
    period.slip_mark = slip;
    period.break_flag = slip || !locked;
    period.relock = slip || !locked;
    if (commit_cycle >= 0 && commit_cycle < clock && clock >= reciprocal_ready) {
      const PeriodConfig before = applied;
      const uint32_t old_window = applied.win_start;
      applied = shadow;
      if (applied.win_start + 1024 > (1u << log2n)) {
        applied.win_start = old_window;
        irq_exact(8, clock);
      }
      commit_cycle = -1;
      step = 0;
      commit_clocks.push_back(clock);
      covariance.note_applied(clock, applied.cov_ctrl, applied.beam_bank);
      if (changes_break_setting(before, applied)) period.break_flag = true;
      coherent_locks_.push_back({clock, applied.coh_lock});

      // bw_csr applies the commit and sets its bits itself, with no unit latency
      irq_exact(7, clock);
      epoch_lengths_.push_back({clock, applied.epoch_len});
      tone_controls_.push_back({clock + 1, applied.tone_ctrl});
    } else if (!periods_.empty()) {
      const uint32_t length = std::min(4u, std::max(1u, applied.sched_len));
      step = (step + 1) % length;
    }
    period.cfg = applied;
    period.step = step;
    for (int slot = 0; slot < 16; ++slot)
      period.sweep[slot] = (applied.sched[step][slot / 8] >> (4 * (slot % 8))) & 7;
    period.lanes.assign(lanes, std::vector<Sample>());
    periods_.push_back(period);
    running = int(periods_.size()) - 1;
    waiting = !triggered;
    index = 0;
  };

  auto close_running = [&](bool cut) {
    if (running < 0) return;
    Period &period = periods_[running];
    if (cut && period.samples < (1 << period.log2n)) period.cut = true;
    running = -1;
  };

  auto fft_post = [&](const Period &period) {
    return latency::fft_post(period.open, period.log2n, period.samples);
  };

  // Decide whether a table entry is free in a clock. An entry freed at the end of clock x can be
  // allocated from x + 1, and a decision that falls inside the release spread is reported.
  auto entry_free = [&](int index_of_period, long clock, const char *what) {
    if (index_of_period < 0) return true;
    if (index_of_period == running) return false;
    long earliest = 0, latest = 0;
    release_span(periods_[index_of_period], earliest, latest);
    if (clock - 1 >= latest) return true;
    if (clock - 1 < earliest) return false;
    ++undecided;
    notes += std::string("table: ") + what + " in clock " + std::to_string(clock) + " falls within the release of period " +
             std::to_string(periods_[index_of_period].number) + " (" + std::to_string(earliest) + " to " +
             std::to_string(latest) + "), so the model can't decide it\n";
    return true;
  };

  // Entries are allocated in ring order, so the next one is the entry of the period opened 8 periods ago
  auto next_entry_free = [&](long clock) {
    return entry_free(int(periods_.size()) - kTableEntries, clock, "an allocation");
  };

  auto table_empty = [&](long clock) {
    const int first = std::max(0, int(periods_.size()) - kTableEntries);
    for (int i = first; i < int(periods_.size()); ++i)
      if (!entry_free(i, clock, "the empty test of a lock")) return false;
    return true;
  };

  // A trigger that would open a period while the table is full opens nothing, and the framer unlocks
  auto refuse = [&](long clock) {
    ++counters_[2];
    ++counters_[6];
    irq_exact(2, clock + latency::kIrqFramer);
    locked = false;
    relock_is_slip = true;
    if (show_table) notes += "table: trigger refused in clock " + std::to_string(clock) + "\n";
  };

  auto slip = [&](long clock, uint64_t stamp) {
    if (early_pending) {
      ++counters_[2];
      early_pending = false;
    }
    close_running(true);
    if (!next_entry_free(clock)) {
      refuse(clock);
      return;
    }
    ++counters_[4];
    irq_exact(0, clock + latency::kIrqFramer);
    for (auto &period : periods_)
      if (fft_post(period) > clock - 1) period.slip_mark = true;
    open_period(clock, true, stamp, true);
    locked = true;
    relock_is_slip = false;
  };

  for (const auto &clock : world_.stream) {
    if (clock.cycle < start_cycle_) continue;
    const long t = clock.cycle;

    // Apply the writes that took effect before this clock
    while (next_access < world_.accesses.size() && write_clocks[next_access] < t) {
      const long written = write_clocks[next_access];
      const auto &access = world_.accesses[next_access++];
      if (!access.write || access.response != 0) continue;
      const uint32_t a = access.address, d = access.data;
      if (a >= reg::kCodebook) {
        codebook_[host_bank][(a - reg::kCodebook) >> 2] = d;
        continue;
      }
      switch (a) {
        case reg::kCtrl:
          enabled = d & 1;
          if ((d >> 1) & 1 && commit_cycle < 0) commit_cycle = written;
          if ((d >> 2) & 1) epoch_commands_.push_back(written + 1);
          break;
        case reg::kFftSize: log2n = int(d & 15); break;
        case reg::kTolerance: shadow.tolerance = d & 0xff; break;
        case reg::kFftScale: shadow.fft_scale = d & 0xfff; break;
        case reg::kDcShift: shadow.dc_shift = d & 15; break;
        case reg::kSatLimit: shadow.sat_limit = d & 0xffff; break;
        case reg::kDropLimit: shadow.drop_limit = d & 0xffff; break;
        case reg::kVarFloor: shadow.var_floor = d; break;
        case reg::kToneCtrl: shadow.tone_ctrl = d & 0xff1; break;
        case reg::kToneRelease: shadow.tone_release = d; break;
        case reg::kLaneUnmask:
          unmask_cycles_.push_back(written + 1);
          unmask_lanes_.push_back(d);
          break;
        case reg::kExciseCtrl: shadow.excise_enable = d & 1; break;
        case reg::kExciseRatio: shadow.excise_ratio = d & 0xffff; break;
        case reg::kBeamBank: shadow.beam_bank = d & 1; break;
        case reg::kBeamShift: shadow.beam_shift = d & 15; break;
        case reg::kHostBank: host_bank = d & 1; break;
        case reg::kSchedLen: shadow.sched_len = d & 7; break;
        case reg::kZcRoot: shadow.zc.root = d & 0xfff; break;
        case reg::kZcPrime:
          // The reciprocal is busy for the 27 clocks after the write
          shadow.zc.prime = d & 0xfff;
          reciprocal_ready = written + 28;
          break;
        case reg::kZcK0: shadow.zc.first_bin = d & 0xfff; break;
        case reg::kZcLen: shadow.zc.length = d & 0x1fff; break;
        case reg::kZcShift: shadow.zc.shift = d & 0xfff; break;
        case reg::kZcAmp: shadow.zc.amplitude = d & 0xffff; break;
        case reg::kWinStart: shadow.win_start = d & 0xfff; break;
        case reg::kDetCtrl: shadow.det_ctrl = d & 0x31; break;
        case reg::kDetThresh: shadow.det_thresh = d & 0xffff; break;
        case reg::kSnapSel: shadow.snap_sel = d & 0xfffff; break;
        case reg::kEpochLen: shadow.epoch_len = d & 0xffff; break;
        case reg::kCohCtrl: shadow.coh_ctrl = d & 0x3f1; break;
        case reg::kCohSeed: shadow.coh_seed = d; break;
        case reg::kCohLoop: shadow.coh_loop = d & 0x1f1f; break;
        case reg::kCohLock: shadow.coh_lock = d & 0xffffff; break;
        case cov::kCtrl: shadow.cov_ctrl = d & 0xf7f; break;
        case cov::kQuiet: shadow.cov_quiet = d & 1; break;
        case reg::kCohGate: shadow.coh_gate = d & 0xfffff; break;
        case reg::kCohLoopLocked: shadow.coh_loop_locked = d & 0x11f1f; break;
        default:
          if (a >= reg::kSched && a < reg::kSched + 32) {
            // Entries of slots beyond the build read as zero
            const int first_slot = ((a - reg::kSched) & 4) ? 8 : 0;
            const int present = std::max(0, std::min(8, world_.slots - first_slot));
            const uint32_t value = d & 0x77777777u & uint32_t((1ull << (4 * present)) - 1);
            shadow.sched[(a - reg::kSched) / 8][((a - reg::kSched) >> 2) & 1] = value;
          }
          break;
      }
    }

    // A commit while disabled applies once the reciprocal is ready
    if (!enabled && commit_cycle >= 0 && t >= reciprocal_ready) {
      const uint32_t old_window = applied.win_start;
      applied = shadow;
      if (applied.win_start + 1024 > (1u << log2n)) {
        applied.win_start = old_window;
        irq_exact(8, t);
      }
      commit_cycle = -1;
      commit_clocks.push_back(t);
      covariance.note_applied(t, applied.cov_ctrl, applied.beam_bank);
      coherent_locks_.push_back({t, applied.coh_lock});
      irq_exact(7, t);
      epoch_lengths_.push_back({t, applied.epoch_len});
      tone_controls_.push_back({t, applied.tone_ctrl});
      dc_shifts_.push_back({t, applied.dc_shift});
    }

    // The framer acts on CTRL.ENABLE in the clock after the write, as every command does
    const bool framer_enabled = enabled;

    const bool trigger = clock.trigger && framer_enabled;
    if (trigger) ++triggers_;
    const int size = 1 << log2n;
    const int tolerance = int(applied.tolerance);

    if (!framer_enabled) {
      if (locked) {
        if (running >= 0 && periods_[running].samples < (1 << periods_[running].log2n)) {
          periods_[running].cut = true;
          if (!periods_[running].triggered) {
            periods_[running].cancelled = true;
            ++counters_[5];
            irq_exact(1, t + latency::kIrqFramer);
          }
        }
        if (early_pending) ++counters_[2];
        early_pending = false;
        running = -1;
        locked = false;
      }
      continue;
    }

    if (!locked) {
      if (trigger) {
        if (!next_entry_free(t)) refuse(t);
        else if (relock_is_slip || !table_empty(t)) slip(t, clock.timestamp);
        else {
          open_period(t, true, clock.timestamp, false);
          locked = true;
        }
      }
    } else {
      index = (index + 1) % size;
      if (index == 0) {
        if (!next_entry_free(t)) {
          // The running period is complete, and the wrap's triggers are refused
          close_running(false);
          if (early_pending) refuse(t);
          if (trigger) refuse(t);
          early_pending = false;
          locked = false;
          relock_is_slip = true;
        } else if (trigger && early_pending) {
          slip(t, clock.timestamp);
        } else {
          close_running(false);
          const bool on_time = trigger || early_pending;
          open_period(t, on_time, early_pending ? early_stamp : clock.timestamp, false);
          early_pending = false;
        }
      } else if (waiting && index == tolerance + 1) {
        // The cancel comes first, and a trigger in its clock relocks as a slip
        periods_[running].cancelled = true;
        ++counters_[5];
        irq_exact(1, t + latency::kIrqFramer);
        running = -1;
        locked = false;
        relock_is_slip = true;
        if (trigger) slip(t, clock.timestamp);
      } else if (trigger && index <= tolerance && waiting) {
        periods_[running].triggered = true;
        periods_[running].timestamp = clock.timestamp;
        waiting = false;
      } else if (trigger && tolerance > 0 && index >= size - tolerance && !early_pending) {
        early_pending = true;
        early_stamp = clock.timestamp;
      } else if (trigger) {
        slip(t, clock.timestamp);
      }
    }

    // Hand the lane sample to the running period
    if (running >= 0) {
      Period &period = periods_[running];
      for (int lane = 0; lane < lanes; ++lane) {
        const uint32_t word = clock.words[lane];
        const bool valid = (clock.valid >> lane) & 1;
        // Keep the raw code, flagged dropped with a value outside the code range
        period.lanes[lane].push_back(valid ? Sample{int32_t(sign_extend(word & 0xfff, 12)),
                                                    int32_t(sign_extend((word >> 16) & 0xfff, 12))}
                                           : Sample{0x7fff, 0x7fff});
      }
      ++period.samples;
    }
  }
  counters_[7] = number;
}

static uint32_t lane_variance(const LaneStats &s, int log2n) {
  const uint64_t mean_square = uint64_t(s.sum_i * s.sum_i + s.sum_q * s.sum_q) >> log2n;
  return uint32_t((s.power - mean_square) >> log2n);
}

static int highest_bit(uint64_t value) {
  int bit = -1;
  while (value) {
    ++bit;
    value >>= 1;
  }
  return bit;
}

// Mask of a period as it stands 40 clocks after its start reaches bw_ingress
static uint32_t mask_at(const std::vector<long> &unmask_cycles, const std::vector<uint32_t> &unmask_lanes,
                        const std::vector<std::pair<long, uint32_t>> &sets, long clock) {
  struct Event {
    long cycle;
    uint32_t set, clear;
  };
  std::vector<Event> events;
  for (size_t i = 0; i < unmask_cycles.size(); ++i) events.push_back({unmask_cycles[i] + 1, 0, unmask_lanes[i]});
  for (const auto &set : sets) events.push_back({set.first, set.second, 0});
  std::stable_sort(events.begin(), events.end(), [](const Event &a, const Event &b) { return a.cycle < b.cycle; });
  uint32_t mask = 0;
  for (const auto &event : events) {
    if (event.cycle > clock) break;
    mask = (mask & ~event.clear) | event.set;
  }
  return mask;
}

// DC removal, tone cancelling, statistics and lane flags of one period
void Model::condition(Period &period) {
  const int lanes = world_.lanes;
  const int log2n = period.log2n;
  const int size = 1 << log2n;
  const int shift = int(period.cfg.dc_shift);
  IngressState &st = ingress_;
  if (st.dc_i.empty()) {
    st.dc_i.assign(lanes, 0);
    st.dc_q.assign(lanes, 0);
    st.amp_i.assign(lanes, 0);
    st.amp_q.assign(lanes, 0);
  }
  const long start = period.open + latency::kFramer;  // input clock of the sop
  const bool tone_enable = period.cfg.tone_ctrl & 1;

  // Disable switches the canceller off at once
  if (!tone_enable) {
    st.state = 0;
    st.start_pending = false;
    st.pending_change_clock = -1;
    std::fill(st.amp_i.begin(), st.amp_i.end(), 0);
    std::fill(st.amp_q.begin(), st.amp_q.end(), 0);
  }

  // Land the last period's frequency loop result if it is due by a clock
  auto land_change = [&](long clock) {
    if (st.pending_change_clock < 0 || st.pending_change_clock > clock) return;
    st.set_frequency(st.pending_change_clock, st.pending_frequency);
    st.state = st.pending_state;
    if (st.pending_clear) {
      std::fill(st.amp_i.begin(), st.amp_i.end(), 0);
      std::fill(st.amp_q.begin(), st.amp_q.end(), 0);
    }
    st.pending_change_clock = -1;
  };

  // Take the hints that arrived before a clock, in time order with the frequency loop
  auto take_hints = [&](long limit) {
    while (!hints_.empty() && hints_.front().clock < limit) {
      const Hint hint = hints_.front();
      hints_.erase(hints_.begin());
      land_change(hint.clock);
      tone_hint(hint.clock, hint.bin, hint.log2n, hint.enabled, hint.tag);
    }
  };

  // Run the clock by clock rules in the clocks without a sample since the last period. The held
  // settings follow the registers there, so a commit while the block is disabled reaches them at once.
  const long gap_first = last_sample_clock_ + 1;
  for (const auto &change : dc_shifts_) {
    if (change.first < gap_first || change.first >= start || change.second != 0) continue;
    std::fill(st.dc_i.begin(), st.dc_i.end(), 0);
    std::fill(st.dc_q.begin(), st.dc_q.end(), 0);
  }
  for (const auto &change : tone_controls_) {
    if (change.first < gap_first || change.first >= start || (change.second & 1)) continue;

    // The canceller is off from the next clock, so a result due after that is dropped
    take_hints(change.first + 1);
    land_change(change.first + 1);
    st.state = 0;
    st.start_pending = false;
    st.pending_change_clock = -1;
    std::fill(st.amp_i.begin(), st.amp_i.end(), 0);
    std::fill(st.amp_q.begin(), st.amp_q.end(), 0);
  }
  take_hints(start);

  // A pending start takes effect at the first sop after its hint
  if (st.start_pending && tone_enable) {
    st.start_pending = false;
    st.pending_change_clock = -1;
    st.set_frequency(start + 1, st.start_frequency);
    tone_starts.push_back({start, st.start_hint_clock, st.start_tag, st.start_frequency, st.start_coarse});
    st.state = 1;
    st.release_count = 0;
    std::fill(st.amp_i.begin(), st.amp_i.end(), 0);
    std::fill(st.amp_q.begin(), st.amp_q.end(), 0);
  }
  const std::vector<int64_t> cancel_i = st.amp_i, cancel_q = st.amp_q;
  const bool cancelling = st.state != 0 || st.pending_change_clock >= 0;

  period.stats.assign(lanes, LaneStats());
  std::vector<int64_t> z1_i(lanes, 0), z1_q(lanes, 0), z2_i(lanes, 0), z2_q(lanes, 0);
  std::vector<LagSum> lag(lanes);
  for (int n = 0; n < int(period.lanes[0].size()); ++n) {
    const long clock = start + n;

    // The last period's frequency loop lands during this one
    if (st.pending_change_clock >= 0 && clock == st.pending_change_clock) {
      st.set_frequency(clock, st.pending_frequency);
      st.state = st.pending_state;
      if (st.pending_clear) {
        std::fill(st.amp_i.begin(), st.amp_i.end(), 0);
        std::fill(st.amp_q.begin(), st.amp_q.end(), 0);
      }
      st.pending_change_clock = -1;
    }
    const int a = int(st.phase(clock) >> 22);
    const int64_t nco_c = ingress_sine(a + 256), nco_s = ingress_sine(a);
    for (int lane = 0; lane < lanes; ++lane) {
      Sample &sample = period.lanes[lane][n];
      const bool dropped = sample.i == 0x7fff;
      const int32_t code_i = dropped ? 0 : sample.i, code_q = dropped ? 0 : sample.q;
      const bool saturated = !dropped && (code_i == -2048 || code_i == 2047 || code_q == -2048 || code_q == 2047);
      const int64_t x_i = int64_t(code_i) * 16, x_q = int64_t(code_q) * 16;
      if (shift == 0) st.dc_i[lane] = st.dc_q[lane] = 0;
      int64_t y_i = sat16(x_i - ((st.dc_i[lane] + (1 << 15)) >> 16));
      int64_t y_q = sat16(x_q - ((st.dc_q[lane] + (1 << 15)) >> 16));
      if (dropped) y_i = y_q = 0;
      lag[lane].add(int32_t(y_i), int32_t(y_q), !dropped && !saturated);

      // Correlate with the NCO before the subtraction
      const int64_t r_i = (y_i * nco_c + y_q * nco_s + (1 << 14)) >> 15;
      const int64_t r_q = (y_q * nco_c - y_i * nco_s + (1 << 14)) >> 15;
      if (n < size / 2) {
        z1_i[lane] += r_i;
        z1_q[lane] += r_q;
      } else {
        z2_i[lane] += r_i;
        z2_q[lane] += r_q;
      }
      Sample out{int32_t(y_i), int32_t(y_q)};
      if (cancelling) {
        const int64_t c_i = (cancel_i[lane] * nco_c - cancel_q[lane] * nco_s + (1 << 14)) >> 15;
        const int64_t c_q = (cancel_i[lane] * nco_s + cancel_q[lane] * nco_c + (1 << 14)) >> 15;
        out = {sat16(y_i - c_i), sat16(y_q - c_q)};
      }
      if (dropped) out = {0, 0};

      // Track the DC offset on clean samples only
      if (shift != 0 && !dropped && !saturated) {
        st.dc_i[lane] = int32_t(uint32_t(st.dc_i[lane] - (st.dc_i[lane] >> shift) + (x_i << (16 - shift))));
        st.dc_q[lane] = int32_t(uint32_t(st.dc_q[lane] - (st.dc_q[lane] >> shift) + (x_q << (16 - shift))));
      }
      LaneStats &s = period.stats[lane];
      s.sum_i += code_i;
      s.sum_q += code_q;
      s.power += uint64_t(int64_t(code_i) * code_i + int64_t(code_q) * code_q);
      if (saturated) {
        ++s.sat;
        period.saturation |= 1u << lane;
      }
      if (dropped) {
        ++s.drop;
        period.dropout |= 1u << lane;
      }
      sample = out;
    }
  }
  last_sample_clock_ = start + long(period.lanes[0].size()) - 1;
  if (!period.complete()) return;

  // Lane health: a lane that breaches twice in a row is masked 30 clocks after the period ends
  const long end = period.open + latency::kFramer + size - 1;
  uint32_t breach = 0;
  for (int lane = 0; lane < lanes; ++lane) {
    const LaneStats &s = period.stats[lane];
    if (s.sat > period.cfg.sat_limit || s.drop > period.cfg.drop_limit ||
        lane_variance(s, log2n) < period.cfg.var_floor)
      breach |= 1u << lane;
  }
  const uint32_t masked = breach & breach_history_;
  breach_history_ = breach;
  if (masked) mask_events_.push_back({end + latency::kMaskSet, masked, 0});

  // Coarse frequency over the unmasked lanes, stored under the period's tag
  int64_t lag_i = 0, lag_q = 0, long_i = 0, long_q = 0;
  for (int lane = 0; lane < lanes; ++lane) {
    if ((period.mask >> lane) & 1) continue;
    lag_i = wrap_signed(lag_i + lag[lane].i, 48);
    lag_q = wrap_signed(lag_q + lag[lane].q, 48);
    long_i = wrap_signed(long_i + lag[lane].long_i, 48);
    long_q = wrap_signed(long_q + lag[lane].long_q, 48);
  }
  const uint32_t coarse = coarse_frequency(lag_i, lag_q, long_i, long_q);
  coarse_posts_.push_back({end + latency::kCoarse, period.tag, coarse, true});
  if (world_.scenario.integer("show_tone", 0))
    std::printf("[model] period %u tag %d: coarse frequency 0x%08x from R (%lld, %lld) and P (%lld, %lld)\n",
                period.number, period.tag, coarse, (long long)lag_i, (long long)lag_q, (long long)long_i,
                (long long)long_q);

  // Canceller estimates, frequency loop and release
  if (st.state == 0) return;
  const int64_t half = int64_t(1) << (log2n - 1);
  std::vector<int64_t> estimate_i(lanes), estimate_q(lanes);
  for (int lane = 0; lane < lanes; ++lane) {
    estimate_i[lane] = std::min<int64_t>(65535, std::max<int64_t>(-65536, (z1_i[lane] + z2_i[lane] + half) >> log2n));
    estimate_q[lane] = std::min<int64_t>(65535, std::max<int64_t>(-65536, (z1_q[lane] + z2_q[lane] + half) >> log2n));
    if (!((period.dropout | period.saturation) >> lane & 1)) {
      st.amp_i[lane] = estimate_i[lane];
      st.amp_q[lane] = estimate_q[lane];
    }
  }
  if ((period.dropout | period.saturation) & ~period.mask) return;
  int64_t sum_i = 0, sum_q = 0;
  uint64_t level = 0;
  for (int lane = 0; lane < lanes; ++lane) {
    if ((period.mask >> lane) & 1) continue;
    uint64_t folded = 0;
    for (int64_t v : {z1_i[lane], z1_q[lane], z2_i[lane], z2_q[lane]})
      folded |= uint64_t(v ^ (v >> 28)) & ((1ull << 29) - 1);
    const int h = highest_bit(folded);
    const int u = std::max(0, h - 14);
    const int64_t a_i = z1_i[lane] >> u, a_q = z1_q[lane] >> u, b_i = z2_i[lane] >> u, b_q = z2_q[lane] >> u;
    sum_i += (b_i * a_i + b_q * a_q) * (int64_t(1) << (2 * u));
    sum_q += (b_q * a_i - b_i * a_q) * (int64_t(1) << (2 * u));
    level += uint64_t(estimate_i[lane] * estimate_i[lane] + estimate_q[lane] * estimate_q[lane]);
  }
  uint32_t frequency = st.frequency;
  int state = st.state;
  if (sum_i != 0 || sum_q != 0) {
    const int64_t theta = tone_angle(sum_i, sum_q);
    const int gain = int((period.cfg.tone_ctrl >> 4) & 15);
    const int64_t step = (theta * (int64_t(1) << (17 - log2n))) >> gain;
    frequency = uint32_t(uint64_t(int64_t(frequency) + step));
    const int64_t magnitude = theta < 0 ? -theta : theta;
    if (magnitude < 1024) state = 2;
    else if (state == 2 && magnitude >= 4096) state = 1;
  }
  const uint32_t power = level > 0xffffffffull ? 0xffffffffu : uint32_t(level);
  st.release_count = power < period.cfg.tone_release ? st.release_count + 1 : 0;
  const uint32_t release_periods = std::max(1u, (period.cfg.tone_ctrl >> 8) & 15);
  bool clear = false;
  if (st.release_count >= release_periods) {
    state = 0;
    clear = true;
  }
  if (world_.scenario.integer("show_tone", 0))
    std::printf("[model] period %u: tone state %d -> %d, frequency 0x%08x -> 0x%08x, level %u, D (%lld, %lld) at "
                "%.1f, lane 0 Z1 (%lld, %lld) Z2 (%lld, %lld)\n",
                period.number, st.state, state, st.frequency, frequency, power, (long long)sum_i, (long long)sum_q,
                std::atan2(double(sum_q), double(sum_i)) * 32768.0 / M_PI, (long long)z1_i[0], (long long)z1_q[0],
                (long long)z2_i[0], (long long)z2_q[0]);
  st.pending_change_clock = end + latency::kToneLoop;
  st.pending_frequency = frequency;
  st.pending_state = state;
  st.pending_clear = clear;
}

// Value of a tag from the latest post that reached it by a clock
static const Model::TagValue *tag_value(const std::vector<Model::TagValue> &posts, int tag, long clock) {
  const Model::TagValue *latest = nullptr;
  for (const auto &post : posts)
    if (post.tag == tag && post.clock <= clock && (!latest || post.clock >= latest->clock)) latest = &post;
  return latest;
}

uint32_t Model::coarse_at(int tag, long clock, bool *stored) const {
  const TagValue *post = tag_value(coarse_posts_, tag, clock);
  if (stored) *stored = post != nullptr;
  return post ? post->value : 0;
}

bool Model::overflow_at(int tag, long clock, bool *known) const {
  const TagValue *post = tag_value(overflow_posts_, tag, clock);
  if (known) *known = post != nullptr && post->known;
  return post && post->value;
}

// A hint from bw_excise may start the canceller at the next sop
void Model::tone_hint(long clock, uint32_t bin, int log2n, bool enabled, int tag) {
  IngressState &st = ingress_;
  const uint32_t size = 1u << log2n;

  // Read the overflow bit of the hint's tag
  bool known = false;
  const bool overflowed = overflow_at(tag, clock, &known);
  if (!known)
    notes += "tone: the overflow bit of tag " + std::to_string(tag) + " is undefined at the hint in clock " +
             std::to_string(clock) + ", taken as clear\n";
  if (world_.scenario.integer("show_tone", 0))
    std::printf("[model] hint bin %u tag %d at clock %ld, overflowed %d, canceller state %d\n", bin, tag, clock,
                int(overflowed), st.state);

  // Test the start
  if (st.state == 0 && enabled && st.have_hint && clock - st.hint_clock <= long(size + size / 2)) {
    const uint32_t previous = st.hint_bin;
    bool start = true;
    uint32_t frequency = 0;
    if (overflowed || st.hint_overflow) {
      bool stored = false;
      frequency = coarse_at(tag, clock, &stored);
      if (!stored)
        notes += "tone: no coarse frequency stored under tag " + std::to_string(tag) + " at the hint in clock " +
                 std::to_string(clock) + ", taken as zero\n";
    } else if (bin == previous) {
      frequency = previous << (32 - log2n);
    } else if (bin == ((previous + 1) & (size - 1))) {
      frequency = (2 * previous + 1) << (31 - log2n);
    } else if (bin == ((previous - 1) & (size - 1))) {
      frequency = (2 * bin + 1) << (31 - log2n);
    } else {
      start = false;
    }
    if (start) {
      st.start_pending = true;
      st.start_hint_clock = clock;
      st.start_frequency = frequency;
      st.start_coarse = overflowed || st.hint_overflow;
      st.start_tag = tag;
    }
  }

  // Keep the last hint
  st.have_hint = true;
  st.hint_bin = bin;
  st.hint_clock = clock;
  st.hint_overflow = overflowed;
}

// A frame is exact when every sop that enters bw_fft before its last bin leaves is on its grid
bool Model::frame_exact(size_t index) const {
  const Period &period = periods_[index];
  const long size = 1l << period.log2n;
  const long first = latency::fft_input(period.open);
  const long last_bin = first + size - 1 + latency::fft(period.log2n);
  for (size_t next = index + 1; next < periods_.size(); ++next) {
    const long sop = latency::fft_input(periods_[next].open);
    if (sop > last_bin) break;
    if ((sop - first) % size != 0) return false;
  }
  return true;
}

void Model::transform(Period &period) {
  for (size_t lane = 0; lane < period.lanes.size(); ++lane) {
    auto &x = period.lanes[lane];
    x.resize(1u << period.log2n);
    bool overflow = false;
    fft_frame(x, period.log2n, period.cfg.fft_scale, overflow);
    if (overflow) period.overflow |= 1u << lane;
  }
}

// Zero the strongest bins across all lanes, in arrival order
void Model::excise(Period &period, bool complete) {
  const int size = 1 << period.log2n;
  const int lanes = int(period.lanes.size());
  std::vector<uint64_t> power(size, 0);
  for (int j = 0; j < size; ++j) {
    uint64_t sum = 0;
    for (int lane = 0; lane < lanes; ++lane) {
      if ((period.mask >> lane) & 1) continue;
      const Sample &x = period.lanes[lane][j];
      sum += uint64_t(int64_t(x.i) * x.i + int64_t(x.q) * x.q);
    }
    power[j] = sum >> 8;
  }
  struct Candidate {
    uint64_t power;
    int position;
  };
  std::vector<Candidate> candidates;
  std::vector<bool> zeroed(size, false);
  const bool enabled = period.cfg.excise_enable & 1;
  const uint64_t ratio = period.cfg.excise_ratio;
  uint32_t zero_count = 0, over = 0;
  uint32_t reserve = uint32_t(prior_list_.size());
  for (int j = 0; j < size; ++j) {
    uint64_t ahead = 0, behind = 0;
    for (int o = 1; o <= 8; ++o) {
      if (j + o < size) ahead += power[j + o];
      if (j - o >= 0) behind += power[j - o];
    }
    uint64_t mean;
    if (j < 8) mean = ahead >> 3;
    else if (j >= size - 8) mean = behind >> 3;
    else mean = (ahead + behind) >> 4;
    const bool candidate = enabled && power[j] * 256 > ratio * mean;
    const uint32_t bin = bit_reverse(uint32_t(j), period.log2n);
    const bool prior = std::find(prior_list_.begin(), prior_list_.end(), bin) != prior_list_.end();
    if (candidate) candidates.push_back({power[j], j});
    if (prior) {
      if (candidate) {
        zeroed[j] = true;
        ++zero_count;
      }
      --reserve;
    } else if (candidate) {
      if (zero_count + reserve < 16) {
        zeroed[j] = true;
        ++zero_count;
      } else {
        ++over;
      }
    }
  }
  for (int j = 0; j < size; ++j)
    if (zeroed[j])
      for (int lane = 0; lane < lanes; ++lane) period.lanes[lane][j] = {0, 0};
  if (!complete) return;
  if (over) irq_at(9, latency::excise_input(period.open, period.log2n) + size - 1 + latency::kExcise, 1);
  std::stable_sort(candidates.begin(), candidates.end(),
                   [](const Candidate &a, const Candidate &b) { return a.power > b.power; });
  prior_list_.clear();
  for (size_t i = 0; i < candidates.size() && i < 16; ++i)
    prior_list_.push_back(bit_reverse(uint32_t(candidates[i].position), period.log2n));
  excise_stat_ = zero_count | (over << 16);

  // Hint the strongest zeroed bin to the tone canceller
  int strongest = -1;
  for (int j = 0; j < size; ++j)
    if (zeroed[j] && (strongest < 0 || power[j] > power[strongest])) strongest = j;
  if (strongest >= 0) {
    const long clock = latency::tone_hint(period.open, period.log2n);
    hints_.push_back({clock, bit_reverse(uint32_t(strongest), period.log2n), period.log2n, tone_enabled_at(clock),
                      period.tag});
  }
}

// Beams, reference, inverse transform and window of one period
void Model::beams(Period &period) {
  const int size = 1 << period.log2n;
  const int lanes = int(period.lanes.size());
  const int slots = world_.slots;
  const auto &bank = covariance.weights(period);
  std::vector<std::vector<Sample>> beam(slots, std::vector<Sample>(size));
  std::vector<Sample> lane_bins(lanes);
  std::vector<uint32_t> weights(lanes);
  for (int p = 0; p < size; ++p) {
    const uint32_t k = bit_reverse(uint32_t(p), period.log2n);
    const uint32_t subband = k >> (period.log2n - 3);
    for (int lane = 0; lane < lanes; ++lane) lane_bins[lane] = period.lanes[lane][p];
    const Sample reference = zc_reference(period.cfg.zc, k, period.log2n);
    for (int slot = 0; slot < slots; ++slot) {
      const uint8_t entry = period.sweep[slot];
      Sample value{0, 0};
      if (entry & 4) {
        const uint32_t direction = 16 * (entry & 3) + uint32_t(slot);
        for (int lane = 0; lane < lanes; ++lane) weights[lane] = bank[(direction << 7) | (uint32_t(lane) << 3) | subband];
        value = beam_sum(lane_bins.data(), weights.data(), lanes, period.mask, int(period.cfg.beam_shift),
                         period.beam_saturation);
      }
      beam[slot][p] = zc_multiply(value, reference, period.zc_saturation);
    }
  }
  const uint32_t w0 = period.cfg.win_start;
  period.window.assign(slots, std::vector<Sample>(1024));
  std::vector<Sample> time;
  std::vector<bool> clipped;
  int first_clipped = -1, last_clipped = -1;
  for (int slot = 0; slot < slots; ++slot) {
    bool saturated = false;
    ifft_frame(beam[slot], period.log2n, time, saturated, &clipped);
    for (int j = 0; j < 1024 && w0 + j < uint32_t(size); ++j) {
      period.window[slot][j] = time[w0 + j];
      if (!clipped[w0 + j]) continue;
      first_clipped = first_clipped < 0 ? j : std::min(first_clipped, j);
      last_clipped = std::max(last_clipped, j);
    }
    if (saturated) period.ifft_saturation = true;
  }

  // Only the window rounding raises the saturation event, in the clock of the bin
  if (first_clipped >= 0)
    irq_run(4, latency::window_bin(period.open, period.log2n, lanes, w0 + first_clipped),
            latency::window_bin(period.open, period.log2n, lanes, w0 + last_clipped), true);
  period.first_window_bin = latency::window_bin(period.open, period.log2n, lanes, w0) + latency::kPdap;
  for (auto &lane : period.lanes) std::vector<Sample>().swap(lane);
}

struct Peak {
  uint32_t power;
  int bin;
};

static void find_peaks(const std::vector<uint32_t> &power, std::vector<Peak> &list) {
  list.clear();
  std::vector<Peak> all;
  for (int j = 0; j < 1024; ++j) {
    const uint32_t left = j > 0 ? power[j - 1] : 0;
    const uint32_t right = j < 1023 ? power[j + 1] : 0;
    if (power[j] > left && power[j] >= right) all.push_back({power[j], j});
  }
  std::stable_sort(all.begin(), all.end(), [](const Peak &a, const Peak &b) { return a.power > b.power; });
  for (size_t i = 0; i < all.size() && i < 8; ++i) list.push_back(all[i]);
}

// Detection, PDAP accumulation with epochs and drains, and snapshots
void Model::detect_and_accumulate() {
  const int slots = world_.slots;
  floors_.assign(slots, 0);
  std::vector<std::vector<std::vector<uint32_t>>> bank(
      slots, std::vector<std::vector<uint32_t>>(4, std::vector<uint32_t>(1024, 0)));
  std::vector<std::vector<bool>> empty(slots, std::vector<bool>(4, true));
  std::vector<std::vector<uint32_t>> added(slots, std::vector<uint32_t>(4, 0));
  std::vector<std::vector<uint32_t>> last_number(slots, std::vector<uint32_t>(4, 0));
  std::vector<std::vector<uint64_t>> last_stamp(slots, std::vector<uint64_t>(4, 0));
  uint32_t epoch_periods = 0;
  long draining_until = -1;       // last clock of the drain, earliest estimate
  long draining_slack = 0;
  long draining_nominal = -1;     // the same with the drain started after the window's last bin
  long draining_from = -1;
  size_t next_command = 0;
  const bool held = world_.scenario.has("dram_stall") || world_.scenario.has("dram_blackout");

  // A host memory that answers a burst after up to latency clocks and holds few bursts at once can't
  // take a beat per clock, and it slows the drain like a stall, by up to this factor
  const auto latency = world_.scenario.words("dram_latency");
  const long latency_max = latency.empty() ? 0 : long(parse_integer(latency.back()));
  const long outstanding = std::max(1ll, world_.scenario.integer("dram_outstanding", 16));
  const long slowdown = (16 + latency_max + 16 * outstanding - 1) / (16 * outstanding);
  const bool stalls = held || slowdown > 1;
  const long stall_factor = std::max(4l, slowdown);
  const bool show = world_.scenario.integer("show_periods", 0) != 0;

  auto drain = [&](long decided, long window_end, bool window_adds = true) {
    int directions = 0;
    for (int hi = 0; hi < 4; ++hi)
      for (int s = 0; s < slots; ++s) {
        if (empty[s][hi]) continue;
        ++directions;
        std::vector<Beat> record(129, Beat{});
        Beat &header = record[0];
        beat_set(header, 3, 0, 2);
        beat_set(header, 7, 4, uint64_t(s));
        beat_set(header, 13, 8, uint64_t(16 * hi + s));
        beat_set(header, 63, 32, epoch_count_);
        beat_set(header, 95, 64, added[s][hi]);
        beat_set(header, 127, 96, last_number[s][hi]);
        beat_set(header, 191, 128, last_stamp[s][hi]);
        for (int j = 0; j < 1024; ++j) record[1 + j / 8][j % 8] = bank[s][hi][j];
        expected_.drain.push_back(record);
        empty[s][hi] = true;
        added[s][hi] = 0;
      }
    ++epoch_count_;
    epoch_periods = 0;
    draining_from = decided + 1;
    const long start = std::max(decided + 1, window_end + 1);

    // A window that adds to no slot writes no word, so the drain can start at its decision
    const long earliest = window_adds ? start : decided + 1;
    draining_until = earliest + 129l * directions;
    draining_nominal = start + 129l * directions;
    const long unstalled = std::max(decided, window_end) + 10 + 129l * directions + 2;
    drain_spans.push_back({decided, earliest + 129l * directions - 1, unstalled, directions});
    draining_slack = 16 + (start - earliest) + (stalls ? 129l * directions * stall_factor + 2000 : 0) +
                     long(world_.scenario.integer("drain_slack", 0));
    if (show)
      notes += "epoch end decided at " + std::to_string(decided) + ", " + std::to_string(directions) +
               " directions, draining until about " + std::to_string(draining_until) + "\n";
  };

  for (size_t index = 0; index < periods_.size(); ++index) {
    Period &period = periods_[index];
    const bool has_window = period.complete() && period.cfg.win_start + 1024 <= (1u << period.log2n);
    if (!has_window) {
      if (period.triggered && !period.cancelled) period.klass = kInvalid;
      continue;
    }
    const long first = period.first_window_bin;
    const long window_end = first + 1023;

    // Epoch commands that reach bw_pdap before this window
    while (next_command < epoch_commands_.size() && epoch_commands_[next_command] < first) {
      const long command = epoch_commands_[next_command++];
      if (command <= draining_until) continue;

      // Near the drain's end the command is lost if the drain still runs. A drain at the command holds
      // no period after the ones added so far, so the ring's records of this epoch number decide it. A
      // command that the ring does not decide, as after a stop of the drain channel, is taken as the
      // command beyond the drain's earliest end.
      if (command <= draining_until + draining_slack) {
        uint32_t latest = 0;
        for (int s = 0; s < slots; ++s)
          for (int hi = 0; hi < 4; ++hi)
            if (!empty[s][hi]) latest = std::max(latest, last_number[s][hi]);

        // With every direction empty a taken command writes no record and the next drain has the next
        // epoch number
        const auto seen = observed_drains_.find(epoch_count_);
        const bool next_seen = observed_drains_.count(epoch_count_ + 1) != 0;
        int taken = -1;
        if (latest == 0) taken = seen != observed_drains_.end() ? 0 : (next_seen ? 1 : -1);
        else if (seen != observed_drains_.end()) taken = seen->second <= latest;
        const std::string where = "epoch command in clock " + std::to_string(command) + " (epoch " +
                                  std::to_string(epoch_count_) + ", last period added " + std::to_string(latest) +
                                  ") falls near a drain's end, ";
        if (taken < 0) notes += where + "taken, which the drain ring does not show\n";
        else notes += where + (taken ? "taken" : "lost") + " as the drain ring shows\n";
        if (!taken) continue;
      }
      drain(command, command);
    }

    // Classify the period at its first window bin
    const bool invalid = period.invalid() || !period.triggered;
    bool paused = false;
    if (!invalid && draining_from >= 0 && first >= draining_from) {
      if (first <= draining_until - 16) paused = true;
      else if (first <= draining_until + draining_slack) {
        period.paused_uncertain = true;
        const auto seen = observed_paused_.find(period.number);
        paused = seen != observed_paused_.end() ? seen->second : first <= draining_nominal - 16;
        notes += "period " + std::to_string(period.number) + " is close to the drain end, class taken from its records\n";
      }
    }
    period.paused = paused;
    if (period.triggered) period.klass = invalid ? kInvalid : (paused ? kPaused : kValid);
    if (show) {
      const auto seen = observed_paused_.find(period.number);
      notes += "period " + std::to_string(period.number) + ": first window bin at " + std::to_string(first) +
               ", class " + std::to_string(int(period.klass)) + ", records " +
               (seen == observed_paused_.end() ? "none" : (seen->second ? "paused" : "not paused")) + ", opened at " +
               std::to_string(period.open) + ", sweep step " + std::to_string(period.step) + "\n";
    }

    // Power, floor and peaks of every slot
    const uint32_t tail_shift = (period.cfg.det_ctrl >> 4) & 3;
    const int tail = 64 << tail_shift;
    std::vector<std::vector<uint32_t>> power(slots, std::vector<uint32_t>(1024));
    for (int s = 0; s < slots; ++s) {
      uint64_t tail_sum = 0;
      for (int j = 0; j < 1024; ++j) {
        const Sample &x = period.window[s][j];
        power[s][j] = uint32_t(int64_t(x.i) * x.i + int64_t(x.q) * x.q);
        if (j >= 1024 - tail) tail_sum += power[s][j];
      }
      const uint32_t floor = uint32_t(tail_sum >> (6 + tail_shift));
      const bool enabled = period.sweep[s] & 4;
      if (invalid || !enabled) continue;
      floors_[s] = floor;
      if (!(period.cfg.det_ctrl & 1)) continue;
      std::vector<Peak> list;
      find_peaks(power[s], list);
      int count = 0;
      for (const auto &peak : list)
        if (uint64_t(peak.power) * 256 > uint64_t(period.cfg.det_thresh) * floor) ++count;
      for (int rank = 0; rank < count; ++rank) {
        Beat record{};
        beat_set(record, 3, 0, 1);
        beat_set(record, 7, 4, uint64_t(s));
        beat_set(record, 13, 8, 16 * (period.sweep[s] & 3) + uint64_t(s));
        beat_set(record, 16, 14, uint64_t(rank));
        beat_set(record, 17, 17, paused);
        beat_set(record, 31, 24, period.set);
        beat_set(record, 63, 32, period.number);
        beat_set(record, 127, 64, period.timestamp);
        beat_set(record, 137, 128, uint64_t(list[rank].bin));
        beat_set(record, 155, 144, period.cfg.win_start);
        beat_set(record, 191, 160, list[rank].power);
        beat_set(record, 223, 192, floor);
        beat_set(record, 227, 224, uint64_t(count));
        expected_.path.push_back(record);
        expected_.path_period_end.push_back(period.open + (1l << period.log2n) - 1);
        ++path_count_;
      }
    }

    // Snapshots of the selected slots
    if (!invalid) {
      for (int entry = 0; entry < 4; ++entry) {
        const uint32_t selection = (period.cfg.snap_sel >> (5 * entry)) & 31;
        const int slot = int(selection & 15);
        if (!(selection & 16) || slot >= slots) continue;
        std::vector<Beat> record(129, Beat{});
        Beat &header = record[0];
        beat_set(header, 3, 0, 3);
        beat_set(header, 7, 4, uint64_t(slot));
        beat_set(header, 13, 8, 16 * (period.sweep[slot] & 3) + uint64_t(slot));
        beat_set(header, 17, 17, paused);
        beat_set(header, 31, 24, period.set);
        beat_set(header, 63, 32, period.number);
        beat_set(header, 127, 64, period.timestamp);
        beat_set(header, 139, 128, period.cfg.win_start);

        // A cut window keeps the body beats whose bins and the 8 after them arrived, and is zero beyond
        const int seen = window_bins_seen(index);
        beat_set(header, 18, 18, seen < 1024);
        for (int j = 0; j < 1024; ++j)
          if (8 * (j / 8) + 16 <= seen || seen == 1024) record[1 + j / 8][j % 8] = pack(period.window[slot][j]);
        if (seen < 1024)
          notes += "period " + std::to_string(period.number) + ": snapshot window cut after " + std::to_string(seen) +
                   " bins\n";
        expected_.snap.push_back(record);
        expected_.snap_period_index.push_back(int(index));
      }
    }

    // Accumulate valid periods into the enabled slots
    if (invalid || paused) continue;
    for (int s = 0; s < slots; ++s) {
      if (!(period.sweep[s] & 4)) continue;
      const int hi = period.sweep[s] & 3;
      for (int j = 0; j < 1024; ++j) {
        uint32_t &value = bank[s][hi][j];
        if (empty[s][hi]) {
          value = power[s][j];
          continue;
        }
        const uint64_t sum = uint64_t(value) + power[s][j];
        if (sum > 0xffffffffull) {
          value = 0xffffffffu;
          if (pdap_saturations_ != 0xffffffffu) ++pdap_saturations_;
        } else {
          value = uint32_t(sum);
        }
      }
      empty[s][hi] = false;
      ++added[s][hi];
      last_number[s][hi] = period.number;
      last_stamp[s][hi] = period.timestamp;
    }
    ++epoch_periods;

    // An epoch ends by count with this window, or by a command during it
    // The epoch length is used in its applied form, not the period's copy
    uint32_t epoch_len = 0;
    for (const auto &change : epoch_lengths_)
      if (change.first < first) epoch_len = change.second;
    bool window_adds = false;
    for (int s = 0; s < slots; ++s) window_adds = window_adds || (period.sweep[s] & 4);
    if (epoch_len != 0 && epoch_periods >= epoch_len) {
      drain(first, window_end, window_adds);
    } else if (next_command < epoch_commands_.size() && epoch_commands_[next_command] <= window_end &&
               epoch_commands_[next_command] > draining_until) {
      drain(epoch_commands_[next_command++], window_end, window_adds);
    }
  }

  // Commands after the last window end the epoch at once
  while (next_command < epoch_commands_.size()) {
    const long command = epoch_commands_[next_command++];
    if (command > draining_until) drain(command, command);
  }
}

// Coherent averaging, the carrier-offset tracker and the coherent records
void Model::coherent() {
  struct Direction {
    int state = 0;  // 0 empty, 1 accumulating, 2 ready
    uint32_t count = 0;
    int k = 0;
    int sum_k = 0;  // k of the block whose sums the accumulators hold
    bool reference = false;
    CoherentEntry entries[4];
    uint32_t first_number = 0, last_number = 0;
    uint64_t first_stamp = 0, last_stamp = 0;
    uint32_t frequency = 0;
    int mode = 0;
    bool locked = false;
    bool lock_doubt = false;
    long ready_clock = 0;     // the record can start from this clock
    bool scheduled = false;
    long handover_earliest = 0, handover_latest = 0;
    std::vector<int32_t> sum_i, sum_q;
  };
  struct PendingError {
    size_t window;
    long final_lo, final_hi;
    int16_t value;
    bool tracking;
    bool discarded;
  };
  std::vector<Direction> directions(64);
  for (auto &direction : directions) {
    direction.sum_i.assign(1024, 0);
    direction.sum_q.assign(1024, 0);
  }
  CoherentCounts &counts = coherent_counts;
  CoherentTracker tracker;
  int previous_mode = -1;
  uint32_t previous_mask = 0;
  std::vector<PendingError> errors;
  size_t next_final = 0;
  int16_t last_error = 0;
  bool locked = false;
  uint32_t below_run = 0, above_run = 0;
  long engine_earliest = 0, engine_latest = 0;
  int round_robin = 63;
  const bool show = world_.scenario.integer("show_periods", 0) != 0;

  // Hand the ready records to bw_dma in round-robin order, one at a time, for records that start before a
  // clock. The earliest chain moves one beat per clock from the first clock the record can start, and the
  // latest chain starts 16 clocks late and moves three beats in four clocks, with no wait on the writer.
  auto schedule_until = [&](long limit) {
    for (;;) {
      long first_ready = -1;
      for (const auto &direction : directions)
        if (direction.state == 2 && !direction.scheduled &&
            (first_ready < 0 || direction.ready_clock < first_ready))
          first_ready = direction.ready_clock;
      if (first_ready < 0) return;
      const long start = std::max(engine_earliest, first_ready);
      if (start >= limit) return;
      int chosen = -1;
      for (int step = 1; step <= 64 && chosen < 0; ++step) {
        const int d = (round_robin + step) % 64;
        if (directions[d].state == 2 && !directions[d].scheduled && directions[d].ready_clock <= start) chosen = d;
      }
      Direction &direction = directions[chosen];
      direction.scheduled = true;
      direction.handover_earliest = start + 128;

      // A written record was taken before the host memory took its last beat. A dropped one never waits.
      const auto written = observed_coherent_.find({chosen, direction.first_number});
      direction.handover_latest = written != observed_coherent_.end()
                                      ? written->second
                                      : std::max(engine_latest, direction.ready_clock) + 16 + 172;
      engine_earliest = direction.handover_earliest + 1;
      engine_latest = direction.handover_latest + 1;
      round_robin = chosen;

      // Build the record as the drain rounds it
      std::vector<Beat> record(129, Beat{});
      Beat mask{};
      uint32_t limited_bins = 0;
      for (int j = 0; j < 1024; ++j) {
        bool limited_i = false, limited_q = false;
        const Sample out{coherent_round(direction.sum_i[j], direction.k, limited_i),
                         coherent_round(direction.sum_q[j], direction.k, limited_q)};
        if (limited_i || limited_q) ++limited_bins;
        record[1 + j / 8][j % 8] = pack(out);
      }
      Beat &header = record[0];
      beat_set(header, 3, 0, 4);
      beat_set(header, 7, 4, uint64_t(chosen % 16));
      beat_set(header, 13, 8, uint64_t(chosen));
      beat_set(header, 15, 14, uint64_t(direction.mode));
      beat_set(header, 19, 16, uint64_t(direction.k));
      beat_set(header, 20, 20, direction.locked);
      beat_set(header, 31, 21, limited_bins);
      beat_set(header, 63, 32, direction.first_number);
      beat_set(header, 95, 64, direction.last_number);
      beat_set(header, 159, 96, direction.first_stamp);
      beat_set(header, 223, 160, direction.last_stamp);
      beat_set(header, 255, 224, direction.frequency);
      if (direction.lock_doubt) beat_set(mask, 20, 20, 1);
      expected_.coherent.push_back(record);
      expected_.coherent_mask.push_back(mask);
      ++counts.records;
    }
  };

  // Land the errors that are final by a clock, with the lock rules of COH_LOCK as applied then
  auto finish_errors = [&](long clock) {
    for (; next_final < errors.size() && errors[next_final].final_lo < clock; ++next_final) {
      const PendingError &error = errors[next_final];
      last_error = error.value;
      if (!error.tracking) continue;
      uint32_t lock = 546 | (8 << 16);
      for (const auto &change : coherent_locks_)
        if (change.first <= error.final_lo) lock = change.second;
      const uint32_t threshold = lock & 0xffff;
      const uint32_t needed = std::max(1u, (lock >> 16) & 0xff);
      const uint32_t magnitude = uint32_t(std::abs(int32_t(error.value)));
      if (magnitude < threshold) {
        ++below_run;
        above_run = 0;
        if (below_run >= needed) locked = true;
      } else {
        ++above_run;
        below_run = 0;
        if (above_run >= needed && locked) {
          locked = false;
          irq_events.push_back({10, error.final_lo, error.final_hi + latency::kIrqSlack, error.final_lo,
                                error.final_hi + latency::kIrqSlack, true});
        }
      }
    }
  };

  // Window starts in order, and the ones that abort the blocks in progress
  std::vector<size_t> seen;
  std::vector<bool> aborts;
  uint32_t mask_before = 0;
  for (size_t index = 0; index < periods_.size(); ++index) {
    const Period &period = periods_[index];
    if (period.samples <= long(period.cfg.win_start)) continue;
    seen.push_back(index);
    aborts.push_back(period.break_flag || period.mask != mask_before);
    mask_before = period.mask;
  }

  // Whether a block of direction d that started at window start w would reach its 2^k-th observation
  auto would_finish = [&](size_t w, int d, int k) {
    uint32_t count = 0;
    for (size_t next = w; next < seen.size(); ++next) {
      if (next > w && aborts[next]) return false;
      const Period &period = periods_[seen[next]];
      const int slot = d % 16;
      const uint8_t entry = slot < world_.slots ? period.sweep[slot] : 0;
      const bool observes = (period.cfg.coh_ctrl & 1) && !(period.invalid() || !period.triggered) &&
                            (entry & 4) && 16 * (entry & 3) + slot == d;
      if (observes && ++count == (1u << k)) return true;
    }
    return false;
  };

  size_t window_index = 0;
  for (size_t index = 0; index < periods_.size(); ++index) {
    Period &period = periods_[index];
    const long w0 = period.cfg.win_start;
    if (period.samples <= long(w0)) continue;
    const long start = latency::window_bin(period.open, period.log2n, world_.lanes, w0);
    const long last_bin = start + 1023;
    const uint32_t ctrl = period.cfg.coh_ctrl;
    const int mode = ((ctrl >> 8) & 3) == 3 ? 0 : int((ctrl >> 8) & 3);

    // An error whose final clock can fall on either side of this window start leaves the lock in doubt
    counts.lock_doubt_at_start = false;
    for (size_t e = next_final; e < errors.size(); ++e)
      if (errors[e].tracking && errors[e].final_lo < start && errors[e].final_hi >= start)
        counts.lock_doubt = counts.lock_doubt_at_start = true;
    finish_errors(start);
    schedule_until(start);

    // Tracker, with the error of the window two window starts back
    if (period.break_flag)
      for (auto &error : errors) error.discarded = true;
    const PendingError *due = nullptr;
    for (const auto &error : errors)
      if (error.window + 2 == window_index && !error.discarded) due = &error;
    const bool first_tracking = mode == 2 && previous_mode != 2;

    // Take the locked pair of shifts when it is enabled and the errors final before this window start left
    // the tracker locked
    const uint32_t locked_loop = period.cfg.coh_loop_locked;
    const bool narrow = mode == 2 && ((locked_loop >> 16) & 1) && locked;
    if (mode == 2 && ((locked_loop >> 16) & 1) && counts.lock_doubt_at_start &&
        (locked_loop & 0x1f1f) != (period.cfg.coh_loop & 0x1f1f)) {
      ++counts.guesses;
      notes += "coherent: the lock state at the window start of period " + std::to_string(period.number) +
               " picks the loop shifts, and an error's final clock leaves it open\n";
    }
    const uint32_t loop = narrow ? locked_loop : period.cfg.coh_loop;
    coherent_advance(tracker, mode, first_tracking, due != nullptr, due ? due->value : 0, period.cfg.coh_seed,
                     int(loop & 31), int((loop >> 8) & 31));
    previous_mode = mode;
    if (mode != 2) {
      locked = false;
      below_run = above_run = 0;
    }
    int32_t c = 0, sn = 0;
    coherent_phasor(tracker.theta, c, sn);

    // Abort on a break or a change of the lane mask, before the observations
    if (period.break_flag || period.mask != previous_mask) {
      for (auto &direction : directions) {
        direction.reference = false;
        for (auto &entry : direction.entries) entry.used = false;
        if (direction.state != 1) continue;
        direction.state = 0;
        ++counts.aborted;
      }
    }
    previous_mask = period.mask;

    const bool invalid = period.invalid() || !period.triggered;
    int64_t detect_i = 0, detect_q = 0;
    bool contribution = false;
    CoherentEntryEvents entry_events;
    int compared = 0;
    const uint32_t gate = period.cfg.coh_gate & 0xffff;
    const bool long_term = (period.cfg.coh_gate >> 16) & 1;
    const int ref_shift = int((period.cfg.coh_gate >> 17) & 7);
    if ((ctrl & 1) && !invalid && !period.window.empty()) {
      for (int slot = 0; slot < world_.slots; ++slot) {
        const uint8_t entry = period.sweep[slot];
        if (!(entry & 4)) continue;
        const int d = 16 * (entry & 3) + slot;
        Direction &direction = directions[d];
        ++counts.observations;

        // A ready direction is empty once its record's last beat has been taken before this clock. The
        // earliest chain rules out an earlier handover. A record of this direction that starts with this
        // period shows the handover, and the latest chain rules it in: the clock in which the host memory took
        // the last beat of a written record, or, for a record that was dropped, the chain of records at three
        // beats in four clocks, each starting 16 clocks after the one before. A record lost to a stop or a
        // restart of channel 3 may have waited, so a decision that needs it is noted as a guess.
        if (direction.state == 2) {
          bool empty = false;
          if (direction.scheduled && direction.handover_earliest < start) {
            const bool written = observed_coherent_.count({d, direction.first_number}) != 0;
            if (observed_coherent_.count({d, period.number})) {
              empty = true;
            } else {
              empty = direction.handover_latest < start;

              // A block that started here would have been written, so the observation was skipped
              const int k = int(std::min(8u, (ctrl >> 4) & 15));
              const bool decided_ready = !empty && coherent_all_written_ && would_finish(window_index, d, k);
              if ((!empty && !decided_ready) || (empty && !written && coherent_stopped_)) {
                ++counts.guesses;
                notes += "coherent: direction " + std::to_string(d) + " in period " + std::to_string(period.number) +
                         (empty ? " taken as empty" : " taken as still ready") + ", which the ring does not decide\n";
              }
            }
          }
          if (!empty) {
            ++counts.skipped;
            continue;
          }
          direction.state = 0;
        }

        // Start a block, latching k
        const bool reference = direction.reference;
        const uint32_t held = direction.state == 1 ? direction.count : (1u << direction.sum_k);
        if (direction.state == 0) {
          direction.state = 1;
          direction.count = 0;
          direction.k = int(std::min(8u, (ctrl >> 4) & 15));
          direction.first_number = period.number;
          direction.first_stamp = period.timestamp;
          direction.scheduled = false;
          ++counts.blocks;
        }

        // De-rotate, detect against the sums before the add, and accumulate
        const bool first = direction.count == 0;
        for (int j = 0; j < 1024; ++j) {
          const Sample r = coherent_rotate(period.window[slot][j], c, sn);
          if (reference && long_term) {
            if (coherent_reference_bin(r, j, direction.sum_i[j], direction.sum_q[j], held, gate, ref_shift,
                                       direction.entries, detect_i, detect_q, &entry_events)) {
              contribution = true;
              ++compared;
            }
          } else if (reference &&
                     coherent_detect(r, direction.sum_i[j], direction.sum_q[j], held, gate, detect_i, detect_q)) {
            contribution = true;
          }
          direction.sum_i[j] = int32_t(sign_extend(uint64_t(int64_t(first ? 0 : direction.sum_i[j]) + r.i), 25));
          direction.sum_q[j] = int32_t(sign_extend(uint64_t(int64_t(first ? 0 : direction.sum_q[j]) + r.q), 25));
        }
        direction.reference = true;
        ++counts.observed;
        if (++direction.count < (1u << direction.k)) continue;

        // The block is complete
        direction.state = 2;
        direction.sum_k = direction.k;
        direction.last_number = period.number;
        direction.last_stamp = period.timestamp;
        direction.frequency = tracker.frequency;
        direction.mode = mode;
        direction.locked = locked;
        direction.lock_doubt = counts.lock_doubt;
        direction.ready_clock = last_bin + 1;
      }
    }
    if (contribution) {
      errors.push_back({window_index, last_bin + 2, last_bin + 160, coherent_cordic(detect_i, detect_q), mode == 2,
                        false});
    }
    if (show)
      notes += "coherent: period " + std::to_string(period.number) + " window start " + std::to_string(start) +
               ", mode " + std::to_string(mode) + ", theta " + std::to_string(tracker.theta) + ", f " +
               std::to_string(int32_t(tracker.frequency)) + (contribution ? ", error " +
               std::to_string(errors.back().value) : std::string()) + (locked ? ", locked" : "") +
               (long_term ? ", reference bins " + std::to_string(compared) + " compared, " +
                                std::to_string(entry_events.taken) + " taken, " + std::to_string(entry_events.freed) +
                                " freed" : std::string()) + "\n";
    ++window_index;
  }

  // Every ready direction is handed over by the end of the run
  finish_errors(1l << 60);
  schedule_until(1l << 60);
  for (const auto &direction : directions) counts.open += direction.state == 1;

  auto &r = expected_.registers;
  r[reg::kCohFreq] = tracker.frequency;
  r[reg::kCohPhase] = tracker.theta;
  r[reg::kCohError] = uint32_t(int32_t(last_error));
  r[reg::kCohBlocks] = counts.blocks;
  r[reg::kCohBlocks + 4] = counts.observed;
  r[reg::kCohBlocks + 8] = counts.skipped;
  r[reg::kCohBlocks + 12] = counts.aborted;
  expected_.register_mask[reg::kCohStatus] = counts.lock_doubt ? 0xfffffffeu : 0xffffffffu;
  r[reg::kCohStatus] = locked;

  // A guessed skip can hide a block, which a later break can abort, and its phase detector contribution,
  // so the counts and the tracker are not compared then
  if (counts.guesses)
    for (uint32_t address : {reg::kCohBlocks, reg::kCohBlocks + 4, reg::kCohBlocks + 8, reg::kCohBlocks + 12,
                             reg::kCohFreq, reg::kCohPhase, reg::kCohError, reg::kCohStatus})
      expected_.register_mask[address] = 0;
}

void Model::finish_registers() {
  auto &r = expected_.registers;
  for (const auto &period : periods_) {
    if (period.klass == kValid) ++counters_[1];
    if (period.klass == kInvalid) ++counters_[2];
    if (period.klass == kPaused) ++counters_[3];
  }
  counters_[0] = uint32_t(triggers_);
  for (int i = 0; i < 8; ++i) r[reg::kTriggers + 4 * i] = counters_[i];
  r[reg::kPathCount] = path_count_;
  r[reg::kEpochCount] = epoch_count_;
  r[reg::kPdapSat] = pdap_saturations_;
  r[reg::kLaneMask] = lane_mask_final_;
  r[reg::kToneStatus] = uint32_t(ingress_.pending_change_clock >= 0 ? ingress_.pending_state : ingress_.state);
  r[reg::kToneFreq] = ingress_.pending_change_clock >= 0 ? ingress_.pending_frequency : ingress_.frequency;
  r[reg::kExciseStat] = excise_stat_;
  for (int s = 0; s < world_.slots; ++s) r[reg::kSlotFloor + 4 * s] = floors_[s];

  // Lane statistics of the last complete period
  for (auto it = periods_.rbegin(); it != periods_.rend(); ++it) {
    if (!it->complete()) continue;
    for (int lane = 0; lane < world_.lanes; ++lane) {
      const LaneStats &s = it->stats[lane];
      r[reg::kLanePower + 16 * lane] = uint32_t(s.power >> it->log2n);
      r[reg::kLanePower + 16 * lane + 4] = lane_variance(s, it->log2n);
      r[reg::kLanePower + 16 * lane + 8] = (s.sat & 0xffff) | ((s.drop & 0xffff) << 16);
    }
    break;
  }
}

void Model::run() {
  frame_periods();
  std::vector<std::pair<long, uint32_t>> sets;
  for (size_t i = 0; i < periods_.size(); ++i) {
    Period &period = periods_[i];
    sets.clear();
    for (const auto &event : mask_events_) sets.push_back({event.cycle, event.set});
    period.mask = mask_at(unmask_cycles_, unmask_lanes_, sets, period.open + latency::kFramer + latency::kMaskPost);
    condition(period);
    if (keep_conditioned) period.conditioned = period.lanes;
    covariance.decide(period);

    // bw_fft posts every frame, and the bit of its tag holds from the next clock
    const long post = latency::fft_post(period.open, period.log2n, period.samples) + 1;
    const long cov_end = latency::excise_input(period.open, period.log2n) + period.samples - 1 + latency::kExcise;
    if (!period.complete()) {
      covariance.train(period, false, cov_end);
      for (auto &lane : period.lanes) std::vector<Sample>().swap(lane);
      overflow_posts_.push_back({post, period.tag, 0, false});

      // The bins of a cut window are undefined, so they may raise the saturation event
      const long w0 = period.cfg.win_start;
      if (period.samples > w0) {
        const long last = std::min<long>(period.samples, w0 + 1024) - 1;
        irq_run(4, latency::window_bin(period.open, period.log2n, world_.lanes, w0),
                latency::window_bin(period.open, period.log2n, world_.lanes, last), false);
        irq_events.back().last_lo = irq_events.back().lo;
      }
      continue;
    }
    transform(period);
    overflow_posts_.push_back({post, period.tag, uint32_t((period.overflow & ~period.mask) != 0), frame_exact(i)});
    excise(period, true);
    const bool element_fault = period.slip_mark || period.cut || period.cancelled || !period.fft_exact ||
                               ((period.dropout | period.saturation | period.overflow) & ~period.mask) != 0 ||
                               period.mask == 0xffffu >> (16 - world_.lanes);
    covariance.train(period, !element_fault, cov_end);
    beams(period);
  }
  sets.clear();
  for (const auto &event : mask_events_) sets.push_back({event.cycle, event.set});
  lane_mask_final_ = mask_at(unmask_cycles_, unmask_lanes_, sets, 1l << 60);

  // The masked event needs a lane that was clear in the clock before
  for (const auto &event : mask_events_)
    if (event.set & ~mask_at(unmask_cycles_, unmask_lanes_, sets, event.cycle - 1)) irq_at(3, event.cycle);
  detect_and_accumulate();
  coherent();
  finish_registers();
  covariance.finish(expected_.registers, irq_events, periods_);
  notes += covariance.notes;
}

}  // namespace bw
