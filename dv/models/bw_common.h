// Harness common helpers

#ifndef BW_COMMON_H
#define BW_COMMON_H

#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

namespace bw {

using cplx = std::complex<double>;

// Deterministic generator, identical on every host and library
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) { reseed(seed); }

  void reseed(uint64_t seed) {
    uint64_t x = seed;
    for (auto &word : state_) {
      x += 0x9e3779b97f4a7c15ull;
      uint64_t z = x;
      z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
      z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
      word = z ^ (z >> 31);
    }
    spare_valid_ = false;
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t t = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= t;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }

  uint32_t below(uint32_t bound) { return bound ? uint32_t(next() % bound) : 0; }

  bool chance(double probability) { return uniform() < probability; }

  double gauss() {
    if (spare_valid_) {
      spare_valid_ = false;
      return spare_;
    }
    double u1 = uniform();
    const double u2 = uniform();
    if (u1 < 1e-300) u1 = 1e-300;
    const double radius = std::sqrt(-2.0 * std::log(u1));
    spare_ = radius * std::sin(2.0 * M_PI * u2);
    spare_valid_ = true;
    return radius * std::cos(2.0 * M_PI * u2);
  }

 private:
  static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
  uint64_t state_[4];
  double spare_ = 0.0;
  bool spare_valid_ = false;
};

// Double-precision radix-2 FFT, sign -1 forward, +1 inverse, unscaled
inline void fft_double(std::vector<cplx> &data, int sign) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    const double angle = sign * 2.0 * M_PI / double(len);
    for (size_t start = 0; start < n; start += len) {
      for (size_t k = 0; k < len / 2; ++k) {
        const cplx w = std::polar(1.0, angle * double(k));
        const cplx a = data[start + k];
        const cplx b = data[start + k + len / 2] * w;
        data[start + k] = a + b;
        data[start + k + len / 2] = a - b;
      }
    }
  }
}

inline uint32_t bit_reverse(uint32_t value, int bits) {
  uint32_t result = 0;
  for (int i = 0; i < bits; ++i) result |= ((value >> i) & 1u) << (bits - 1 - i);
  return result;
}

// Sign-extend the low bits of a word
inline int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t mask = (bits >= 64) ? ~0ull : ((1ull << bits) - 1);
  value &= mask;
  if (bits < 64 && (value >> (bits - 1)) & 1) value |= ~mask;
  return int64_t(value);
}

inline int64_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  const int64_t low = -(int64_t(1) << (bits - 1));
  return value > high ? high : (value < low ? low : value);
}

[[noreturn]] inline void fatal(const std::string &message) {
  std::fprintf(stderr, "FATAL: %s\n", message.c_str());
  std::fflush(stdout);
  std::exit(2);
}

}  // namespace bw

#endif
