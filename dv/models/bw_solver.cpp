// Nulling solver reference

#include "bw_solver.h"

#include <algorithm>
#include <cmath>

namespace bw {

using complex = std::complex<double>;

int solver_entry(int row, int column) {
  if (row > column) {
    const int swap = row;
    row = column;
    column = swap;
  }
  return row * kSolverElements - row * (row - 1) / 2 + (column - row);
}

uint32_t solver_pack(int real, int imag) {
  return (uint32_t(uint16_t(imag)) << 16) | uint32_t(uint16_t(real));
}

complex solver_unpack(uint32_t word) {
  const int16_t real = int16_t(word & 0xffffu);
  const int16_t imag = int16_t(word >> 16);
  return complex(real / 32768.0, imag / 32768.0);
}

void solver_matrix(const SolverEstimate &estimate, std::vector<complex> &matrix) {
  const double scale = std::ldexp(1.0, estimate.exponent);
  matrix.assign(kSolverElements * kSolverElements, complex(0.0, 0.0));
  for (int row = 0; row < kSolverElements; ++row) {
    for (int column = row; column < kSolverElements; ++column) {
      const int entry = solver_entry(row, column);
      const complex value(estimate.real[entry] * scale, estimate.imag[entry] * scale);
      matrix[row * kSolverElements + column] = value;
      matrix[column * kSolverElements + row] = std::conj(value);
    }
    matrix[row * kSolverElements + row] = complex(matrix[row * kSolverElements + row].real(), 0.0);
  }
}

void solver_mvdr_double(const SolverEstimate &estimate, int loading, uint32_t lane_mask,
                        const std::vector<complex> &quiescent, std::vector<complex> &adapted) {
  const int size = kSolverElements;
  std::vector<complex> matrix;
  solver_matrix(estimate, matrix);
  for (auto &value : matrix) value = std::conj(value);

  // Zero the masked elements of w
  std::vector<complex> weights(quiescent);
  for (int element = 0; element < size; ++element) {
    if ((lane_mask >> element) & 1u) weights[element] = 0.0;
  }

  // Load the diagonal
  double trace = 0.0;
  for (int element = 0; element < size; ++element) trace += matrix[element * size + element].real();
  const double delta = trace / size * std::ldexp(1.0, -loading);
  for (int element = 0; element < size; ++element) matrix[element * size + element] += delta;

  // Fall back where the loaded matrix has no positive diagonal
  adapted = weights;
  if (!(delta > 0.0)) return;

  // Solve R_L u = w by elimination with partial pivoting
  std::vector<complex> solution(weights);
  for (int column = 0; column < size; ++column) {
    int pivot = column;
    for (int row = column + 1; row < size; ++row) {
      if (std::abs(matrix[row * size + column]) > std::abs(matrix[pivot * size + column])) pivot = row;
    }
    if (pivot != column) {
      for (int index = 0; index < size; ++index) std::swap(matrix[pivot * size + index], matrix[column * size + index]);
      std::swap(solution[pivot], solution[column]);
    }
    const complex diagonal = matrix[column * size + column];
    for (int row = column + 1; row < size; ++row) {
      const complex factor = matrix[row * size + column] / diagonal;
      if (factor == complex(0.0, 0.0)) continue;
      for (int index = column; index < size; ++index) matrix[row * size + index] -= factor * matrix[column * size + index];
      solution[row] -= factor * solution[column];
    }
  }
  for (int row = size - 1; row >= 0; --row) {
    complex sum = solution[row];
    for (int index = row + 1; index < size; ++index) sum -= matrix[row * size + index] * solution[index];
    solution[row] = sum / matrix[row * size + row];
  }

  // Scale to keep w'^H w = w^H w
  double power = 0.0;
  complex cross(0.0, 0.0);
  for (int element = 0; element < size; ++element) {
    power += std::norm(weights[element]);
    cross += std::conj(weights[element]) * solution[element];
  }
  if (power == 0.0 || !(cross.real() > 0.0)) return;
  for (int element = 0; element < size; ++element) adapted[element] = solution[element] * (power / cross);
}

// Fixed-point solver

namespace {

using wide = __int128;

// Round to nearest with halves up, or shift left for s <= 0
int64_t rnd(wide value, int shift) {
  if (shift <= 0) return int64_t(value << -shift);
  if (shift >= 126) return value < 0 && -value > (wide(1) << 125) ? -1 : 0;
  return int64_t((value + (wide(1) << (shift - 1))) >> shift);
}

int64_t sat(int64_t value, int bits, bool *clamped = nullptr) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  const int64_t low = -(int64_t(1) << (bits - 1));
  if (value > high || value < low) {
    if (clamped) *clamped = true;
    return value > high ? high : low;
  }
  return value;
}

int msb(wide value) {
  int position = -1;
  while (value > 0) {
    value >>= 1;
    ++position;
  }
  return position;
}

struct Pair {
  int64_t real = 0;
  int64_t imag = 0;
};

// Pivot reciprocal square root r_j with its exponent k_j
struct Pivot {
  int64_t root = 0;
  int shift = 0;
};

int64_t scale_part(wide sum, const Pivot &pivot, bool *clamped) {
  const int64_t narrow = sat(rnd(sum, 23 - pivot.shift), 24, clamped);
  return sat(rnd(wide(narrow) * pivot.root, 22), 24, clamped);
}

// SCALE of a complex sum, counting once where either part or step clamps
Pair scale(wide real, wide imag, const Pivot &pivot, int *clamps) {
  bool clamped = false;
  const Pair result{scale_part(real, pivot, &clamped), scale_part(imag, pivot, &clamped)};
  if (clamped && clamps) ++*clamps;
  return result;
}

constexpr int kGuardForward = 4;
constexpr int kGuardBackward = 1;

struct Factor {
  bool fallback = false;
  std::array<std::array<Pair, kSolverElements>, kSolverElements> lower{};
  std::array<Pivot, kSolverElements> pivots{};
  int exponent = 0;
  int normalize_clamps = 0;
  int factor_clamps = 0;
};

// Normalize, load and factor one subband
Factor factor_subband(const SolverEstimate &estimate, int loading, uint32_t excluded) {
  Factor factor;
  const int size = kSolverElements;

  // Trace and block exponent
  int64_t trace = 0;
  for (int j = 0; j < size; ++j) trace += estimate.real[solver_entry(j, j)];
  if (trace <= 0) {
    factor.fallback = true;
    return factor;
  }
  const int exponent = msb(trace) - 21;

  // Normalized lower triangle of conj(R), record entry (j, i) for i > j
  std::array<std::array<Pair, kSolverElements>, kSolverElements> a{};
  for (int j = 0; j < size; ++j) {
    for (int i = j + 1; i < size; ++i) {
      const int entry = solver_entry(j, i);
      bool clamped = false;
      a[i][j].real = sat(rnd(estimate.real[entry], exponent), 24, &clamped);
      a[i][j].imag = sat(rnd(estimate.imag[entry], exponent), 24, &clamped);
      factor.normalize_clamps += clamped;
    }
    bool clamped = false;
    a[j][j].real = sat(rnd(estimate.real[solver_entry(j, j)], exponent), 24, &clamped);
    factor.normalize_clamps += clamped;
  }

  // Diagonal loading
  int64_t trace_normalized = 0;
  for (int j = 0; j < size; ++j) trace_normalized += a[j][j].real;
  const int64_t delta = rnd(trace_normalized, 4 + loading);
  for (int j = 0; j < size; ++j) {
    bool clamped = false;
    a[j][j].real = sat(a[j][j].real + delta, 24, &clamped);
    factor.normalize_clamps += clamped;
  }

  // Columns of L
  auto &l = factor.lower;
  for (int j = 0; j < size; ++j) {
    wide pivot_sum = wide(a[j][j].real) << 23;
    for (int k = 0; k < j; ++k) pivot_sum -= wide(l[j][k].real) * l[j][k].real + wide(l[j][k].imag) * l[j][k].imag;
    if (pivot_sum <= 0) {
      factor.fallback = true;
      return factor;
    }
    int shift = 0;
    while ((pivot_sum << (2 * shift)) < (wide(1) << 44)) ++shift;
    const int64_t mantissa = std::min<int64_t>(rnd(pivot_sum << (2 * shift), 22), (int64_t(1) << 24) - 1);
    Pivot &pivot = factor.pivots[j];
    pivot.root = solver_rsqrt(mantissa);
    pivot.shift = shift;
    if (!((excluded >> j) & 1u)) factor.exponent = std::max(factor.exponent, shift);

    for (int i = j + 1; i < size; ++i) {
      wide real = wide(a[i][j].real) << 23;
      wide imag = wide(a[i][j].imag) << 23;
      for (int k = 0; k < j; ++k) {
        // l(i, k) * conj(l(j, k))
        real -= wide(l[i][k].real) * l[j][k].real + wide(l[i][k].imag) * l[j][k].imag;
        imag -= wide(l[i][k].imag) * l[j][k].real - wide(l[i][k].real) * l[j][k].imag;
      }
      l[i][j] = scale(real, imag, pivot, &factor.factor_clamps);
    }
  }
  return factor;
}

// Adapt one direction's weights, true where a weight saturates
void adapt_direction(const Factor &factor, const std::array<Pair, kSolverElements> &weights,
                     std::array<Pair, kSolverElements> &adapted, std::array<bool, kSolverElements> &clamped,
                     SolverSet &set, SolverTrace *trace) {
  const int size = kSolverElements;
  const auto &l = factor.lower;
  const int block = factor.exponent;
  adapted = weights;
  clamped.fill(false);

  // Forward substitution, L y = w
  std::array<Pair, kSolverElements> y{};
  for (int i = 0; i < size; ++i) {
    const int lift = 31 - block - kGuardForward;
    wide real = wide(weights[i].real) << lift;
    wide imag = wide(weights[i].imag) << lift;
    for (int k = 0; k < i; ++k) {
      real -= wide(l[i][k].real) * y[k].real - wide(l[i][k].imag) * y[k].imag;
      imag -= wide(l[i][k].real) * y[k].imag + wide(l[i][k].imag) * y[k].real;
    }
    y[i] = scale(real, imag, factor.pivots[i], &set.clamps[2]);
    if (trace && i == 0) {
      trace->forward_sum[0] = int64_t(real);
      trace->forward_sum[1] = int64_t(imag);
      trace->y0[0] = y[0].real;
      trace->y0[1] = y[0].imag;
    }
  }

  // Back substitution, L^H u = y
  std::array<Pair, kSolverElements> u{};
  for (int i = size - 1; i >= 0; --i) {
    wide real = rnd(y[i].real, block + kGuardBackward - 23);
    wide imag = rnd(y[i].imag, block + kGuardBackward - 23);
    for (int k = i + 1; k < size; ++k) {
      // conj(l(k, i)) * u_k
      real -= wide(l[k][i].real) * u[k].real + wide(l[k][i].imag) * u[k].imag;
      imag -= wide(l[k][i].real) * u[k].imag - wide(l[k][i].imag) * u[k].real;
    }
    u[i] = scale(real, imag, factor.pivots[i], &set.clamps[3]);
    if (trace && i == 0) {
      trace->backward_sum[0] = int64_t(real);
      trace->backward_sum[1] = int64_t(imag);
      trace->u0[0] = u[0].real;
      trace->u0[1] = u[0].imag;
    }
  }

  // Quadratic forms
  wide power = 0, cross = 0;
  for (int e = 0; e < size; ++e) {
    power += wide(weights[e].real) * weights[e].real + wide(weights[e].imag) * weights[e].imag;
    cross += wide(weights[e].real) * u[e].real + wide(weights[e].imag) * u[e].imag;
  }
  if (cross <= 0) {
    if (power > 0) ++set.nonpositive;
    return;
  }

  // Distortionless scale
  const int cross_msb = msb(cross);
  const int power_msb = msb(power);
  const int64_t cross_mantissa = std::min<int64_t>(rnd(cross, cross_msb - 23), (int64_t(1) << 24) - 1);
  const int64_t power_mantissa = std::min<int64_t>(rnd(power, power_msb - 23), (int64_t(1) << 24) - 1);
  const int64_t factor_c = rnd(wide(power_mantissa) * solver_recip(cross_mantissa), 24);
  const int shift = cross_msb - power_msb + 22;
  if (trace) {
    trace->power = int64_t(power);
    trace->cross = int64_t(cross);
    trace->cross_mantissa = cross_mantissa;
    trace->factor = factor_c;
    trace->shift = shift;
  }
  for (int e = 0; e < size; ++e) {
    bool clip = false;
    adapted[e].real = sat(rnd(wide(u[e].real) * factor_c, shift), 16, &clip);
    adapted[e].imag = sat(rnd(wide(u[e].imag) * factor_c, shift), 16, &clip);
    clamped[e] = clip;
  }
}

}  // namespace

int64_t solver_rsqrt_table(int index) {
  // Largest n with (2n - 1)^2 (2i + 1) <= 2^53
  const wide limit = wide(1) << 53;
  int64_t value = int64_t(std::sqrt(std::ldexp(1.0, 53) / (2 * index + 1)) / 2.0) + 1;
  while (wide(2 * value + 1) * (2 * value + 1) * (2 * index + 1) <= limit) ++value;
  while (wide(2 * value - 1) * (2 * value - 1) * (2 * index + 1) > limit) --value;
  return value;
}

int64_t solver_recip_table(int index) {
  return int64_t(((int64_t(1) << 31) + 129 + 2 * index) / (258 + 4 * index));
}

int64_t solver_rsqrt(int64_t mantissa) {
  int64_t root = solver_rsqrt_table(int(mantissa >> 18));
  for (int step = 0; step < 2; ++step) {
    const int64_t square = rnd(wide(root) * root, 22);
    const int64_t product = rnd(wide(mantissa) * square, 24);
    const int64_t correction = 3 * (int64_t(1) << 22) - product;
    root = rnd(wide(root) * correction, 23);
  }
  return root;
}

int64_t solver_recip(int64_t mantissa) {
  int64_t value = solver_recip_table(int((mantissa >> 17) & 63));
  for (int step = 0; step < 2; ++step) {
    const int64_t product = rnd(wide(mantissa) * value, 24);
    const int64_t correction = (int64_t(1) << 23) - product;
    value = rnd(wide(value) * correction, 22);
  }
  return value;
}

static uint32_t excluded_elements(uint32_t lane_mask, int elements_built) {
  uint32_t excluded = lane_mask;
  for (int e = elements_built; e < kSolverElements; ++e) excluded |= 1u << e;
  return excluded;
}

void solver_round(const SolverRound &round, SolverSet &set, int elements_built, const SolverTracePoint *point,
                  SolverTrace *trace) {
  set = SolverSet();
  const uint32_t excluded = excluded_elements(round.lane_mask, elements_built);
  for (int subband = 0; subband < kSolverSubbands; ++subband) {
    const Factor factor = factor_subband(round.estimates[subband], round.loading, excluded);
    if (trace && point && point->subband == subband) {
      trace->block_exponent = factor.exponent;
      trace->pivot_root = factor.pivots[0].root;
      trace->pivot_shift = factor.pivots[0].shift;
    }
    if (factor.fallback) {
      set.fallback[subband] = true;
      ++set.fallbacks;
    }
    const std::array<int, 4> before = set.clamps;
    const int nonpositive_before = set.nonpositive;
    set.clamps[0] += factor.normalize_clamps;
    set.clamps[1] += factor.factor_clamps;
    for (int direction = 0; direction < kSolverDirections; ++direction) {
      // Quiescent weights, masked and missing elements zero
      std::array<Pair, kSolverElements> weights{};
      for (int e = 0; e < kSolverElements; ++e) {
        if ((excluded >> e) & 1u) continue;
        const uint32_t word = round.weight(direction, e, subband);
        weights[e].real = int16_t(word & 0xffffu);
        weights[e].imag = int16_t(word >> 16);
      }

      std::array<Pair, kSolverElements> adapted = weights;
      std::array<bool, kSolverElements> clamped{};
      const bool traced = trace && point && point->subband == subband && point->direction == direction;
      if (!factor.fallback) adapt_direction(factor, weights, adapted, clamped, set, traced ? trace : nullptr);
      for (int e = 0; e < kSolverElements; ++e) {
        const int index = (direction * kSolverElements + e) * kSolverSubbands + subband;
        set.weights[index] = solver_pack(int(adapted[e].real), int(adapted[e].imag));
        set.limited[index] = clamped[e] ? 1 : 0;
        if (clamped[e]) ++set.saturated;
      }
    }
    int subband_clamps = 0;
    for (int step = 0; step < 4; ++step) {
      set.subband_clamps[subband][step] = set.clamps[step] - before[step];
      subband_clamps += set.subband_clamps[subband][step];
    }
    set.subband_nonpositive[subband] = set.nonpositive - nonpositive_before;
    if (!factor.fallback && subband_clamps > 0) ++set.clamped_subbands;
  }
}

}  // namespace bw
