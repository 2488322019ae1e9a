// Comparison of host memory and registers with the transaction model

#include <algorithm>
#include <array>
#include <cmath>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>

#include "../../sw/include/bw_regs.h"
#include "bw_latency.h"
#include "bw_model.h"
#include "bw_world.h"
#include "svdpi.h"

using namespace bw;

namespace {

std::map<uint32_t, uint32_t> final_registers;

constexpr uint32_t kRing = 0x200;
constexpr int kChannels = 5;
constexpr uint32_t kRecordBytes[kChannels] = {32, 4128, 4128, 4128, 32 * cov::kRecordBeats};

// Register block of a ring, with channels 3 and 4 past the record error registers
uint32_t ring_block(int channel) {
  return channel >= 3 ? 0x280 + 0x20 * uint32_t(channel - 3) : kRing + 0x20 * uint32_t(channel);
}

struct Ring {
  uint64_t base = 0;
  uint32_t size = 0;
  uint32_t write = 0;
  uint32_t drops = 0;
};

// Ring geometry from the accesses that configured it
Ring ring_of(int channel) {
  Ring ring;
  const uint32_t block = ring_block(channel);
  for (const auto &access : world().accesses) {
    if (!access.write || access.response != 0) continue;
    if (access.address == block) ring.base = (ring.base & ~0xffffffffull) | access.data;
    if (access.address == block + 4) ring.base = (ring.base & 0xffffffffull) | (uint64_t(access.data) << 32);
    if (access.address == block + 8) ring.size = access.data;
  }
  ring.base &= ~0x1full;
  ring.write = final_registers.count(block + 0x10) ? final_registers[block + 0x10] : 0;
  ring.drops = final_registers.count(block + 0x18) ? final_registers[block + 0x18] : 0;
  return ring;
}

Beat read_beat(uint64_t address) {
  Beat beat{};
  uint8_t bytes[32];
  world().dram.read(address, bytes, 32);
  for (int word = 0; word < 8; ++word)
    beat[word] = uint32_t(bytes[4 * word]) | uint32_t(bytes[4 * word + 1]) << 8 |
                 uint32_t(bytes[4 * word + 2]) << 16 | uint32_t(bytes[4 * word + 3]) << 24;
  return beat;
}

std::string hex(const Beat &beat) {
  char text[80];
  std::string out;
  for (int word = 7; word >= 0; --word) {
    std::snprintf(text, sizeof text, "%08x", beat[word]);
    out += text;
    if (word) out += "_";
  }
  return out;
}

// Records that the ring holds, oldest first, assuming that it never wrapped
int records_written(const Ring &ring, int channel) {
  const uint32_t record = kRecordBytes[channel];
  if (ring.size < record) return 0;
  const uint32_t per_lap = ring.size / record;
  return int((ring.write & 0x7fffffffu) / record + ((ring.write >> 31) ? per_lap : 0));
}

// Compare a ring with the model's records. A dropped record leaves a gap, so the ring
// must hold the model's records in order with some of them left out. The count of written
// records comes from the write responses, so that a ring can wrap any number of times.
int compare_records(const char *name, int channel, const std::vector<std::vector<Beat>> &expected, int written) {
  const Ring ring = ring_of(channel);
  const uint32_t record = kRecordBytes[channel];
  bool errors_expected = false;
  for (const auto &words : world().scenario.all("error_channel"))
    if (!words.empty() && parse_integer(words[0]) == channel) errors_expected = true;
  const int expected_count = int(expected.size());
  int mismatches = 0;
  std::printf("[check] %s ring: %d records written, %d expected, %u dropped\n", name, written, expected_count,
              ring.drops);
  if (!errors_expected && written + int(ring.drops) != expected_count) {
    std::printf("[check] MISMATCH %s: %d written + %u dropped, the model has %d records\n", name, written,
                ring.drops, expected_count);
    ++mismatches;
  }

  // After a stop, admitted records can be lost, but never more records are written or dropped than arrive
  if (errors_expected && written + int(ring.drops) > expected_count) {
    std::printf("[check] MISMATCH %s: %d written + %u dropped, more than the model's %d records\n", name, written,
                ring.drops, expected_count);
    ++mismatches;
  }
  if (ring.size < record) return mismatches;
  const uint32_t per_lap = ring.size / record;
  const int first = std::max(0, written - int(per_lap));
  const bool gaps = ring.drops != 0 || errors_expected;
  int next = 0;
  int reported = 0;
  for (int i = first; i < written; ++i) {
    const uint64_t address = ring.base + uint64_t(i % per_lap) * record;
    std::vector<Beat> seen(expected.empty() ? 1 : expected[0].size());
    for (size_t beat = 0; beat < seen.size(); ++beat) seen[beat] = read_beat(address + 32 * beat);
    int match = -1;
    const int horizon = gaps ? expected_count : std::min(expected_count, next + 1);
    for (int candidate = next; candidate < horizon; ++candidate) {
      if (expected[candidate] == seen) {
        match = candidate;
        break;
      }
      if (!gaps) break;
    }
    if (match >= 0) {
      next = match + 1;
      continue;
    }
    ++mismatches;
    if (reported++ < 6) {
      const int shown = std::min(next, expected_count - 1);
      size_t beat = 0;
      if (shown >= 0)
        while (beat + 1 < seen.size() && seen[beat] == expected[shown][beat]) ++beat;
      std::printf("[check] MISMATCH %s record %d at 0x%llx, beat %zu\n  expected %s\n  seen     %s\n", name, i,
                  (unsigned long long)(address + 32 * beat),
                  beat, shown >= 0 ? hex(expected[shown][beat]).c_str() : "nothing", hex(seen[beat]).c_str());
    }
    if (!gaps) ++next;
  }
  if (reported > 6) std::printf("[check] %d further %s mismatches not shown\n", reported - 6, name);
  return mismatches;
}

const char *register_name(uint32_t address) {
  static const std::map<uint32_t, const char *> names = {
      {0x300, "TRIGGERS"},   {0x304, "VALID"},       {0x308, "INVALID"},     {0x30c, "PAUSED"},
      {0x310, "SLIPS"},      {0x314, "CANCELLED"},   {0x318, "TABLE_FULL"},  {0x31c, "LAST_PERIOD"},
      {0x154, "PATH_COUNT"}, {0x158, "EPOCH_COUNT"}, {0x15c, "PDAP_SAT_COUNT"}, {0x060, "LANE_MASK"},
      {0x088, "EXCISE_STAT"}, {0x058, "TONE_STATUS"}, {0x05c, "TONE_FREQ"}, {0x190, "COH_FREQ"},
      {0x194, "COH_PHASE"},  {0x198, "COH_ERROR"},   {0x19c, "COH_STATUS"},  {0x1a0, "COH_BLOCKS"},
      {0x1a4, "COH_OBSERVED"}, {0x1a8, "COH_SKIPPED"}, {0x1ac, "COH_ABORTED"}, {0x1b0, "COH_WRITTEN"},
      {0x2c0, "COV_ROUNDS_DROPPED"}, {0x2c4, "COV_CLAMPED"}, {0x2c8, "COV_NONPOSITIVE"}};
  const auto found = names.find(address);
  if (found != names.end()) return found->second;
  if (address >= 0x500 && address < 0x540) return "SLOT_FLOOR";
  if (address >= 0x400 && address < 0x500) return (address & 0xf) == 0 ? "LANE_POWER" : ((address & 0xf) == 4 ? "LANE_VARIANCE" : "LANE_COUNTS");
  return "register";
}

// Peaks of the path ring that the smoke test expects
int check_expected_paths(const Model &model) {
  int failures = 0;
  const auto &lines = world().scenario.all("expect_path");
  if (lines.empty()) return 0;
  const Ring ring = ring_of(0);
  const int written = records_written(ring, 0);
  for (const auto &words : lines) {
    const int slot = int(parse_integer(words.at(0)));
    const int direction = int(parse_integer(words.at(1)));
    const int bin = int(parse_integer(words.at(2)));
    int seen = 0, right = 0;
    for (int i = 0; i < written; ++i) {
      const Beat record = read_beat(ring.base + 32ull * uint64_t(i));
      if (beat_get(record, 3, 0) != 1 || int(beat_get(record, 7, 4)) != slot || beat_get(record, 16, 14) != 0)
        continue;
      ++seen;
      if (int(beat_get(record, 13, 8)) == direction && int(beat_get(record, 137, 128)) == bin) ++right;
    }
    std::printf("[check] slot %d: %d strongest-path records, %d at direction %d and bin %d\n", slot, seen, right,
                direction, bin);
    if (seen == 0 || right != seen) {
      std::printf("[check] MISMATCH slot %d: expected the strongest path at direction %d, bin %d\n", slot, direction,
                  bin);
      ++failures;
    }
  }
  (void)model;
  return failures;
}

// Path records of the periods that the scenario names, so that a test compares those periods at all
int check_period_paths(const Model &model) {
  int failures = 0;
  const auto &lines = world().scenario.all("expect_period_paths");
  if (lines.empty()) return 0;
  const Ring ring = ring_of(0);
  const int written = records_written(ring, 0);
  for (const auto &words : lines) {
    const uint32_t number = uint32_t(parse_integer(words.at(0)));
    const int minimum = int(parse_integer(words.at(1)));
    int seen = 0, expected = 0;
    for (int i = 0; i < written; ++i) {
      const Beat record = read_beat(ring.base + 32ull * uint64_t(i));
      if (beat_get(record, 3, 0) == 1 && beat_get(record, 63, 32) == number) ++seen;
    }
    for (const auto &record : model.expected().path)
      if (beat_get(record, 63, 32) == number) ++expected;
    std::printf("[check] period %u: %d path records in the ring, %d from the model, at least %d required\n", number,
                seen, expected, minimum);
    if (seen < minimum || expected < minimum) {
      std::printf("[check] MISMATCH period %u has fewer path records than the scenario requires\n", number);
      ++failures;
    }
  }
  return failures;
}

// A record as the write pointer moves past it
struct Arrival {
  std::array<uint32_t, 2> head;  // low words of the record's first beat
  long cycle;                    // clock of the OKAY response
  long data_cycle;               // clock in which the host memory took the record's last beat
};

struct Walk {
  std::vector<Arrival> arrivals;
  std::vector<long> stops;  // response clocks of the errors that stopped the channel
  bool stopped_seen = false;
  long stop_cycle = -1;
  uint32_t stop_response = 0;
  uint64_t stop_address = 0;
};

// Follow one channel's responses in order, as the write pointer does: it moves past a record at the
// OKAY response of its last burst while the channel runs, an error stops it, and a restart runs it again.
Walk walk_channel(int channel) {
  Walk walk;
  const World &w = world();
  const uint32_t record_beats = kRecordBytes[channel] / 32;
  // Note the clock of each restart pulse, the one after the write
  std::vector<long> restarts;
  for (const auto &access : w.accesses)
    if (access.write && access.response == 0 && access.address == 0x008 && access.cycle > w.reset_cycle &&
        ((access.data >> (4 + channel)) & 1))
      restarts.push_back(w.write_clock(access) + 1);
  size_t next_restart = 0;
  bool stopped = false;
  uint32_t partial = 0;
  std::array<uint32_t, 2> head{};
  for (const auto &burst : w.dram.bursts()) {
    if (burst.id != uint32_t(channel) || burst.address_cycle <= w.reset_cycle) continue;
    while (next_restart < restarts.size() && burst.address_cycle > restarts[next_restart]) {
      stopped = false;
      partial = 0;
      ++next_restart;
    }
    if (burst.response_cycle < 0) break;
    if (burst.response >= 2) {
      if (!stopped) {
        walk.stops.push_back(burst.response_cycle);
        walk.stopped_seen = true;
        walk.stop_cycle = burst.response_cycle;
        walk.stop_response = burst.response;
        walk.stop_address = burst.address;
      }
      stopped = true;
      continue;
    }
    if (stopped) continue;
    for (const auto &beat : burst.heads) {
      if (partial == 0) head = beat;
      if (++partial == record_beats) {
        walk.arrivals.push_back({head, burst.response_cycle, burst.data_cycle});
        partial = 0;
      }
    }
  }
  return walk;
}

// Write pointer after a number of records, by the ring's own rule
uint32_t pointer_after(long records, uint32_t size, uint32_t record) {
  uint32_t pointer = 0;
  size &= ~31u;
  if (size < record || (size >> 31)) return 0;
  for (long i = 0; i < records; ++i) {
    const uint32_t offset = pointer & 0x7fffffffu;
    pointer = offset + record >= size ? (~pointer & 0x80000000u) : (pointer & 0x80000000u) | (offset + record);
  }
  return pointer;
}

// Each ring's write pointer against its OKAY responses, and the error register against the stops
int check_pointers(const std::vector<Walk> &walks) {
  int mismatches = 0;
  long last_stop = -1;
  uint32_t error = 0;
  uint64_t error_address = 0;
  for (int channel = 0; channel < kChannels; ++channel) {
    const Ring ring = ring_of(channel);
    const uint32_t block = ring_block(channel);
    const uint32_t expected = pointer_after(long(walks[channel].arrivals.size()), ring.size, kRecordBytes[channel]);
    if (final_registers.count(block + 0x10) && final_registers[block + 0x10] != expected) {
      std::printf("[check] MISMATCH ring %d write pointer 0x%08x, the OKAY responses give 0x%08x\n", channel,
                  final_registers[block + 0x10], expected);
      ++mismatches;
    }
    if (walks[channel].stopped_seen && walks[channel].stop_cycle > last_stop) {
      last_stop = walks[channel].stop_cycle;
      error = uint32_t(channel) | (walks[channel].stop_response << 4);
      error_address = walks[channel].stop_address;
    }
  }
  if (final_registers.count(0x260)) {
    const uint64_t seen_address = uint64_t(final_registers[0x264]) | (uint64_t(final_registers[0x268]) << 32);
    if (final_registers[0x260] != error || seen_address != error_address) {
      std::printf("[check] MISMATCH DMA_ERROR 0x%02x at 0x%llx, the responses give 0x%02x at 0x%llx\n",
                  final_registers[0x260], (unsigned long long)seen_address, error,
                  (unsigned long long)error_address);
      ++mismatches;
    }
  }
  return mismatches;
}

// A path record has reached memory in the clock of the OKAY response that moves the write pointer
// past it. Its latency runs from its period's last sample at the lane inputs to that clock.
int check_latency(const Model &model, const Walk &walk) {
  std::map<uint32_t, const Period *> by_number;
  for (const auto &period : model.periods()) by_number[period.number] = &period;
  const long limit = world().scenario.integer("latency_limit", 3);
  long worst = -1;
  int late = 0, measured = 0, size = 0;
  for (const auto &arrival : walk.arrivals) {
    const auto found = by_number.find(arrival.head[1]);
    if ((arrival.head[0] & 15) != 1 || found == by_number.end()) continue;
    const Period &period = *found->second;
    size = 1 << period.log2n;
    const long delay = arrival.cycle - (period.open + size - 1);
    ++measured;
    worst = std::max(worst, delay);
    if (limit > 0 && delay > limit * size) ++late;
  }
  std::printf("[check] path record latency to the OKAY response: worst %ld clocks after the period's last sample "
              "(%.2f periods, %d records)%s\n",
              worst, size ? double(worst) / size : 0.0, measured, limit > 0 ? "" : ", not checked here");
  if (late)
    std::printf("[check] MISMATCH %d path records reached memory later than %ld periods\n", late, limit);
  std::FILE *file = std::fopen((world().output_dir + "/latency.txt").c_str(), "w");
  if (file) {
    std::fprintf(file, "worst_clocks %ld\nsize %d\nworst_periods %.2f\nrecords %d\n", worst, size,
                 size ? double(worst) / size : 0.0, measured);
    std::fclose(file);
  }
  return late;
}

// Periods that each epoch drain paused
void report_drains(const Model &model) {
  const auto epochs = final_registers.find(0x158);
  const auto paused = final_registers.find(0x30c);
  if (epochs == final_registers.end() || paused == final_registers.end() || epochs->second == 0) return;
  const int size = model.periods().empty() ? 0 : 1 << model.periods().back().log2n;
  std::printf("[check] drains: %u epochs, %zu drain records, %u periods paused (%.2f per drain), N = %d\n",
              epochs->second, model.expected().drain.size(), paused->second,
              double(paused->second) / epochs->second, size);
  std::FILE *file = std::fopen((world().output_dir + "/drain.txt").c_str(), "w");
  if (file) {
    std::fprintf(file, "epochs %u\nrecords %zu\npaused %u\nsize %d\n", epochs->second,
                 model.expected().drain.size(), paused->second, size);
    std::fclose(file);
  }
}

// Write what the float chain needs: lane codes, settings, weights and snapshots
void dump_float_chain(const Model &model) {
  const World &w = world();
  const std::string dir = w.output_dir;
  std::ofstream samples(dir + "/chain_samples.bin", std::ios::binary);
  std::ofstream snaps(dir + "/chain_snapshots.bin", std::ios::binary);
  std::ofstream meta(dir + "/chain.json");
  meta << "{\n  \"lanes\": " << w.lanes << ",\n  \"slots\": " << w.slots << ",\n  \"periods\": [\n";
  const Ring ring = ring_of(2);
  const int written = records_written(ring, 2);
  std::map<uint32_t, std::vector<int>> snapshots_of;
  for (int i = 0; i < written; ++i) {
    const Beat header = read_beat(ring.base + 4128ull * uint64_t(i));
    snapshots_of[uint32_t(beat_get(header, 63, 32))].push_back(i);
  }
  bool first = true;
  long sample_offset = 0, snap_offset = 0;
  for (const auto &period : model.periods()) {
    if (!period.complete()) continue;
    const int size = 1 << period.log2n;

    // Raw lane codes straight from the stream
    for (const auto &clock : w.stream) {
      if (clock.cycle < period.open || clock.cycle >= period.open + size) continue;
      for (int lane = 0; lane < w.lanes; ++lane) {
        const int16_t code[2] = {int16_t(sign_extend(clock.words[lane] & 0xfff, 12)),
                                 int16_t(sign_extend((clock.words[lane] >> 16) & 0xfff, 12))};
        samples.write(reinterpret_cast<const char *>(code), sizeof code);
      }
    }
    std::ostringstream slots_text, weights_text, snaps_text;
    for (int s = 0; s < w.slots; ++s) {
      slots_text << (s ? ", " : "") << int(period.sweep[s]);
      for (int e = 0; e < w.lanes; ++e)
        for (int b = 0; b < 8; ++b) {
          const uint32_t d = 16 * (period.sweep[s] & 3) + uint32_t(s);
          weights_text << (s || e || b ? ", " : "") << model.codebook(int(period.cfg.beam_bank))[(d << 7) | (e << 3) | b];
        }
    }
    int count = 0;

    // Without the block's snapshots, take the model's own, to check the model against the float chain
    if (w.scenario.integer("chain_from_model", 0)) {
      for (size_t i = 0; i < model.expected().snap.size(); ++i) {
        if (beat_get(model.expected().snap[i][0], 63, 32) != period.number) continue;
        snaps_text << (count ? ", " : "") << beat_get(model.expected().snap[i][0], 7, 4);
        for (int beat = 1; beat < 129; ++beat)
          snaps.write(reinterpret_cast<const char *>(model.expected().snap[i][beat].data()), 32);
        ++count;
      }
    }
    for (int i : snapshots_of[period.number]) {
      const Beat header = read_beat(ring.base + 4128ull * uint64_t(i));
      snaps_text << (count ? ", " : "") << beat_get(header, 7, 4);
      for (int beat = 1; beat < 129; ++beat) {
        const Beat body = read_beat(ring.base + 4128ull * uint64_t(i) + 32ull * uint64_t(beat));
        snaps.write(reinterpret_cast<const char *>(body.data()), 32);
      }
      ++count;
    }
    meta << (first ? "" : ",\n") << "    {\"number\": " << period.number << ", \"log2n\": " << period.log2n
         << ", \"valid\": " << (period.klass == kValid ? 1 : 0) << ", \"open\": " << period.open
         << ", \"window_start\": " << latency::window_bin(period.open, period.log2n, w.lanes, period.cfg.win_start)
         << ", \"sample_offset\": " << sample_offset << ", \"fft_scale\": " << period.cfg.fft_scale
         << ", \"dc_shift\": " << period.cfg.dc_shift << ", \"beam_shift\": " << period.cfg.beam_shift
         << ", \"mask\": " << period.mask << ", \"zc\": [" << period.cfg.zc.root << ", " << period.cfg.zc.prime
         << ", " << period.cfg.zc.first_bin << ", " << period.cfg.zc.length << ", " << period.cfg.zc.shift << ", "
         << period.cfg.zc.amplitude << "], \"win_start\": " << period.cfg.win_start << ", \"sweep\": ["
         << slots_text.str() << "], \"weights\": [" << weights_text.str() << "], \"set\": " << int(period.set)
         << ", \"snap_offset\": " << snap_offset
         << ", \"snap_slots\": [" << snaps_text.str() << "]}";
    first = false;
    sample_offset += long(size) * w.lanes;
    snap_offset += count;
  }
  meta << "\n  ],\n  \"paths\": [";

  // Path records as written, for the strongest-path comparison
  const Ring paths = ring_of(0);
  const bool from_model = w.scenario.integer("chain_from_model", 0) != 0;
  const int path_records = from_model ? int(model.expected().path.size()) : records_written(paths, 0);
  for (int i = 0; i < path_records; ++i) {
    const Beat record = from_model ? model.expected().path[i] : read_beat(paths.base + 32ull * uint64_t(i));
    meta << (i ? ", " : "") << "[" << beat_get(record, 63, 32) << ", " << beat_get(record, 7, 4) << ", "
         << beat_get(record, 13, 8) << ", " << beat_get(record, 16, 14) << ", " << beat_get(record, 137, 128) << ", "
         << beat_get(record, 191, 160) << ", " << beat_get(record, 223, 192) << "]";
  }
  meta << "],\n  \"model_paths\": [";
  for (size_t i = 0; i < model.expected().path.size(); ++i) {
    const Beat &record = model.expected().path[i];
    meta << (i ? ", " : "") << "[" << beat_get(record, 63, 32) << ", " << beat_get(record, 7, 4) << ", "
         << beat_get(record, 13, 8) << ", " << beat_get(record, 16, 14) << ", " << beat_get(record, 137, 128) << ", "
         << beat_get(record, 191, 160) << ", " << beat_get(record, 223, 192) << "]";
  }

  // Covariance records of every set, from ring 4 where the block wrote them
  meta << "],\n  \"sets\": {";
  const Ring cov_ring = ring_of(4);
  const int cov_written = records_written(cov_ring, 4);
  const int cov_lap = cov_ring.size < kRecordBytes[4] ? 0 : int(cov_ring.size / kRecordBytes[4]);
  bool first_set = true;
  for (const auto &set : model.covariance.sets()) {
    if (set.number == 0 || set.first_used == 0) continue;
    std::ostringstream estimates;
    bool from_ring = true;
    for (int subband = 0; subband < cov::kSubbands; ++subband) {
      const std::vector<Beat> &expected = model.covariance.records()[set.records[subband]];
      std::vector<Beat> record = expected;
      bool found = false;
      for (int i = std::max(0, cov_written - cov_lap); i < cov_written && !found; ++i) {
        const uint64_t address = cov_ring.base + uint64_t(i % cov_lap) * kRecordBytes[4];
        if (read_beat(address) != expected[0]) continue;
        for (int beat = 0; beat < cov::kRecordBeats; ++beat) record[beat] = read_beat(address + 32ull * beat);
        found = true;
      }
      if (!found)
        std::printf("[check] set %u: the record of subband %d is not in ring 4, the float chain takes the model's\n",
                    set.number, subband);
      from_ring = from_ring && found;
      estimates << (subband ? ", " : "") << "[";
      for (int n = 0; n < 2 * cov::kPairs; ++n)
        estimates << (n ? ", " : "") << int32_t(record[1 + n / 8][n % 8]);
      estimates << "]";
    }
    meta << (first_set ? "" : ",") << "\n    \"" << set.number << "\": {\"loading\": " << set.load
         << ", \"from_ring\": " << int(from_ring) << ", \"covariance\": [" << estimates.str();
    first_set = false;
    meta << "], \"model_words\": [";
    for (size_t i = 0; i < set.words.size(); ++i) meta << (i ? ", " : "") << set.words[i];
    meta << "]}";
  }
  meta << "\n  },\n  \"model_only\": " << w.scenario.integer("chain_from_model", 0) << "\n}\n";
}

// Show where the block's snapshots leave the model's, bin by bin
int diagnose_snapshots(const Model &model) {
  const Ring ring = ring_of(2);
  const int written = records_written(ring, 2);
  int differing = 0;
  for (int i = 0; i < written; ++i) {
    const uint64_t address = ring.base + 4128ull * uint64_t(i);
    const Beat header = read_beat(address);
    for (const auto &record : model.expected().snap) {
      if (beat_get(record[0], 63, 32) != beat_get(header, 63, 32) ||
          beat_get(record[0], 7, 4) != beat_get(header, 7, 4))
        continue;
      int shown = 0, count = 0;
      for (int j = 0; j < 1024; ++j) {
        const uint32_t seen = read_beat(address + 32ull * uint64_t(1 + j / 8))[j % 8];
        const uint32_t expected = record[1 + j / 8][j % 8];
        if (seen == expected) continue;
        ++count;
        if (shown++ < 4)
          std::printf("[check] snapshot of period %llu slot %llu bin %d: expected (%d, %d), seen (%d, %d)\n",
                      (unsigned long long)beat_get(header, 63, 32), (unsigned long long)beat_get(header, 7, 4), j,
                      int16_t(expected & 0xffff), int16_t(expected >> 16), int16_t(seen & 0xffff),
                      int16_t(seen >> 16));
      }
      if (count) {
        std::printf("[check] snapshot of period %llu slot %llu: %d of 1,024 bins differ\n",
                    (unsigned long long)beat_get(header, 63, 32), (unsigned long long)beat_get(header, 7, 4), count);
        ++differing;
      }
    }
  }
  return differing;
}

// Coherent records of ring 3 against the model's, each found by its direction and first period, since the
// order of records from different windows depends on when the record writer takes them. Every record
// that the block handed over is written or dropped, also across an error stop or a restart, so the
// counts balance exactly, or to within one record per guessed skip, which can start or hide a block.
int compare_coherent(const Model &model, const Walk &walk) {
  const auto &expected = model.expected().coherent;
  const auto &masks = model.expected().coherent_mask;
  const Ring ring = ring_of(3);
  const int written = int(walk.arrivals.size());
  const int64_t guesses = model.coherent_counts.guesses;
  int mismatches = 0;
  std::printf("[check] coherent ring: %d records written, %zu expected, %u dropped\n", written, expected.size(),
              ring.drops);
  if (std::llabs(int64_t(written) + int64_t(ring.drops) - int64_t(expected.size())) > guesses) {
    std::printf("[check] MISMATCH coherent: %d written + %u dropped, the model hands over %zu records%s\n", written,
                ring.drops, expected.size(), guesses ? ", beyond what the guessed skips allow" : "");
    ++mismatches;
  }
  std::map<std::pair<uint64_t, uint64_t>, size_t> by_key;
  for (size_t i = 0; i < expected.size(); ++i)
    by_key[{beat_get(expected[i][0], 13, 8), beat_get(expected[i][0], 63, 32)}] = i;
  if (ring.size < kRecordBytes[3]) return mismatches;
  const uint32_t per_lap = ring.size / kRecordBytes[3];
  int reported = 0;
  std::vector<bool> used(expected.size(), false);
  for (int i = std::max(0, written - int(per_lap)); i < written; ++i) {
    const uint64_t address = ring.base + uint64_t(i % per_lap) * kRecordBytes[3];
    std::vector<Beat> seen(129);
    for (int beat = 0; beat < 129; ++beat) seen[beat] = read_beat(address + 32ull * uint64_t(beat));
    const auto found = by_key.find({beat_get(seen[0], 13, 8), beat_get(seen[0], 63, 32)});
    int differing = -1;
    if (found == by_key.end() || used[found->second]) {
      differing = 0;
    } else {
      used[found->second] = true;
      const auto &record = expected[found->second];
      for (int beat = 0; beat < 129 && differing < 0; ++beat) {
        const Beat &mask = beat == 0 ? masks[found->second] : Beat{};
        for (int word = 0; word < 8; ++word)
          if ((record[beat][word] ^ seen[beat][word]) & ~mask[word]) differing = beat;
      }
    }
    if (differing < 0) continue;
    ++mismatches;
    if (reported++ >= 6) continue;
    const bool known = found != by_key.end();
    std::printf("[check] MISMATCH coherent record %d at 0x%llx (direction %llu, first period %llu), beat %d\n"
                "  expected %s\n  seen     %s\n",
                i, (unsigned long long)(address + 32ull * uint64_t(differing)),
                (unsigned long long)beat_get(seen[0], 13, 8), (unsigned long long)beat_get(seen[0], 63, 32), differing,
                known ? hex(expected[found->second][differing]).c_str() : "no block of the model",
                hex(seen[differing]).c_str());
  }
  if (reported > 6) std::printf("[check] %d further coherent mismatches not shown\n", reported - 6);
  return mismatches;
}

// Covariance records of ring 4 against the model's, the written count, and the period from which each
// set was used, as the path records show it, against its round's last training period
int check_covariance(const Model &model, const Walk &walk) {
  int mismatches = compare_records("covariance", 4, model.covariance.records(), int(walk.arrivals.size()));
  const auto seen = final_registers.find(cov::kWritten);
  if (seen != final_registers.end() && seen->second != uint32_t(walk.arrivals.size())) {
    std::printf("[check] MISMATCH COV_WRITTEN %u, the OKAY responses give %zu\n", seen->second, walk.arrivals.size());
    ++mismatches;
  }

  // Every round that completes is handed over or dropped, and every handover is seen on the solver's port
  uint32_t handovers = 0;
  for (const auto &event : world().solver_events)
    if (event.second == 0 && event.first > world().reset_cycle) ++handovers;
  std::printf("[check] covariance: %u rounds completed, %u handed over (%u in the model), %u dropped in the model\n",
              model.covariance.rounds(), handovers, model.covariance.handovers(), model.covariance.rounds_dropped());
  if (handovers != model.covariance.handovers()) {
    std::printf("[check] MISMATCH %u rounds handed over to the solver, the model hands over %u\n", handovers,
                model.covariance.handovers());
    ++mismatches;
  }
  const auto dropped = final_registers.find(cov::kRoundsDropped);
  if (dropped != final_registers.end() && model.covariance.rounds() != handovers + dropped->second) {
    std::printf("[check] MISMATCH %u rounds completed, but %u handed over and COV_ROUNDS_DROPPED %u\n",
                model.covariance.rounds(), handovers, dropped->second);
    ++mismatches;
  }
  mismatches += model.covariance.solver_mismatches();

  // First period of each set in the path records that the block wrote
  std::map<uint32_t, uint32_t> first_use;
  const Ring ring = ring_of(0);
  const int written = records_written(ring, 0);
  const int per_lap = ring.size < 32 ? 0 : int(ring.size / 32);
  for (int i = std::max(0, written - per_lap); i < written; ++i) {
    const Beat record = read_beat(ring.base + 32ull * uint64_t(i % per_lap));
    const uint32_t set = uint32_t(beat_get(record, 31, 24)), period = uint32_t(beat_get(record, 63, 32));
    if (set && (!first_use.count(set) || period < first_use[set])) first_use[set] = period;
  }
  // COV_SET and the SOLVING and WAITING bits at every read, where no edge of the model's timeline is near
  const long kEdge = 3;
  int reads = 0, undecided = 0;
  for (const auto &access : world().accesses) {
    if (access.write || access.response != 0 || access.cycle <= world().reset_cycle) continue;
    if (access.address != cov::kSet && access.address != cov::kStatus) continue;
    const long clock = access.cycle - 2;
    bool near = false;
    uint32_t number = 0, solving = 0, waiting = 0;
    for (const auto &set : model.covariance.sets()) {
      const long solve_end = set.number ? set.complete : (set.ended_at >= 0 ? set.ended_at : (1l << 60));
      const long wait_end = set.applied_at >= 0 ? set.applied_at : (set.ended_at >= 0 ? set.ended_at : (1l << 60));
      const long apply_end = set.ended_at >= 0 ? set.ended_at : (1l << 60);
      for (long edge : {set.handover, solve_end, wait_end, set.applied_at, apply_end})
        near = near || (edge >= 0 && clock >= edge - kEdge && clock <= edge + kEdge);
      if (clock >= set.handover && clock < solve_end && set.state != WeightSet::kDropped) solving = 1;
      if (set.number && clock >= set.complete && clock < wait_end) waiting = 1;
      if (set.applied_at >= 0 && clock >= set.applied_at && clock < apply_end) number = set.number;
    }
    if (near) {
      ++undecided;
      continue;
    }
    ++reads;
    const uint32_t expected = access.address == cov::kSet ? number : (solving | waiting << 1);
    const uint32_t seen_value = access.address == cov::kSet ? access.data : (access.data & 3);
    if (seen_value != expected) {
      std::printf("[check] MISMATCH %s read in clock %ld: 0x%x, the model gives 0x%x\n",
                  access.address == cov::kSet ? "COV_SET" : "COV_STATUS SOLVING and WAITING", access.cycle, seen_value,
                  expected);
      ++mismatches;
    }
  }
  std::printf("[check] covariance: %d reads of COV_SET and COV_STATUS checked, %d within %ld clocks of an edge\n",
              reads, undecided, kEdge);

  // Reads of the applied set through the codebook window, with HOST_BANK.ADAPTED set
  bool adapted = false;
  int window_reads = 0;
  for (const auto &access : world().accesses) {
    if (access.cycle <= world().reset_cycle) continue;
    if (access.write && access.response == 0 && access.address == 0x0c8) adapted = (access.data >> 1) & 1;
    if (access.write || !adapted || access.address < 0x8000) continue;
    const long clock = access.cycle - 2;
    const WeightSet *applied = nullptr;
    bool near = false;
    for (const auto &set : model.covariance.sets()) {
      const long end = set.ended_at >= 0 ? set.ended_at : (1l << 60);
      if (set.applied_at >= 0 && clock >= set.applied_at && clock < end) applied = &set;
      for (long edge : {set.applied_at, set.ended_at}) near = near || (edge >= 0 && std::labs(clock - edge) <= kEdge);
    }
    if (near) continue;
    ++window_reads;
    const uint32_t index = (access.address - 0x8000) >> 2;
    if (!applied ? access.response != 2 : (access.response != 0 || access.data != applied->words[index])) {
      std::printf("[check] MISMATCH applied set read of word 0x%04x in clock %ld: response %u, 0x%08x; the model "
                  "gives %s 0x%08x\n", index, access.cycle, access.response, access.data,
                  applied ? "OKAY with" : "SLVERR, no set applied,", applied ? applied->words[index] : 0u);
      ++mismatches;
    }
  }
  if (window_reads) std::printf("[check] covariance: %d reads of the applied set checked\n", window_reads);

  const long limit = world().scenario.integer("cov_set_latency", -1);
  for (const auto &set : model.covariance.sets()) {
    if (set.number == 0) continue;
    const auto used = first_use.find(set.number);
    if (used == first_use.end()) {
      std::printf("[check] set %u (round ending with period %u) appears in no path record, the model uses it from "
                  "period %u\n", set.number, set.last_training, set.first_used);
      continue;
    }
    const long delay = long(used->second) - long(set.last_training);
    std::printf("[check] set %u: round's last training period %u, first used in period %u (p + %ld), solve ends %ld "
                "clocks after the handover\n", set.number, set.last_training, used->second, delay,
                set.complete - set.handover);
    if (limit >= 0 && delay > limit) {
      std::printf("[check] MISMATCH set %u used from p + %ld, the limit is p + %ld\n", set.number, delay, limit);
      ++mismatches;
    }
  }
  return mismatches;
}

// The block counts of the coherent unit against the model's and against each other
int check_coherent_counts(const Model &model, const Walk &walk) {
  const auto &counts = model.coherent_counts;
  auto final_of = [](uint32_t address, bool &present) {
    const auto found = final_registers.find(address);
    present = present && found != final_registers.end();
    return found == final_registers.end() ? 0u : found->second;
  };
  bool present = true;
  const uint32_t blocks = final_of(0x1a0, present), observed = final_of(0x1a4, present);
  const uint32_t skipped = final_of(0x1a8, present), aborted = final_of(0x1ac, present);
  const uint32_t written = final_of(0x1b0, present), drops = final_of(0x280 + 0x18, present);
  std::printf("[check] coherent: %u observations, %u blocks, %u added, %u skipped, %u aborted, %u records, %u open, "
              "%d skip decisions left to the model's clocks\n", counts.observations, counts.blocks, counts.observed,
              counts.skipped, counts.aborted, counts.records, counts.open, counts.guesses);
  if (!present) {
    if (counts.observations != 0) {
      std::printf("[check] MISMATCH the coherent counters were not read, so the invariants can't be checked\n");
      return 1;
    }
    return 0;
  }
  int mismatches = 0;
  if (written != uint32_t(walk.arrivals.size())) {
    std::printf("[check] MISMATCH COH_WRITTEN %u, the write responses give %zu\n", written, walk.arrivals.size());
    ++mismatches;
  }
  if (observed + skipped != counts.observations) {
    std::printf("[check] MISMATCH COH_OBSERVED %u + COH_SKIPPED %u, the model counts %u observations\n", observed,
                skipped, counts.observations);
    ++mismatches;
  }

  // Each guessed skip can leave one more or one fewer block open at the end
  const int64_t balance = int64_t(blocks) - int64_t(written) - int64_t(drops) - int64_t(aborted) - int64_t(counts.open);
  if (std::llabs(balance) > counts.guesses) {
    std::printf("[check] MISMATCH COH_BLOCKS %u, COH_WRITTEN %u + RING_DROPS %u + COH_ABORTED %u + %u open%s\n",
                blocks, written, drops, aborted, counts.open,
                counts.guesses ? ", beyond what the guessed skips allow" : "");
    ++mismatches;
  }
  return mismatches;
}

// A change of one IRQ_STATUS bit. A set event can take effect at the end of any clock of its window,
// a clear at the end of exactly one clock, and an event in the clock of a clear sets the bit again.
struct Happening {
  long lo, first_hi, last_lo, hi;
  bool set, certain;
};

// Values that a sticky bit can hold at the end of clock x, 1 for 0, 2 for 1 and 3 for either. The bit
// holds what the last change before x left. A change can be the last when it can have happened by x
// and no certain change surely follows every effect of it that can come by x.
int possible_values(const std::vector<Happening> &changes, long x) {
  int values = 0;
  bool touched = false;
  for (const auto &change : changes)
    if (change.certain && change.first_hi <= x) touched = true;
  if (!touched) values |= 1;
  for (size_t i = 0; i < changes.size() && values != 3; ++i) {
    const Happening &e = changes[i];
    if (e.lo > x) continue;
    const long latest = std::min(e.hi, x);
    bool overtaken = false;
    for (size_t j = 0; j < changes.size() && !overtaken; ++j) {
      const Happening &f = changes[j];
      if (j == i || !f.certain || f.hi > x) continue;
      overtaken = f.last_lo > latest || (f.last_lo == latest && f.set && !e.set);
    }
    if (!overtaken) values |= e.set ? 2 : 1;
  }
  return values;
}

constexpr int kIrqBits = 13;
const char *const kIrqNames[kIrqBits] = {"SLIP", "CANCEL", "TABLE_FULL", "LANE_MASKED", "IFFT_SATURATION",
                                         "EPOCH_DRAINED", "DMA_ERROR", "COMMIT_APPLIED", "WINDOW_REFUSED",
                                         "EXCISE_OVER", "COH_UNLOCK", "SET_APPLIED", "FALLBACK"};

// IRQ_STATUS at every read and irq in every clock since reset, against the events of the model and of
// the host memory and the host's own clears and enables
int check_interrupts(const Model &model, const std::vector<Walk> &walks) {
  const World &w = world();
  const long start = w.reset_cycle + 1;
  const long run_end = std::max(w.irq_last_cycle, w.accesses.empty() ? 0l : w.accesses.back().cycle);
  int mismatches = 0;
  std::vector<std::vector<Happening>> bits(kIrqBits);
  for (const auto &event : model.irq_events)
    if (event.hi >= start) bits[event.bit].push_back({event.lo, event.first_hi, event.last_lo, event.hi, true,
                                                      event.certain});

  // An error response that stops its channel sets the bit at the end of the second clock after the handshake
  for (const auto &walk : walks)
    for (long response : walk.stops) {
      const long event = response + latency::kIrqDmaError;
      bits[6].push_back({event, event, event, event, true, true});
    }

  // A drain's completion waits on the record writer. Before each clock in which the drain source is held,
  // the drain FIFO is full and a beat of it leaves later, unless the channel stops, after which beats flow
  // freely. So the last beat is taken within 129 D clocks of the later of the unstalled start, the last
  // drain data and the stop. That needs the write data to flow, so with a host memory that holds its data
  // or address channel, or with a restart of the drain channel, the bound is the next drain's decision.
  std::vector<long> drain_restarts;
  for (const auto &access : w.accesses)
    if (access.write && access.response == 0 && access.address == 0x008 && access.cycle > w.reset_cycle &&
        ((access.data >> 5) & 1))
      drain_restarts.push_back(w.write_clock(access) + 1);
  const bool held = w.scenario.has("dram_stall") || w.scenario.has("dram_blackout") ||
                    w.scenario.has("dram_aw_hold");
  const auto &spans = model.drain_spans;
  for (size_t i = 0; i < spans.size(); ++i) {
    const DrainSpan &span = spans[i];
    const long next = i + 1 < spans.size() ? spans[i + 1].decided : run_end;
    long latest = next;
    bool restarted = false;
    for (long clock : drain_restarts) restarted = restarted || (clock >= span.decided && clock <= next);
    if (!held && !restarted) {
      long base = span.unstalled - 129l * span.directions;
      for (const auto &burst : w.dram.bursts())
        if (burst.id == 1 && burst.data_cycle >= span.decided && burst.data_cycle < next + 256)
          base = std::max(base, burst.data_cycle);
      for (long response : walks[1].stops)
        if (response >= span.decided && response < next) base = std::max(base, response + 2);
      latest = std::min(next, base + 129l * span.directions + 3);
    }
    if (span.earliest < start) continue;
    bits[5].push_back({span.earliest, latest + latency::kIrqSlack, span.earliest, latest + latency::kIrqSlack, true,
                       true});
  }

  // Clears and enables from the host's writes, and the reads to check
  std::vector<std::pair<long, uint32_t>> enables = {{start - 1, 0}};
  std::vector<const RegisterAccess *> reads;
  for (const auto &access : w.accesses) {
    if (access.cycle <= w.reset_cycle || access.response != 0) continue;
    if (access.address == 0x010 && !access.write) reads.push_back(&access);
    if (!access.write) continue;
    const long written = w.write_clock(access);
    if (access.address == 0x014) enables.push_back({written, access.data & ((1u << kIrqBits) - 1)});
    if (access.address != 0x010) continue;
    for (int bit = 0; bit < kIrqBits; ++bit)
      if ((access.data >> bit) & 1) bits[bit].push_back({written, written, written, written, false, true});
  }
  auto enable_at = [&](long clock) {
    uint32_t value = 0;
    for (const auto &change : enables)
      if (change.first <= clock) value = change.second;
    return value;
  };

  // A read returns the bits as the end of the clock before its handshake left them. The handshake is two
  // clocks before the read is noted.
  int checked = 0, undecided = 0;
  std::string undecided_names;
  for (const RegisterAccess *read : reads) {
    const long handshake = read->cycle - 2;
    if (read->data >> kIrqBits) {
      std::printf("[check] MISMATCH IRQ_STATUS read in clock %ld sets bits above %d: 0x%03x\n", read->cycle,
                  kIrqBits - 1, read->data);
      ++mismatches;
    }
    for (int bit = 0; bit < kIrqBits; ++bit) {
      const int values = possible_values(bits[bit], handshake - 1);
      const uint32_t seen = (read->data >> bit) & 1;
      if (values == 3) {
        ++undecided;
        if (undecided_names.find(kIrqNames[bit]) == std::string::npos)
          undecided_names += std::string(undecided_names.empty() ? "" : ", ") + kIrqNames[bit];
        if (bit == 7 && w.scenario.integer("check_irq", 0)) {
          std::printf("[check] MISMATCH IRQ_STATUS read in clock %ld is too close to a commit or a clear to "
                      "decide COMMIT_APPLIED, move the read\n", read->cycle);
          ++mismatches;
        }
        continue;
      }
      ++checked;
      if (values != (seen ? 2 : 1)) {
        std::printf("[check] MISMATCH IRQ_STATUS read in clock %ld: %s is %u, the model gives %u\n", read->cycle,
                    kIrqNames[bit], seen, seen ^ 1);
        ++mismatches;
      }
    }
  }

  // Print every change of a bit and every level of irq, to place the causes
  if (w.scenario.integer("show_irq", 0)) {
    for (int bit = 0; bit < kIrqBits; ++bit)
      for (const auto &change : bits[bit])
        std::printf("[check] %s %s at the end of clock %ld%s\n", kIrqNames[bit], change.set ? "set" : "cleared",
                    change.lo, change.hi > change.lo ? (" to " + std::to_string(change.hi)).c_str() : "");
    for (const auto &level : w.irq_levels)
      if (level.first >= start) std::printf("[check] irq %d from clock %ld\n", level.second, level.first);
  }

  if (w.irq_levels.empty() || w.irq_last_cycle < start) {
    std::printf("[check] MISMATCH the testbench noted no level of irq after reset\n");
    ++mismatches;
  }

  // The level that irq can have in a clock, 1 for low, 2 for high and 3 for either
  auto irq_values = [&](long clock) {
    const uint32_t enable = enable_at(clock);
    bool surely = false, maybe = false;
    for (int bit = 0; bit < kIrqBits; ++bit) {
      if (!((enable >> bit) & 1)) continue;
      const int values = possible_values(bits[bit], clock);
      surely = surely || values == 2;
      maybe = maybe || (values & 2);
    }
    return surely ? 2 : (maybe ? 3 : 1);
  };

  // irq in a clock is IRQ_STATUS and IRQ_ENABLE as the end of the clock before left them. Both sides only
  // change at the clocks collected here.
  constexpr long kIrqLag = 1;
  std::vector<long> points = {start};
  for (const auto &list : bits)
    for (const auto &change : list)
      for (long clock : {change.lo, change.first_hi, change.last_lo, change.hi})
        points.push_back(clock + kIrqLag);
  for (const auto &change : enables)
    points.push_back(change.first + kIrqLag);
  for (const auto &level : w.irq_levels) points.push_back(level.first);
  std::sort(points.begin(), points.end());
  points.erase(std::unique(points.begin(), points.end()), points.end());
  int irq_checked = 0, irq_reported = 0;
  size_t level_index = 0;
  int level = -1;
  for (long clock : points) {
    if (clock < start || clock > w.irq_last_cycle) continue;
    while (level_index < w.irq_levels.size() && w.irq_levels[level_index].first <= clock)
      level = w.irq_levels[level_index++].second;
    if (level < 0) continue;
    const int allowed = irq_values(clock - kIrqLag);
    ++irq_checked;
    if (level <= 1 && (allowed >> level) & 1) continue;
    ++mismatches;
    if (irq_reported++ < 6)
      std::printf("[check] MISMATCH irq is %s from clock %ld, IRQ_STATUS and IRQ_ENABLE give %s\n",
                  level == 2 ? "unknown" : (level ? "high" : "low"), clock,
                  allowed == 3 ? "either" : (allowed == 2 ? "high" : "low"));
  }
  std::printf("[check] interrupts: %d bits of %zu IRQ_STATUS reads checked, %d left undecided by event clocks%s%s%s, "
              "irq checked at %d clocks\n", checked, reads.size(), undecided, undecided ? " (" : "",
              undecided_names.c_str(), undecided ? ")" : "", irq_checked);
  return mismatches;
}

}  // namespace

extern "C" {

// Check a testbench register address against the software header
int bw_regmap_check(const char *name, int address) {
  static const std::map<std::string, uint32_t> header = {
      {"ID", BW_ID},                 {"PARAMS", BW_PARAMS},         {"CTRL", BW_CTRL},
      {"STATUS", BW_STATUS},         {"IRQ_STATUS", BW_IRQ_STATUS}, {"IRQ_ENABLE", BW_IRQ_ENABLE},
      {"FFT_SIZE", BW_FFT_SIZE},     {"TOLERANCE", BW_TOLERANCE},   {"FFT_SCALE", BW_FFT_SCALE},
      {"DC_SHIFT", BW_DC_SHIFT},     {"SAT_LIMIT", BW_SAT_LIMIT},   {"DROP_LIMIT", BW_DROP_LIMIT},
      {"VAR_FLOOR", BW_VAR_FLOOR},   {"TONE_CTRL", BW_TONE_CTRL},   {"TONE_RELEASE", BW_TONE_RELEASE},
      {"TONE_STATUS", BW_TONE_STATUS}, {"TONE_FREQ", BW_TONE_FREQ}, {"LANE_MASK", BW_LANE_MASK},
      {"LANE_UNMASK", BW_LANE_UNMASK}, {"EXCISE_CTRL", BW_EXCISE_CTRL}, {"EXCISE_RATIO", BW_EXCISE_RATIO},
      {"EXCISE_STAT", BW_EXCISE_STAT}, {"BEAM_BANK", BW_BEAM_BANK}, {"BEAM_SHIFT", BW_BEAM_SHIFT},
      {"HOST_BANK", BW_HOST_BANK},   {"SCHED_LEN", BW_SCHED_LEN},   {"SCHED_STEP_LO", BW_SCHED_STEP_LO(0)},
      {"SCHED_STEP_HI", BW_SCHED_STEP_HI(0)}, {"ZC_ROOT", BW_ZC_ROOT}, {"ZC_PRIME", BW_ZC_PRIME},
      {"ZC_K0", BW_ZC_K0},           {"ZC_LEN", BW_ZC_LEN},         {"ZC_SHIFT", BW_ZC_SHIFT},
      {"ZC_AMP", BW_ZC_AMP},         {"ZC_RECIP", BW_ZC_RECIP},     {"WIN_START", BW_WIN_START},
      {"DET_CTRL", BW_DET_CTRL},     {"DET_THRESH", BW_DET_THRESH}, {"SNAP_SEL", BW_SNAP_SEL},
      {"EPOCH_LEN", BW_EPOCH_LEN},   {"PATH_COUNT", BW_PATH_COUNT}, {"EPOCH_COUNT", BW_EPOCH_COUNT},
      {"PDAP_SAT_COUNT", BW_PDAP_SAT_COUNT}, {"RING", BW_RING(0)},  {"RING_STRIDE", BW_RING(1) - BW_RING(0)},
      {"RING_WRITE", BW_RING_WRITE(0) - BW_RING(0)}, {"RING_DROPS", BW_RING_DROPS(0) - BW_RING(0)},
      {"DMA_ERROR", BW_DMA_ERROR},   {"TRIGGERS", BW_TRIGGERS},     {"LAST_PERIOD", BW_LAST_PERIOD},
      {"LANE_POWER", BW_LANE_POWER(0)}, {"LANE_STRIDE", BW_LANE_POWER(1) - BW_LANE_POWER(0)},
      {"SLOT_FLOOR", BW_SLOT_FLOOR(0)}, {"CODEBOOK", BW_CODEBOOK}, {"ID_VALUE", BW_ID_VALUE},
      {"COH_CTRL", BW_COH_CTRL},     {"COH_SEED", BW_COH_SEED},     {"COH_LOOP", BW_COH_LOOP},
      {"COH_LOCK", BW_COH_LOCK},     {"COH_FREQ", BW_COH_FREQ},     {"COH_PHASE", BW_COH_PHASE},
      {"COH_ERROR", BW_COH_ERROR},   {"COH_STATUS", BW_COH_STATUS}, {"COH_BLOCKS", BW_COH_BLOCKS},
      {"COH_OBSERVED", BW_COH_OBSERVED}, {"COH_SKIPPED", BW_COH_SKIPPED}, {"COH_ABORTED", BW_COH_ABORTED},
      {"COH_WRITTEN", BW_COH_WRITTEN}, {"COH_GATE", BW_COH_GATE}, {"COH_LOOP_LOCKED", BW_COH_LOOP_LOCKED},
      {"COH_RING", BW_RING(BW_CH_COH)}};
  const auto found = header.find(name);
  if (found == header.end()) {
    std::printf("[harness] register %s is not in the header\n", name);
    return 1;
  }
  if (found->second != uint32_t(address)) {
    std::printf("[harness] register %s: testbench 0x%x, header 0x%x\n", name, uint32_t(address), found->second);
    return 1;
  }
  return 0;
}

int bw_period_start(int period) { return int(world().channel.period_start(period)); }

int bw_trigger_count() { return int(world().channel.triggers().size()); }

void bw_note_final(int address, int value) { final_registers[uint32_t(address)] = uint32_t(value); }

// Weight of direction d, element e and subband b for the scenario's array and carrier
int bw_codebook_word(int direction, int element, int subband) {
  const World &w = world();
  const int variant = int(w.scenario.integer("codebook_variant", 0));
  const double amplitude = w.scenario.real("weight_amp", 32767.0) / (variant == 1 ? 2.0 : 1.0);
  const double sine = double(((direction + 32) % 64) - 32) / 32.0;
  const int size = w.channel.size();
  double centre = (subband + 0.5) * size / 8.0;
  if (centre >= size / 2) centre -= size;
  const double ratio = w.scenario.real("carrier_ratio", 0.0);
  const double squint = ratio > 0.0 ? 1.0 + centre / (size * ratio) : 1.0;
  double phase = M_PI * element * sine * squint;
  if (variant == 2) phase = -phase;
  const long weight_i = std::lround(amplitude * std::cos(phase));
  const long weight_q = std::lround(amplitude * std::sin(phase));
  return int((uint32_t(weight_q) << 16) | (uint32_t(weight_i) & 0xffff));
}

// Scenario actions by name, for the testbench's event list
int bw_scn_event(int line, int *period, int *offset, int *argument, int *value) {
  const auto &lines = world().scenario.all("event");
  if (line < 0 || size_t(line) >= lines.size()) return -1;
  const auto &words = lines[line];
  *period = int(parse_integer(words.at(0)));
  *offset = int(parse_integer(words.at(1)));
  *argument = words.size() > 3 ? int(parse_integer(words[3])) : 0;
  *value = words.size() > 4 ? int(parse_integer(words[4])) : 0;
  static const char *const actions[] = {"write", "commit", "epoch_end", "reset", "ring_restart", "codebook", "enable",
                                        "consume", "read", "burst", "refused_write", "reset_access", "peek"};
  for (int action = 0; action < 13; ++action)
    if (words.at(2) == actions[action]) return action;
  fatal("unknown scenario action " + words.at(2));
}

int bw_check_run(const char *test) {
  std::printf("[check] running the transaction model for %s\n", test);
  Model model(world());

  std::vector<Walk> walks;
  for (int channel = 0; channel < kChannels; ++channel) {
    walks.push_back(walk_channel(channel));
    for (long stop : walks.back().stops)
      std::printf("[check] ring %d stopped by an error response in clock %ld\n", channel, stop);
  }

  // Take the class of periods that end near a drain from their own records
  std::map<uint32_t, bool> observed;
  for (int channel : {0, 2}) {
    const Ring ring = ring_of(channel);
    const int per_lap = ring.size < kRecordBytes[channel] ? 0 : int(ring.size / kRecordBytes[channel]);
    const int written = int(walks[channel].arrivals.size());
    for (int i = std::max(0, written - per_lap); i < written; ++i) {
      const Beat header = read_beat(ring.base + uint64_t(i % per_lap) * kRecordBytes[channel]);
      observed[uint32_t(beat_get(header, 63, 32))] = beat_get(header, 17, 17);
    }
  }
  model.set_observed_paused(observed);

  // The latest last period of each epoch number among the drain records in ring 1
  std::map<uint32_t, uint32_t> drains;
  {
    const Ring ring = ring_of(1);
    const int per_lap = ring.size < kRecordBytes[1] ? 0 : int(ring.size / kRecordBytes[1]);
    const int written = int(walks[1].arrivals.size());
    for (int i = std::max(0, written - per_lap); i < written; ++i) {
      const Beat header = read_beat(ring.base + uint64_t(i % per_lap) * kRecordBytes[1]);
      const uint32_t epoch = uint32_t(beat_get(header, 63, 32)), last = uint32_t(beat_get(header, 127, 96));
      drains[epoch] = std::max(drains[epoch], last);
    }
  }
  model.set_observed_drains(drains);

  // Coherent records by direction and first period, to tell when a ready direction was handed over
  std::map<std::pair<int, uint32_t>, long> coherent_seen;
  for (const auto &arrival : walks[3].arrivals)
    if ((arrival.head[0] & 15) == 4)
      coherent_seen[{int((arrival.head[0] >> 8) & 63), arrival.head[1]}] = arrival.data_cycle;
  bool coherent_stopped = !walks[3].stops.empty();
  for (const auto &access : world().accesses)
    if (access.write && access.response == 0 && access.address == 0x008 && access.cycle > world().reset_cycle &&
        ((access.data >> 7) & 1))
      coherent_stopped = true;
  const auto coherent_drops = final_registers.find(0x280 + 0x18);
  const bool coherent_all_written =
      !coherent_stopped && coherent_drops != final_registers.end() && coherent_drops->second == 0;
  model.set_observed_coherent(coherent_seen, coherent_stopped, coherent_all_written);
  model.run();
  if (!model.notes.empty()) std::printf("[check] notes:\n%s", model.notes.c_str());
  const auto &expected = model.expected();
  int mismatches = 0;
  if (model.undecided) {
    std::printf("[check] MISMATCH %d period table decisions fall within a release spread, move the triggers\n",
                model.undecided);
    mismatches += model.undecided;
  }

  // Registers
  for (const auto &entry : expected.registers) {
    const auto seen = final_registers.find(entry.first);
    if (seen == final_registers.end()) continue;
    const auto masked = expected.register_mask.find(entry.first);
    const uint32_t mask = masked == expected.register_mask.end() ? 0xffffffffu : masked->second;
    if ((seen->second ^ entry.second) & mask) {
      std::printf("[check] MISMATCH %s (0x%03x): expected 0x%08x, seen 0x%08x\n", register_name(entry.first),
                  entry.first, entry.second, seen->second);
      ++mismatches;
    }
  }
  std::printf("[check] %zu periods in the model, triggers %d\n", model.periods().size(), model.triggers());
  const bool show = world().scenario.integer("show_periods", 0) != 0;
  for (const auto &period : model.periods()) {
    if (!show) break;
    if (period.number <= 3 || period.klass != kValid)
      std::printf("[check] model period %u: class %d, mask 0x%x, dropout 0x%x, saturation 0x%x, overflow 0x%x, beam %d, "
                  "reference %d, window %d, slip %d, cut %d\n",
                  period.number, int(period.klass), period.mask, period.dropout, period.saturation, period.overflow,
                  int(period.beam_saturation), int(period.zc_saturation), int(period.ifft_saturation),
                  int(period.slip_mark), int(period.cut));
    if (period.window.empty() || period.number > 3) continue;
    for (size_t slot = 0; slot < period.window.size(); ++slot) {
      double energy = 0.0;
      int largest = 0, peak_bin = 0;
      long peak_power = 0;
      for (int j = 0; j < 1024; ++j) {
        const Sample &x = period.window[slot][j];
        const long power = long(x.i) * x.i + long(x.q) * x.q;
        energy += double(power);
        largest = std::max(largest, std::max(std::abs(x.i), std::abs(x.q)));
        if (power > peak_power) {
          peak_power = power;
          peak_bin = j;
        }
      }
      std::printf("[check] model period %u slot %zu: window RMS %.1f, largest component %d, peak bin %d power %ld\n",
                  period.number, slot, std::sqrt(energy / 1024.0), largest, peak_bin, peak_power);
    }
  }

  // Records
  std::vector<std::vector<Beat>> path;
  for (const auto &beat : expected.path) path.push_back({beat});
  mismatches += compare_records("path", 0, path, int(walks[0].arrivals.size()));
  mismatches += compare_records("drain", 1, expected.drain, int(walks[1].arrivals.size()));
  mismatches += compare_records("snapshot", 2, expected.snap, int(walks[2].arrivals.size()));
  mismatches += compare_coherent(model, walks[3]);
  if (model.covariance.active()) mismatches += check_covariance(model, walks[4]);
  mismatches += check_coherent_counts(model, walks[3]);

  // Bounds that the scenario states on a register
  for (const char *kind : {"expect_min", "expect_max"}) {
    for (const auto &words : world().scenario.all(kind)) {
      const uint32_t address = uint32_t(parse_integer(words.at(0)));
      const uint32_t bound = uint32_t(parse_integer(words.at(1)));
      const auto seen = final_registers.find(address);
      const bool minimum = kind[8] == 'i';
      if (seen == final_registers.end() || (minimum ? seen->second < bound : seen->second > bound)) {
        std::printf("[check] MISMATCH %s (0x%03x) reads %u, the scenario's %s is %u\n", register_name(address),
                    address, seen == final_registers.end() ? 0 : seen->second, minimum ? "minimum" : "maximum", bound);
        ++mismatches;
      }
    }
  }

  // Values that the scenario states outright
  for (const auto &words : world().scenario.all("expect_reg")) {
    const uint32_t address = uint32_t(parse_integer(words.at(0)));
    const uint32_t value = uint32_t(parse_integer(words.at(1)));
    const uint32_t mask = words.size() > 2 ? uint32_t(parse_integer(words[2])) : 0xffffffffu;
    const auto seen = final_registers.find(address);
    if (seen == final_registers.end()) {
      std::printf("[check] MISMATCH register 0x%03x was not read\n", address);
      ++mismatches;
    } else if ((seen->second & mask) != (value & mask)) {
      std::printf("[check] MISMATCH %s (0x%03x): scenario expects 0x%08x under mask 0x%08x, seen 0x%08x\n",
                  register_name(address), address, value, mask, seen->second);
      ++mismatches;
    }
  }
  diagnose_snapshots(model);
  mismatches += check_expected_paths(model);
  mismatches += check_period_paths(model);
  mismatches += check_pointers(walks);
  mismatches += check_latency(model, walks[0]);
  mismatches += check_interrupts(model, walks);
  report_drains(model);
  if (world().scenario.integer("show_edges", 0)) {
    for (const auto &access : world().accesses) {
      if (!access.write || access.cycle <= world().reset_cycle) continue;
      const long written = world().write_clock(access);
      long nearest = 0, distance = 1l << 40;
      for (const auto &period : model.periods())
        if (std::labs(written - period.open) < std::labs(distance)) {
          distance = written - period.open;
          nearest = long(period.number);
        }
      std::printf("[check] write 0x%08x to 0x%03x takes effect in clock %ld, %+ld from the opening of period %ld\n",
                  access.data, access.address, written, distance, nearest);

      // Place an epoch command against the first window bin and an unmask against the hardware mask
      long edge_distance = 1l << 40, edge_period = 0;
      const char *edge = nullptr;
      for (const auto &period : model.periods()) {
        long clock = -1;
        if (access.address == 0x008 && ((access.data >> 2) & 1) && period.first_window_bin > 0) {
          clock = period.first_window_bin - 1;
          edge = "ends the epoch with the window of period";
        } else if (access.address == 0x064 && period.complete()) {
          clock = period.open + latency::kFramer + (1l << period.log2n) - 1 + latency::kMaskSet - 1;
          edge = "clears the lane mask set at the end of period";
        }
        if (clock >= 0 && std::labs(written - clock) < std::labs(edge_distance)) {
          edge_distance = written - clock;
          edge_period = long(period.number);
        }
      }
      if (edge)
        std::printf("[check] write to 0x%03x is %+ld from the first write clock that %s %ld\n",
                    access.address, edge_distance, edge, edge_period);
    }
  }
  if (world().scenario.integer("show_bursts", 0)) {
    for (const auto &burst : world().dram.bursts())
      std::printf("[check] burst id %u at 0x%llx, %u beats, address %ld, data %ld, response %u at %ld\n", burst.id,
                  (unsigned long long)burst.address, burst.beats, burst.address_cycle, burst.data_cycle,
                  burst.response, burst.response_cycle);
  }
  dump_float_chain(model);
  std::printf("[check] %d mismatches\n", mismatches);
  return mismatches;
}

}  // extern "C"
