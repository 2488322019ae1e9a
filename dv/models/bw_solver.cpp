// Nulling solver reference

#include "bw_solver.h"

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
  if (power == 0.0 || cross == complex(0.0, 0.0)) return;
  for (int element = 0; element < size; ++element) adapted[element] = solution[element] * (power / cross);
}

}  // namespace bw
