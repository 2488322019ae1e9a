// Solver reference self-test

#include <cmath>
#include <complex>
#include <cstdio>
#include <vector>

#include "bw_common.h"
#include "bw_solver.h"

namespace {

int failures = 0;

void expect(long long seen, long long expected, const char *what) {
  if (seen != expected) {
    std::printf("FAIL %s: %lld, expected %lld\n", what, seen, expected);
    ++failures;
  } else {
    std::printf("ok   %s: %lld\n", what, seen);
  }
}

bw::SolverRound identity_round(int32_t level, int loading) {
  bw::SolverRound round;
  round.loading = loading;
  for (auto &estimate : round.estimates) {
    for (int e = 0; e < bw::kSolverElements; ++e) estimate.real[bw::solver_entry(e, e)] = level;
  }
  return round;
}

// Hermitian positive definite estimate from random snapshots
void random_estimate(bw::Rng &rng, bw::SolverEstimate &estimate, int snapshots, int shift) {
  std::vector<int64_t> real(bw::kSolverEntries, 0), imag(bw::kSolverEntries, 0);
  for (int snapshot = 0; snapshot < snapshots; ++snapshot) {
    int x_real[bw::kSolverElements], x_imag[bw::kSolverElements];
    for (int e = 0; e < bw::kSolverElements; ++e) {
      x_real[e] = int(std::lround(3000.0 * rng.gauss()));
      x_imag[e] = int(std::lround(3000.0 * rng.gauss()));
    }
    for (int i = 0; i < bw::kSolverElements; ++i) {
      for (int j = i; j < bw::kSolverElements; ++j) {
        const int entry = bw::solver_entry(i, j);
        real[entry] += int64_t(x_real[i]) * x_real[j] + int64_t(x_imag[i]) * x_imag[j];
        imag[entry] += int64_t(x_imag[i]) * x_real[j] - int64_t(x_real[i]) * x_imag[j];
      }
    }
  }
  for (int entry = 0; entry < bw::kSolverEntries; ++entry) {
    estimate.real[entry] = int32_t(real[entry] >> shift);
    estimate.imag[entry] = int32_t(imag[entry] >> shift);
  }
}

}  // namespace

int main() {
  std::printf("bw_solver_selftest: seed tables\n");
  expect(bw::solver_rsqrt_table(16), 8260530, "rsqrt table entry 16");
  expect(bw::solver_rsqrt_table(17), 8021043, "rsqrt table entry 17");
  expect(bw::solver_rsqrt_table(32), 5885837, "rsqrt table entry 32");
  expect(bw::solver_rsqrt_table(63), 4210785, "rsqrt table entry 63");
  expect(bw::solver_recip_table(0), 8323580, "recip table entry 0");
  expect(bw::solver_recip_table(1), 8196502, "recip table entry 1");
  expect(bw::solver_recip_table(32), 5563429, "recip table entry 32");
  expect(bw::solver_recip_table(63), 4210752, "recip table entry 63");

  // Every table entry against the float value it rounds
  int table_errors = 0;
  for (int index = 16; index < 64; ++index) {
    const double exact = std::ldexp(1.0, 22) / std::sqrt((2.0 * index + 1.0) / 128.0);
    if (std::fabs(double(bw::solver_rsqrt_table(index)) - exact) > 0.5) ++table_errors;
  }
  for (int index = 0; index < 64; ++index) {
    const double exact = std::ldexp(1.0, 30) / (129.0 + 2.0 * index);
    if (std::fabs(double(bw::solver_recip_table(index)) - exact) > 0.5) ++table_errors;
  }
  expect(table_errors, 0, "table entries more than half an LSB from their values");

  // Worked example of the specification
  std::printf("bw_solver_selftest: worked example, R = 1000 I, L = 4\n");
  expect(bw::solver_rsqrt_table(8704000 >> 18), 5797323, "table entry of M_j = 8,704,000");
  expect(bw::solver_rsqrt(8704000), 5823182, "r_j");
  expect(bw::solver_recip(10105824), 6963188, "RECIP(M_p)");
  bw::SolverRound example = identity_round(1000, 4);
  example.weight(5, 0, 3) = bw::solver_pack(16384, -8192);
  bw::SolverSet set;
  const bw::SolverTracePoint point{3, 5};
  bw::SolverTrace trace;
  bw::solver_round(example, set, bw::kSolverElements, &point, &trace);
  expect(trace.pivot_shift, 2, "k_0");
  expect(trace.pivot_root, 5823182, "r_0");
  expect(trace.block_exponent, 2, "K");
  expect(trace.forward_sum[0], 549755813888LL, "forward X_0 real");
  expect(trace.forward_sum[1], -274877906944LL, "forward X_0 imag");
  expect(trace.y0[0], 363949, "y_0 real");
  expect(trace.y0[1], -181974, "y_0 imag");
  expect(trace.backward_sum[0], 381628186624LL, "backward X_0 real");
  expect(trace.backward_sum[1], -190813569024LL, "backward X_0 imag");
  expect(trace.u0[0], 252646, "u_0 real");
  expect(trace.u0[1], -126322, "u_0 imag");
  expect(trace.power, 335544320, "q");
  expect(trace.cross, 5174181888LL, "p");
  expect(trace.cross_mantissa, 10105824, "M_p");
  expect(trace.factor, 4351993, "c");
  expect(trace.shift, 26, "s");
  const uint32_t word = set.weight(5, 0, 3);
  expect(int16_t(word & 0xffff), 16384, "w'_0 real");
  expect(int16_t(word >> 16), -8192, "w'_0 imag");
  int others = 0;
  for (int e = 1; e < bw::kSolverElements; ++e) others += set.weight(5, e, 3) != 0;
  expect(others, 0, "other elements nonzero");
  expect(set.fallbacks, 0, "fallbacks");

  // Reciprocal square root and reciprocal over their whole ranges
  std::printf("bw_solver_selftest: Newton steps over their ranges\n");
  double rsqrt_worst = 0.0, recip_worst = 0.0;
  for (int64_t mantissa = int64_t(1) << 22; mantissa < (int64_t(1) << 24); mantissa += 997) {
    const double exact = std::ldexp(1.0, 22) / std::sqrt(std::ldexp(double(mantissa), -24));
    rsqrt_worst = std::max(rsqrt_worst, std::fabs(double(bw::solver_rsqrt(mantissa)) - exact));
    if (mantissa >= (int64_t(1) << 23)) {
      const double inverse = std::ldexp(1.0, 22) / std::ldexp(double(mantissa), -24);
      recip_worst = std::max(recip_worst, std::fabs(double(bw::solver_recip(mantissa)) - inverse));
    }
  }
  std::printf("     worst rsqrt error %.2f LSB, worst recip error %.2f LSB\n", rsqrt_worst, recip_worst);
  expect(rsqrt_worst <= 3.0, 1, "rsqrt within 3 LSB");
  expect(recip_worst <= 3.0, 1, "recip within 3 LSB");

  // Scale invariance: the same estimate times 2^k gives the same set
  std::printf("bw_solver_selftest: scale invariance and float64 agreement\n");
  bw::Rng rng(17);
  bw::SolverRound round;
  round.loading = 8;
  for (auto &word_value : round.quiescent) {
    word_value = bw::solver_pack(int(rng.below(65536)) - 32768, int(rng.below(65536)) - 32768);
  }
  for (auto &estimate : round.estimates) random_estimate(rng, estimate, 64, 12);
  bw::SolverRound shifted = round;
  for (auto &estimate : shifted.estimates) {
    for (int entry = 0; entry < bw::kSolverEntries; ++entry) {
      estimate.real[entry] >>= 4;
      estimate.imag[entry] >>= 4;
    }
  }
  bw::SolverSet first, second;
  for (auto &estimate : round.estimates) {
    for (int entry = 0; entry < bw::kSolverEntries; ++entry) {
      estimate.real[entry] = int32_t(estimate.real[entry] & ~15);
      estimate.imag[entry] = int32_t(estimate.imag[entry] & ~15);
    }
  }
  bw::solver_round(round, first);
  bw::solver_round(shifted, second);
  int differ = 0;
  for (size_t index = 0; index < first.weights.size(); ++index) differ += first.weights[index] != second.weights[index];
  expect(differ, 0, "weights that change when the estimate is divided by 16");

  // Float64 agreement of the random round
  double worst = -400.0;
  for (int subband = 0; subband < bw::kSolverSubbands; ++subband) {
    for (int direction = 0; direction < bw::kSolverDirections; ++direction) {
      std::vector<std::complex<double>> quiescent(bw::kSolverElements), adapted;
      for (int e = 0; e < bw::kSolverElements; ++e) quiescent[e] = bw::solver_unpack(round.weight(direction, e, subband));
      bw::solver_mvdr_double(round.estimates[subband], round.loading, 0, quiescent, adapted);
      double error = 0.0, energy = 0.0;
      bool clipped = false;
      for (int e = 0; e < bw::kSolverElements; ++e) {
        const auto value = adapted[e] * 32768.0;
        if (std::fabs(value.real()) > 32767.0 || std::fabs(value.imag()) > 32767.0) clipped = true;
        error += std::norm(bw::solver_unpack(first.weight(direction, e, subband)) - adapted[e]);
        energy += std::norm(adapted[e]);
      }
      if (!clipped && energy > 0.0) worst = std::max(worst, 10.0 * std::log10(std::max(error, 1e-30) / energy));
    }
  }
  std::printf("     worst vector error against float64 %.1f dB, %d saturated\n", worst, first.saturated);
  expect(worst < -60.0, 1, "float64 agreement below -60 dB");

  if (failures) {
    std::printf("bw_solver_selftest: FAIL, %d checks\n", failures);
    return 1;
  }
  std::printf("bw_solver_selftest: PASS\n");
  return 0;
}
