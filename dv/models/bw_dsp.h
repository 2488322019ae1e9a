// Bit-accurate unit arithmetic of the transaction model

#ifndef BW_DSP_H
#define BW_DSP_H

#include <array>
#include <cstdint>
#include <vector>

namespace bw {

struct Sample {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const Sample &other) const { return i == other.i && q == other.q; }
  bool operator!=(const Sample &other) const { return !(*this == other); }
};

inline uint32_t pack(const Sample &value) { return (uint32_t(value.q) << 16) | (uint32_t(value.i) & 0xffff); }
inline Sample unpack(uint32_t word) { return {int16_t(word & 0xffff), int16_t(word >> 16)}; }

// Arithmetic shift and saturation of signed values
inline int64_t shift_right(int64_t value, int bits) { return value >> bits; }
inline int32_t sat16(int64_t value) { return int32_t(value > 32767 ? 32767 : (value < -32768 ? -32768 : value)); }

// Twiddle table shared by both transforms, T(e) for e = 0 to 4,095
struct Twiddle {
  int32_t c;
  int32_t s;
};
const Twiddle &twiddle(int exponent);

// Forward transform of one lane frame, positions in, positions out (bins bit-reversed)
void fft_frame(std::vector<Sample> &x, int log2n, uint32_t scale, bool &overflow);

// Inverse transform of one slot frame, bit-reversed bins in, time samples out, and the window rounding.
// With clipped given, it flags every position whose rounding saturated.
void ifft_frame(const std::vector<Sample> &in, int log2n, std::vector<Sample> &out, bool &saturated,
                std::vector<bool> *clipped = nullptr);

// ZC reference of bin k
struct ZcSetting {
  uint32_t root = 0, prime = 0, first_bin = 0, length = 0, shift = 0, amplitude = 0;
};
Sample zc_reference(const ZcSetting &zc, uint32_t bin, int log2n);
Sample zc_multiply(const Sample &beam, const Sample &reference, bool &saturated);

// Sine table of the reference and the barrett reduction
int32_t zc_table_cos(int r);
int32_t zc_table_sin(int r);
uint32_t zc_reciprocal(uint32_t prime);

// Beam sum of one slot for one bin
Sample beam_sum(const Sample *lanes, const uint32_t *weights, int lane_count, uint32_t lane_mask, int shift,
                bool &saturated);

// Ingress NCO quarter-wave table
int32_t ingress_sine(int a);

// Angle of a nonzero canceller sum, normalized and turned by the vectoring CORDIC, in pi/32,768
int16_t tone_angle(int64_t sum_i, int64_t sum_q);

// Lag products of one lane over a period, for the canceller's coarse frequency. The sums restart with
// every period, so the first pair of lag d ends with the sample at s_index = d.
struct LagSum {
  static constexpr int kLong = 16;
  int64_t i = 0, q = 0;          // lag one (R)
  int64_t long_i = 0, long_q = 0;  // lag 16 (P)
  int count = 0;
  int32_t history_i[kLong] = {}, history_q[kLong] = {};
  bool history_clean[kLong] = {};

  // Add the pairs that end with the sample y, each left out when either sample is dropped or saturated
  void add(int32_t y_i, int32_t y_q, bool clean);
};

// Coarse frequency from the 48-bit lag-one and lag-16 sums, in 2^-32 cycles per sample
uint32_t coarse_frequency(int64_t r_i, int64_t r_q, int64_t p_i, int64_t p_q);

// Value of the low bits of a two's complement register
inline int64_t wrap_signed(int64_t value, int bits) {
  const uint64_t mask = (uint64_t(1) << bits) - 1, sign = uint64_t(1) << (bits - 1);
  const uint64_t low = uint64_t(value) & mask;
  return int64_t(low ^ sign) - int64_t(sign);
}

// Coherent averaging. The phasor of a tracker phase, from the reference's sine and cosine table.
void coherent_phasor(uint32_t theta, int32_t &c, int32_t &sn);

// De-rotate a window bin by the phasor, to 17 bits
Sample coherent_rotate(const Sample &x, int32_t c, int32_t sn);

// Phase detector product of a rotated bin and the accumulator of m observations, added to the sums
bool coherent_detect(const Sample &r, int32_t w_i, int32_t w_q, uint32_t m, uint32_t gate, int64_t &sum_i,
                     int64_t &sum_q);

// Gate estimate of a reference, max + min / 2 of its magnitudes
int64_t coherent_gate_estimate(int64_t b_i, int64_t b_q);

// Long-term reference entry of one direction, its value in 2^-8 of a rotated bin's half
struct CoherentEntry {
  bool used = false;
  int bin = 0;
  int32_t value_i = 0, value_q = 0;
  int updates = 0;
};

// Entries taken and freed, for the model's notes
struct CoherentEntryEvents {
  int taken = 0;
  int freed = 0;
};

// Bin j of a contributing observation against the direction's four entries, which it compares, updates,
// frees or takes. True when the bin was compared and its product added to the sums.
bool coherent_reference_bin(const Sample &r, int j, int32_t w_i, int32_t w_q, uint32_t m, uint32_t gate, int shift,
                            CoherentEntry (&entries)[4], int64_t &sum_i, int64_t &sum_q,
                            CoherentEntryEvents *events = nullptr);

// Angle of the detector sums by the vectoring CORDIC, in 2^-16 turn
int16_t coherent_cordic(int64_t sum_i, int64_t sum_q);

// Average of one accumulator component at k, rounded half up and limited to 16 bits
int32_t coherent_round(int32_t value, int k, bool &limited);

// Tracker state and its advance at one window start
struct CoherentTracker {
  uint32_t theta = 0;
  uint32_t frequency = 0;
};
void coherent_advance(CoherentTracker &tracker, int mode, bool first_tracking, bool apply, int16_t error,
                      uint32_t seed, int kp, int ki);

}  // namespace bw

#endif
