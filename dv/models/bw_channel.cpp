// Channel emulator

#include "bw_channel.h"

#include <algorithm>

namespace bw {

std::vector<cplx> zc_spectrum(const ZcParams &zc, int size) {
  std::vector<cplx> spectrum(size, cplx(0.0, 0.0));
  for (int k = 0; k < size; ++k) {
    const long offset = ((long(k) - zc.first_bin) % size + size) % size;
    if (offset >= zc.length) continue;
    const long m = (offset + zc.shift) % zc.prime;
    const long phase = (long(zc.root) * (m * (m + 1) / 2 % zc.prime)) % zc.prime;
    spectrum[k] = std::polar(1.0, -2.0 * M_PI * double(phase) / double(zc.prime));
  }
  return spectrum;
}

static double signed_bin(int k, int size) { return k < size / 2 ? double(k) : double(k - size); }

double Channel::steering_phase(int lane, double angle_deg, double bin) const {
  const double sine = std::sin(angle_deg * M_PI / 180.0);
  const double squint = carrier_ratio_ > 0.0 ? 1.0 + bin / (double(size_) * carrier_ratio_) : 1.0;
  return -M_PI * double(lane) * sine * squint;
}

void Channel::configure(const Scenario &scenario, int lanes) {
  lanes_ = lanes;
  size_ = 1 << scenario.integer("log2n", 10);
  periods_ = scenario.integer("periods", 4);
  lead_in_ = scenario.integer("lead_in", 256);
  seed_ = uint64_t(scenario.integer("seed", 1));
  rms_dbfs_ = scenario.real("rms_dbfs", -12.0);
  snr_db_ = scenario.real("snr_db", INFINITY);
  carrier_ratio_ = scenario.real("carrier_ratio", 0.0);
  cfo_ = scenario.real("cfo", 0.0);
  const auto dc = scenario.words("dc");
  if (dc.size() == 2) {
    dc_i_ = parse_real(dc[0]);
    dc_q_ = parse_real(dc[1]);
  }

  const auto zc = scenario.words("zc");
  if (zc.size() != 5) fatal("scenario needs 'zc = root prime first_bin length shift'");
  zc_.root = int(parse_integer(zc[0]));
  zc_.prime = int(parse_integer(zc[1]));
  zc_.first_bin = int(parse_integer(zc[2]));
  zc_.length = int(parse_integer(zc[3]));
  zc_.shift = int(parse_integer(zc[4]));
  spectrum_ = zc_spectrum(zc_, size_);

  lane_gain_.assign(lanes_, 1.0);
  for (const auto &words : scenario.all("lane_gain_db")) {
    if (words.size() != 2) fatal("lane_gain_db = lane gain_db");
    const int lane = int(parse_integer(words[0]));
    if (lane < lanes_) lane_gain_[lane] = std::pow(10.0, parse_real(words[1]) / 20.0);
  }

  paths_.clear();
  for (const auto &words : scenario.all("path")) {
    if (words.size() < 4) fatal("path = delay gain_db phase_deg angle_deg [doppler]");
    ChannelPath path;
    path.delay = parse_real(words[0]);
    path.gain_db = parse_real(words[1]);
    path.phase_deg = parse_real(words[2]);
    path.angle_deg = parse_real(words[3]);
    if (words.size() > 4) path.doppler = parse_real(words[4]);
    paths_.push_back(path);
  }

  tones_.clear();
  for (const auto &words : scenario.all("tone")) {
    if (words.size() < 2) fatal("tone = frequency_bins power_db [angle_deg phase_deg [first_period]]");
    ChannelTone tone;
    tone.frequency = parse_real(words[0]);
    tone.power_db = parse_real(words[1]);
    if (words.size() > 2) tone.angle_deg = parse_real(words[2]);
    if (words.size() > 3) tone.phase_deg = parse_real(words[3]);
    if (words.size() > 4) tone.first_period = long(parse_integer(words[4]));
    tones_.push_back(tone);
  }

  // Tones given by their amplitude in codes
  for (const auto &words : scenario.all("tone_codes")) {
    if (words.size() < 2) fatal("tone_codes = frequency_bins amplitude_codes [angle_deg phase_deg [first_period]]");
    ChannelTone tone;
    tone.frequency = parse_real(words[0]);
    tone.amplitude = parse_real(words[1]);
    if (tone.amplitude < 0.0) fatal("tone_codes needs an amplitude of 0 or more");
    if (words.size() > 2) tone.angle_deg = parse_real(words[2]);
    if (words.size() > 3) tone.phase_deg = parse_real(words[3]);
    if (words.size() > 4) tone.first_period = long(parse_integer(words[4]));
    tones_.push_back(tone);
  }

  interferers_.configure(scenario, lanes_, size_, seed_);
  silent_.configure(scenario);

  faults_.clear();
  for (const auto &words : scenario.all("fault")) {
    if (words.size() < 6) fatal("fault = kind lane first_period last_period first_sample count [value]");
    LaneFault fault;
    if (words[0] == "dead") fault.kind = LaneFault::kDead;
    else if (words[0] == "stuck") fault.kind = LaneFault::kStuck;
    else if (words[0] == "dropout") fault.kind = LaneFault::kDropout;
    else fatal("unknown fault kind " + words[0]);
    fault.lane = int(parse_integer(words[1]));
    fault.first_period = long(parse_integer(words[2]));
    fault.last_period = long(parse_integer(words[3]));
    fault.first_sample = int(parse_integer(words[4]));
    fault.count = int(parse_integer(words[5]));
    if (words.size() > 6) fault.value = int(parse_integer(words[6]));
    faults_.push_back(fault);
  }

  // Place the period strobes
  const uint64_t stamp_base = uint64_t(scenario.integer("timestamp_base", 0x100000000ll));
  const long stamp_step = long(scenario.integer("timestamp_step", 1));
  std::vector<long> offsets(periods_, 0);
  std::vector<bool> dropped(periods_, false);
  for (const auto &words : scenario.all("trigger_offset")) {
    const long period = long(parse_integer(words.at(0)));
    if (period < periods_) offsets[period] = long(parse_integer(words.at(1)));
  }
  for (const auto &words : scenario.all("trigger_drop")) {
    const long period = long(parse_integer(words.at(0)));
    if (period < periods_) dropped[period] = true;
  }
  triggers_.clear();
  for (long period = 0; period < periods_; ++period) {
    if (dropped[period]) continue;
    const long time = period_start(period) + offsets[period];
    triggers_.push_back({time, stamp_base + uint64_t(time * stamp_step)});
  }
  for (const auto &words : scenario.all("trigger_extra")) {
    const long time = long(parse_integer(words.at(0)));
    triggers_.push_back({time, stamp_base + uint64_t(time * stamp_step)});
  }
  std::sort(triggers_.begin(), triggers_.end(),
            [](const TriggerEvent &a, const TriggerEvent &b) { return a.time < b.time; });
  stream_length_ = lead_in_ + periods_ * size_;

  // Shape every path on every element once, since the sounding repeats
  path_wave_.assign(paths_.size(), std::vector<std::vector<cplx>>(lanes_));
  std::vector<cplx> total(size_ * lanes_, cplx(0.0, 0.0));
  for (size_t p = 0; p < paths_.size(); ++p) {
    const ChannelPath &path = paths_[p];
    const cplx gain = std::polar(std::pow(10.0, path.gain_db / 20.0), path.phase_deg * M_PI / 180.0);
    for (int lane = 0; lane < lanes_; ++lane) {
      std::vector<cplx> bins(size_);
      for (int k = 0; k < size_; ++k) {
        const double bin = signed_bin(k, size_);
        const double delay_phase = -2.0 * M_PI * bin * path.delay / double(size_);
        const double array_phase = steering_phase(lane, path.angle_deg, bin);
        bins[k] = spectrum_[k] * gain * std::polar(1.0, delay_phase + array_phase);
      }
      fft_double(bins, +1);
      for (auto &value : bins) value /= std::sqrt(double(size_));
      path_wave_[p][lane] = bins;
      for (int n = 0; n < size_; ++n) total[lane * size_ + n] += bins[n];
    }
  }

  // Scale the clean signal to the requested RMS
  double energy = 0.0;
  for (const auto &value : total) energy += std::norm(value);
  const double rms = std::sqrt(energy / double(total.size()));
  signal_rms_ = 2048.0 * std::pow(10.0, rms_dbfs_ / 20.0);
  scale_ = rms > 0.0 ? signal_rms_ / rms : 0.0;
  block_ = -1000000;
  block_words_.assign(lanes_, std::vector<uint32_t>(size_));
  block_valid_.assign(lanes_, std::vector<uint8_t>(size_));
}

bool Channel::faulted(const LaneFault &fault, long period, int n) const {
  if (period < fault.first_period || period > fault.last_period) return false;
  return n >= fault.first_sample && n < fault.first_sample + fault.count;
}

static long floor_div(long a, long b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

void Channel::build_block(long block) {
  Rng noise(seed_ * 0x2545f4914f6cdd1dull + uint64_t(block + 1000000) * 0x9e3779b97f4a7c15ull);
  const double sigma = std::isinf(snr_db_) ? 0.0 : signal_rms_ / std::sqrt(2.0) * std::pow(10.0, -snr_db_ / 20.0);
  const long base = lead_in_ + block * size_;
  const bool sounding = !silent_.silent(block);
  std::vector<std::vector<cplx>> interference;
  if (!interferers_.empty())
    interferers_.block(block, signal_rms_, [this](int lane, double angle, double bin) {
      return steering_phase(lane, angle, bin);
    }, interference);
  for (int lane = 0; lane < lanes_; ++lane) {
    for (int n = 0; n < size_; ++n) {
      const double t = double(base + n);
      cplx value(0.0, 0.0);
      for (size_t p = 0; sounding && p < paths_.size(); ++p) {
        cplx term = path_wave_[p][lane][n] * scale_;
        if (paths_[p].doppler != 0.0) term *= std::polar(1.0, 2.0 * M_PI * paths_[p].doppler * t / double(size_));
        value += term;
      }
      for (const auto &tone : tones_) {
        if (block < tone.first_period) continue;
        const double amplitude =
            tone.amplitude >= 0.0 ? tone.amplitude : signal_rms_ * std::pow(10.0, tone.power_db / 20.0);
        const double phase = 2.0 * M_PI * tone.frequency * t / double(size_) + tone.phase_deg * M_PI / 180.0 +
                             steering_phase(lane, tone.angle_deg, tone.frequency);
        value += std::polar(amplitude, phase);
      }
      if (sigma > 0.0) value += cplx(noise.gauss() * sigma, noise.gauss() * sigma);
      if (cfo_ != 0.0) value *= std::polar(1.0, 2.0 * M_PI * cfo_ * t / double(size_));

      // Add interference after the carrier offset, which belongs to the sounder alone
      if (!interference.empty()) value += interference[lane][n];
      value = value * lane_gain_[lane] + cplx(dc_i_, dc_q_);

      // Quantize to 12-bit codes and clip
      long code_i = std::lround(value.real());
      long code_q = std::lround(value.imag());
      code_i = std::min(2047l, std::max(-2048l, code_i));
      code_q = std::min(2047l, std::max(-2048l, code_q));
      bool valid = true;
      for (const auto &fault : faults_) {
        if (fault.lane != lane || !faulted(fault, block, n)) continue;
        if (fault.kind == LaneFault::kDead) code_i = code_q = 0;
        if (fault.kind == LaneFault::kStuck) code_i = code_q = fault.value;
        if (fault.kind == LaneFault::kDropout) valid = false;
      }

      // Fill the ignored bits with noise to show that they are ignored
      const uint32_t pad = uint32_t(noise.next()) & 0xf000f000u;
      block_words_[lane][n] = pad | (uint32_t(code_i) & 0xfffu) | ((uint32_t(code_q) & 0xfffu) << 16);
      block_valid_[lane][n] = valid;
    }
  }
  block_ = block;
}

void Channel::sample(long t, uint32_t *words, uint32_t *valid_mask) {
  const long block = floor_div(t - lead_in_, size_);
  if (block != block_) build_block(block);
  const int n = int(t - lead_in_ - block * size_);
  uint32_t mask = 0;
  for (int lane = 0; lane < lanes_; ++lane) {
    words[lane] = block_words_[lane][n];
    if (block_valid_[lane][n]) mask |= 1u << lane;
  }
  *valid_mask = mask;
}

}  // namespace bw
