// Transaction model run without the RTL

#include <cstdio>
#include <cstdlib>
#include <string>

#include "bw_world.h"

extern "C" {
int bw_world_init(const char *scenario_path, int lanes, int slots, int log2n_max, const char *output_dir);
int bw_check_run(const char *test);
int bw_codebook_word(int direction, int element, int subband);
}

using namespace bw;

namespace {

constexpr long kWriteClocks = 4;

long next_cycle = 20;
uint32_t beam_bank_shadow = 0, beam_bank_applied = 0;
uint32_t host_bank = 1;
bool enabled = false;

// Note one accepted write as the testbench's bus does, with the refusals of the bank in use
void write(uint32_t address, uint32_t data, long at = -1) {
  World &w = world();
  const long cycle = at >= 0 ? std::max(at, next_cycle) : next_cycle;
  next_cycle = cycle + kWriteClocks;
  uint32_t response = 0;
  if (address >= 0x8000 && host_bank == beam_bank_applied) response = 2;
  if (address == 0x0c0) beam_bank_shadow = data & 1;
  if (address == 0x0c8) host_bank = data & 1;
  if (address == 0x008 && (data & 2)) beam_bank_applied = beam_bank_shadow;
  if (address == 0x008) enabled = data & 1;
  w.accesses.push_back({cycle, true, address, data, response});
}

void program_codebook(uint32_t bank, bool all_directions) {
  World &w = world();
  write(0x0c8, bank);
  for (int direction = 0; direction < 64; ++direction) {
    if (!all_directions && direction % 16 >= w.slots) continue;
    for (int element = 0; element < w.lanes; ++element)
      for (int subband = 0; subband < 8; ++subband)
        write(0x8000 | uint32_t(direction << 9) | uint32_t(element << 5) | uint32_t(subband << 2),
              uint32_t(bw_codebook_word(direction, element, subband)));
  }
}

long key(const char *name, long fallback) { return long(world().scenario.integer(name, fallback)); }

// The settings that the testbench writes before it enables the block
void configure() {
  World &w = world();
  write(0x018, uint32_t(key("log2n", 10)));
  write(0x01c, uint32_t(key("tolerance", 4)));
  if (w.scenario.has("fft_scale")) write(0x020, uint32_t(key("fft_scale", 0)));
  write(0x040, uint32_t(key("dc_shift", 8)));
  write(0x044, uint32_t(key("sat_limit", 0xffff)));
  write(0x048, uint32_t(key("drop_limit", 0xffff)));
  write(0x04c, uint32_t(key("var_floor", 0)));
  write(0x080, key("excise_ratio", 0) != 0);
  write(0x084, uint32_t(key("excise_ratio", 0)));
  write(0x0c4, uint32_t(key("beam_shift", 0)));
  write(0x050, uint32_t(key("tone_ctrl", 0)));
  write(0x054, uint32_t(key("tone_release", 0)));
  const auto &steps = w.scenario.all("sched");
  write(0x0cc, uint32_t(steps.empty() ? 1 : steps.size()));
  for (size_t step = 0; step < steps.size(); ++step) {
    uint32_t low = 0, high = 0;
    for (size_t slot = 0; slot < 16 && slot < steps[step].size(); ++slot) {
      const uint32_t entry = uint32_t(parse_integer(steps[step][slot])) & 7;
      (slot < 8 ? low : high) |= entry << (4 * (slot % 8));
    }
    write(0x0d0 + 8 * uint32_t(step), low);
    write(0x0d4 + 8 * uint32_t(step), high);
  }
  if (steps.empty()) {
    uint32_t low = 0, high = 0;
    for (int slot = 0; slot < w.slots; ++slot) (slot < 8 ? low : high) |= 4u << (4 * (slot % 8));
    write(0x0d0, low);
    write(0x0d4, high);
  }
  const auto zc = w.scenario.words("zc");
  const uint32_t zc_address[] = {0x100, 0x104, 0x108, 0x10c, 0x110};
  for (size_t i = 0; i < 5 && i < zc.size(); ++i) write(zc_address[i], uint32_t(parse_integer(zc[i])));
  write(0x114, uint32_t(key("zc_amp", 0x7fff)));
  write(0x140, uint32_t(key("win_start", 0)));
  write(0x144, uint32_t(key("det_ctrl", 1)));
  write(0x148, uint32_t(key("det_thresh", 0x400)));
  write(0x14c, uint32_t(key("snap_sel", 0)));
  write(0x150, uint32_t(key("epoch_len", 0)));
  if (w.scenario.has("coh_ctrl")) {
    write(0x184, uint32_t(key("coh_seed", 0)));
    write(0x188, uint32_t(key("coh_loop", 2 | (3 << 8))));
    write(0x18c, uint32_t(key("coh_lock", 546 | (8 << 16))));
    write(0x1b4, uint32_t(key("coh_gate", 0)));
    write(0x1b8, uint32_t(key("coh_loop_locked", 2 | (3 << 8))));
    write(0x180, uint32_t(key("coh_ctrl", 0)));
  }
  write(0x1c0, uint32_t(key("cov_ctrl", 0)));
  write(0x1c4, uint32_t(key("cov_quiet", 0)));
  program_codebook(1, true);
  write(0x0c0, 1);
  write(0x0c8, 0);
  next_cycle += 40;
  write(0x008, 2);
  next_cycle += 40;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc < 4) {
    std::fprintf(stderr, "usage: %s SCENARIO reduced|full OUTPUT_DIR\n", argv[0]);
    return 2;
  }
  const bool full = std::string(argv[2]) == "full";
  if (bw_world_init(argv[1], full ? 16 : 4, full ? 16 : 4, full ? 12 : 10, argv[3]) != 0) return 2;
  World &w = world();
  w.scenario.set("chain_from_model", "1");
  w.reset_cycle = 8;
  std::printf("[dryrun] configuring\n");
  configure();
  write(0x008, 1);
  const long stream_start = next_cycle + 8;

  // Host actions of the scenario at their stream times
  for (const auto &words : w.scenario.all("event")) {
    const long at = stream_start + w.channel.period_start(long(parse_integer(words.at(0)))) +
                    long(parse_integer(words.at(1)));
    const std::string &action = words.at(2);
    const uint32_t argument = words.size() > 3 ? uint32_t(parse_integer(words[3])) : 0;
    const uint32_t value = words.size() > 4 ? uint32_t(parse_integer(words[4])) : 0;
    if (action == "write") write(argument, value, at);
    else if (action == "commit") write(0x008, (enabled ? 1u : 0u) | 2u, at);
    else if (action == "enable") write(0x008, argument ? 1u : 0u, at);
    else if (action == "codebook") {
      next_cycle = std::max(next_cycle, at);
      w.scenario.set("codebook_variant", std::to_string(value));
      program_codebook(argument, w.scenario.has("cov_ctrl"));
    } else {
      std::printf("[dryrun] action %s at period %s is not modelled here\n", action.c_str(), words.at(0).c_str());
    }
  }

  // Stream the lanes
  const long periods = key("periods", 4) + key("flush_periods", 4);
  const long end = stream_start + w.channel.period_start(periods) + 4096;
  size_t next_trigger = 0;
  for (long cycle = 0; cycle < end; ++cycle) {
    StreamClock clock;
    clock.cycle = cycle + 1;
    clock.words.assign(w.lanes, 0);
    clock.time = cycle >= stream_start ? cycle - stream_start : -1;
    if (clock.time >= 0) {
      w.channel.sample(clock.time, clock.words.data(), &clock.valid);
      const auto &triggers = w.channel.triggers();
      if (next_trigger < triggers.size() && triggers[next_trigger].time == clock.time) {
        clock.trigger = true;
        clock.timestamp = triggers[next_trigger++].timestamp;
      }
    }
    w.stream.push_back(std::move(clock));
  }
  std::stable_sort(w.accesses.begin(), w.accesses.end(),
                   [](const RegisterAccess &a, const RegisterAccess &b) { return a.cycle < b.cycle; });
  std::printf("[dryrun] %zu clocks, %zu writes; the ring comparisons below have no block to compare and are not "
              "results\n", w.stream.size(), w.accesses.size());
  bw_check_run("dryrun");
  return 0;
}
