// Host memory model, AXI4 write slave

#ifndef BW_DRAM_H
#define BW_DRAM_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "bw_common.h"
#include "bw_scenario.h"

namespace bw {

struct DramInputs {
  bool reset = false;
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = 0;
  bool wvalid = false;
  uint32_t wdata[8] = {0};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

struct DramOutputs {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
};

struct BurstLog {
  uint64_t address = 0;
  uint32_t beats = 0;
  uint32_t id = 0;
  uint32_t response = 0;
  long address_cycle = 0;
  long data_cycle = 0;      // last beat accepted
  long response_cycle = -1; // response accepted by the master
  std::vector<std::array<uint32_t, 2>> heads;  // low two words of every beat
};

// Protocol violation kinds, counted separately so that a self-test can expect them
enum DramRule {
  kRuleLength,
  kRuleBoundary,
  kRuleAlignment,
  kRuleSizeBurst,
  kRuleLast,
  kRuleResetValid,
  kRuleStable,
  kRuleOverflow,
  kRuleCount
};

const char *dram_rule_name(int rule);

class Dram {
 public:
  void configure(const Scenario &scenario);
  DramOutputs step(const DramInputs &in, long cycle);

  bool read(uint64_t address, uint8_t *bytes, size_t count) const;
  long line_write_cycle(uint64_t address) const;
  int line_write_count(uint64_t address) const;

  const std::vector<BurstLog> &bursts() const { return log_; }
  int violations(int rule) const { return violations_[rule]; }
  int total_violations() const;
  long beats_accepted() const { return beats_; }
  long busy_cycles() const { return busy_cycles_; }
  void clear_memory() { lines_.clear(); }

 private:
  struct Line {
    std::array<uint8_t, 32> bytes{};
    long cycle = -1;
    int writes = 0;
  };
  struct Address {
    uint64_t address;
    uint32_t beats;
    uint32_t id;
    long cycle;
  };
  struct Beat {
    std::array<uint32_t, 8> data;
    uint32_t strobe;
    bool last;
    long cycle;
  };
  struct Response {
    long due;
    size_t log_index;
  };
  struct ErrorRule {
    uint32_t response;
    uint64_t low, high;
    long remaining;
    long burst_index;
  };

  void violation(int rule, long cycle, const std::string &detail);
  void pair_bursts(long cycle);
  uint32_t response_for(uint64_t address, uint32_t beats);
  void drop_in_flight();

  Rng rng_;
  double aw_stall_ = 0.0;
  double w_stall_ = 0.0;
  double b_stall_ = 0.0;
  long latency_min_ = 4;
  long latency_max_ = 4;
  size_t max_outstanding_ = 16;
  std::vector<std::pair<long, long>> blackouts_;
  std::vector<std::pair<long, long>> address_holds_;
  std::vector<ErrorRule> error_rules_;
  long burst_count_ = 0;

  std::unordered_map<uint64_t, Line> lines_;
  std::deque<Address> addresses_;
  std::deque<Beat> beats_pending_;
  std::deque<Response> responses_;
  std::vector<BurstLog> log_;
  size_t outstanding_ = 0;

  DramOutputs presented_;
  DramInputs previous_;
  bool previous_aw_waiting_ = false;
  bool previous_w_waiting_ = false;
  int violations_[kRuleCount] = {0};
  long beats_ = 0;
  long busy_cycles_ = 0;
};

}  // namespace bw

#endif
