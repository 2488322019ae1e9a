// Nulling solver reference

#ifndef BW_SOLVER_H
#define BW_SOLVER_H

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

namespace bw {

constexpr int kSolverElements = 16;
constexpr int kSolverSubbands = 8;
constexpr int kSolverDirections = 64;
constexpr int kSolverEntries = kSolverElements * (kSolverElements + 1) / 2;

// One subband's estimate, upper triangle with i <= j
struct SolverEstimate {
  std::array<int32_t, kSolverEntries> real{};
  std::array<int32_t, kSolverEntries> imag{};
  int exponent = 0;
};

// Everything that one round of the solver reads
struct SolverRound {
  std::array<SolverEstimate, kSolverSubbands> estimates;
  int loading = 0;
  uint32_t lane_mask = 0;
  std::vector<uint32_t> quiescent;

  SolverRound() : quiescent(kSolverDirections * kSolverElements * kSolverSubbands, 0) {}

  uint32_t &weight(int direction, int element, int subband) {
    return quiescent[(direction * kSolverElements + element) * kSolverSubbands + subband];
  }
  uint32_t weight(int direction, int element, int subband) const {
    return quiescent[(direction * kSolverElements + element) * kSolverSubbands + subband];
  }
};

// What one round writes and counts
struct SolverSet {
  std::vector<uint32_t> weights;
  std::vector<uint8_t> limited;
  std::array<bool, kSolverSubbands> fallback{};
  int fallbacks = 0;
  int saturated = 0;

  // Clamps inside the arithmetic by step (normalization and loading, factor, forward, back), and
  // directions with nonzero weights whose w^H u is not positive. The counts of the set are the
  // subbands that clamp and the non-positive directions, both without the subbands that fall back.
  std::array<int, 4> clamps{};
  int nonpositive = 0;
  int clamped_subbands = 0;
  std::array<std::array<int, 4>, kSolverSubbands> subband_clamps{};
  std::array<int, kSolverSubbands> subband_nonpositive{};

  SolverSet()
      : weights(kSolverDirections * kSolverElements * kSolverSubbands, 0),
        limited(kSolverDirections * kSolverElements * kSolverSubbands, 0) {}

  uint32_t weight(int direction, int element, int subband) const {
    return weights[(direction * kSolverElements + element) * kSolverSubbands + subband];
  }
};

// Position of entry (row, column) of the stored upper triangle
int solver_entry(int row, int column);

// Weight packing {Q[15:0], I[15:0]}, Q1.15
uint32_t solver_pack(int real, int imag);
std::complex<double> solver_unpack(uint32_t word);

// Float64 MVDR of the specification on one subband, on conj(R) because the
// beam sum has no conjugate. Weights are Q1.15 fractions, and masked elements
// are zeroed in w before the solve.
void solver_mvdr_double(const SolverEstimate &estimate, int loading, uint32_t lane_mask,
                        const std::vector<std::complex<double>> &quiescent,
                        std::vector<std::complex<double>> &adapted);

// Full matrix of an estimate, scaled by 2^exponent
void solver_matrix(const SolverEstimate &estimate, std::vector<std::complex<double>> &matrix);

// Intermediate values of one direction and subband, for the worked example
struct SolverTracePoint {
  int subband = 0;
  int direction = 0;
};

struct SolverTrace {
  int block_exponent = 0;
  int64_t pivot_root = 0;
  int pivot_shift = 0;
  int64_t forward_sum[2] = {0, 0};
  int64_t y0[2] = {0, 0};
  int64_t backward_sum[2] = {0, 0};
  int64_t u0[2] = {0, 0};
  int64_t power = 0;
  int64_t cross = 0;
  int64_t cross_mantissa = 0;
  int64_t factor = 0;
  int shift = 0;
};

// Fixed-point solver of the specification, bit for bit. Elements at or above
// elements_built do not exist in the build and count as masked.
void solver_round(const SolverRound &round, SolverSet &set, int elements_built = kSolverElements,
                  const SolverTracePoint *point = nullptr, SolverTrace *trace = nullptr);

// Seed tables and Newton steps, exposed for their own checks
int64_t solver_rsqrt_table(int index);
int64_t solver_recip_table(int index);
int64_t solver_rsqrt(int64_t mantissa);
int64_t solver_recip(int64_t mantissa);

}  // namespace bw

#endif
