// Transaction model self-test against double-precision references

#include <cmath>
#include <cstdio>

#include "bw_channel.h"
#include "bw_common.h"
#include "bw_dsp.h"
#include "bw_latency.h"
#include "bw_model.h"

using namespace bw;

static int failures = 0;

static void check(bool condition, const char *what) {
  if (!condition) {
    ++failures;
    std::printf("FAIL: %s\n", what);
  }
}

// Compare the fixed-point forward transform with a direct DFT
static void test_fft(int log2n, uint32_t scale, double amplitude, uint64_t seed) {
  const int size = 1 << log2n;
  Rng rng(seed);
  std::vector<Sample> x(size);
  for (auto &value : x)
    value = {int32_t(std::lround(rng.gauss() * amplitude)), int32_t(std::lround(rng.gauss() * amplitude))};
  std::vector<Sample> fixed = x;
  bool overflow = false;
  fft_frame(fixed, log2n, scale, overflow);
  int halvings = 0;
  for (int s = 0; s < log2n; ++s) halvings += (scale >> s) & 1;
  const double gain = std::ldexp(1.0, -halvings);

  double error = 0.0, energy = 0.0;
  for (int p = 0; p < size; ++p) {
    const int k = int(bit_reverse(uint32_t(p), log2n));
    cplx sum(0.0, 0.0);
    for (int m = 0; m < size; ++m)
      sum += cplx(x[m].i, x[m].q) * std::polar(1.0, -2.0 * M_PI * double(m) * k / size);
    sum *= gain;
    error += std::norm(cplx(fixed[p].i, fixed[p].q) - sum);
    energy += std::norm(sum);
  }
  const double snr = 10.0 * std::log10(energy / std::max(error, 1e-30));
  const double per_bin = error / size;
  std::printf("[selftest] fft N=%d scale=0x%03x: %.1f dB against the DFT, error %.3f per bin, overflow %d\n", size,
              scale, snr, per_bin, int(overflow));

  // Rounding adds about half a unit squared per stage, doubled by every later unscaled stage
  const double bound = 0.5 * log2n * std::ldexp(1.0, log2n - halvings);
  check(!overflow, "fft overflow on a scaled input");
  check(per_bin < bound, "fft error above the rounding of its stages");
}

// An impulse at sample 0 gives the same value in every bin, exactly
static void test_fft_impulse(int log2n) {
  const int size = 1 << log2n;
  std::vector<Sample> x(size);
  x[0] = {1000, -2000};
  bool overflow = false;
  fft_frame(x, log2n, 0, overflow);
  bool flat = !overflow;
  for (int p = 0; p < size; ++p) flat = flat && x[p].i == 1000 && x[p].q == -2000;
  check(flat, "fft of an impulse is flat");
}

// A scaled difference of 65,535 limits to 32,767 and flags the lane
static void test_fft_scaled_limit() {
  std::vector<Sample> x(1024);
  x[0] = {32767, 0};
  x[512] = {-32768, 0};
  bool overflow = false;
  fft_frame(x, 10, 0x001, overflow);
  check(overflow, "fft scaled limit sets the overflow flag");
  for (const auto &value : x) check(value.i <= 32767 && value.i >= -32768, "fft scaled limit in range");
}

// Both ends of the twiddle table are limited to 32,767
static void test_twiddle_limits() {
  int wrong = 0;
  for (int e = 0; e < 4096; ++e) {
    const Twiddle &t = twiddle(e);
    if (t.c < -32767 || t.c > 32767 || t.s < -32767 || t.s > 32767) ++wrong;
  }
  std::printf("[selftest] twiddle: %d entries outside -32,767 to 32,767, C(2,048) = %d\n", wrong, twiddle(2048).c);
  check(wrong == 0 && twiddle(2045).c == -32767 && twiddle(0).c == 32767, "twiddle limits");
}

// Compare the fixed-point inverse transform with a direct inverse DFT
static void test_ifft(int log2n, double amplitude, uint64_t seed) {
  const int size = 1 << log2n;
  Rng rng(seed);
  std::vector<Sample> bins(size);
  for (auto &value : bins)
    value = {int32_t(std::lround(rng.gauss() * amplitude)), int32_t(std::lround(rng.gauss() * amplitude))};
  std::vector<Sample> out;
  bool saturated = false;
  ifft_frame(bins, log2n, out, saturated);
  double error = 0.0, energy = 0.0;
  for (int n = 0; n < size; ++n) {
    cplx sum(0.0, 0.0);
    for (int p = 0; p < size; ++p) {
      const int k = int(bit_reverse(uint32_t(p), log2n));
      sum += cplx(bins[p].i, bins[p].q) * std::polar(1.0, 2.0 * M_PI * double(k) * n / size);
    }
    sum /= double(size);
    error += std::norm(cplx(out[n].i, out[n].q) - sum);
    energy += std::norm(sum);
  }
  const double snr = 10.0 * std::log10(energy / std::max(error, 1e-30));
  std::printf("[selftest] ifft N=%d: %.1f dB against the inverse DFT, error %.3g per sample\n", size, snr,
              error / size);
  check(!saturated, "ifft saturation");
  check(error / size < 0.5, "ifft error above the output rounding");
}

// A single bin in gives a pure tone out
static void test_ifft_impulse(int log2n) {
  const int size = 1 << log2n;
  std::vector<Sample> bins(size);
  bins[0] = {int32_t(size), 0};
  std::vector<Sample> out;
  bool saturated = false;
  ifft_frame(bins, log2n, out, saturated);
  bool flat = true;
  for (int n = 0; n < size; ++n) flat = flat && out[n].i == 1 && out[n].q == 0;
  check(flat, "ifft of a DC bin is flat");
}

// The reference equals the conjugate sequence that the channel sends
static void test_zc(int log2n) {
  const int size = 1 << log2n;
  ZcParams params;
  params.root = 25;
  params.prime = size == 1024 ? 1021 : (size == 2048 ? 2039 : 4093);
  params.first_bin = size - 300;
  params.length = params.prime - 4;
  params.shift = 7;
  const auto sent = zc_spectrum(params, size);
  ZcSetting zc{uint32_t(params.root), uint32_t(params.prime), uint32_t(params.first_bin),
               uint32_t(params.length), uint32_t(params.shift), 65535};
  double worst = 0.0;
  int occupancy_errors = 0;
  for (int k = 0; k < size; ++k) {
    const Sample reference = zc_reference(zc, uint32_t(k), log2n);
    const cplx value(reference.i / 32767.0, reference.q / 32767.0);
    if ((std::abs(sent[k]) > 0) != (reference.i != 0 || reference.q != 0)) ++occupancy_errors;
    if (std::abs(sent[k]) > 0) worst = std::max(worst, std::abs(value - std::conj(sent[k])));
  }
  std::printf("[selftest] zc N=%d: largest reference error %.5f, occupancy errors %d\n", size, worst,
              occupancy_errors);
  check(occupancy_errors == 0, "zc occupancy");
  check(worst < 2e-3, "zc reference phase");
}

// Barrett reduction as the specification gives it agrees with division
static void test_barrett() {
  int errors = 0;
  Rng rng(9);
  for (uint32_t prime = 1; prime < 4096; ++prime) {
    const uint64_t recip = zc_reciprocal(prime);
    for (int trial = 0; trial < 64; ++trial) {
      const uint64_t x = trial < 2 ? (trial ? (1u << 25) - 1 : prime - 1) : rng.below(1u << 25);
      const uint64_t q_est = (x * recip) >> 25;
      const uint64_t r_est = (x - q_est * prime) & 8191;
      const uint64_t r = r_est >= prime ? r_est - prime : r_est;
      const uint64_t q = r_est >= prime ? q_est + 1 : q_est;
      if (r != x % prime || q != x / prime) ++errors;
    }
  }
  std::printf("[selftest] barrett: %d disagreements over every prime length\n", errors);
  check(errors == 0, "barrett reduction");
}

// Coherent arithmetic against values worked out independently from the specification's equations
static void test_coherent() {
  int errors = 0;
  auto expect = [&](long long seen, long long expected, const char *what) {
    if (seen == expected) return;
    ++errors;
    std::printf("[selftest] coherent %s: %lld, expected %lld\n", what, seen, expected);
  };

  // Phasor, with the rounding of the phase index at its edges
  const struct {
    uint32_t theta;
    int32_t c, sn;
  } phasors[] = {{0x00000000u, 32767, 0},  {0x40000000u, 0, 32767},     {0x0007ffffu, 32767, 0},
                 {0x00080000u, 32767, 50}, {0xfff80000u, 32767, 0},     {0x20000000u, 23170, 23170},
                 {0x9abcdef0u, -25955, -20000}};
  for (const auto &row : phasors) {
    int32_t c = 0, sn = 0;
    coherent_phasor(row.theta, c, sn);
    expect(c, row.c, "phasor cosine");
    expect(sn, row.sn, "phasor sine");
  }

  // De-rotation, and the full-scale value turned onto the axis at K = 256, which must saturate at the drain
  int32_t c = 0, sn = 0;
  coherent_phasor(0x20000000u, c, sn);
  const Sample axis = coherent_rotate({30000, 30000}, c, sn);
  expect(axis.i, 42426, "rotation onto the axis, I");
  expect(axis.q, 0, "rotation onto the axis, Q");
  coherent_phasor(0x9abcdef0u, c, sn);
  const Sample turned = coherent_rotate({-32768, 32767}, c, sn);
  expect(turned.i, 5956, "rotation, I");
  expect(turned.q, -45954, "rotation, Q");
  int64_t sum = 0;
  for (int observation = 0; observation < 256; ++observation) sum += axis.i;
  expect(sum, 10861056, "sum of 256 observations");
  expect(sign_extend(uint64_t(sum), 25), 10861056, "sum within 25 bits");
  bool limited = false;
  expect(coherent_round(int32_t(sum), 8, limited), 32767, "drain of the full-scale sum");
  expect(limited, 1, "drain of the full-scale sum limited");

  // Drain rounding, half up, and saturation
  const struct {
    int32_t value;
    int k;
    int32_t out;
    bool limited;
  } rounds[] = {{-3, 1, -1, false},        {3, 1, 2, false},         {-1, 1, 0, false},
                {-131074, 2, -32768, false}, {-131075, 2, -32768, true}, {131070, 2, 32767, true},
                {131069, 2, 32767, false},  {40000, 0, 32767, true},   {-40000, 0, -32768, true},
                {-8388608, 8, -32768, false}, {8388607, 8, 32767, true}, {-8388480, 8, -32767, false}};
  for (const auto &row : rounds) {
    expect(coherent_round(row.value, row.k, limited), row.out, "drain rounding");
    expect(limited, row.limited, "drain rounding limit");
  }

  // Phase detector products, with the shift of the accumulator by its observation count
  int64_t detect_i = 0, detect_q = 0;
  coherent_detect({1000, -2000}, 4000, 8000, 3, 0, detect_i, detect_q);
  expect(detect_i, -750000, "detector I");
  expect(detect_q, -1000000, "detector Q");
  detect_i = detect_q = 0;
  coherent_detect({-3, 5}, -7, 9, 1, 0, detect_i, detect_q);
  expect(detect_i, 8, "detector I of small values");
  expect(detect_q, 0, "detector Q of small values");
  detect_i = detect_q = 0;
  coherent_detect({46342, -46342}, -11863552, 11863552, 256, 0, detect_i, detect_q);
  expect(detect_i, -536895241, "detector I at K = 256");
  expect(detect_q, 23171, "detector Q at K = 256");

  // Gate on max + min / 2 of the reference: b = (500, 1000) gives 1,250, and b = (-3, 2) gives 4
  detect_i = detect_q = 0;
  expect(coherent_detect({1000, -2000}, 4000, 8000, 3, 1250, detect_i, detect_q), true, "gate at its threshold");
  expect(detect_i, -750000, "detector I through the gate");
  expect(coherent_detect({1000, -2000}, 4000, 8000, 3, 1251, detect_i, detect_q), false, "gate above the reference");
  expect(detect_i, -750000, "detector I of a gated bin");
  expect(coherent_detect({5, 5}, -12, 8, 1, 4, detect_i, detect_q), true, "gate of a small reference");
  expect(coherent_detect({5, 5}, -12, 8, 1, 5, detect_i, detect_q), false, "gate just above a small reference");

  // Long-term reference: take an entry where the accumulator passes the gate, with b = (500, 1000) of 1,250
  CoherentEntry entries[4];
  detect_i = detect_q = 0;
  expect(coherent_reference_bin({1000, -2000}, 7, 4000, 8000, 3, 1250, 3, entries, detect_i, detect_q), false,
         "reference take passes no bin");
  expect(entries[0].used && entries[0].bin == 7 && !entries[1].used, true, "reference take of entry 0");
  expect(entries[0].value_i, 128000, "reference taken, I");
  expect(entries[0].value_q, -256000, "reference taken, Q");
  expect(detect_i | detect_q, 0, "reference take adds nothing");

  // Compare with the entry and move it halfway toward a = (600, -900), which leaves g = 1,225
  expect(coherent_reference_bin({1200, -1800}, 7, 0, 0, 1, 1200, 3, entries, detect_i, detect_q), true,
         "reference compare");
  expect(detect_i, 1200000, "reference product I");
  expect(detect_q, 150000, "reference product Q");
  expect(entries[0].value_i, 140800, "reference first update, I");
  expect(entries[0].value_q, -243200, "reference first update, Q");
  expect(entries[0].updates, 1, "reference update count");
  expect(entries[0].used, true, "reference kept at g = 1,225");

  // A second update by a quarter toward a = (0, -1) leaves (412, -713) after the shift, so g = 919 frees it
  expect(coherent_reference_bin({1, -1}, 7, 0, 0, 1, 1200, 3, entries, detect_i, detect_q), true,
         "reference compare of a small bin");
  expect(entries[0].value_i, 105600, "reference second update, I");
  expect(entries[0].value_q, -182464, "reference second update, Q");
  expect(entries[0].used, false, "reference freed below the gate");
  expect(detect_i, 1200000 + 950, "reference product I of a small bin");
  expect(detect_q, 150000 - 550, "reference product Q of a small bin");

  // Take the lowest free entry, and with all four in use take none
  entries[0].used = true;
  entries[0].bin = 3;
  expect(coherent_reference_bin({-3, 5}, 9, 4000, 8000, 3, 0, 0, entries, detect_i, detect_q), false,
         "reference take beside a used entry");
  expect(entries[1].used && entries[1].bin == 9, true, "reference take of entry 1");
  expect(entries[1].value_i, -512, "reference taken from an odd bin, I");
  expect(entries[1].value_q, 512, "reference taken from an odd bin, Q");
  entries[2].used = entries[3].used = true;
  entries[2].bin = 1;
  entries[3].bin = 2;
  expect(coherent_reference_bin({100, 100}, 11, 4000, 8000, 3, 0, 0, entries, detect_i, detect_q), false,
         "reference with every entry in use");
  expect(entries[0].bin == 3 && entries[1].bin == 9 && entries[2].bin == 1 && entries[3].bin == 2, true,
         "reference entries kept when all are in use");

  // At L = 0 the entry takes the latest bin, and its count saturates at 7
  entries[1].updates = 7;
  expect(coherent_reference_bin({-401, 250}, 9, 0, 0, 1, 0, 0, entries, detect_i, detect_q), true,
         "reference compare at L = 0");
  expect(entries[1].value_i, -201 * 256, "reference at L = 0, I");
  expect(entries[1].value_q, 125 * 256, "reference at L = 0, Q");
  expect(entries[1].updates, 7, "reference count saturated");

  // CORDIC, including the half-turn start and the normalization of small sums up and large sums down
  const struct {
    int64_t sum_i, sum_q;
    int16_t angle;
  } angles[] = {{1000, 0, 0},
                {0, 1000, 16384},
                {-1000, 0, -32768},
                {0, -1000, -16384},
                {1000, 1000, 8190},
                {int64_t(1) << 40, -(int64_t(1) << 40), -8194},
                {-3, 4, 23096},
                {123456789012ll, 98765432109ll, 7038},
                {-5000000, -1, -32768},
                {7, -100000000000ll, -16384},
                {1, 0, 0},
                {0, 0, 18182},
                {2097151, -2097152, -8190}};
  for (const auto &row : angles) expect(coherent_cordic(row.sum_i, row.sum_q), row.angle, "CORDIC angle");

  // Tracker updates in every mode
  const struct {
    int mode;
    bool first, apply;
    int16_t error;
    uint32_t seed;
    int kp, ki;
    uint32_t theta, frequency;
  } steps[] = {{2, false, true, 1000, 0, 2, 3, 0x11870000u, 0x008d0000u},
               {2, false, true, -1000, 0, 2, 3, 0x0e990000u, 0xff930000u},
               {2, false, true, -32768, 0, 0, 0, 0x10100000u, 0x80100000u},
               {2, false, true, 1, 0, 31, 31, 0x10100000u, 0x00100000u},
               {2, false, false, 0, 0, 2, 3, 0x10100000u, 0x00100000u},
               {2, true, true, 1000, 0x123, 2, 3, 0x10000123u, 0x00000123u},
               {1, false, true, 1000, 0x123, 2, 3, 0x10000123u, 0x00000123u},
               {0, false, true, 1000, 0x123, 2, 3, 0x00000000u, 0x00100000u}};
  for (const auto &row : steps) {
    CoherentTracker tracker;
    tracker.theta = 0x10000000u;
    tracker.frequency = 0x00100000u;
    coherent_advance(tracker, row.mode, row.first, row.apply, row.error, row.seed, row.kp, row.ki);
    expect(tracker.theta, row.theta, "tracker phase");
    expect(tracker.frequency, row.frequency, "tracker frequency");
  }
  std::printf("[selftest] coherent arithmetic: %d disagreements\n", errors);
  check(errors == 0, "coherent arithmetic");
}

// Canceller angle of a known vector of at least 22 bits in every octant, against atan2
static void test_tone_angle() {
  int worst = 0;
  for (int step = 0; step < 64; ++step) {
    const double angle = -M_PI + (step + 0.37) * M_PI / 32.0;
    for (double radius : {7.0e6, 3.0e9, 1.0e12}) {
      const int64_t x = std::llround(radius * std::cos(angle)), y = std::llround(radius * std::sin(angle));
      const double expected = std::atan2(double(y), double(x)) * 32768.0 / M_PI;
      int error = int(std::lround(std::fabs(double(tone_angle(x, y)) - expected)));
      if (error > 32768) error = 65536 - error;
      worst = std::max(worst, error);
    }
  }
  std::printf("[selftest] canceller angle: worst error %d of pi/32,768 over 192 vectors\n", worst);
  check(worst <= 4, "canceller angle against atan2");
  check(coarse_frequency(0, 0, 0, 0) == 0, "coarse frequency of a zero sum");
  check(coarse_frequency(0, 0, 1 << 20, 1 << 20) == 0, "coarse frequency of a zero lag-one sum");
  const uint32_t negative = coarse_frequency(-(int64_t(5) << 30), 0, 0, 0);
  check(negative - 0x7ffc0000u <= 0x80000u, "coarse frequency on the negative axis");

  // Take the fine angle from P within the repeat that R picks
  const int32_t fine = int32_t(coarse_frequency(int64_t(1) << 30, int64_t(1) << 25, int64_t(1) << 30, 0));
  check(fine <= 0x20000 && fine >= -0x20000, "coarse frequency follows a lag-16 angle of zero");
  const uint32_t wrapped = coarse_frequency(int64_t(1) << 30, -(int64_t(1) << 28), -(int64_t(1) << 30), 0);
  const int32_t repeat_error = int32_t(wrapped + 0x08000000u);
  check(repeat_error <= 0x20000 && repeat_error >= -0x20000,
        "coarse frequency picks the lag-16 repeat nearest the lag-one angle");
  check((coarse_frequency(0x123456789ll, -0x23456789ll, 0x3456789ll, 0x456789ll) & 0xfffu) == 0,
        "coarse frequency has its low 12 bits zero");
}

// Lag sums of a lane against the pairs counted directly, with dropped or saturated samples left out of
// every pair that they end or start
static void test_lag_sums() {
  Rng rng(91);
  const int count = 300;
  std::vector<int32_t> y_i(count), y_q(count);
  std::vector<bool> clean(count);
  LagSum sum;
  for (int n = 0; n < count; ++n) {
    y_i[n] = int32_t(rng.next() % 65536) - 32768;
    y_q[n] = int32_t(rng.next() % 65536) - 32768;
    clean[n] = rng.next() % 9 != 0;
    sum.add(y_i[n], y_q[n], clean[n]);
  }
  int64_t r_i = 0, r_q = 0, p_i = 0, p_q = 0;
  for (int n = 1; n < count; ++n) {
    for (int lag : {1, 16}) {
      if (n < lag || !clean[n] || !clean[n - lag]) continue;
      const int64_t a_i = y_i[n] >> 4, a_q = y_q[n] >> 4, b_i = y_i[n - lag] >> 4, b_q = y_q[n - lag] >> 4;
      (lag == 1 ? r_i : p_i) += a_i * b_i + a_q * b_q;
      (lag == 1 ? r_q : p_q) += a_q * b_i - a_i * b_q;
    }
  }
  std::printf("[selftest] lag sums over %d samples: R (%lld, %lld), P (%lld, %lld)\n", count, (long long)sum.i,
              (long long)sum.q, (long long)sum.long_i, (long long)sum.long_q);
  check(sum.i == r_i && sum.q == r_q, "lag-one sum against the pairs counted directly");
  check(sum.long_i == p_i && sum.long_q == p_q, "lag-16 sum against the pairs counted directly");
}

// A small world of one build, written clock by clock as the testbench notes it
struct Bench {
  World world;
  long cycle = 20;
  long stream_start = 0;
  int log2n = 10;

  explicit Bench(int log2n_max = 10) : log2n(log2n_max) {
    world.lanes = 4;
    world.slots = 4;
    world.log2n_max = log2n_max;
    world.reset_cycle = 8;
  }

  void write(uint32_t address, uint32_t data, long at = -1) {
    if (at >= 0) cycle = std::max(cycle, at);
    world.accesses.push_back({cycle, true, address, data, 0});
    cycle += 4;
  }

  // Settings before the first period, applied by a commit while disabled
  void configure(uint32_t fft_scale, uint32_t dc_shift, uint32_t tone_ctrl, uint32_t excise_ratio,
                 uint32_t sat_limit = 0xffff) {
    write(0x018, uint32_t(log2n));
    write(0x020, fft_scale);
    write(0x040, dc_shift);
    write(0x044, sat_limit);
    write(0x050, tone_ctrl);
    write(0x080, excise_ratio != 0);
    write(0x084, excise_ratio);
    write(0x008, 2);
    cycle += 40;
    write(0x008, 1);
    stream_start = cycle + 8;
  }

  // Stream periods of lane codes with a trigger at every period start
  template <typename Code>
  void stream(int periods, Code code) {
    const long size = 1l << log2n;
    const long end = stream_start + (periods + 3) * size;
    for (long c = 1; c < end; ++c) {
      StreamClock clock;
      clock.cycle = c;
      clock.words.assign(world.lanes, 0);
      clock.time = c >= stream_start ? c - stream_start : -1;
      if (clock.time >= 0 && clock.time < periods * size) {
        for (int lane = 0; lane < world.lanes; ++lane) {
          int32_t i = 0, q = 0;
          code(clock.time, lane, i, q);
          i = std::min(2047, std::max(-2048, i));
          q = std::min(2047, std::max(-2048, q));
          clock.words[lane] = (uint32_t(q & 0xfff) << 16) | uint32_t(i & 0xfff);
        }
        clock.valid = (1u << world.lanes) - 1;
        if (clock.time % size == 0) {
          clock.trigger = true;
          clock.timestamp = uint64_t(clock.time);
        }
      }
      world.stream.push_back(std::move(clock));
    }
  }
};

// Frequency of a fractional bin in 2^-32 cycles per sample, and a distance in bins
static uint32_t bin_frequency(double bin, int log2n) {
  return uint32_t(int64_t(std::llround(bin * std::ldexp(1.0, 32 - log2n))));
}

static double bin_distance(uint32_t a, uint32_t b, int log2n) {
  return std::fabs(double(int32_t(a - b))) * std::ldexp(1.0, log2n - 32);
}

// A pure tone at a fractional bin on every lane, with a phase step between lanes, gives a coarse frequency
// within 1/16 bin from E+72 on. With a clipped lane of another tone masked from the third period, only the
// periods that still add that lane miss.
static void test_coarse_frequency(double bin, bool masked_lane) {
  Bench bench;
  const int periods = 5;
  bench.configure(0x1f, 8, 0, 0, masked_lane ? 0 : 0xffff);
  const double cycles = bin / double(1 << bench.log2n);
  bench.stream(periods, [&](long n, int lane, int32_t &i, int32_t &q) {
    double amplitude = 600.0, turns = cycles * double(n), phase = 0.9 * lane;
    if (masked_lane && lane == 3) {
      amplitude = 2100.0;
      turns = 0.39 * double(n);
    }
    i = int32_t(std::lround(amplitude * std::cos(2.0 * M_PI * turns + phase)));
    q = int32_t(std::lround(amplitude * std::sin(2.0 * M_PI * turns + phase)));
  });
  Model model(bench.world);
  model.run();
  const uint32_t expected = bin_frequency(bin, bench.log2n);
  int complete = 0, near = 0, timed = 0;
  for (size_t index = 0; index < model.periods().size(); ++index) {
    const Period &period = model.periods()[index];
    if (!period.complete()) continue;
    ++complete;
    const long end = period.open + latency::kFramer + (1l << period.log2n) - 1;
    bool stored = false;
    const uint32_t coarse = model.coarse_at(period.tag, end + latency::kCoarse, &stored);
    const uint32_t before = model.coarse_at(period.tag, end + latency::kCoarse - 1);
    const double error = bin_distance(coarse, expected, bench.log2n);
    const bool adds_clipped = masked_lane && !((period.mask >> 3) & 1);
    std::printf("[selftest] coarse frequency, tone at bin %.2f%s, period %u tag %d mask 0x%x: 0x%08x, %.4f bins off\n",
                bin, masked_lane ? " with a clipped lane" : "", period.number, period.tag, period.mask, coarse, error);
    if (stored && before != coarse) ++timed;
    if (adds_clipped ? error > 1.0 : error <= 1.0 / 16) ++near;
  }
  check(complete == periods, "coarse frequency test ran every period");
  check(near == complete, "coarse frequency within 1/16 bin of the tone, and off while the clipped lane is added");
  check(timed == complete, "coarse frequency stored from E+72 on");
  if (masked_lane) check(model.periods().back().mask == 0x8, "clipped lane masked by the end of the run");
}

// A sounding signal of 60 codes rms per component through one path, with as much white noise, and a tone
// 20 dB stronger whose phase turns by 0.3 rad per element. The reference fills L bins from first_bin, so
// its own lag-one correlation pulls the lag-one angle, and the coarse frequency must still come within
// half a bin of the tone.
static int sounding_cases = 0, sounding_near = 0;
static double sounding_worst = 0.0;

static void test_coarse_sounding(int log2n, int length, int first_bin, double tone_bin, uint64_t seed) {
  Bench bench(log2n);
  const int size = 1 << log2n, periods = 2;
  bench.configure(0xfff, 8, 0, 0);

  // Shape one period of the sounding on every element
  ZcParams zc;
  zc.root = 3;
  zc.prime = length;
  zc.first_bin = first_bin;
  zc.length = length;
  std::vector<std::vector<cplx>> sounding(bench.world.lanes);
  double energy = 0.0;
  for (int lane = 0; lane < bench.world.lanes; ++lane) {
    std::vector<cplx> bins = zc_spectrum(zc, size);
    for (int k = 0; k < size; ++k) {
      const double bin = k < size / 2 ? k : k - size;
      bins[k] *= std::polar(1.0, -2.0 * M_PI * bin * 60.3 / size + 0.7 * lane);
    }
    fft_double(bins, +1);
    for (const auto &value : bins) energy += std::norm(value);
    sounding[lane] = bins;
  }
  const double scale = 60.0 * std::sqrt(2.0) / std::sqrt(energy / (double(size) * bench.world.lanes));

  Rng noise(seed);
  const double cycles = tone_bin / size;
  bench.stream(periods, [&](long n, int lane, int32_t &i, int32_t &q) {
    const cplx value = sounding[lane][n % size] * scale +
                       std::polar(849.0, 2.0 * M_PI * cycles * double(n) + 0.3 * lane) +
                       cplx(noise.gauss() * 60.0, noise.gauss() * 60.0);
    i = int32_t(std::lround(value.real()));
    q = int32_t(std::lround(value.imag()));
  });
  Model model(bench.world);
  model.run();

  // Compare every complete period's coarse frequency with the tone
  const uint32_t expected = bin_frequency(tone_bin, log2n);
  int complete = 0;
  for (const Period &period : model.periods()) {
    if (!period.complete()) continue;
    ++complete;
    const long end = period.open + latency::kFramer + size - 1;
    const uint32_t coarse = model.coarse_at(period.tag, end + latency::kCoarse);
    const double error = bin_distance(coarse, expected, log2n);
    std::printf("[selftest] coarse frequency with sounding, N=%d L=%d from bin %d, tone at bin %.2f, period %u: "
                "0x%08x, %.3f bins off\n",
                size, length, first_bin, tone_bin, period.number, coarse, error);
    ++sounding_cases;
    sounding_near += error <= 0.5;
    sounding_worst = std::max(sounding_worst, error);
  }
  check(complete == periods, "coarse frequency with sounding ran every period");
}

static void test_coarse_sounding_all() {
  Rng draw(77);
  for (int log2n = 10; log2n <= 12; ++log2n) {
    const int size = 1 << log2n;
    for (int length : {127, 251, 509, 1021}) {
      // Place the tone a quarter band either side of the reference's centre, where the pull is largest
      const int first_bin = int(std::lround(0.496 * size)) - length / 2;
      const double centre = first_bin + (length - 1) / 2.0;
      test_coarse_sounding(log2n, length, first_bin, centre - size / 4 + 0.5, 1000 + log2n * 10 + length);
      test_coarse_sounding(log2n, length, first_bin, centre + size / 4 - 0.3, 2000 + log2n * 10 + length);

      // Draw a placement and a tone anywhere else in the band
      for (int drawn = 0; drawn < 2; ++drawn) {
        const int placed = int(draw.next() % uint64_t(size));
        const double tone = double(draw.next() % uint64_t(size * 16)) / 16.0;
        test_coarse_sounding(log2n, length, placed, tone, 3000 + drawn + log2n * 10 + length);
      }
    }
  }
  std::printf("[selftest] coarse frequency with sounding: %d of %d periods within 0.5 bin of the tone, worst %.3f "
              "bins\n",
              sounding_near, sounding_cases, sounding_worst);
  check(sounding_cases > 0 && sounding_near == sounding_cases,
        "coarse frequency within 0.5 bin of a tone over a sounding in part of the band");
}

// A tone that overflows the transform starts the canceller at its coarse frequency
static void test_overflow_start(double bin) {
  Bench bench;
  bench.configure(0x1f, 8, 0x0011, 0x1000);
  const double cycles = bin / double(1 << bench.log2n);
  bench.stream(6, [&](long n, int lane, int32_t &i, int32_t &q) {
    const double phase = 2.0 * M_PI * cycles * double(n) + 1.3 * lane;
    i = int32_t(std::lround(1500.0 * std::cos(phase))) + int32_t((n * 37 + lane * 11) % 13) - 6;
    q = int32_t(std::lround(1500.0 * std::sin(phase))) + int32_t((n * 53 + lane * 7) % 11) - 5;
  });
  bench.world.scenario.set("show_tone", "0");
  Model model(bench.world);
  model.run();
  int overflowed = 0;
  for (const auto &period : model.periods()) overflowed += period.overflow != 0;
  std::printf("[selftest] overflow start, tone at bin %.2f: %d of %zu frames overflowed, %zu starts\n", bin,
              overflowed, model.periods().size(), model.tone_starts.size());
  check(overflowed > 0, "overflow start test overflows the transform");
  check(!model.tone_starts.empty(), "overflowed hints start the canceller");
  if (model.tone_starts.empty()) return;
  const Model::ToneStart &start = model.tone_starts.front();
  const double error = bin_distance(start.frequency, bin_frequency(bin, bench.log2n), bench.log2n);
  std::printf("[selftest] overflow start at clock %ld from the hint at %ld, tag %d: f0 0x%08x, coarse %d, %.4f bins off\n",
              start.clock, start.hint_clock, start.tag, start.frequency, int(start.coarse), error);
  check(start.coarse && start.frequency == model.coarse_at(start.tag, start.hint_clock),
        "overflow start takes the coarse frequency of the hint's tag");
  check(error <= 1.0 / 16, "overflow start within 1/16 bin of the tone");
}

// A shift of 0 applied at a period's opening gives y = x from that period's first sample, and the period
// before it still removes the DC offset
static void test_dc_clear() {
  Bench bench;
  const long size = 1l << bench.log2n;
  bench.configure(0x1f, 4, 0, 0);
  auto code = [](long n, int lane, int32_t &i, int32_t &q) {
    i = 300 + 40 * lane + int32_t((n * 29 + lane) % 17) - 8;
    q = -200 + 25 * lane + int32_t((n * 31 + 3 * lane) % 19) - 9;
  };
  bench.write(0x040, 0, bench.stream_start + 2 * size + 100);
  bench.write(0x008, 3);
  bench.stream(5, code);
  Model model(bench.world);
  model.keep_conditioned = true;
  model.run();
  int checked = 0, equal_first = 0, removed_before = 0, equal_after = 0;
  for (size_t index = 0; index < model.periods().size(); ++index) {
    const Period &period = model.periods()[index];
    const long time = period.open - bench.stream_start;
    if (time + size > 5 * size) break;
    const bool last_removing = index + 1 < model.periods().size() && model.periods()[index + 1].cfg.dc_shift == 0 &&
                               period.cfg.dc_shift != 0;
    for (int lane = 0; lane < bench.world.lanes; ++lane) {
      int32_t i = 0, q = 0;
      code(time, lane, i, q);
      const Sample first = period.conditioned[lane].at(0);
      const bool equal = first.i == 16 * i && first.q == 16 * q;
      if (period.cfg.dc_shift == 0) {
        ++checked;
        equal_first += equal;
        bool all = true;
        for (long n = 0; n < size; ++n) {
          code(time + n, lane, i, q);
          all = all && period.conditioned[lane][n] == Sample{16 * i, 16 * q};
        }
        equal_after += all;
      } else if (last_removing) {
        removed_before += !equal;
      }
    }
    std::printf("[selftest] DC clear, period %u shift %u: lane 0 first sample (%d, %d)\n", period.number,
                period.cfg.dc_shift, period.conditioned[0][0].i, period.conditioned[0][0].q);
  }
  check(checked == 2 * bench.world.lanes, "DC clear test applied the shift of 0 in two periods");
  check(equal_first == checked, "DC clear gives y = x from the first sample of the period");
  check(equal_after == checked, "DC clear gives y = x on every sample after it");
  check(removed_before == bench.world.lanes, "DC removal active in the period before the clear");
}

int main() {
  for (int log2n = 10; log2n <= 12; ++log2n) {
    test_fft(log2n, 0xfff, 4000.0, 11 + log2n);
    test_fft(log2n, 0x0ff, 200.0, 21 + log2n);
    test_fft_impulse(log2n);
    test_ifft(log2n, 4000.0, 31 + log2n);
    test_ifft_impulse(log2n);
    test_zc(log2n);
  }
  test_fft_scaled_limit();
  test_twiddle_limits();
  test_barrett();
  test_coherent();
  test_tone_angle();
  test_lag_sums();
  for (double bin : {100.3, 511.8, -37.6, 3.55}) test_coarse_frequency(bin, false);
  test_coarse_frequency(220.7, true);
  test_coarse_sounding_all();
  test_overflow_start(300.4);
  test_dc_clear();
  if (failures) {
    std::printf("FAIL: model self-test, %d failures\n", failures);
    return 1;
  }
  std::printf("PASS: model self-test\n");
  return 0;
}
