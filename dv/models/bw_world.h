// Harness state shared by the DPI entry points

#ifndef BW_WORLD_H
#define BW_WORLD_H

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "bw_channel.h"
#include "bw_dram.h"
#include "bw_scenario.h"

namespace bw {

// One clock of what the testbench put on the lanes and the strobe
struct StreamClock {
  long cycle = 0;
  long time = 0;           // stream clock, -1 before the stream starts
  uint32_t valid = 0;
  bool trigger = false;
  uint64_t timestamp = 0;
  std::vector<uint32_t> words;
};

// One control access as the slave accepted it
struct RegisterAccess {
  long cycle = 0;
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t response = 0;
};

struct World {
  Scenario scenario;
  Channel channel;
  Dram dram;
  int lanes = 4;
  int slots = 4;
  int log2n_max = 10;
  bool streaming = false;
  long stream_time = 0;
  size_t next_trigger = 0;
  long reset_cycle = -1;   // last cycle in which the block was in reset
  long random_seed = 0;
  long channel_seed = -1;  // replaces the scenario's seed when set
  std::vector<StreamClock> stream;
  std::vector<RegisterAccess> accesses;
  std::vector<std::pair<long, int>> irq_levels;  // irq from each clock on: 0, 1, or 2 for unknown
  long irq_last_cycle = -1;
  // Ports of the solver by clock: 0 handover, 1 set write, 2 discard pulse, 3 set_done
  std::vector<std::pair<long, int>> solver_events;
  std::string output_dir = ".";

  // Clock W at whose end a write takes effect. Scenarios without exact_write_clock note the
  // response clock, which is W + 1.
  long write_clock(const RegisterAccess &access) const {
    return scenario.integer("exact_write_clock", 0) ? access.cycle : access.cycle - 1;
  }
};

World &world();

}  // namespace bw

#endif
