// Bit-accurate unit arithmetic of the transaction model

#include "bw_dsp.h"

#include <algorithm>
#include <cmath>

namespace bw {

const Twiddle &twiddle(int exponent) {
  static std::vector<Twiddle> table = [] {
    std::vector<Twiddle> values(4096);
    for (int e = 0; e < 4096; ++e) {
      const double angle = 2.0 * M_PI * e / 4096.0;
      long c = std::lround(32768.0 * std::cos(angle));
      long s = std::lround(32768.0 * std::sin(angle));
      if (c > 32767) c = 32767;
      if (c < -32767) c = -32767;
      if (s > 32767) s = 32767;
      if (s < -32767) s = -32767;
      values[e] = {int32_t(c), int32_t(s)};
    }
    return values;
  }();
  return table[exponent & 4095];
}

static inline int bit_of(long p, long w) { return int((p / w) & 1); }

void fft_frame(std::vector<Sample> &x, int log2n, uint32_t scale, bool &overflow) {
  const long size = 1l << log2n;
  overflow = false;
  auto quantize = [&](int64_t w, bool halve) -> int32_t {
    const int64_t v = halve ? (w + 1) >> 1 : w;
    const int32_t q = sat16(v);
    if (q != v) overflow = true;
    return q;
  };
  for (int stage = 0; stage < log2n; ++stage) {
    const long span = size >> (stage + 1);
    const int log_span = log2n - 1 - stage;
    const bool second_kind = (log_span % 2) == 0;
    const bool halve = (scale >> stage) & 1;

    // Butterflies
    for (long p = 0; p < size; ++p) {
      if (bit_of(p, span)) continue;
      const Sample a = x[p];
      Sample c = x[p + span];
      if (second_kind && bit_of(p, 2 * span)) c = {c.q, -c.i};
      x[p] = {quantize(int64_t(a.i) + c.i, halve), quantize(int64_t(a.q) + c.q, halve)};
      x[p + span] = {quantize(int64_t(a.i) - c.i, halve), quantize(int64_t(a.q) - c.q, halve)};
    }

    // Twiddle multiply after a second-kind stage
    if (second_kind && span >= 4) {
      for (long p = 0; p < size; ++p) {
        const long exponent = (p % span) * (bit_of(p, 2 * span) + 2 * bit_of(p, span)) * (1024 / span);
        const Twiddle &t = twiddle(int(exponent));
        const int64_t r = int64_t(x[p].i) * t.c + int64_t(x[p].q) * t.s;
        const int64_t i = int64_t(x[p].q) * t.c - int64_t(x[p].i) * t.s;
        const int64_t ri = (r + (1 << 14)) >> 15;
        const int64_t ii = (i + (1 << 14)) >> 15;
        x[p] = {sat16(ri), sat16(ii)};
        if (x[p].i != ri || x[p].q != ii) overflow = true;
      }
    }
  }
}

void ifft_frame(const std::vector<Sample> &in, int log2n, std::vector<Sample> &out, bool &saturated,
                std::vector<bool> *clipped) {
  const long size = 1l << log2n;
  std::vector<int64_t> xi(size), xq(size);
  for (long p = 0; p < size; ++p) {
    xi[p] = int64_t(in[p].i) * 8;
    xq[p] = int64_t(in[p].q) * 8;
  }
  for (int stage = 0; stage < log2n; ++stage) {
    const long span = 1l << stage;
    const bool second_kind = (stage % 2) == 0;

    // Conjugate twiddle ahead of a second-kind stage
    if (second_kind && span >= 4) {
      for (long p = 0; p < size; ++p) {
        const long exponent = (p % span) * (bit_of(p, 2 * span) + 2 * bit_of(p, span)) * (1024 / span);
        const Twiddle &t = twiddle(int(exponent));
        const int64_t r = xi[p] * t.c - xq[p] * t.s;
        const int64_t i = xq[p] * t.c + xi[p] * t.s;
        xi[p] = (r + (1 << 14)) >> 15;
        xq[p] = (i + (1 << 14)) >> 15;
      }
    }

    // Butterflies, turning by +j in the first kind
    for (long p = 0; p < size; ++p) {
      if (bit_of(p, span)) continue;
      const int64_t ai = xi[p], aq = xq[p];
      int64_t ci = xi[p + span], cq = xq[p + span];
      if (!second_kind && bit_of(p, span / 2)) {
        const int64_t turned = ci;
        ci = -cq;
        cq = turned;
      }
      xi[p] = (ai + ci + 1) >> 1;
      xq[p] = (aq + cq + 1) >> 1;
      xi[p + span] = (ai - ci + 1) >> 1;
      xq[p + span] = (aq - cq + 1) >> 1;
    }
  }

  // Round the guard bits away at the window
  out.resize(size);
  saturated = false;
  if (clipped) clipped->assign(size, false);
  for (long p = 0; p < size; ++p) {
    const int64_t ri = (xi[p] + 4) >> 3;
    const int64_t rq = (xq[p] + 4) >> 3;
    out[p] = {sat16(ri), sat16(rq)};
    if (out[p].i == ri && out[p].q == rq) continue;
    saturated = true;
    if (clipped) (*clipped)[p] = true;
  }
}

int32_t zc_table_cos(int r) { return int32_t(std::lround(32767.0 * std::cos(2.0 * M_PI * r / 4096.0))); }
int32_t zc_table_sin(int r) { return int32_t(std::lround(32767.0 * std::sin(2.0 * M_PI * r / 4096.0))); }

uint32_t zc_reciprocal(uint32_t prime) { return prime ? (1u << 25) / prime : 0x03ffffffu; }

Sample zc_reference(const ZcSetting &zc, uint32_t bin, int log2n) {
  const uint32_t size = 1u << log2n;
  const uint32_t offset = (bin - zc.first_bin) & (size - 1);
  if (zc.prime == 0 || offset >= zc.length) return {0, 0};
  const uint64_t m = (uint64_t(offset) + zc.shift) % zc.prime;
  const uint64_t triangle = (m * (m + 1) / 2) % zc.prime;
  const uint64_t phase = (uint64_t(zc.root) * triangle) % zc.prime;
  const uint32_t address = uint32_t(((8192 * phase / zc.prime) + 1) >> 1) & 4095;
  const int quarter = address >> 10;
  const int r = address & 1023;
  const int32_t table_c = zc_table_cos(r), table_s = zc_table_sin(r);
  int32_t c = 0, s = 0;
  switch (quarter) {
    case 0: c = table_c; s = table_s; break;
    case 1: c = -table_s; s = table_c; break;
    case 2: c = -table_c; s = -table_s; break;
    default: c = table_s; s = -table_c; break;
  }
  const int64_t amplitude = zc.amplitude;
  return {int32_t((amplitude * c + (1 << 15)) >> 16), int32_t((amplitude * s + (1 << 15)) >> 16)};
}

Sample zc_multiply(const Sample &beam, const Sample &reference, bool &saturated) {
  const int64_t re = int64_t(beam.i) * reference.i - int64_t(beam.q) * reference.q;
  const int64_t im = int64_t(beam.i) * reference.q + int64_t(beam.q) * reference.i;
  const int64_t yr = (re + (1 << 14)) >> 15;
  const int64_t yi = (im + (1 << 14)) >> 15;
  const Sample out{sat16(yr), sat16(yi)};
  if (out.i != yr || out.q != yi) saturated = true;
  return out;
}

Sample beam_sum(const Sample *lanes, const uint32_t *weights, int lane_count, uint32_t lane_mask, int shift,
                bool &saturated) {
  int64_t re = 0, im = 0;
  for (int e = 0; e < lane_count; ++e) {
    if ((lane_mask >> e) & 1) continue;
    const Sample w = unpack(weights[e]);
    re += int64_t(w.i) * lanes[e].i - int64_t(w.q) * lanes[e].q;
    im += int64_t(w.i) * lanes[e].q + int64_t(w.q) * lanes[e].i;
  }
  const int64_t yr = (re + (int64_t(1) << (14 + shift))) >> (15 + shift);
  const int64_t yi = (im + (int64_t(1) << (14 + shift))) >> (15 + shift);
  const Sample out{sat16(yr), sat16(yi)};
  if (out.i != yr || out.q != yi) saturated = true;
  return out;
}

int32_t ingress_sine(int a) {
  a &= 1023;
  const int quarter = a >> 8, r = a & 255;
  auto table = [](int i) { return int32_t(std::lround(32767.0 * std::sin(M_PI * i / 512.0))); };
  switch (quarter) {
    case 0: return table(r);
    case 1: return table(256 - r);
    case 2: return -table(r);
    default: return -table(256 - r);
  }
}

static int highest_set_bit(uint64_t value) {
  int bit = -1;
  while (value) {
    ++bit;
    value >>= 1;
  }
  return bit;
}

int16_t tone_angle(int64_t sum_i, int64_t sum_q) {
  static const int64_t angles[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  // Normalize to 22 bits
  const int h = highest_set_bit(uint64_t(sum_i ^ (sum_i >> 63)) | uint64_t(sum_q ^ (sum_q >> 63)));
  const int t = std::max(0, h - 21);
  int64_t x = sum_i >> t, y = sum_q >> t, z = 0;

  // Fold the left half plane
  if (x < 0) {
    z = y >= 0 ? 32768 : -32768;
    x = -x;
    y = -y;
  }

  // Rotate onto the real axis
  for (int i = 0; i < 14; ++i) {
    const int64_t next_x = y >= 0 ? x + (y >> i) : x - (y >> i);
    const int64_t next_y = y >= 0 ? y - (x >> i) : y + (x >> i);
    z += y >= 0 ? angles[i] : -angles[i];
    x = next_x;
    y = next_y;
  }
  return int16_t(uint16_t(uint64_t(z) & 0xffff));
}

void LagSum::add(int32_t y_i, int32_t y_q, bool clean) {
  const int32_t a_i = y_i >> 4, a_q = y_q >> 4;

  // Pair with the sample one before
  if (count >= 1) {
    const int one = (count - 1) % kLong;
    if (clean && history_clean[one]) {
      i = wrap_signed(i + int64_t(a_i) * history_i[one] + int64_t(a_q) * history_q[one], 37);
      q = wrap_signed(q + int64_t(a_q) * history_i[one] - int64_t(a_i) * history_q[one], 37);
    }
  }

  // Pair with the sample 16 before, whose place this sample takes
  const int slot = count % kLong;
  if (count >= kLong && clean && history_clean[slot]) {
    long_i = wrap_signed(long_i + int64_t(a_i) * history_i[slot] + int64_t(a_q) * history_q[slot], 37);
    long_q = wrap_signed(long_q + int64_t(a_q) * history_i[slot] - int64_t(a_i) * history_q[slot], 37);
  }
  history_i[slot] = a_i;
  history_q[slot] = a_q;
  history_clean[slot] = clean;
  ++count;
}

uint32_t coarse_frequency(int64_t r_i, int64_t r_q, int64_t p_i, int64_t p_q) {
  if (r_i == 0 && r_q == 0) return 0;
  const uint32_t f1 = uint32_t(uint64_t(int64_t(tone_angle(r_i, r_q))) << 16);
  if (p_i == 0 && p_q == 0) return f1;

  // Take the fine angle from P and the repeat of N/16 bins from R
  const uint32_t theta16 = uint32_t(uint64_t(int64_t(tone_angle(p_i, p_q))) << 16);
  const int32_t error = int32_t(theta16 - (f1 << 4));
  return f1 + uint32_t(error >> 4);
}

void coherent_phasor(uint32_t theta, int32_t &c, int32_t &sn) {
  const uint32_t a = ((uint64_t(theta) + (1u << 19)) >> 20) & 4095;
  const int r = int(a & 1023);
  const int32_t table_c = zc_table_cos(r), table_s = zc_table_sin(r);
  switch (a >> 10) {
    case 0: c = table_c; sn = table_s; break;
    case 1: c = -table_s; sn = table_c; break;
    case 2: c = -table_c; sn = -table_s; break;
    default: c = table_s; sn = -table_c; break;
  }
}

Sample coherent_rotate(const Sample &x, int32_t c, int32_t sn) {
  const int64_t r_i = (int64_t(x.i) * c + int64_t(x.q) * sn + (1 << 14)) >> 15;
  const int64_t r_q = (int64_t(x.q) * c - int64_t(x.i) * sn + (1 << 14)) >> 15;
  return {int32_t(r_i), int32_t(r_q)};
}

bool coherent_detect(const Sample &r, int32_t w_i, int32_t w_q, uint32_t m, uint32_t gate, int64_t &sum_i,
                     int64_t &sum_q) {
  int q = 0;
  while ((m >> (q + 1)) != 0) ++q;
  const int64_t a_i = r.i >> 1, a_q = r.q >> 1;
  const int64_t b_i = w_i >> (q + 2), b_q = w_q >> (q + 2);

  // Pass the bin when max + min / 2 of the reference reaches the gate
  if (coherent_gate_estimate(b_i, b_q) < int64_t(gate)) return false;
  sum_i += a_i * b_i + a_q * b_q;
  sum_q += a_q * b_i - a_i * b_q;
  return true;
}

// Two's-complement value of the low bits of a result
static int64_t wrap_signed(uint64_t value, int bits) {
  const uint64_t sign = uint64_t(1) << (bits - 1);
  return int64_t(((value & ((sign << 1) - 1)) ^ sign) - sign);
}

int64_t coherent_gate_estimate(int64_t b_i, int64_t b_q) {
  const int64_t mag_i = b_i < 0 ? -b_i : b_i, mag_q = b_q < 0 ? -b_q : b_q;
  return std::max(mag_i + (mag_q >> 1), mag_q + (mag_i >> 1));
}

bool coherent_reference_bin(const Sample &r, int j, int32_t w_i, int32_t w_q, uint32_t m, uint32_t gate, int shift,
                            CoherentEntry (&entries)[4], int64_t &sum_i, int64_t &sum_q,
                            CoherentEntryEvents *events) {
  const int64_t a_i = r.i >> 1, a_q = r.q >> 1;

  // Compare with the entry of this bin, then move the entry toward the bin
  for (auto &entry : entries) {
    if (!entry.used || entry.bin != j) continue;
    const int64_t b_i = entry.value_i >> 8, b_q = entry.value_q >> 8;
    sum_i += a_i * b_i + a_q * b_q;
    sum_q += a_q * b_i - a_i * b_q;
    const int step = std::min(entry.updates + 1, shift);
    const int64_t d_i = wrap_signed(uint64_t(a_i * 256 - entry.value_i), 25);
    const int64_t d_q = wrap_signed(uint64_t(a_q * 256 - entry.value_q), 25);
    entry.value_i = int32_t(wrap_signed(uint64_t(entry.value_i + (d_i >> step)), 24));
    entry.value_q = int32_t(wrap_signed(uint64_t(entry.value_q + (d_q >> step)), 24));
    entry.updates = std::min(entry.updates + 1, 7);

    // Free an entry whose own value fell below the gate
    if (coherent_gate_estimate(entry.value_i >> 8, entry.value_q >> 8) < int64_t(gate)) {
      entry.used = false;
      if (events) ++events->freed;
    }
    return true;
  }

  // Take the lowest free entry for a bin whose accumulator passes the gate
  int q = 0;
  while ((m >> (q + 1)) != 0) ++q;
  if (coherent_gate_estimate(w_i >> (q + 2), w_q >> (q + 2)) < int64_t(gate)) return false;
  for (auto &entry : entries) {
    if (entry.used) continue;
    entry.used = true;
    entry.bin = j;
    entry.value_i = int32_t(a_i * 256);
    entry.value_q = int32_t(a_q * 256);
    entry.updates = 0;
    if (events) ++events->taken;
    break;
  }
  return false;
}

int16_t coherent_cordic(int64_t sum_i, int64_t sum_q) {
  static const int64_t angles[16] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0};
  const int64_t high = (int64_t(1) << 22) - 1, low = -(int64_t(1) << 22);
  auto scaled = [](int64_t value, int n) { return n < 0 ? value * (int64_t(1) << -n) : value >> n; };
  int n = -22;
  while (scaled(sum_i, n) > high || scaled(sum_i, n) < low || scaled(sum_q, n) > high || scaled(sum_q, n) < low) ++n;
  int64_t x = scaled(sum_i, n), y = scaled(sum_q, n), z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
  }
  for (int i = 0; i < 16; ++i) {
    const int64_t next_x = y >= 0 ? x + (y >> i) : x - (y >> i);
    const int64_t next_y = y >= 0 ? y - (x >> i) : y + (x >> i);
    z += y >= 0 ? angles[i] : -angles[i];
    x = next_x;
    y = next_y;
  }
  return int16_t(uint16_t(uint64_t(z) & 0xffff));
}

int32_t coherent_round(int32_t value, int k, bool &limited) {
  const int64_t y = k == 0 ? int64_t(value) : (int64_t(value) + (int64_t(1) << (k - 1))) >> k;
  const int32_t out = sat16(y);
  limited = out != y;
  return out;
}

void coherent_advance(CoherentTracker &tracker, int mode, bool first_tracking, bool apply, int16_t error,
                      uint32_t seed, int kp, int ki) {
  if (mode == 1) {
    tracker.frequency = seed;
    tracker.theta += tracker.frequency;
    return;
  }
  if (mode != 2) {
    tracker.theta = 0;
    return;
  }
  if (first_tracking) {
    tracker.frequency = seed;
    tracker.theta += tracker.frequency;
    return;
  }
  if (apply) {
    const int32_t scaled = int32_t(uint32_t(uint16_t(error)) << 16);
    tracker.frequency += uint32_t(scaled >> ki);
    tracker.theta += tracker.frequency + uint32_t(scaled >> kp);
    return;
  }
  tracker.theta += tracker.frequency;
}

}  // namespace bw
