// Nulling solver stimulus and checks

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "bw_common.h"
#include "bw_solver.h"

namespace {

using complex = std::complex<double>;
using bw::kSolverDirections;
using bw::kSolverElements;
using bw::kSolverEntries;
using bw::kSolverSubbands;

// Round kinds, numbered as in the testbench
enum Kind {
  kWell = 0,
  kIll = 1,
  kZero = 2,
  kIdentity = 3,
  kSaturate = 4,
  kTiny = 5,
  kFullScale = 6,
  kRandom = 7,
  kIndefinite = 8,
  kLimits = 9,
  kPair = 10,
  kBanded = 11,
};

constexpr double kCarrierRatio = 16.0;
constexpr int kBinLimit = 32767;

struct Interferer {
  double sine = 0.0;
  double power_db = 0.0;
};

struct Case {
  int kind = 0;
  int seed = 0;
  uint32_t excluded = 0;
  int elements_built = kSolverElements;
  bw::SolverRound round;
  std::vector<Interferer> interferers;
  bw::SolverSet expected;
  bw::SolverSet observed;
};

Case current;

// Statistics over the whole run
struct Totals {
  double worst_error_db = -400.0;
  double error_energy = 0.0;
  double signal_energy = 0.0;
  long vectors = 0;
  double worst_depth_db = -400.0;
  double depth_sum_db = 0.0;
  long depths = 0;
  long identity_words = 0;
  long identity_inexact = 0;
};

Totals totals;

double subband_squint(int subband) {
  double centre = (subband + 0.5) / kSolverSubbands;
  if (centre > 0.5) centre -= 1.0;
  return 1.0 + centre / kCarrierRatio;
}

// Phase that the array adds to a source at sin(theta) on element e
complex steering(int element, double sine, int subband) {
  return std::polar(1.0, -M_PI * element * sine * subband_squint(subband));
}

double direction_sine(int direction) { return double((direction + 32) % 64 - 32) / 32.0; }

int round_to_int(double value, int limit) {
  const long rounded = std::lround(value);
  return int(std::max<long>(-limit, std::min<long>(limit, rounded)));
}

// Codebook of the array, 32767 exp(j pi e sin(theta) (1 + f_b / f_c))
void steered_codebook(bw::SolverRound &round, double amplitude) {
  for (int direction = 0; direction < kSolverDirections; ++direction) {
    for (int element = 0; element < kSolverElements; ++element) {
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        const complex weight = amplitude * std::conj(steering(element, direction_sine(direction), subband));
        round.weight(direction, element, subband) =
            bw::solver_pack(round_to_int(weight.real(), 32767), round_to_int(weight.imag(), 32767));
      }
    }
  }
}

// Real sine patterns, harmonic 1 to 4 over the elements, which lie near the
// weakest eigenvectors of the banded estimates
void sine_codebook(bw::SolverRound &round, double amplitude) {
  for (int direction = 0; direction < kSolverDirections; ++direction) {
    const int harmonic = 1 + direction % 4;
    for (int element = 0; element < kSolverElements; ++element) {
      const double weight = amplitude * std::sin(M_PI * (element + 1) * harmonic / (kSolverElements + 1.0));
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        round.weight(direction, element, subband) = bw::solver_pack(round_to_int(weight, 32767), 0);
      }
    }
  }
}

// Powers of the second difference along the array, (D^T D)^order, whose
// smallest eigenvalue lies far below every Cholesky pivot
void banded_estimate(int order, double level, bw::SolverEstimate &estimate) {
  static const double kBands[5][5] = {
      {1, 0, 0, 0, 0}, {2, -1, 0, 0, 0}, {6, -4, 1, 0, 0}, {20, -15, 6, -1, 0}, {70, -56, 28, -8, 1}};
  estimate = bw::SolverEstimate();
  for (int row = 0; row < kSolverElements; ++row) {
    for (int column = row; column < kSolverElements && column - row < 5; ++column) {
      estimate.real[bw::solver_entry(row, column)] = int32_t(std::lround(kBands[order][column - row] * level));
    }
  }
}

void random_codebook(bw::SolverRound &round, bw::Rng &rng) {
  for (auto &word : round.quiescent) {
    word = bw::solver_pack(int(rng.below(65536)) - 32768, int(rng.below(65536)) - 32768);
  }
}

// Scale exact block sums as the estimator does, by the largest diagonal sum.
// A nonzero extra shift scales further down, for small estimates.
void normalize(const std::vector<int64_t> &sum_real, const std::vector<int64_t> &sum_imag, int extra_shift,
               bw::SolverEstimate &estimate) {
  int64_t largest = 0;
  for (int element = 0; element < kSolverElements; ++element) {
    largest = std::max(largest, sum_real[bw::solver_entry(element, element)]);
  }
  int exponent = 0;
  if (largest >= (int64_t(1) << 30)) {
    while ((largest >> exponent) != 0) ++exponent;
    exponent -= 30;
  }
  exponent += extra_shift;
  estimate.exponent = exponent;
  for (int entry = 0; entry < kSolverEntries; ++entry) {
    const int64_t half = exponent > 0 ? (int64_t(1) << (exponent - 1)) : 0;
    estimate.real[entry] = int32_t((sum_real[entry] + half) >> exponent);
    estimate.imag[entry] = int32_t((sum_imag[entry] + half) >> exponent);
  }
}

// Sum x_i conj(x_j) over snapshots of noise and interferers, as the estimator does
void snapshot_estimate(int subband, int snapshots, double noise, double level, int extra_shift, bw::Rng &rng,
                       bw::SolverEstimate &estimate) {
  const uint32_t mask = current.round.lane_mask;
  std::vector<int64_t> sum_real(kSolverEntries, 0), sum_imag(kSolverEntries, 0);
  std::vector<int> bin_real(kSolverElements), bin_imag(kSolverElements);
  for (int snapshot = 0; snapshot < snapshots; ++snapshot) {
    std::vector<complex> bins(kSolverElements, complex(0.0, 0.0));
    for (int element = 0; element < kSolverElements; ++element) {
      bins[element] = noise * complex(rng.gauss(), rng.gauss());
    }
    for (const auto &source : current.interferers) {
      const double amplitude = level * std::pow(10.0, source.power_db / 20.0) * std::sqrt(2.0);
      const complex symbol = amplitude * std::polar(1.0, 2.0 * M_PI * rng.uniform());
      for (int element = 0; element < kSolverElements; ++element) {
        bins[element] += symbol * steering(element, source.sine, subband);
      }
    }
    for (int element = 0; element < kSolverElements; ++element) {
      const bool masked = (mask >> element) & 1u;
      bin_real[element] = masked ? 0 : round_to_int(bins[element].real(), kBinLimit);
      bin_imag[element] = masked ? 0 : round_to_int(bins[element].imag(), kBinLimit);
    }
    for (int row = 0; row < kSolverElements; ++row) {
      for (int column = row; column < kSolverElements; ++column) {
        const int entry = bw::solver_entry(row, column);
        sum_real[entry] += int64_t(bin_real[row]) * bin_real[column] + int64_t(bin_imag[row]) * bin_imag[column];
        sum_imag[entry] += int64_t(bin_imag[row]) * bin_real[column] - int64_t(bin_real[row]) * bin_imag[column];
      }
    }
  }
  normalize(sum_real, sum_imag, extra_shift, estimate);
}

void zero_estimate(bw::SolverEstimate &estimate, int exponent) {
  estimate.real.fill(0);
  estimate.imag.fill(0);
  estimate.exponent = exponent;
}

void identity_estimate(bw::SolverEstimate &estimate, int32_t level, int exponent) {
  zero_estimate(estimate, exponent);
  for (int element = 0; element < kSolverElements; ++element) {
    estimate.real[bw::solver_entry(element, element)] = ((current.round.lane_mask >> element) & 1u) ? 0 : level;
  }
}

void add_interferers(bw::Rng &rng, int count, double low_db, double high_db) {
  for (int index = 0; index < count; ++index) {
    Interferer source;
    source.sine = 2.0 * rng.uniform() - 1.0;
    source.power_db = low_db + (high_db - low_db) * rng.uniform();
    current.interferers.push_back(source);
  }
}

// Weights of one direction and subband as fractions
std::vector<complex> weight_vector(const std::vector<uint32_t> &words, int direction, int subband) {
  std::vector<complex> vector(kSolverElements);
  for (int element = 0; element < kSolverElements; ++element) {
    vector[element] = bw::solver_unpack(words[(direction * kSolverElements + element) * kSolverSubbands + subband]);
  }
  return vector;
}

double response_db(const std::vector<complex> &weights, double sine, int subband) {
  complex sum(0.0, 0.0);
  for (int element = 0; element < kSolverElements; ++element) sum += weights[element] * steering(element, sine, subband);
  return 10.0 * std::log10(std::max(std::norm(sum), 1e-30));
}

// Masked elements and those that the build does not have are zero, as the estimator delivers them
void exclude_elements() {
  for (auto &estimate : current.round.estimates) {
    for (int row = 0; row < kSolverElements; ++row) {
      for (int column = row; column < kSolverElements; ++column) {
        if (((current.excluded >> row) | (current.excluded >> column)) & 1u) {
          estimate.real[bw::solver_entry(row, column)] = 0;
          estimate.imag[bw::solver_entry(row, column)] = 0;
        }
      }
    }
  }
}

}  // namespace

extern "C" {

// Build one round. The arguments that a kind does not use are ignored.
void null_case(int seed, int kind, int loading, int lane_mask, int interferers, int snapshots, int extra_shift,
               int elements_built) {
  current = Case();
  current.kind = kind;
  current.seed = seed;
  current.round.loading = loading;
  current.round.lane_mask = uint32_t(lane_mask) & 0xffffu;
  bw::Rng rng(uint64_t(seed) * 7919u + uint64_t(kind));

  // Codebook
  // The steered codebook is set 6 dB below full scale, because an adapted
  // weight is close to its quiescent one and element 0 sits on full scale
  if (kind == kRandom) {
    random_codebook(current.round, rng);
  } else if (kind == kBanded) {
    sine_codebook(current.round, 16000.0);
  } else {
    steered_codebook(current.round, kind == kSaturate ? 32767.0 : 16384.0);
  }

  // Interferers and estimates
  const double noise = 64.0;
  switch (kind) {
    case kWell:
    case kSaturate:
      add_interferers(rng, interferers, 20.0, 35.0);
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        snapshot_estimate(subband, snapshots, noise, noise, 0, rng, current.round.estimates[subband]);
      }
      break;
    case kIll:
      add_interferers(rng, interferers, 20.0, 35.0);
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        snapshot_estimate(subband, snapshots, 0.0, noise, 0, rng, current.round.estimates[subband]);
      }
      break;
    case kZero:
      add_interferers(rng, interferers, 20.0, 30.0);
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        if (subband % 3 == 0) {
          zero_estimate(current.round.estimates[subband], int(rng.below(8)));
        } else {
          snapshot_estimate(subband, snapshots, noise, noise, 0, rng, current.round.estimates[subband]);
        }
      }
      break;
    case kIdentity:
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        const int32_t level = int32_t(1 + rng.below(INT32_MAX));
        identity_estimate(current.round.estimates[subband], subband == 0 ? 1 : level, int(rng.below(19)));
      }
      break;
    case kTiny:
      add_interferers(rng, interferers, 15.0, 25.0);
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        snapshot_estimate(subband, snapshots, 1.0, 1.0, extra_shift, rng, current.round.estimates[subband]);
      }
      break;
    case kFullScale:
      add_interferers(rng, interferers, 30.0, 30.0);
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        snapshot_estimate(subband, snapshots, 2000.0, 2000.0, 0, rng, current.round.estimates[subband]);
      }
      break;
    case kIndefinite:
      // Hermitian with off-diagonals above the diagonal, so a pivot goes negative
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        auto &estimate = current.round.estimates[subband];
        for (int row = 0; row < kSolverElements; ++row) {
          for (int column = row; column < kSolverElements; ++column) {
            const int entry = bw::solver_entry(row, column);
            const int32_t limit = (1 << 30) - 1;
            if (row == column) {
              estimate.real[entry] = subband == 7 ? -int32_t(rng.below(1000)) : int32_t(rng.below(1 << 20));
              estimate.imag[entry] = int32_t(rng.below(1 << 30)) - (1 << 29);
            } else {
              estimate.real[entry] = int32_t(rng.below(1u << 31)) - limit;
              estimate.imag[entry] = int32_t(rng.below(1u << 31)) - limit;
            }
          }
        }
      }
      break;
    case kPair:
      // 1000 I with one off-diagonal pair r(0, 1) = 500 + 250j, or with pairs
      // in every subband's own pattern (interferers > 0): subband b sets the
      // pairs of rows below b + 2 to 100 + 50j
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        auto &estimate = current.round.estimates[subband];
        identity_estimate(estimate, 1000, 0);
        for (int row = 0; row < kSolverElements; ++row) {
          for (int column = row + 1; column < kSolverElements; ++column) {
            const bool set = interferers == 0 ? (row == 0 && column == 1) : (column < subband + 2);
            if (!set) continue;
            estimate.real[bw::solver_entry(row, column)] = interferers == 0 ? 500 : 100;
            estimate.imag[bw::solver_entry(row, column)] = interferers == 0 ? 250 : 50;
          }
        }
      }
      break;
    case kLimits:
      // Entries at the estimator's limits: 2^30 on the diagonal, off-diagonals at +-2^30
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        auto &estimate = current.round.estimates[subband];
        estimate.exponent = 18;
        for (int row = 0; row < kSolverElements; ++row) {
          for (int column = row; column < kSolverElements; ++column) {
            const int entry = bw::solver_entry(row, column);
            const bool masked = ((current.round.lane_mask >> row) | (current.round.lane_mask >> column)) & 1u;
            int32_t real = 0, imag = 0;
            if (row == column) {
              real = subband < 4 ? (1 << 30) : 1 + int32_t(subband - 4);
            } else if (subband == 0) {
              real = (1 << 30) * (((row + column) & 1) ? -1 : 1);
            } else if (subband == 1) {
              imag = (column == row + 1) ? (1 << 30) : -(1 << 30);
            } else if (subband == 2) {
              real = -(1 << 30);
              imag = (1 << 30);
            } else if (subband >= 4) {
              real = int32_t(rng.below(3)) - 1;
              imag = int32_t(rng.below(3)) - 1;
            }
            estimate.real[entry] = masked ? 0 : real;
            estimate.imag[entry] = masked ? 0 : imag;
          }
        }
      }
      break;
    case kBanded:
      // The order is passed as the interferer count, and subband b is scaled by 2^-b
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        banded_estimate(std::min(interferers, 4), std::ldexp(1.0e7, -subband), current.round.estimates[subband]);
      }
      break;
    default:
      add_interferers(rng, interferers, 0.0, 40.0);
      for (int subband = 0; subband < kSolverSubbands; ++subband) {
        const double level = 1.0 + 500.0 * rng.uniform();
        snapshot_estimate(subband, 1 + int(rng.below(unsigned(snapshots))), level, level, int(rng.below(3)), rng,
                          current.round.estimates[subband]);
      }
      break;
  }

  // Saturation: interferers on codebook directions, inside their own main lobes
  if (kind == kSaturate) {
    for (auto &source : current.interferers) source.sine = direction_sine(int(rng.below(kSolverDirections)));
    for (int subband = 0; subband < kSolverSubbands; ++subband) {
      snapshot_estimate(subband, snapshots, noise, noise, 0, rng, current.round.estimates[subband]);
    }
  }

  current.elements_built = elements_built;
  current.excluded = current.round.lane_mask;
  for (int element = elements_built; element < kSolverElements; ++element) current.excluded |= 1u << element;
  exclude_elements();
  bw::solver_round(current.round, current.expected, elements_built);

  std::printf("null_case: seed %d kind %d L %d mask 0x%04x, %zu interferers", seed, kind, loading, lane_mask & 0xffff,
              current.interferers.size());
  for (const auto &source : current.interferers) std::printf(" (sin %.3f, %.1f dB)", source.sine, source.power_db);
  std::printf(", exponents");
  for (const auto &estimate : current.round.estimates) std::printf(" %d", estimate.exponent);
  std::printf(", %d fallbacks, %d saturated, clamps %d %d %d %d, %d not positive\n", current.expected.fallbacks,
              current.expected.saturated, current.expected.clamps[0], current.expected.clamps[1],
              current.expected.clamps[2], current.expected.clamps[3], current.expected.nonpositive);
  for (int subband = 0; subband < kSolverSubbands; ++subband) {
    const auto &clamps = current.expected.subband_clamps[subband];
    if (clamps[0] + clamps[1] + clamps[2] + clamps[3] + current.expected.subband_nonpositive[subband] == 0) continue;
    std::printf("null_case: subband %d, fallback %d, clamps %d %d %d %d, %d not positive\n", subband,
                int(current.expected.fallback[subband]), clamps[0], clamps[1], clamps[2], clamps[3],
                current.expected.subband_nonpositive[subband]);
  }
}

// Change one estimate entry or quiescent word of the round. null_resolve
// zeroes the excluded elements again and solves the changed round.
void null_edit_estimate(int subband, int entry, int real, int imag) {
  current.round.estimates[subband].real[entry] = real;
  current.round.estimates[subband].imag[entry] = imag;
}

void null_edit_quiescent(int direction, int element, int subband, int word) {
  current.round.weight(direction, element, subband) = uint32_t(word);
}

void null_resolve() {
  exclude_elements();
  current.expected = bw::SolverSet();
  bw::solver_round(current.round, current.expected, current.elements_built);
  std::printf("null_resolve: %d fallbacks (subbands", current.expected.fallbacks);
  for (int subband = 0; subband < kSolverSubbands; ++subband) {
    if (current.expected.fallback[subband]) std::printf(" %d", subband);
  }
  std::printf("), %d saturated\n", current.expected.saturated);
}

int null_expected(int direction, int element, int subband) {
  return int(current.expected.weight(direction, element, subband));
}
int null_expected_fallbacks() { return current.expected.fallbacks; }

// Weights of one word that the output limits
int null_expected_limited(int direction, int element) {
  int count = 0;
  for (int subband = 0; subband < kSolverSubbands; ++subband) {
    count += current.expected.limited[(direction * kSolverElements + element) * kSolverSubbands + subband];
  }
  return count;
}
int null_expected_saturated() { return current.expected.saturated; }
int null_expected_fallback(int subband) { return current.expected.fallback[subband] ? 1 : 0; }
int null_expected_clamps(int step) { return current.expected.clamps[step]; }
int null_expected_nonpositive() { return current.expected.nonpositive; }
int null_expected_clamped() { return current.expected.clamped_subbands; }

int null_estimate_real(int subband, int entry) { return current.round.estimates[subband].real[entry]; }
int null_estimate_imag(int subband, int entry) { return current.round.estimates[subband].imag[entry]; }
int null_estimate_exponent(int subband) { return current.round.estimates[subband].exponent; }

int null_quiescent(int direction, int element, int subband) {
  return int(current.round.weight(direction, element, subband));
}

// Weight written by the unit
void null_observe(int direction, int element, int subband, int word) {
  const int index = (direction * kSolverElements + element) * kSolverSubbands + subband;
  current.observed.weights[index] = uint32_t(word);
}

// Take the reference's own set as observed, to measure the reference alone
void null_observe_expected() {
  current.observed = current.expected;
}

// Compare the observed set with float64 and return the number of failures.
// Saturated vectors and fallen-back subbands are left out of the error figure.
int null_float_check(int print) {
  int failures = 0;
  const auto &round = current.round;
  double case_worst = -400.0;
  double case_depth_worst = -400.0;
  for (int subband = 0; subband < kSolverSubbands; ++subband) {
    for (int direction = 0; direction < kSolverDirections; ++direction) {
      const auto quiescent = weight_vector(round.quiescent, direction, subband);
      const auto observed = weight_vector(current.observed.weights, direction, subband);
      std::vector<complex> reference;
      bw::solver_mvdr_double(round.estimates[subband], round.loading, current.excluded, quiescent, reference);

      // Identity estimates return w within one LSB in I and Q
      if (current.kind == kIdentity) {
        for (int element = 0; element < kSolverElements; ++element) {
          const bool masked = (current.excluded >> element) & 1u;
          const int index = (direction * kSolverElements + element) * kSolverSubbands + subband;
          const uint32_t expect = masked ? 0u : round.quiescent[index];
          const uint32_t seen = current.observed.weights[index];
          const int real_step = std::abs(int(int16_t(seen & 0xffffu)) - int(int16_t(expect & 0xffffu)));
          const int imag_step = std::abs(int(int16_t(seen >> 16)) - int(int16_t(expect >> 16)));
          ++totals.identity_words;
          if (seen != expect) ++totals.identity_inexact;
          if (real_step > 1 || imag_step > 1) {
            if (++failures <= 10) {
              std::printf("null_float_check: identity d %d e %d b %d: quiescent 0x%08x, seen 0x%08x\n", direction,
                          element, subband, expect, seen);
            }
          }
        }
      }

      // Error against float64
      bool clipped = false;
      double error = 0.0, signal = 0.0;
      for (int element = 0; element < kSolverElements; ++element) {
        const complex value = reference[element] * 32768.0;
        if (std::fabs(value.real()) > 32767.0 || std::fabs(value.imag()) > 32767.0) clipped = true;
        error += std::norm(observed[element] - reference[element]);
        signal += std::norm(reference[element]);
      }
      if (clipped || signal == 0.0 || current.expected.fallback[subband]) continue;
      const double error_db = 10.0 * std::log10(std::max(error, 1e-30) / signal);
      totals.error_energy += error;
      totals.signal_energy += signal;
      ++totals.vectors;
      case_worst = std::max(case_worst, error_db);

      // Response toward each interferer outside the main lobe, against the quiescent peak
      for (const auto &source : current.interferers) {
        if (current.kind == kRandom || source.power_db < 15.0) continue;
        if (std::fabs(source.sine - direction_sine(direction)) < 0.25) continue;
        const double depth = response_db(observed, source.sine, subband) -
                             response_db(quiescent, direction_sine(direction), subband);
        totals.depth_sum_db += depth;
        ++totals.depths;
        case_depth_worst = std::max(case_depth_worst, depth);
      }
    }
  }
  totals.worst_error_db = std::max(totals.worst_error_db, case_worst);
  totals.worst_depth_db = std::max(totals.worst_depth_db, case_depth_worst);
  if (print) {
    std::printf("null_float_check: seed %d kind %d: worst vector error %.1f dB, shallowest null %.1f dB\n",
                current.seed, current.kind, case_worst, case_depth_worst);
  }
  return failures;
}

double null_shallowest_depth_db() { return totals.worst_depth_db; }
double null_worst_error_db() { return totals.worst_error_db; }

double null_total_error_db() {
  if (totals.signal_energy == 0.0) return 0.0;
  return 10.0 * std::log10(std::max(totals.error_energy, 1e-30) / totals.signal_energy);
}

double null_mean_depth_db() { return totals.depths ? totals.depth_sum_db / double(totals.depths) : 0.0; }
int null_depths() { return int(totals.depths); }
int null_identity_words() { return int(totals.identity_words); }
int null_identity_inexact() { return int(totals.identity_inexact); }
int null_vectors() { return int(totals.vectors); }
}
