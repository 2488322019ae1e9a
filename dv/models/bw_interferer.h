// Wideband interferers of the channel emulator

#ifndef BW_INTERFERER_H
#define BW_INTERFERER_H

#include <cstdint>
#include <functional>
#include <vector>

#include "bw_common.h"
#include "bw_scenario.h"

namespace bw {

struct InterfererSource {
  double power_db = 0.0;    // relative to the signal power per element
  double angle_deg = 0.0;   // arrival angle from broadside
  double low_bin = 0.0;     // occupied band in bins (fs / N), both ends included
  double high_bin = 0.0;
  long first_period = 0;
  long last_period = 1L << 40;
};

// Lane phase of a plane wave, angle in degrees and bin in fs / N
using SteeringPhase = std::function<double(int lane, double angle_deg, double bin)>;

// Complex Gaussian sources from one direction each. Every bin of the band gets an
// independent complex Gaussian value per period of the channel, turned by the
// array phase of that bin, so the spatial signature squints across the band
// exactly as a path's does.
class Interferers {
 public:
  void configure(const Scenario &scenario, int lanes, int size, uint64_t seed);
  bool empty() const { return sources_.empty(); }
  const std::vector<InterfererSource> &sources() const { return sources_; }

  // Sum of every source on every lane for one period of the channel, in codes
  void block(long block, double signal_rms, const SteeringPhase &steering,
             std::vector<std::vector<cplx>> &lanes_out) const;

  // Bins of source s, as signed bin numbers of the channel's period
  std::vector<int> band_bins(size_t s) const;

 private:
  int lanes_ = 4;
  int size_ = 1024;
  uint64_t seed_ = 1;
  std::vector<InterfererSource> sources_;
};

// Silent periods of the sounding transmitter, which leave the paths out
class SilentPeriods {
 public:
  void configure(const Scenario &scenario);
  bool silent(long period) const;

 private:
  std::vector<std::pair<long, long>> spans_;
};

}  // namespace bw

#endif
