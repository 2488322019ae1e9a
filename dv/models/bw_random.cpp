// Scenario generator for the random top-level tests

#include "bw_random.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "bw_common.h"

namespace bw {

namespace {

constexpr uint64_t kRingBase[3] = {0x100000000ull, 0x200000000ull, 0x300000000ull};
constexpr uint32_t kRingSize[3] = {0x10000, 4128 * 64, 4128 * 256};
constexpr uint64_t kCoherentBase = 0x400000000ull;
constexpr uint32_t kCoherentSize = 4128 * 256;
constexpr uint64_t kCovarianceBase = 0x500000000ull;
constexpr uint32_t kCovarianceRecord = 1120;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

std::string real(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.4f", value);
  return text;
}

std::string number(long value) { return std::to_string(value); }

struct Event {
  long period;
  long offset;
  std::string text;
};

class Drawer {
 public:
  Drawer(Scenario &scenario, uint64_t seed, int lanes, int slots, int log2n_max)
      : scn_(scenario), rng_(seed * 0x9e3779b97f4a7c15ull + 12345), lanes_(lanes), slots_(slots),
        log2n_max_(log2n_max) {}

  void draw() {
    stream();
    reference();
    channel();
    faults();
    settings();
    schedule();
    triggers();
    memory();
    commits();
    if (scn_.integer("random_coherent", 0)) coherent();
    if (scn_.integer("random_covariance", 0)) covariance();
    finish_events();
  }

 private:
  double uniform(double low, double high) { return low + (high - low) * rng_.uniform(); }
  long between(long low, long high) { return low + long(rng_.below(uint32_t(high - low + 1))); }
  bool chance(double probability) { return rng_.chance(probability); }
  void set(const std::string &key, const std::string &value) { scn_.set(key, value); }
  void add(const std::string &key, const std::string &value) { scn_.add(key, value); }
  void event(long period, long offset, const std::string &text) { events_.push_back({period, offset, text}); }
  void write(long period, long offset, uint32_t address, uint64_t value) {
    event(period, offset, "write " + hex(address) + " " + hex(value));
  }

  // Draw the size, the length and the window start
  void stream() {
    log2n_ = int(between(10, log2n_max_));
    size_ = 1l << log2n_;
    // A covariance run needs rounds of at least eight training periods and a solve of seven
    if (scn_.integer("random_covariance", 0)) periods_ = between(40, 64);
    else if (lanes_ <= 4) periods_ = between(8, 12);
    else periods_ = log2n_ == 10 ? between(7, 9) : (log2n_ == 11 ? between(5, 6) : between(4, 5));
    set("log2n", number(log2n_));
    set("periods", number(periods_));
    set("watchdog", number(3000000));
    win_start_ = chance(0.7) ? 0 : between(0, size_ - 1024);
    set("win_start", number(win_start_));
  }

  // Draw the Zadoff-Chu set of the channel and the registers
  void reference() {
    static const std::vector<long> primes[3] = {{1021, 1019, 1013, 997, 883, 739, 509},
                                                {2039, 2029, 2017, 1999, 1543, 1021},
                                                {4093, 4091, 4079, 3989, 3067, 2039}};
    const auto &list = primes[log2n_ - 10];
    prime_ = chance(0.6) ? list[0] : list[rng_.below(uint32_t(list.size()))];
    const long root = between(1, prime_ - 1);
    const long first_bin = chance(0.5) ? 0 : between(0, size_ - 1);
    long length = prime_;
    const double pick = rng_.uniform();
    if (pick < 0.2) length = size_;
    else if (pick < 0.4) length = between(prime_ / 2, size_);
    const long shift = chance(0.5) ? 0 : between(0, prime_ - 1);
    set("zc", number(root) + " " + number(prime_) + " " + number(first_bin) + " " + number(length) + " " +
                  number(shift));
    set("zc_amp", hex(between(0x8000, 0xffff)));
  }

  // Draw paths, noise, offsets and a tone or none
  void channel() {
    set("seed", number(long(rng_.below(1u << 30))));
    tone_ = chance(0.3);
    const double clip = chance(0.05) ? 4.0 : 0.0;
    set("rms_dbfs", real(tone_ ? uniform(-34.0, -26.0) + clip : uniform(-22.0, -10.0) + clip));
    if (chance(0.8)) set("snr_db", real(uniform(5.0, 35.0)));
    if (chance(0.3)) set("dc", number(between(-80, 80)) + " " + number(between(-80, 80)));
    const double shift_pick = rng_.uniform();
    if (shift_pick < 0.2) set("dc_shift", number(between(4, 12)));
    else if (shift_pick < 0.3) set("dc_shift", "0");
    if (chance(0.2)) set("cfo", real(uniform(-0.05, 0.05)));
    if (chance(0.25)) set("carrier_ratio", real(uniform(5.0, 20.0)));

    const long count = between(1, 4);
    for (long p = 0; p < count; ++p) {
      double delay = double(win_start_ + between(0, 1000));
      if (chance(0.5)) delay += uniform(0.05, 0.95);
      const double gain = p == 0 ? 0.0 : uniform(-12.0, -1.0);
      std::string line = real(delay) + " " + real(gain) + " " + real(uniform(-180.0, 180.0)) + " " +
                         real(uniform(-50.0, 50.0));
      if (chance(0.2)) line += " " + real(uniform(-0.03, 0.03));
      add("path", line);
    }

    if (tone_) {
      double frequency = double(between(0, size_ - 1));
      const double kind = rng_.uniform();
      if (kind < 0.5) frequency += 0.5;
      else if (kind < 0.75) frequency += uniform(0.05, 0.95);
      add("tone", real(frequency) + " " + real(uniform(10.0, 20.0)) + " " + real(uniform(-40.0, 40.0)) + " " +
                      real(uniform(-180.0, 180.0)));
      if (chance(0.8)) set("excise_ratio", hex(0x1000));
      if (chance(0.5)) {
        set("tone_ctrl", hex(0x0401 | (uint32_t(between(0, 2)) << 4)));
        set("tone_release", hex(0x100));
      }
    } else if (chance(0.2)) {
      set("excise_ratio", hex(between(0x800, 0x4000)));
    }
  }

  // Draw dead, stuck and dropped lanes, and the lane health limits
  void faults() {
    if (chance(0.5)) {
      set("var_floor", hex(between(0x100, 0x1000)));
      set("drop_limit", number(between(0, 20)));
      set("sat_limit", number(between(0, 100)));
      health_ = true;
    }
    if (!chance(0.35)) return;
    const long count = between(1, 2);
    for (long f = 0; f < count; ++f) {
      const long lane = between(0, lanes_ - 1);
      const long first = between(0, periods_ - 1);
      const long last = first + between(0, 2);
      const double kind = rng_.uniform();
      if (kind < 0.3) {
        add("fault", "dead " + number(lane) + " " + number(first) + " " + number(last) + " 0 " + number(size_));
      } else if (kind < 0.55) {
        add("fault", "stuck " + number(lane) + " " + number(first) + " " + number(last) + " 0 " + number(size_) +
                         " " + number(between(-2047, 2046)));
      } else {
        const long sample = chance(0.2) ? size_ - 1 : between(0, size_ - 1);
        add("fault", "dropout " + number(lane) + " " + number(first) + " " + number(last) + " " + number(sample) +
                         " " + number(between(1, 40)));
      }
    }
    if (health_ && chance(0.5)) write(between(periods_ / 2, periods_ - 1), between(0, size_ / 2), 0x064,
                                      (1u << lanes_) - 1);
  }

  // Draw gains, detection, snapshots and epochs
  void settings() {
    const uint32_t all = uint32_t(size_ - 1);
    const uint32_t base = (1u << (log2n_ - 5)) - 1;
    const double pick = rng_.uniform();
    uint32_t scale = base;

    // A tone adds up coherently in its bin, so it needs nearly every stage halved
    if (tone_) scale = pick < 0.5 ? all >> 1 : all;
    else if (pick < 0.25) scale = (base << 1) | 1;
    else if (pick < 0.35) scale = all;
    else if (pick < 0.4) scale = base >> 1;
    set("fft_scale", hex(scale & all));
    const long shift = lanes_ <= 4 ? 2 : 4;
    set("beam_shift", number(tone_ ? shift - 1 + between(-1, 0) : shift + between(0, 1)));
    det_enabled_ = chance(0.9);
    set("det_ctrl", hex((det_enabled_ ? 1 : 0) | (uint32_t(between(0, 3)) << 4)));
    set("det_thresh", hex(between(0x300, 0x2000)));
    set("snap_sel", hex(snap_selection()));
    const long epoch = chance(0.3) ? 0 : between(1, 4);
    epochs_ = epoch != 0;
    set("epoch_len", number(epoch));
    if (chance(0.2)) {
      event(between(1, periods_), between(0, size_ - 1), "epoch_end");
      epochs_ = true;
    }
    set("tolerance", number(tolerance_ = between(1, 8)));
  }

  uint32_t snap_selection() {
    uint32_t selection = 0;
    for (int entry = 0; entry < 4; ++entry)
      if (entry == 0 || chance(0.5)) {
        const uint32_t slot = entry == 0 ? uint32_t(between(0, slots_ - 1)) : uint32_t(between(0, 15));
        selection |= (16u | slot) << (5 * entry);
      }
    return selection;
  }

  // Draw sweep steps of 16 entries. The testbench programs the directions of these steps only.
  void schedule() {
    const long steps = between(1, 4);
    for (long step = 0; step < steps; ++step) {
      std::string line;
      for (int slot = 0; slot < 16; ++slot) {
        const long entry = chance(0.85) ? 4 + between(0, 3) : between(0, 3);
        line += (slot ? " " : "") + number(entry);
        if (slot < slots_) programmed_[16 * (entry & 3) + slot] = true;
      }
      add("sched", line);
    }
  }

  // Draw half a sweep step that names programmed directions only, since the codebook holds
  // whatever the RAM held before for the others
  uint32_t step_half(int first_slot) {
    uint32_t value = 0;
    for (int s = 0; s < 8; ++s) {
      const int slot = first_slot + s;
      uint32_t entry = uint32_t(between(0, 3));
      if (slot < slots_ && chance(0.85)) {
        std::vector<uint32_t> choices;
        for (uint32_t hi = 0; hi < 4; ++hi)
          if (programmed_[16 * hi + slot]) choices.push_back(4 | hi);
        if (!choices.empty()) entry = choices[rng_.below(uint32_t(choices.size()))];
      }
      value |= entry << (4 * s);
    }
    return value;
  }

  // Move, drop or add a strobe, and disable for a moment
  void triggers() {
    const long period = between(1, periods_ - 1);
    const double pick = rng_.uniform();
    if (pick < 0.15) {
      add("trigger_offset", number(period) + " " + number(between(-tolerance_, tolerance_)));
    } else if (pick < 0.23) {
      const long outside = tolerance_ + between(1, 5);
      add("trigger_offset", number(period) + " " + number(chance(0.5) ? outside : -outside));
    } else if (pick < 0.31) {
      add("trigger_drop", number(period));
    } else if (pick < 0.36) {
      add("trigger_extra", number(256 + period * size_ + between(size_ / 4, 3 * size_ / 4)));
    }
    if (chance(0.05)) {
      const long offset = between(0, size_ / 2);
      event(period, offset, "enable 0");
      event(period, offset + 300, "enable 1");
    }
  }

  // Draw host memory timing, ring sizes and an occasional error response
  void memory() {
    const long latency = between(2, 12);
    set("dram_latency", number(latency) + " " + number(latency + between(0, 60)));
    if (chance(0.35))
      set("dram_stall", real(uniform(0.1, 0.5)) + " " + real(uniform(0.1, 0.5)) + " " + real(uniform(0.0, 0.3)));
    if (chance(0.3)) set("dram_outstanding", number(between(1, 8)));
    const long config = lanes_ <= 4 ? 1500 : 70000;
    // A blackout holds records back for longer than the latency target allows
    if (chance(0.1)) {
      add("dram_blackout", number(config + between(0, periods_ * size_)) + " " + number(between(500, 3000)));
      set("latency_limit", "0");
    }

    uint32_t sizes[3] = {kRingSize[0], kRingSize[1], kRingSize[2]};
    if (chance(0.15)) sizes[0] = 32 * uint32_t(between(16, 64));
    if (chance(0.1)) sizes[1] = 4128 * uint32_t(between(1, 8));
    if (chance(0.15)) sizes[2] = 4128 * uint32_t(between(2, 6));
    if (sizes[0] != kRingSize[0] || sizes[1] != kRingSize[1] || sizes[2] != kRingSize[2])
      for (int channel = 0; channel < 3; ++channel)
        add("ring", number(channel) + " " + hex(kRingBase[channel] >> 4) + " " + hex(sizes[channel]));

    if (!chance(0.12)) return;
    std::vector<int> channels;
    if (det_enabled_) channels.push_back(0);
    if (epochs_) channels.push_back(1);
    channels.push_back(2);
    const int channel = channels[rng_.below(uint32_t(channels.size()))];
    uint64_t offset = 0;
    if (channel == 0) offset = 32ull * uint64_t(between(0, 15));
    else offset = 4128ull * uint64_t(between(0, channel == 1 ? 1 : 2)) + 32ull * uint64_t(between(0, 128));
    const uint64_t address = kRingBase[channel] + offset % sizes[channel];
    add("dram_error", std::string(chance(0.8) ? "SLVERR " : "DECERR ") + hex(address) + " " + hex(address + 32) + " 1");
    set("error_channel", number(channel));
    if (chance(0.5)) event(between(periods_ / 2, periods_ - 1), between(0, size_ - 1), "ring_restart " + number(channel));
  }

  // Add shadow writes and commits in mid-run
  void commits() {
    const long count = between(1, 3);
    for (long c = 0; c < count; ++c) {
      const long period = between(1, periods_ - 1);
      long offset = between(0, size_ - 400);
      const long writes = between(0, 3);
      for (long w = 0; w < writes; ++w, offset += 10) shadow_write(period, offset);
      // Swap banks once, since the old bank stays busy for a while after the swap
      if (lanes_ <= 4 && !swapped_ && chance(0.1)) {
        event(period, offset, "codebook 0 " + number(between(1, 2)));
        write(period, offset + 1, 0x0c0, 0);
        swapped_ = true;
        bus_periods_.push_back(period);
        offset += 2;
      }
      event(period, offset, "commit");
    }
  }

  void shadow_write(long period, long offset) {
    switch (rng_.below(12)) {
      case 0:
        write(period, offset, 0x140, chance(0.1) ? between(size_ - 1023, 4095) : between(0, size_ - 1024));
        break;
      case 1: write(period, offset, 0x148, between(0x300, 0x2000)); break;
      case 2: write(period, offset, 0x14c, snap_selection()); break;
      case 3: write(period, offset, 0x0c4, between(1, 5)); break;
      case 4: write(period, offset, 0x100, between(1, prime_ - 1)); break;
      case 5: write(period, offset, 0x110, between(0, prime_ - 1)); break;
      case 6: write(period, offset, 0x104, prime_ == 509 ? 503 : prime_ - 2 * between(1, 3)); break;
      case 7: write(period, offset, 0x150, between(0, 4)); break;
      case 8: write(period, offset, 0x020, ((1u << (log2n_ - 5)) - 1) | (chance(0.5) ? 0x100 : 0)); break;
      case 9: write(period, offset, 0x01c, between(1, 8)); break;
      case 10: write(period, offset, 0x0cc, between(1, 4)); break;
      default: {
        const long half = between(0, 1);
        write(period, offset, 0x0d0 + 8 * between(0, 3) + 4 * half, step_half(int(8 * half)));
        break;
      }
    }
  }

  // Draw coherent averaging on top, after every other key, so that the draws above stay as they were.
  // The seed is the channel's offset, a near miss or zero.
  void coherent() {
    const double offset = scn_.real("cfo", 0.0);
    const long k = between(0, 3);
    const long mode = between(0, 2);
    set("coh_ctrl", hex(1u | uint32_t(k) << 4 | uint32_t(mode) << 8));
    long seed = std::lround(offset * 4294967296.0);
    if (chance(0.3)) seed += between(-40000000, 40000000);
    else if (chance(0.3)) seed = 0;
    set("coh_seed", number(seed));
    if (chance(0.3)) set("coh_loop", hex(uint32_t(between(1, 4)) | uint32_t(between(2, 6)) << 8));

    // Give channel 3 a small ring now and then, after the other three
    if (chance(0.2)) {
      if (scn_.all("ring").empty())
        for (int channel = 0; channel < 3; ++channel)
          add("ring", number(channel) + " " + hex(kRingBase[channel] >> 4) + " " + hex(kRingSize[channel]));
      add("ring", "3 " + hex(kCoherentBase >> 4) + " " + hex(4128 * uint32_t(between(1, 4))));
    }

    // Change k or the mode in mid-run, which aborts the blocks in progress
    if (chance(0.4)) {
      const long period = between(2, periods_ - 1);
      const long offset_in_period = between(0, size_ - 400);
      write(period, offset_in_period,
            0x180, 1u | uint32_t(between(0, 3)) << 4 | uint32_t(between(0, 2)) << 8);
      event(period, offset_in_period + 10, "commit");
    }

    // An occasional error on a coherent burst
    if (chance(0.1)) {
      const uint64_t address = kCoherentBase + 32ull * uint64_t(between(0, 128));
      add("dram_error", std::string("SLVERR ") + hex(address) + " " + hex(address + 32) + " 1");
      add("error_channel", "3");
    }

    // Gate the detector and narrow the loop once locked now and then, drawn last for the same reason
    if (chance(0.3)) set("coh_gate", number(between(1, 3000)));
    if (chance(0.3))
      set("coh_loop_locked", hex(0x10000u | uint32_t(between(2, 6)) | uint32_t(between(3, 9)) << 8));

    // Enable the long-term reference where the base scenario asks for it, drawn after everything else so
    // that the scenarios without it draw as before. A commit of COH_GATE alone may clear or change it.
    if (scn_.integer("random_reference", 0)) {
      auto gate = [&](bool enable) {
        const uint32_t threshold = chance(0.2) ? 0u : uint32_t(between(1, 3000));
        const uint32_t shift = uint32_t(between(0, 7));
        return threshold | (enable ? 1u << 16 : 0u) | shift << 17;
      };
      set("coh_gate", hex(gate(true)));
      if (chance(0.5)) {
        const long period = between(2, periods_ - 1);
        const long offset_in_period = between(0, size_ - 400);
        const bool enable = chance(0.5);
        write(period, offset_in_period, 0x1b4, gate(enable));
        event(period, offset_in_period + 10, "commit");
      }
    }
  }

  // Draw covariance estimation and nulling on top, after every other key, as the coherent draw does.
  // Estimation is always on, and the rest of the covariance settings, the interferers, the quiet
  // periods and the covariance events are drawn here.
  void covariance() {
    const bool averaging = chance(0.3);
    if (averaging) coherent();

    nulling_ = chance(0.75);
    hold_ = chance(0.2);
    mode_ = chance(0.35) ? 1 : 0;
    block_log2_ = draw_block_log2();
    load_ = between(0, 15);
    set("cov_ctrl", hex(cov_control()));
    set("weight_amp", chance(0.8) ? "16384" : "32767");
    if (chance(0.5)) set("irq_enable", hex(0x1bff));
    std::string summary = "mode " + number(mode_) + ", m " + number(block_log2_) + ", L " + number(load_) +
                          ", nulling " + (nulling_ ? "on" : "off") + ", hold " + (hold_ ? "on" : "off") + ", " +
                          number(periods_) + " periods" + (averaging ? ", coherent averaging" : "");

    interferers(summary);
    quiet_spans(summary);
    cov_commits(summary);
    bank_swap(summary);
    lane_mask(summary);
    covariance_ring(summary);

    // Reset in the first third, because the configuration after it takes about 16 periods and only the
    // periods after it are compared. The configuration puts bank 1 in use, so a rewrite of bank 1 is not
    // drawn with a reset.
    if (!swap_back_ && chance(0.35)) {
      const long period = between(8, periods_ / 3);
      event(period, between(0, size_ - 1), "reset_access " + number(between(2, 16)));
      bus_periods_.push_back(period);
      summary += ", reset in period " + number(period);
    }

    // Reads of the set number and status, compared with the model's timeline
    const long reads = between(2, 6);
    for (long r = 0; r < reads; ++r)
      event(between(4, periods_ - 1), between(0, size_ - 1), chance(0.5) ? "read 0x1c8 0" : "read 0x1cc 0");
    window_reads(summary);
    std::printf("[harness] covariance draw: %s\n", summary.c_str());
  }

  long draw_block_log2() {
    const double pick = rng_.uniform();
    return pick < 0.5 ? 0 : (pick < 0.75 ? 1 : (pick < 0.85 ? 2 : between(3, 7)));
  }

  uint32_t cov_control() const {
    return 1u | uint32_t(nulling_) << 1 | uint32_t(hold_) << 2 | uint32_t(mode_) << 3 | uint32_t(block_log2_) << 4 |
           uint32_t(load_) << 8;
  }

  // Draw 0 to 2 wideband interferers and scale the signal so that the lanes stay well clear of clipping,
  // since one saturated code keeps a period out of training
  void interferers(std::string &summary) {
    const long sources = between(0, 2);
    double total = 1.0;
    for (long s = 0; s < sources; ++s) {
      const double power = uniform(6.0, 25.0);
      std::string line = real(power) + " " + real(uniform(-70.0, 70.0));
      const bool band = chance(0.25), span = chance(0.25);

      // A span of periods needs a band, so a white source with a span names the whole band
      if (band || span) {
        const long low = band ? between(-size_ / 2, size_ / 4) : -size_ / 2;
        const long high = band ? std::min(low + between(size_ / 8, size_ / 4), size_ / 2 - 1) : size_ / 2 - 1;
        line += " " + number(low) + " " + number(high);
      }
      if (span) {
        const long first = between(0, periods_ / 2);
        line += " " + number(first) + " " + number(first + between(4, periods_));
      }
      add("interferer", line);
      total += std::pow(10.0, power / 10.0);
    }
    if (sources) set("rms_dbfs", real(uniform(-26.0, -16.0) - 10.0 * std::log10(total)));
    summary += ", " + number(sources) + " interferers";
  }

  // Mark spans of periods quiet, with the transmitter silent in them. In mode 1 only these periods train.
  void quiet_spans(std::string &summary) {
    const long spans = mode_ == 1 ? between(1, 3) : (chance(0.35) ? 1 : 0);
    if (!spans) return;
    const long length = periods_ / spans;
    for (long k = 0; k < spans; ++k) {
      const long first = k * length + between(1, length / 3);
      const long last = std::min(first + between(3, std::max(3l, 2 * length / 3)), periods_ - 2);
      const long offset = between(0, size_ - 400);
      write(first, offset, 0x1c4, 1);
      event(first, offset + 10, "commit");
      write(last, offset, 0x1c4, 0);
      event(last, offset + 10, "commit");
      add("silent", number(first + 1) + " " + number(last));
      summary += ", quiet periods " + number(first + 1) + " to " + number(last);
    }
  }

  // Commit other covariance settings in mid-run: m, L, hold, nulling (a discard when cleared) or the
  // training mode (an abort)
  void cov_commits(std::string &summary) {
    const long count = between(1, 3);
    std::vector<long> at;
    for (long c = 0; c < count; ++c) at.push_back(between(4, periods_ - 4));
    std::sort(at.begin(), at.end());
    for (long period : at) {
      const uint32_t kind = rng_.below(5);
      if (kind == 0) block_log2_ = draw_block_log2();
      else if (kind == 1) load_ = between(0, 15);
      else if (kind == 2) hold_ = !hold_;
      else if (kind == 3) nulling_ = !nulling_;
      else mode_ ^= 1;
      const long offset = between(0, size_ - 400);
      write(period, offset, 0x1c0, cov_control());
      event(period, offset + 10, "commit");
      summary += ", COV_CTRL " + hex(cov_control()) + " in period " + number(period);
    }
  }

  // Swap to bank 0, which the testbench programs before the stream, and now and then rewrite bank 1 and
  // swap back. Programming all 64 directions holds the control bus for about 16 periods, so the events
  // after the rewrite run late.
  void bank_swap(std::string &summary) {
    if (swapped_ || !chance(0.5)) return;
    swapped_ = true;
    set("spare_bank", number(between(0, 2)));
    swap_period_ = between(std::min(24l, periods_ / 2), std::max(periods_ / 2, periods_ - 16));
    const long offset = between(0, size_ - 400);
    write(swap_period_, offset, 0x0c0, 0);
    event(swap_period_, offset + 10, "commit");
    summary += ", bank swap in period " + number(swap_period_);
    swap_back_ = swap_period_ + 6 < periods_ - 6 && chance(0.4);
    if (!swap_back_) return;

    // The old bank stays busy while the periods in flight load from it
    const long rewrite = swap_period_ + 4;
    event(rewrite, 100, "codebook 1 " + number(between(1, 2)));
    bus_periods_.push_back(rewrite);
    write(rewrite, 101, 0x0c0, 1);
    event(rewrite, 110, "commit");
    summary += ", bank 1 rewritten and swapped back in period " + number(rewrite);
  }

  // Mask a dead lane by its variance and unmask it later, which aborts blocks and discards sets
  void lane_mask(std::string &summary) {
    if (!chance(0.5)) return;

    // Keep the floor below the weakest lane power that the signal and interferers leave
    set("var_floor", "100");
    const long lane = between(0, lanes_ - 1);
    const long first = between(4, periods_ - 14);
    const long last = first + between(2, 5);
    add("fault", "dead " + number(lane) + " " + number(first) + " " + number(last) + " 0 " + number(size_));
    summary += ", lane " + number(lane) + " dead in periods " + number(first) + " to " + number(last);
    if (!chance(0.7)) return;
    const long unmask = between(last + 2, last + 8);
    write(unmask, between(0, size_ - 1), 0x064, 1u << lane);
    summary += ", unmasked in period " + number(unmask);
  }

  // Give channel 4 backpressure, now and then a small ring that fills, and an occasional write error
  // with a restart. The ring lines go in channel order, so channels 0 to 3 get theirs first.
  void covariance_ring(std::string &summary) {
    if (!scn_.has("dram_stall") && chance(0.5))
      set("dram_stall", real(uniform(0.1, 0.5)) + " " + real(uniform(0.1, 0.5)) + " " + real(uniform(0.0, 0.3)));
    uint32_t size = kCovarianceRecord * 64;
    if (chance(0.4)) {
      size = kCovarianceRecord * uint32_t(between(1, 4));
      if (scn_.all("ring").empty())
        for (int channel = 0; channel < 3; ++channel)
          add("ring", number(channel) + " " + hex(kRingBase[channel] >> 4) + " " + hex(kRingSize[channel]));
      if (scn_.all("ring").size() == 3) add("ring", "3 " + hex(kCoherentBase >> 4) + " " + hex(kCoherentSize));
      add("ring", "4 " + hex(kCovarianceBase >> 4) + " " + hex(size));
      const long consumes = between(0, 3);
      for (long c = 0; c < consumes; ++c) event(between(8, periods_ - 1), between(0, size_ - 1), "consume 4");
      summary += ", channel 4 ring of " + number(size / kCovarianceRecord) + " records";
    }
    if (!chance(0.35)) return;
    const uint32_t per_lap = size / kCovarianceRecord;
    const uint64_t offset = (kCovarianceRecord * uint64_t(between(0, std::min(per_lap, 8u) - 1)) +
                             32ull * uint64_t(between(0, 34))) % size;
    const uint64_t address = kCovarianceBase + offset;
    add("dram_error", "SLVERR " + hex(address) + " " + hex(address + 32) + " 1");
    add("error_channel", "4");
    summary += ", SLVERR on channel 4 at " + hex(address);
    if (!chance(0.7)) return;
    const long restart = between(periods_ / 2, periods_ - 3);
    event(restart, between(0, size_ - 1), "ring_restart 4");
    summary += ", restart in period " + number(restart);
  }

  // Read the applied set through the codebook window, and try a write there, which is refused. The reads
  // come in the second half, where a set is most often applied, and the period is kept clear of the
  // resets and codebook programs, which change HOST_BANK.
  void window_reads(std::string &summary) {
    if (!chance(0.5)) return;
    const long period = between(periods_ / 2, periods_ - 2);
    if (std::find(bus_periods_.begin(), bus_periods_.end(), period) != bus_periods_.end()) return;
    long offset = between(0, size_ - 400);
    write(period, offset, 0x0c8, 2);
    for (int r = 0; r < 3; ++r) {
      const uint32_t index = uint32_t(between(0, 63)) << 7 | uint32_t(between(0, lanes_ - 1)) << 3 |
                             uint32_t(between(0, 7));
      event(period, offset += 10, "peek " + hex(0x8000 + 4 * index));
    }
    event(period, offset += 10, "refused_write " + hex(0x8000 + 4 * (uint32_t(between(0, 63)) << 7)) + " 0x12345678");
    write(period, offset + 10, 0x0c8, 0);
    summary += ", applied set read in period " + number(period);
  }

  // Sort the events, since the testbench runs them in the order given
  void finish_events() {
    std::stable_sort(events_.begin(), events_.end(), [](const Event &a, const Event &b) {
      return a.period != b.period ? a.period < b.period : a.offset < b.offset;
    });
    for (const auto &e : events_) add("event", number(e.period) + " " + number(e.offset) + " " + e.text);
  }

  Scenario &scn_;
  Rng rng_;
  int lanes_, slots_, log2n_max_;
  int log2n_ = 10;
  long size_ = 1024;
  long periods_ = 8;
  long prime_ = 1021;
  long win_start_ = 0;
  long tolerance_ = 4;
  bool health_ = false;
  bool tone_ = false;
  bool det_enabled_ = true;
  bool epochs_ = false;
  bool swapped_ = false;
  bool nulling_ = true;
  bool hold_ = false;
  int mode_ = 0;
  long block_log2_ = 0;
  long load_ = 0;
  long swap_period_ = -1;
  bool swap_back_ = false;
  std::vector<long> bus_periods_;
  bool programmed_[64] = {};
  std::vector<Event> events_;
};

}  // namespace

void draw_scenario(Scenario &scenario, uint64_t seed, int lanes, int slots, int log2n_max) {
  Drawer(scenario, seed, lanes, slots, log2n_max).draw();
}

}  // namespace bw
