// Wideband interferers of the channel emulator

#include "bw_interferer.h"

#include <cmath>

namespace bw {

void Interferers::configure(const Scenario &scenario, int lanes, int size, uint64_t seed) {
  lanes_ = lanes;
  size_ = size;
  seed_ = seed;
  sources_.clear();
  for (const auto &words : scenario.all("interferer")) {
    if (words.size() != 2 && words.size() != 4 && words.size() != 6)
      fatal("interferer = power_db angle_deg [low_bin high_bin [first_period last_period]]");
    InterfererSource source;
    source.power_db = parse_real(words[0]);
    source.angle_deg = parse_real(words[1]);
    source.low_bin = -double(size_ / 2);
    source.high_bin = double(size_ / 2 - 1);
    if (words.size() >= 4) {
      source.low_bin = parse_real(words[2]);
      source.high_bin = parse_real(words[3]);
    }
    if (words.size() == 6) {
      source.first_period = long(parse_integer(words[4]));
      source.last_period = long(parse_integer(words[5]));
    }
    if (source.high_bin < source.low_bin || source.low_bin < -size_ / 2 || source.high_bin >= size_ / 2)
      fatal("interferer band must lie within -N/2 to N/2 - 1 bins");
    sources_.push_back(source);
  }
}

std::vector<int> Interferers::band_bins(size_t s) const {
  std::vector<int> bins;
  const InterfererSource &source = sources_.at(s);
  for (int bin = int(std::ceil(source.low_bin)); bin <= int(std::floor(source.high_bin)); ++bin) bins.push_back(bin);
  return bins;
}

void Interferers::block(long block, double signal_rms, const SteeringPhase &steering,
                        std::vector<std::vector<cplx>> &lanes_out) const {
  lanes_out.assign(lanes_, std::vector<cplx>(size_, cplx(0.0, 0.0)));
  for (size_t s = 0; s < sources_.size(); ++s) {
    const InterfererSource &source = sources_[s];
    if (block < source.first_period || block > source.last_period) continue;

    // Draw the source's spectrum for this period, unit power per sample
    Rng rng(seed_ * 0x9e3779b97f4a7c15ull + uint64_t(s + 1) * 0xd1b54a32d192ed03ull +
            uint64_t(block + 1000000) * 0x94d049bb133111ebull);
    const std::vector<int> bins = band_bins(s);
    const double amplitude = signal_rms * std::pow(10.0, source.power_db / 20.0) / std::sqrt(double(bins.size()));
    std::vector<cplx> spectrum(bins.size());
    for (auto &value : spectrum) value = cplx(rng.gauss(), rng.gauss()) * (amplitude / std::sqrt(2.0));

    // Turn every bin by its array phase and return to time on each lane
    for (int lane = 0; lane < lanes_; ++lane) {
      std::vector<cplx> frame(size_, cplx(0.0, 0.0));
      for (size_t i = 0; i < bins.size(); ++i) {
        const int k = (bins[i] + size_) % size_;
        frame[k] = spectrum[i] * std::polar(1.0, steering(lane, source.angle_deg, double(bins[i])));
      }
      fft_double(frame, +1);
      for (int n = 0; n < size_; ++n) lanes_out[lane][n] += frame[n];
    }
  }
}

void SilentPeriods::configure(const Scenario &scenario) {
  spans_.clear();
  for (const auto &words : scenario.all("silent")) {
    if (words.size() != 1 && words.size() != 2) fatal("silent = first_period [last_period]");
    const long first = long(parse_integer(words[0]));
    spans_.push_back({first, words.size() == 2 ? long(parse_integer(words[1])) : first});
  }
}

bool SilentPeriods::silent(long period) const {
  for (const auto &span : spans_)
    if (period >= span.first && period <= span.second) return true;
  return false;
}

}  // namespace bw
