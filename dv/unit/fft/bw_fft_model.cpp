// Forward transform model and float reference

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

enum Kind {
  kRandom = 0,
  kImpulse = 1,
  kTone = 2,
  kFullScale = 3,
  kLoudTone = 4,
};

struct Lane {
  std::vector<int> in_i, in_q;
  std::vector<int> out_i, out_q;
  std::vector<cplx> reference;
  bool overflow = false;
  int first_clip = -1;
  int last_clip = -1;
  int clip_stage = -1;
};

struct Frame {
  int log2n = 0;
  int scale = 0;
  std::vector<Lane> lanes;
};

struct Stats {
  double signal = 0.0;
  double error = 0.0;
  double worst = 0.0;
  long bins = 0;
};

std::map<int, Frame> frames;
std::map<int, Stats> stats;

int limit(long value, int low, int high) {
  if (value < low) return low;
  if (value > high) return high;
  return static_cast<int>(value);
}

// Limit to 16 bits, and note the first stage and the lowest and highest
// position that clipped
int sat16(long value, int stage, int position, Lane &lane) {
  if (value < -32768 || value > 32767) {
    if (lane.clip_stage < 0) lane.clip_stage = stage;
    if (lane.first_clip < 0 || position < lane.first_clip) lane.first_clip = position;
    if (position > lane.last_clip) lane.last_clip = position;
    lane.overflow = true;
  }
  return limit(value, -32768, 32767);
}

// Twiddle (C, S) of exponent e, straight from the formula
void twiddle(int exponent, int &cosine, int &sine) {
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

// Fixed-point R2-squared DIF transform, output in position order
void transform(const Frame &frame, Lane &lane) {
  const int n = frame.log2n;
  const int size = 1 << n;
  std::vector<long> re(lane.in_i.begin(), lane.in_i.end());
  std::vector<long> im(lane.in_q.begin(), lane.in_q.end());
  lane.overflow = false;
  lane.first_clip = -1;
  lane.last_clip = -1;
  lane.clip_stage = -1;

  for (int stage = 0; stage < n; ++stage) {
    const int span = size >> (stage + 1);
    const int span_log2 = n - 1 - stage;
    const bool second_kind = (span_log2 % 2) == 0;
    const bool scaled = (frame.scale >> stage) & 1;

    for (int position = 0; position < size; ++position) {
      if (bit_of(position, span)) continue;
      const long a_i = re[position], a_q = im[position];
      long c_i = re[position + span], c_q = im[position + span];
      if (second_kind && bit_of(position, 2 * span)) {
        const long turned_i = c_q;
        const long turned_q = -c_i;
        c_i = turned_i;
        c_q = turned_q;
      }
      const long wide[4] = {a_i + c_i, a_q + c_q, a_i - c_i, a_q - c_q};
      long quantized[4];
      for (int part = 0; part < 4; ++part) {
        const long value = scaled ? ((wide[part] + 1) >> 1) : wide[part];
        quantized[part] = sat16(value, stage, part < 2 ? position : position + span, lane);
      }
      re[position] = quantized[0];
      im[position] = quantized[1];
      re[position + span] = quantized[2];
      im[position + span] = quantized[3];
    }

    if (second_kind && span >= 4) {
      for (int position = 0; position < size; ++position) {
        const int exponent = (position % span) *
                             (bit_of(position, 2 * span) + 2 * bit_of(position, span)) *
                             (1024 / span);
        int cosine, sine;
        twiddle(exponent, cosine, sine);
        const long a_i = re[position], a_q = im[position];
        const long real = a_i * cosine + a_q * sine;
        const long imag = a_q * cosine - a_i * sine;
        re[position] = sat16((real + (1L << 14)) >> 15, stage, position, lane);
        im[position] = sat16((imag + (1L << 14)) >> 15, stage, position, lane);
      }
    }
  }

  lane.out_i.assign(re.begin(), re.end());
  lane.out_q.assign(im.begin(), im.end());
}

// Double-precision DFT with the schedule's gain, in position order
void reference(const Frame &frame, Lane &lane) {
  const int n = frame.log2n;
  const int size = 1 << n;
  int shifts = 0;
  for (int stage = 0; stage < n; ++stage) shifts += (frame.scale >> stage) & 1;
  const double gain = std::ldexp(1.0, -shifts);
  std::vector<cplx> root(size);
  for (int index = 0; index < size; ++index) {
    root[index] = std::polar(1.0, -2.0 * M_PI * index / size);
  }
  lane.reference.assign(size, cplx(0.0, 0.0));
  for (int bin = 0; bin < size; ++bin) {
    cplx sum(0.0, 0.0);
    for (int sample = 0; sample < size; ++sample) {
      sum += cplx(lane.in_i[sample], lane.in_q[sample]) *
             root[(static_cast<long>(sample) * bin) % size];
    }
    lane.reference[bitrev(bin, n)] = sum * gain;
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

// Make a frame's input, fixed-point output and float reference. For kRandom
// and kFullScale the parameter is the RMS of each component, for kImpulse the
// position (plus the lane), for kTone the bin (plus the lane), and for
// kLoudTone the bin, with the even lanes at 30,000 and the odd ones at 8,000.
void fft_model_frame(int id, int lanes, int log2n, int scale, int kind, int parameter,
                     int seed) {
  Frame &frame = frames[id];
  frame.log2n = log2n;
  frame.scale = scale;
  frame.lanes.assign(lanes, Lane());
  const int size = 1 << log2n;
  std::mt19937_64 engine(static_cast<uint64_t>(seed) * 7919u + static_cast<uint64_t>(id));

  for (int lane_index = 0; lane_index < lanes; ++lane_index) {
    Lane &lane = frame.lanes[lane_index];
    lane.in_i.assign(size, 0);
    lane.in_q.assign(size, 0);
    for (int position = 0; position < size; ++position) {
      double value_i = 0.0, value_q = 0.0;
      switch (kind) {
        case kRandom:
        case kFullScale: {
          // Lanes step down by 6 dB so that overflow differs between them
          const double rms = parameter * std::ldexp(1.0, kind == kFullScale ? -lane_index : 0);
          value_i = rms * gaussian(engine);
          value_q = rms * gaussian(engine);
          break;
        }
        case kImpulse:
          if (position == (parameter + lane_index * 997) % size) {
            value_i = 20000.0;
            value_q = -12000.0;
          }
          break;
        case kTone: {
          const int bin = (parameter + lane_index) % size;
          const double angle = 2.0 * M_PI * bin * static_cast<double>(position) / size;
          value_i = 8000.0 * std::cos(angle);
          value_q = 8000.0 * std::sin(angle);
          break;
        }
        case kLoudTone: {
          const double amplitude = (lane_index % 2 == 0) ? 30000.0 : 8000.0;
          const double angle = 2.0 * M_PI * parameter * static_cast<double>(position) / size;
          value_i = amplitude * std::cos(angle);
          value_q = amplitude * std::sin(angle);
          break;
        }
        default:
          break;
      }
      lane.in_i[position] = limit(std::lround(value_i), -32768, 32767);
      lane.in_q[position] = limit(std::lround(value_q), -32768, 32767);
    }
    transform(frame, lane);
    reference(frame, lane);
  }
}

int fft_model_input(int id, int lane, int position) {
  const Lane &data = frames.at(id).lanes.at(lane);
  return static_cast<int>((static_cast<uint32_t>(data.in_q[position] & 0xffff) << 16) |
                          static_cast<uint32_t>(data.in_i[position] & 0xffff));
}

int fft_model_output(int id, int lane, int position) {
  const Lane &data = frames.at(id).lanes.at(lane);
  return static_cast<int>((static_cast<uint32_t>(data.out_q[position] & 0xffff) << 16) |
                          static_cast<uint32_t>(data.out_i[position] & 0xffff));
}

// Where a lane clipped, packed as first stage << 24 | highest position << 12 |
// lowest position, or -1 when nothing clipped
int fft_model_clip_span(int id, int lane) {
  const Lane &data = frames.at(id).lanes.at(lane);
  if (data.clip_stage < 0) return -1;
  return (data.clip_stage << 24) | (data.last_clip << 12) | data.first_clip;
}

int fft_model_overflow(int id) {
  const Frame &frame = frames.at(id);
  int mask = 0;
  for (size_t lane = 0; lane < frame.lanes.size(); ++lane) {
    if (frame.lanes[lane].overflow) mask |= 1 << lane;
  }
  return mask;
}

// Add one bin of the design's output to the error statistics of a group
void fft_model_measure(int id, int lane, int position, int packed, int group) {
  const Lane &data = frames.at(id).lanes.at(lane);
  const int value_i = static_cast<int16_t>(packed & 0xffff);
  const int value_q = static_cast<int16_t>((packed >> 16) & 0xffff);
  const cplx error = cplx(value_i, value_q) - data.reference[position];
  Stats &entry = stats[group];
  entry.signal += std::norm(data.reference[position]);
  entry.error += std::norm(error);
  entry.worst = std::max(entry.worst, std::abs(error));
  entry.bins += 1;
}

double fft_model_snr_db(int group) {
  const Stats &entry = stats[group];
  if (entry.error <= 0.0) return 999.0;
  return 10.0 * std::log10(entry.signal / entry.error);
}

double fft_model_worst_error(int group) { return stats[group].worst; }

double fft_model_bins(int group) { return static_cast<double>(stats[group].bins); }

void fft_model_release(int id) { frames.erase(id); }

}  // extern "C"
