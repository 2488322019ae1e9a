// Host memory model, AXI4 write slave

#include "bw_dram.h"

#include <algorithm>
#include <cstring>

namespace bw {

namespace {
constexpr uint32_t kBeatBytes = 32;
constexpr uint32_t kMaxBeats = 16;
constexpr size_t kMaxEarlyBeats = 256;
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlverr = 2;
constexpr uint32_t kRespDecerr = 3;
}  // namespace

const char *dram_rule_name(int rule) {
  static const char *const names[kRuleCount] = {
      "burst longer than 16 beats", "burst crosses a 4 KB boundary", "address not beat aligned",
      "size or burst type",        "wlast misplaced",                "valid during reset",
      "payload changed while waiting", "write data without address"};
  return rule >= 0 && rule < kRuleCount ? names[rule] : "unknown";
}

static uint32_t parse_response(const std::string &word) {
  if (word == "SLVERR") return kRespSlverr;
  if (word == "DECERR") return kRespDecerr;
  fatal("unknown response " + word);
}

void Dram::configure(const Scenario &scenario) {
  rng_.reseed(uint64_t(scenario.integer("dram_seed", scenario.integer("seed", 1) + 77)));
  const auto stall = scenario.words("dram_stall");
  if (!stall.empty()) {
    aw_stall_ = parse_real(stall.at(0));
    w_stall_ = stall.size() > 1 ? parse_real(stall[1]) : aw_stall_;
    b_stall_ = stall.size() > 2 ? parse_real(stall[2]) : 0.0;
  }
  const auto latency = scenario.words("dram_latency");
  if (!latency.empty()) {
    latency_min_ = long(parse_integer(latency.at(0)));
    latency_max_ = latency.size() > 1 ? long(parse_integer(latency[1])) : latency_min_;
  }
  max_outstanding_ = size_t(scenario.integer("dram_outstanding", 16));
  for (const auto &words : scenario.all("dram_blackout"))
    blackouts_.push_back({long(parse_integer(words.at(0))), long(parse_integer(words.at(1)))});
  for (const auto &words : scenario.all("dram_aw_hold"))
    address_holds_.push_back({long(parse_integer(words.at(0))), long(parse_integer(words.at(1)))});
  for (const auto &words : scenario.all("dram_error")) {
    ErrorRule rule{parse_response(words.at(0)), uint64_t(parse_integer(words.at(1))),
                   uint64_t(parse_integer(words.at(2))), words.size() > 3 ? long(parse_integer(words[3])) : -1, -1};
    error_rules_.push_back(rule);
  }
  for (const auto &words : scenario.all("dram_error_burst"))
    error_rules_.push_back({parse_response(words.at(0)), 0, 0, 1, long(parse_integer(words.at(1)))});
}

void Dram::violation(int rule, long cycle, const std::string &detail) {
  ++violations_[rule];
  std::printf("[dram] cycle %ld: AXI rule broken (%s) %s\n", cycle, dram_rule_name(rule), detail.c_str());
}

int Dram::total_violations() const {
  int total = 0;
  for (int count : violations_) total += count;
  return total;
}

uint32_t Dram::response_for(uint64_t address, uint32_t beats) {
  const uint64_t end = address + uint64_t(beats) * kBeatBytes;
  uint32_t response = kRespOkay;
  for (auto &rule : error_rules_) {
    if (rule.burst_index >= 0) {
      if (rule.burst_index == burst_count_ && rule.remaining != 0) {
        response = rule.response;
        --rule.remaining;
      }
    } else if (rule.remaining != 0 && address < rule.high && end > rule.low) {
      response = rule.response;
      if (rule.remaining > 0) --rule.remaining;
    }
  }
  ++burst_count_;
  return response;
}

void Dram::drop_in_flight() {
  addresses_.clear();
  beats_pending_.clear();
  responses_.clear();
  outstanding_ = 0;
  previous_aw_waiting_ = false;
  previous_w_waiting_ = false;
}

void Dram::pair_bursts(long cycle) {
  while (!addresses_.empty() && beats_pending_.size() >= addresses_.front().beats) {
    const Address burst = addresses_.front();
    addresses_.pop_front();
    long last_cycle = 0;
    const uint32_t response = response_for(burst.address, burst.beats);
    BurstLog entry{burst.address, burst.beats, burst.id, response, burst.cycle, 0, -1, {}};
    for (uint32_t i = 0; i < burst.beats; ++i) {
      const Beat beat = beats_pending_.front();
      beats_pending_.pop_front();
      const bool final_beat = i + 1 == burst.beats;
      if (beat.last != final_beat) {
        char detail[96];
        std::snprintf(detail, sizeof detail, "beat %u of %u at 0x%llx", i, burst.beats,
                      (unsigned long long)burst.address);
        violation(kRuleLast, beat.cycle, detail);
      }
      last_cycle = beat.cycle;
      entry.heads.push_back({beat.data[0], beat.data[1]});
      if (response != kRespOkay) continue;
      Line &line = lines_[(burst.address >> 5) + i];
      for (uint32_t byte = 0; byte < kBeatBytes; ++byte)
        if ((beat.strobe >> byte) & 1) line.bytes[byte] = uint8_t(beat.data[byte / 4] >> (8 * (byte % 4)));
      line.cycle = beat.cycle;
      ++line.writes;
    }
    entry.data_cycle = last_cycle;
    log_.push_back(std::move(entry));
    const long span = latency_max_ - latency_min_ + 1;
    long due = std::max(cycle, last_cycle) + latency_min_ + long(rng_.below(uint32_t(span)));
    if (!responses_.empty()) due = std::max(due, responses_.back().due);
    responses_.push_back({due, log_.size() - 1});
  }
  if (beats_pending_.size() > kMaxEarlyBeats + kMaxBeats * addresses_.size())
    violation(kRuleOverflow, cycle, "write data far ahead of its address");
}

DramOutputs Dram::step(const DramInputs &in, long cycle) {
  // Check and drop everything while the master is in reset
  if (in.reset) {
    if (in.awvalid || in.wvalid) violation(kRuleResetValid, cycle, in.awvalid ? "awvalid" : "wvalid");
    drop_in_flight();
    presented_ = DramOutputs();
    previous_ = in;
    return presented_;
  }

  // Check that a waiting request holds its payload
  if (previous_aw_waiting_ &&
      (!in.awvalid || in.awaddr != previous_.awaddr || in.awlen != previous_.awlen || in.awid != previous_.awid))
    violation(kRuleStable, cycle, "address channel");
  if (previous_w_waiting_ &&
      (!in.wvalid || std::memcmp(in.wdata, previous_.wdata, sizeof in.wdata) != 0 || in.wlast != previous_.wlast ||
       in.wstrb != previous_.wstrb))
    violation(kRuleStable, cycle, "data channel");

  // Accept an address
  if (in.awvalid && presented_.awready) {
    const uint32_t beats = in.awlen + 1;
    char detail[96];
    std::snprintf(detail, sizeof detail, "at 0x%llx, %u beats", (unsigned long long)in.awaddr, beats);
    if (beats > kMaxBeats) violation(kRuleLength, cycle, detail);
    if ((in.awaddr & 0xfff) + uint64_t(beats) * kBeatBytes > 4096) violation(kRuleBoundary, cycle, detail);
    if (in.awaddr % kBeatBytes) violation(kRuleAlignment, cycle, detail);
    if (in.awsize != 5 || in.awburst != 1) violation(kRuleSizeBurst, cycle, detail);
    addresses_.push_back({in.awaddr, beats, in.awid, cycle});
    ++outstanding_;
  }

  // Accept a data beat
  if (in.wvalid && presented_.wready) {
    Beat beat;
    std::memcpy(beat.data.data(), in.wdata, sizeof in.wdata);
    beat.strobe = in.wstrb;
    beat.last = in.wlast;
    beat.cycle = cycle;
    beats_pending_.push_back(beat);
    ++beats_;
  }
  if (in.wvalid || in.awvalid) ++busy_cycles_;

  // Retire a response
  bool response_taken = false;
  if (presented_.bvalid && in.bready) {
    log_[responses_.front().log_index].response_cycle = cycle;
    responses_.pop_front();
    if (outstanding_) --outstanding_;
    response_taken = true;
  }

  pair_bursts(cycle);

  // Choose the next cycle's outputs
  bool blackout = false;
  for (const auto &window : blackouts_)
    if (cycle >= window.first && cycle < window.first + window.second) blackout = true;
  // Hold the address channel alone, so that write data ahead of its address still flows
  bool address_held = false;
  for (const auto &window : address_holds_)
    if (cycle >= window.first && cycle < window.first + window.second) address_held = true;
  DramOutputs next;
  next.awready = !blackout && !address_held && outstanding_ < max_outstanding_ && !rng_.chance(aw_stall_);
  next.wready = !blackout && beats_pending_.size() < kMaxEarlyBeats && !rng_.chance(w_stall_);
  if (presented_.bvalid && !response_taken) {
    next.bvalid = true;
    next.bid = presented_.bid;
    next.bresp = presented_.bresp;
  } else if (!responses_.empty() && responses_.front().due <= cycle && !rng_.chance(b_stall_)) {
    const BurstLog &entry = log_[responses_.front().log_index];
    next.bvalid = true;
    next.bid = entry.id;
    next.bresp = entry.response;
  }
  previous_aw_waiting_ = in.awvalid && !presented_.awready;
  previous_w_waiting_ = in.wvalid && !presented_.wready;
  previous_ = in;
  presented_ = next;
  return next;
}

bool Dram::read(uint64_t address, uint8_t *bytes, size_t count) const {
  bool all_written = true;
  for (size_t i = 0; i < count; ++i) {
    const auto found = lines_.find((address + i) >> 5);
    if (found == lines_.end()) {
      bytes[i] = 0;
      all_written = false;
    } else {
      bytes[i] = found->second.bytes[(address + i) & 31];
    }
  }
  return all_written;
}

long Dram::line_write_cycle(uint64_t address) const {
  const auto found = lines_.find(address >> 5);
  return found == lines_.end() ? -1 : found->second.cycle;
}

int Dram::line_write_count(uint64_t address) const {
  const auto found = lines_.find(address >> 5);
  return found == lines_.end() ? 0 : found->second.writes;
}

}  // namespace bw
