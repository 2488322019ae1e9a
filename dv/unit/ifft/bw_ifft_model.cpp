// Inverse transform model and float reference

#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <vector>

namespace {

using cplx = std::complex<double>;

constexpr int kTableSize = 4096;
constexpr int kLimit = 32767;
constexpr int kGuard = 3;

enum Kind {
  kRandom = 0,
  kPath = 1,
  kBin = 2,
  kSaturate = 3,
  kMultipath = 4,
};

constexpr int kPaths = 8;

struct Slot {
  std::vector<int> in_i, in_q;
  std::vector<int> out_i, out_q;
  std::vector<bool> clipped;
  std::vector<cplx> reference;
};

struct Frame {
  int log2n = 0;
  std::vector<Slot> slots;
};

struct Stats {
  double signal = 0.0;
  double error = 0.0;
  double worst = 0.0;
  long bins = 0;
};

std::map<int, Frame> frames;
std::map<int, Stats> stats;

long limit(long value, long low, long high) {
  if (value < low) return low;
  if (value > high) return high;
  return value;
}

void twiddle(int exponent, long &cosine, long &sine) {
  const double angle = 2.0 * M_PI * exponent / kTableSize;
  cosine = limit(std::lround(32768.0 * std::cos(angle)), -kLimit, kLimit);
  sine = limit(std::lround(32768.0 * std::sin(angle)), -kLimit, kLimit);
}

int bit_of(int position, int weight) { return (position / weight) & 1; }

int bitrev(int value, int bits) {
  int result = 0;
  for (int index = 0; index < bits; ++index) {
    result = (result << 1) | ((value >> index) & 1);
  }
  return result;
}

// Fixed-point R2-squared DIT inverse transform with the window rounding
void transform(const Frame &frame, Slot &slot) {
  const int n = frame.log2n;
  const int size = 1 << n;
  const long bound = 1L << 19;
  std::vector<long> re(size), im(size);
  for (int position = 0; position < size; ++position) {
    re[position] = static_cast<long>(slot.in_i[position]) * (1 << kGuard);
    im[position] = static_cast<long>(slot.in_q[position]) * (1 << kGuard);
  }

  for (int stage = 0; stage < n; ++stage) {
    const int span = 1 << stage;
    const bool second_kind = (stage % 2) == 0;

    if (second_kind && span >= 4) {
      for (int position = 0; position < size; ++position) {
        const int exponent = (position % span) *
                             (bit_of(position, 2 * span) + 2 * bit_of(position, span)) *
                             (1024 / span);
        long cosine, sine;
        twiddle(exponent, cosine, sine);
        const long a_i = re[position], a_q = im[position];
        re[position] = (a_i * cosine - a_q * sine + (1L << 14)) >> 15;
        im[position] = (a_q * cosine + a_i * sine + (1L << 14)) >> 15;
      }
    }

    for (int position = 0; position < size; ++position) {
      if (bit_of(position, span)) continue;
      const long a_i = re[position], a_q = im[position];
      long c_i = re[position + span], c_q = im[position + span];
      if (!second_kind && bit_of(position, span / 2)) {
        const long turned_i = -c_q;
        const long turned_q = c_i;
        c_i = turned_i;
        c_q = turned_q;
      }
      re[position] = (a_i + c_i + 1) >> 1;
      im[position] = (a_q + c_q + 1) >> 1;
      re[position + span] = (a_i - c_i + 1) >> 1;
      im[position + span] = (a_q - c_q + 1) >> 1;
    }

    for (int position = 0; position < size; ++position) {
      if (re[position] < -bound || re[position] >= bound || im[position] < -bound ||
          im[position] >= bound) {
        std::fprintf(stderr, "bw_ifft_model: value beyond 20 bits at stage %d\n", stage);
        std::abort();
      }
    }
  }

  slot.out_i.assign(size, 0);
  slot.out_q.assign(size, 0);
  slot.clipped.assign(size, false);
  for (int position = 0; position < size; ++position) {
    const long value_i = (re[position] + (1L << (kGuard - 1))) >> kGuard;
    const long value_q = (im[position] + (1L << (kGuard - 1))) >> kGuard;
    slot.out_i[position] = static_cast<int>(limit(value_i, -32768, 32767));
    slot.out_q[position] = static_cast<int>(limit(value_q, -32768, 32767));
    slot.clipped[position] = (value_i != slot.out_i[position]) || (value_q != slot.out_q[position]);
  }
}

// Double-precision inverse DFT with its 1/N, in natural order
void reference(const Frame &frame, Slot &slot) {
  const int n = frame.log2n;
  const int size = 1 << n;
  std::vector<cplx> bins(size);
  for (int position = 0; position < size; ++position) {
    bins[bitrev(position, n)] = cplx(slot.in_i[position], slot.in_q[position]);
  }
  std::vector<cplx> root(size);
  for (int index = 0; index < size; ++index) {
    root[index] = std::polar(1.0, 2.0 * M_PI * index / size);
  }
  slot.reference.assign(size, cplx(0.0, 0.0));
  for (int sample = 0; sample < size; ++sample) {
    cplx sum(0.0, 0.0);
    for (int bin = 0; bin < size; ++bin) {
      sum += bins[bin] * root[(static_cast<long>(sample) * bin) % size];
    }
    slot.reference[sample] = sum / static_cast<double>(size);
  }
}

double gaussian(std::mt19937_64 &engine) {
  const double scale = 1.0 / 18446744073709551616.0;
  double u1 = (static_cast<double>(engine()) + 0.5) * scale;
  double u2 = (static_cast<double>(engine()) + 0.5) * scale;
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

}  // namespace

extern "C" {

// Make a frame's input bins (in bit-reversed position order), fixed-point
// output and float reference. For kRandom the parameter is the RMS of each
// component, for kPath the delay (plus 37 per slot), for kBin the bin (plus
// the slot), and for kSaturate the sample that peaks (plus the slot). kMultipath
// sums eight paths with random delays below 1,024 and random gains, scaled to
// the RMS given by the parameter.
void ifft_model_frame(int id, int slots, int log2n, int kind, int parameter, int seed) {
  Frame &frame = frames[id];
  frame.log2n = log2n;
  frame.slots.assign(slots, Slot());
  const int size = 1 << log2n;
  std::mt19937_64 engine(static_cast<uint64_t>(seed) * 104729u + static_cast<uint64_t>(id));

  for (int slot_index = 0; slot_index < slots; ++slot_index) {
    Slot &slot = frame.slots[slot_index];
    slot.in_i.assign(size, 0);
    slot.in_q.assign(size, 0);

    // Paths of a multipath channel, with the total power set by the parameter
    int path_delay[kPaths];
    cplx path_gain[kPaths];
    double power = 0.0;
    for (int path = 0; path < kPaths; ++path) {
      path_delay[path] = static_cast<int>(engine() % 1024u);
      path_gain[path] = cplx(gaussian(engine), gaussian(engine));
      power += std::norm(path_gain[path]);
    }
    for (int path = 0; path < kPaths; ++path) {
      path_gain[path] *= parameter * std::sqrt(2.0 / power);
    }

    for (int position = 0; position < size; ++position) {
      const int bin = bitrev(position, log2n);
      double value_i = 0.0, value_q = 0.0;
      switch (kind) {
        case kRandom:
          value_i = parameter * gaussian(engine);
          value_q = parameter * gaussian(engine);
          break;
        case kPath: {
          const int delay = (parameter + 37 * slot_index) % size;
          const double angle = -2.0 * M_PI * bin * static_cast<double>(delay) / size;
          value_i = 8000.0 * std::cos(angle);
          value_q = 8000.0 * std::sin(angle);
          break;
        }
        case kBin:
          if (bin == (parameter + slot_index) % size) {
            value_i = 30000.0;
            value_q = -20000.0;
          }
          break;
        case kSaturate: {
          // Line every bin up on the real axis at one output sample
          const int peak = (parameter + slot_index) % size;
          const double angle = 2.0 * M_PI * bin * static_cast<double>(peak) / size;
          value_i = std::cos(angle) >= 0.0 ? 32767.0 : -32767.0;
          value_q = std::sin(angle) >= 0.0 ? -32767.0 : 32767.0;
          break;
        }
        case kMultipath: {
          cplx sum(0.0, 0.0);
          for (int path = 0; path < kPaths; ++path) {
            sum += path_gain[path] *
                   std::polar(1.0, -2.0 * M_PI * bin * static_cast<double>(path_delay[path]) / size);
          }
          value_i = sum.real();
          value_q = sum.imag();
          break;
        }
        default:
          break;
      }
      slot.in_i[position] = static_cast<int>(limit(std::lround(value_i), -32768, 32767));
      slot.in_q[position] = static_cast<int>(limit(std::lround(value_q), -32768, 32767));
    }
    transform(frame, slot);
    reference(frame, slot);
  }
}

int ifft_model_input(int id, int slot, int position) {
  const Slot &data = frames.at(id).slots.at(slot);
  return static_cast<int>((static_cast<uint32_t>(data.in_q[position] & 0xffff) << 16) |
                          static_cast<uint32_t>(data.in_i[position] & 0xffff));
}

int ifft_model_output(int id, int slot, int position) {
  const Slot &data = frames.at(id).slots.at(slot);
  return static_cast<int>((static_cast<uint32_t>(data.out_q[position] & 0xffff) << 16) |
                          static_cast<uint32_t>(data.out_i[position] & 0xffff));
}

// Whether any slot saturates at this output sample
int ifft_model_saturated(int id, int position) {
  const Frame &frame = frames.at(id);
  for (const Slot &slot : frame.slots) {
    if (slot.clipped[position]) return 1;
  }
  return 0;
}

void ifft_model_measure(int id, int slot, int position, int packed, int group) {
  const Slot &data = frames.at(id).slots.at(slot);
  const int value_i = static_cast<int16_t>(packed & 0xffff);
  const int value_q = static_cast<int16_t>((packed >> 16) & 0xffff);
  const cplx error = cplx(value_i, value_q) - data.reference[position];
  Stats &entry = stats[group];
  entry.signal += std::norm(data.reference[position]);
  entry.error += std::norm(error);
  entry.worst = std::max(entry.worst, std::abs(error));
  entry.bins += 1;
}

double ifft_model_snr_db(int group) {
  const Stats &entry = stats[group];
  if (entry.error <= 0.0) return 999.0;
  return 10.0 * std::log10(entry.signal / entry.error);
}

double ifft_model_worst_error(int group) { return stats[group].worst; }

double ifft_model_bins(int group) { return static_cast<double>(stats[group].bins); }

void ifft_model_release(int id) { frames.erase(id); }

}  // extern "C"
