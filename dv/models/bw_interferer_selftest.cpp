// Interferer self-test of the channel emulator

#include <cmath>
#include <cstdio>

#include "bw_channel.h"
#include "bw_common.h"

using namespace bw;

static int failures = 0;

static void check(bool condition, const char *what) {
  if (!condition) {
    ++failures;
    std::printf("FAIL: %s\n", what);
  }
}

using Matrix = std::vector<std::vector<cplx>>;

static Matrix zero_matrix(int lanes) { return Matrix(lanes, std::vector<cplx>(lanes, cplx(0.0, 0.0))); }

static cplx decode(uint32_t word) {
  return cplx(double(sign_extend(word & 0xfffu, 12)), double(sign_extend((word >> 16) & 0xfffu, 12)));
}

static Scenario base_scenario(int log2n, long periods) {
  Scenario scenario;
  scenario.set("log2n", std::to_string(log2n));
  scenario.set("periods", std::to_string(periods));
  scenario.set("lead_in", "0");
  scenario.set("seed", "17");
  scenario.set("zc", log2n == 10 ? "3 1021 0 1021 0" : "29 4093 0 4093 0");
  scenario.set("rms_dbfs", "-35");
  return scenario;
}

// Lane codes of whole periods, as complex values
static Matrix period_lanes(Channel &channel, long period) {
  Matrix lanes(channel.lanes(), std::vector<cplx>(channel.size()));
  std::vector<uint32_t> words(channel.lanes());
  uint32_t valid = 0;
  for (int n = 0; n < channel.size(); ++n) {
    channel.sample(channel.period_start(period) + n, words.data(), &valid);
    for (int lane = 0; lane < channel.lanes(); ++lane) lanes[lane][n] = decode(words[lane]);
  }
  return lanes;
}

static std::vector<cplx> steering(const Channel &channel, double angle_deg, double bin) {
  std::vector<cplx> a(channel.lanes());
  for (int lane = 0; lane < channel.lanes(); ++lane) a[lane] = std::polar(1.0, channel.steering_phase(lane, angle_deg, bin));
  return a;
}

static double trace(const Matrix &r) {
  double sum = 0.0;
  for (size_t i = 0; i < r.size(); ++i) sum += r[i][i].real();
  return sum;
}

// v^H R v
static double quadratic(const Matrix &r, const std::vector<cplx> &v) {
  cplx sum(0.0, 0.0);
  for (size_t i = 0; i < r.size(); ++i)
    for (size_t j = 0; j < r.size(); ++j) sum += std::conj(v[i]) * r[i][j] * v[j];
  return sum.real();
}

// R += x x^H over the samples of one period
static void accumulate(Matrix &r, const Matrix &x, int first, int last) {
  for (int n = first; n < last; ++n)
    for (size_t i = 0; i < r.size(); ++i)
      for (size_t j = 0; j < r.size(); ++j) r[i][j] += x[i][n] * std::conj(x[j][n]);
}

static double signed_bin(int k, int size) { return k < size / 2 ? double(k) : double(k - size); }

// Time-domain covariance of one source without squint is P a a^H
static void test_rank_one() {
  Scenario scenario = base_scenario(10, 8);
  scenario.add("interferer", "20 23");
  Channel channel;
  channel.configure(scenario, 16);
  const int lanes = channel.lanes();
  Matrix r = zero_matrix(lanes);
  long samples = 0;
  for (long period = 0; period < 8; ++period, samples += channel.size())
    accumulate(r, period_lanes(channel, period), 0, channel.size());
  for (auto &row : r)
    for (auto &value : row) value /= double(samples);

  const double expected = std::pow(channel.signal_rms(), 2) * 100.0;
  const double power = trace(r) / lanes;
  const double power_error_db = 10.0 * std::log10(power / expected);

  // Residual of the best fit P a a^H, against the trace
  const std::vector<cplx> a = steering(channel, 23.0, 0.0);
  const double fit = quadratic(r, a) / double(lanes * lanes);
  double residual = 0.0;
  for (int i = 0; i < lanes; ++i)
    for (int j = 0; j < lanes; ++j) residual += std::norm(r[i][j] - fit * a[i] * std::conj(a[j]));
  const double residual_db = 10.0 * std::log10(std::sqrt(residual) / trace(r));
  std::printf("[interferer] one source at 23 deg: power %+.2f dB from the setting, rank-one residual %.1f dB\n",
              power_error_db, residual_db);
  check(std::fabs(power_error_db) < 0.3, "interferer power per element");
  check(residual_db < -40.0, "interferer covariance is the steering outer product");
}

// Every bin carries the array phase of its own frequency, and subbands stay rank one
static void test_squint() {
  Scenario scenario = base_scenario(10, 2);
  scenario.set("carrier_ratio", "4");
  scenario.add("interferer", "20 -40");
  Channel channel;
  channel.configure(scenario, 16);
  const int size = channel.size();
  const int lanes = channel.lanes();
  Matrix x = period_lanes(channel, 1);
  for (auto &lane : x) fft_double(lane, -1);

  double worst_phase = 0.0;
  for (int k = 0; k < size; ++k) {
    const std::vector<cplx> a = steering(channel, -40.0, signed_bin(k, size));
    for (int lane = 1; lane < lanes; ++lane) {
      const cplx ratio = x[lane][k] / x[0][k] / (a[lane] / a[0]);
      if (std::abs(x[0][k]) > 3.0 * channel.signal_rms() * std::sqrt(double(size)))
        worst_phase = std::max(worst_phase, std::fabs(std::arg(ratio)));
    }
  }

  // Coherence of each subband with the steering at its centre, and of the whole band
  double worst_subband = 1.0;
  Matrix whole = zero_matrix(lanes);
  for (int subband = 0; subband < 8; ++subband) {
    Matrix r = zero_matrix(lanes);
    accumulate(r, x, subband * size / 8, (subband + 1) * size / 8);
    for (int i = 0; i < lanes; ++i)
      for (int j = 0; j < lanes; ++j) whole[i][j] += r[i][j];
    const double centre = signed_bin(subband * size / 8 + size / 16, size);
    const double coherence = quadratic(r, steering(channel, -40.0, centre)) / (lanes * trace(r));
    worst_subband = std::min(worst_subband, coherence);
  }
  const double whole_coherence = quadratic(whole, steering(channel, -40.0, 0.0)) / (lanes * trace(whole));
  std::printf("[interferer] squint: worst bin phase error %.2e rad, subband coherence %.4f, whole band %.4f\n",
              worst_phase, worst_subband, whole_coherence);
  check(worst_phase < 0.02, "bin phases follow the array geometry");
  check(worst_subband > 0.97, "each subband is nearly rank one");
  check(whole_coherence < worst_subband, "squint spreads the whole band");
}

// The codebook beam of the source's direction receives the most power
static void test_codebook_direction() {
  Scenario scenario = base_scenario(10, 2);
  const double angle = std::asin(10.0 / 32.0) * 180.0 / M_PI;
  scenario.add("interferer", "20 " + std::to_string(angle));
  scenario.add("path", "0 0 0 " + std::to_string(angle));
  scenario.add("silent", "0");
  Channel channel;
  channel.configure(scenario, 16);
  const Matrix interference = period_lanes(channel, 0);
  int best = -1;
  double best_power = -1.0;
  for (int direction = 0; direction < 64; ++direction) {
    const double sine = double(((direction + 32) % 64) - 32) / 32.0;
    double power = 0.0;
    for (int n = 0; n < channel.size(); ++n) {
      cplx y(0.0, 0.0);
      for (int e = 0; e < 16; ++e) y += std::polar(1.0, M_PI * e * sine) * interference[e][n];
      power += std::norm(y);
    }
    if (power > best_power) {
      best_power = power;
      best = direction;
    }
  }

  // A path from the same angle has the same lane phases
  Scenario path_only = base_scenario(10, 2);
  path_only.set("rms_dbfs", "-12");
  path_only.add("path", "0 0 0 " + std::to_string(angle));
  Channel path_channel;
  path_channel.configure(path_only, 16);
  Matrix path = period_lanes(path_channel, 0);
  Matrix bins = interference;
  for (auto &lane : path) fft_double(lane, -1);
  for (auto &lane : bins) fft_double(lane, -1);
  double worst = 0.0;
  for (int k = 1; k < channel.size(); k += 37)
    for (int e = 1; e < 16; ++e)
      worst = std::max(worst, std::fabs(std::arg((bins[e][k] / bins[0][k]) / (path[e][k] / path[0][k]))));
  std::printf("[interferer] codebook scan peaks at direction %d (expected 10), lane phases against a path %.2e rad\n",
              best, worst);
  check(best == 10, "codebook beam of the source direction is the strongest");
  check(worst < 0.05, "interferer and path share the array geometry");
}

// Two sources span exactly their two steering vectors
static void test_two_sources() {
  Scenario scenario = base_scenario(10, 4);
  scenario.add("interferer", "20 20");
  scenario.add("interferer", "17 -50");
  Channel channel;
  channel.configure(scenario, 16);
  const int lanes = channel.lanes();
  Matrix r = zero_matrix(lanes);
  for (long period = 0; period < 4; ++period) accumulate(r, period_lanes(channel, period), 0, channel.size());

  // Project a fixed vector away from both steering vectors
  const std::vector<cplx> a1 = steering(channel, 20.0, 0.0);
  const std::vector<cplx> a2 = steering(channel, -50.0, 0.0);
  std::vector<cplx> b2 = a2;
  cplx dot(0.0, 0.0);
  for (int e = 0; e < lanes; ++e) dot += std::conj(a1[e]) * a2[e];
  for (int e = 0; e < lanes; ++e) b2[e] -= dot / double(lanes) * a1[e];
  double b2_norm = 0.0;
  for (const auto &value : b2) b2_norm += std::norm(value);
  Rng rng(5);
  std::vector<cplx> v(lanes);
  for (auto &value : v) value = cplx(rng.gauss(), rng.gauss());
  cplx d1(0.0, 0.0), d2(0.0, 0.0);
  for (int e = 0; e < lanes; ++e) {
    d1 += std::conj(a1[e]) * v[e];
    d2 += std::conj(b2[e]) * v[e];
  }
  double v_norm = 0.0;
  for (int e = 0; e < lanes; ++e) {
    v[e] -= d1 / double(lanes) * a1[e] + d2 / b2_norm * b2[e];
    v_norm += std::norm(v[e]);
  }
  const double outside_db = 10.0 * std::log10(quadratic(r, v) / v_norm / (trace(r) / lanes));
  const double second = quadratic(r, a2) / (lanes * trace(r));
  std::printf("[interferer] two sources: power outside their span %.1f dB, second source coherence %.3f\n",
              outside_db, second);
  check(outside_db < -40.0, "two sources span their steering vectors only");
  check(second > 0.2, "second source is present");
}

// A band-limited source stays in its bins, and its periods and the silent periods hold
static void test_band_and_periods() {
  Scenario scenario = base_scenario(10, 6);
  scenario.add("interferer", "20 0 -100 99 2 3");
  scenario.add("path", "10 0 0 0");
  scenario.add("silent", "3 4");
  Channel channel;
  channel.configure(scenario, 4);
  const int size = channel.size();
  const double expected = std::pow(channel.signal_rms(), 2) * 100.0 * size;
  double inside = 0.0, outside = 0.0;
  Matrix x = period_lanes(channel, 2);
  for (auto &lane : x) fft_double(lane, -1);
  Matrix clean = period_lanes(channel, 1);
  for (auto &lane : clean) fft_double(lane, -1);
  for (int k = 0; k < size; ++k) {
    const double bin = signed_bin(k, size);
    const double power = std::norm(x[0][k] - clean[0][k]) / size;
    (bin >= -100 && bin <= 99 ? inside : outside) += power;
  }
  const double inside_db = 10.0 * std::log10(inside / expected);
  const double outside_db = 10.0 * std::log10(std::max(outside, 1e-30) / inside);
  std::printf("[interferer] band of 200 bins: power %+.2f dB from the setting, %.1f dB outside the band\n",
              inside_db, outside_db);
  check(std::fabs(inside_db) < 0.5, "band-limited source power");
  check(outside_db < -30.0, "band-limited source stays in its band");

  // Period 5 has neither interference nor silence, period 4 is silent without interference
  double energy[6] = {};
  for (long period = 0; period < 6; ++period) {
    const Matrix lanes = period_lanes(channel, period);
    for (const auto &value : lanes[0]) energy[period] += std::norm(value);
  }
  std::printf("[interferer] lane energy per period: %.3g %.3g %.3g %.3g %.3g %.3g\n", energy[0], energy[1], energy[2],
              energy[3], energy[4], energy[5]);
  check(std::fabs(energy[0] - energy[5]) < 1e-9 * energy[0], "periods without the source are identical");
  check(energy[2] > 20.0 * energy[1], "source present in its periods");
  check(energy[4] < 0.01 * energy[1], "silent period has no paths");
  check(energy[3] > 20.0 * energy[1], "silent period keeps the interference");

  // A period built again gives the same codes
  const Matrix again = period_lanes(channel, 2);
  const Matrix first = period_lanes(channel, 3);
  const Matrix repeat = period_lanes(channel, 2);
  bool same = true;
  for (int lane = 0; lane < 4; ++lane)
    for (int n = 0; n < size; ++n) same = same && again[lane][n] == repeat[lane][n];
  check(same && first[0][0] != again[0][0], "periods are rebuilt identically");
}

int main() {
  test_rank_one();
  test_squint();
  test_codebook_direction();
  test_two_sources();
  test_band_and_periods();
  if (failures) {
    std::printf("FAIL: interferer self-test, %d failures\n", failures);
    return 1;
  }
  std::printf("PASS: interferer self-test\n");
  return 0;
}
