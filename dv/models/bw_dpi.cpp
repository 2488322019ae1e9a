// DPI entry points of the harness

#include <cstring>
#include <fstream>

#include "bw_random.h"
#include "bw_world.h"
#include "svdpi.h"

namespace bw {

World &world() {
  static World instance;
  return instance;
}

}  // namespace bw

using bw::world;

extern "C" {

int bw_world_init(const char *scenario_path, int lanes, int slots, int log2n_max, const char *output_dir) {
  auto &w = world();
  w.lanes = lanes;
  w.slots = slots;
  w.log2n_max = log2n_max;
  w.output_dir = output_dir;
  if (!w.scenario.load(scenario_path)) {
    std::printf("[harness] cannot read scenario %s\n", scenario_path);
    return 1;
  }

  // Run the scenario on another channel seed
  if (w.channel_seed >= 0) {
    w.scenario.set("seed", std::to_string(w.channel_seed));
    std::printf("[harness] channel seed %ld\n", w.channel_seed);
  }

  // Draw a random scenario on top of the file, and keep it for a rerun
  if (w.random_seed != 0) {
    bw::draw_scenario(w.scenario, uint64_t(w.random_seed), lanes, slots, log2n_max);
    const std::string text = w.scenario.text_form();
    std::ofstream(w.output_dir + "/scenario.scn") << text;
    std::printf("[harness] scenario drawn from seed %ld:\n%s", w.random_seed, text.c_str());
  }
  w.channel.configure(w.scenario, lanes);
  w.dram.configure(w.scenario);
  std::printf("[harness] scenario %s: %d lanes, N = %d, %zu triggers\n", scenario_path, lanes, w.channel.size(),
              w.channel.triggers().size());
  return 0;
}

// Seed of a drawn scenario, set before bw_world_init
void bw_world_random(int seed) { world().random_seed = seed; }

// Channel seed in place of the scenario's, set before bw_world_init
void bw_world_channel_seed(int seed) { world().channel_seed = seed; }

// Override a scenario key from the command line
void bw_world_set(const char *key, const char *value) { world().scenario.set(key, value); }

int bw_scn_int(const char *key, int index, int fallback) {
  const auto words = world().scenario.words(key);
  if (index < 0 || size_t(index) >= words.size()) return fallback;
  return int(bw::parse_integer(words[index]));
}

int bw_scn_count(const char *key) { return int(world().scenario.all(key).size()); }

int bw_scn_line_int(const char *key, int line, int index, int fallback) {
  const auto &lines = world().scenario.all(key);
  if (line < 0 || size_t(line) >= lines.size() || index < 0 || size_t(index) >= lines[line].size()) return fallback;
  return int(bw::parse_integer(lines[line][index]));
}

// Start the stream with the next driven clock
void bw_stim_start() {
  auto &w = world();
  w.streaming = true;
  w.stream_time = 0;
  w.next_trigger = 0;
}

int bw_stim_time() { return world().streaming ? int(world().stream_time) : -1; }

// Lane words, valid bits and strobe for the clock after this edge
void bw_stim_step(long long cycle, svBitVecVal *data, svBitVecVal *valid, svBit *trigger, svBitVecVal *timestamp) {
  auto &w = world();
  bw::StreamClock clock;
  clock.cycle = long(cycle) + 1;
  clock.words.assign(w.lanes, 0);
  std::memset(data, 0, 16 * sizeof(svBitVecVal));
  *trigger = 0;
  timestamp[0] = timestamp[1] = 0;
  if (w.streaming) {
    uint32_t mask = 0;
    w.channel.sample(w.stream_time, clock.words.data(), &mask);
    clock.valid = mask;
    clock.time = w.stream_time;
    const auto &triggers = w.channel.triggers();
    while (w.next_trigger < triggers.size() && triggers[w.next_trigger].time < w.stream_time) ++w.next_trigger;
    if (w.next_trigger < triggers.size() && triggers[w.next_trigger].time == w.stream_time) {
      clock.trigger = true;
      clock.timestamp = triggers[w.next_trigger].timestamp;
      ++w.next_trigger;
    }
    ++w.stream_time;
  } else {
    clock.time = -1;
  }
  for (int lane = 0; lane < w.lanes; ++lane) data[lane] = clock.words[lane];
  valid[0] = clock.valid;
  *trigger = clock.trigger;
  timestamp[0] = svBitVecVal(clock.timestamp);
  timestamp[1] = svBitVecVal(clock.timestamp >> 32);
  w.stream.push_back(std::move(clock));
}

void bw_note_reset(long long cycle) { world().reset_cycle = long(cycle); }

// Keep the interrupt level of every clock as a list of changes
void bw_note_irq(long long cycle, int level) {
  auto &w = world();
  if (w.irq_levels.empty() || w.irq_levels.back().second != level) w.irq_levels.push_back({long(cycle), level});
  w.irq_last_cycle = long(cycle);
}

void bw_note_solver(long long cycle, int kind) { world().solver_events.push_back({long(cycle), kind}); }

void bw_note_access(long long cycle, int write, int address, int data, int response) {
  world().accesses.push_back({long(cycle), write != 0, uint32_t(address), uint32_t(data), uint32_t(response)});
}

void bw_dram_step(long long cycle, svBit reset, svBit awvalid, const svBitVecVal *awid, const svBitVecVal *awaddr,
                  const svBitVecVal *awlen, const svBitVecVal *awsize, const svBitVecVal *awburst, svBit wvalid,
                  const svBitVecVal *wdata, const svBitVecVal *wstrb, svBit wlast, svBit bready, svBit *awready,
                  svBit *wready, svBit *bvalid, svBitVecVal *bid, svBitVecVal *bresp) {
  bw::DramInputs in;
  in.reset = reset;
  in.awvalid = awvalid;
  in.awid = awid[0] & 0xf;
  in.awaddr = uint64_t(awaddr[0]) | (uint64_t(awaddr[1]) << 32);
  in.awlen = awlen[0] & 0xff;
  in.awsize = awsize[0] & 0x7;
  in.awburst = awburst[0] & 0x3;
  in.wvalid = wvalid;
  for (int i = 0; i < 8; ++i) in.wdata[i] = wdata[i];
  in.wstrb = wstrb[0];
  in.wlast = wlast;
  in.bready = bready;
  const bw::DramOutputs out = world().dram.step(in, long(cycle));
  *awready = out.awready;
  *wready = out.wready;
  *bvalid = out.bvalid;
  bid[0] = out.bid;
  bresp[0] = out.bresp;
}

int bw_dram_violations(int rule) { return rule < 0 ? world().dram.total_violations() : world().dram.violations(rule); }

int bw_dram_bursts() { return int(world().dram.bursts().size()); }

// Read one 32-bit word of host memory
int bw_dram_read32(long long address) {
  uint8_t bytes[4];
  world().dram.read(uint64_t(address), bytes, 4);
  return int(uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 | uint32_t(bytes[3]) << 24);
}

}  // extern "C"
