// Channel emulator

#ifndef BW_CHANNEL_H
#define BW_CHANNEL_H

#include <climits>
#include <cstdint>
#include <vector>

#include "bw_common.h"
#include "bw_interferer.h"
#include "bw_scenario.h"

namespace bw {

struct ZcParams {
  int root = 1;
  int prime = 1021;
  int first_bin = 0;
  int length = 1021;
  int shift = 0;
};

// Transmitted spectrum of one period, the unconjugated sequence
std::vector<cplx> zc_spectrum(const ZcParams &zc, int size);

struct ChannelPath {
  double delay = 0.0;       // samples, may be fractional
  double gain_db = 0.0;     // relative to the strongest path
  double phase_deg = 0.0;
  double angle_deg = 0.0;   // arrival angle from broadside
  double doppler = 0.0;     // bins (fs / N)
};

struct ChannelTone {
  double frequency = 0.0;   // bins (fs / N), continuous phase
  double power_db = 0.0;    // relative to the signal power per element
  double amplitude = -1.0;  // codes, in place of power_db when not negative
  double angle_deg = 0.0;
  double phase_deg = 0.0;
  long first_period = LONG_MIN;
};

struct LaneFault {
  enum Kind { kDead, kStuck, kDropout } kind = kDead;
  int lane = 0;
  long first_period = 0;
  long last_period = 0;
  int first_sample = 0;
  int count = 0;
  int value = 0;            // stuck code, I and Q
};

struct TriggerEvent {
  long time = 0;            // stream clock of the strobe
  uint64_t timestamp = 0;
};

class Channel {
 public:
  void configure(const Scenario &scenario, int lanes);

  // Lane codes and valid bits at stream clock t
  void sample(long t, uint32_t *words, uint32_t *valid_mask);

  const std::vector<TriggerEvent> &triggers() const { return triggers_; }
  long period_start(long period) const { return lead_in_ + period * size_; }
  long stream_length() const { return stream_length_; }
  int size() const { return size_; }
  int lanes() const { return lanes_; }
  double signal_rms() const { return signal_rms_; }
  double steering_phase(int lane, double angle_deg, double bin) const;
  const Interferers &interferers() const { return interferers_; }

 private:
  void build_block(long block);
  bool faulted(const LaneFault &fault, long period, int n) const;

  int lanes_ = 4;
  int size_ = 1024;
  long lead_in_ = 0;
  long periods_ = 0;
  long stream_length_ = 0;
  ZcParams zc_;
  double rms_dbfs_ = -12.0;
  double snr_db_ = INFINITY;
  double carrier_ratio_ = 0.0;
  double cfo_ = 0.0;
  double dc_i_ = 0.0;
  double dc_q_ = 0.0;
  double scale_ = 1.0;
  double signal_rms_ = 0.0;
  std::vector<double> lane_gain_;
  std::vector<ChannelPath> paths_;
  std::vector<ChannelTone> tones_;
  std::vector<LaneFault> faults_;
  Interferers interferers_;
  SilentPeriods silent_;
  std::vector<TriggerEvent> triggers_;
  std::vector<cplx> spectrum_;
  std::vector<std::vector<std::vector<cplx>>> path_wave_;
  uint64_t seed_ = 1;

  long block_ = -1000000;
  std::vector<std::vector<uint32_t>> block_words_;
  std::vector<std::vector<uint8_t>> block_valid_;
};

}  // namespace bw

#endif
