#!/usr/bin/env python3
"""Float64 MVDR weights from covariance records, for the float chain."""

import argparse
import math
import sys

import numpy as np

ELEMENTS = 16
SUBBANDS = 8
DIRECTIONS = 64


def upper_pairs(elements=ELEMENTS):
    """Element pairs (i, j), i <= j, in record order."""
    return [(i, j) for i in range(elements) for j in range(i, elements)]


def covariance_matrix(entries, exponent=0, elements=ELEMENTS):
    """Hermitian matrix from the 136 upper-triangle entries x_i conj(x_j) of a record."""
    matrix = np.zeros((elements, elements), dtype=complex)
    for value, (i, j) in zip(entries, upper_pairs(elements)):
        matrix[j, i] = np.conj(value)
        matrix[i, j] = value if i != j else value.real
    return matrix * math.ldexp(1.0, exponent)


def mvdr(covariance, quiescent, loading_log2):
    """Adapted weights of one direction and subband.

    The beam sum is y = sum_e w_e x_e with no conjugate, so the output power is
    w^T R conj(w) = w^H conj(R) w, and the solve uses conj(R).
    """
    w = np.asarray(quiescent, dtype=complex)
    if not np.any(w):
        return w.copy()
    r = np.conj(np.asarray(covariance, dtype=complex))
    delta = np.trace(r).real / ELEMENTS * math.ldexp(1.0, -loading_log2)
    loaded = r + delta * np.eye(len(w))
    if delta <= 0.0:
        return w.copy()
    u = np.linalg.solve(loaded, w)
    return u * (np.vdot(w, w) / np.vdot(w, u))


def unpack_weights(words):
    words = np.asarray(words, dtype=np.uint32)
    real = (words & 0xFFFF).astype(np.int16).astype(float)
    imag = (words >> 16).astype(np.int16).astype(float)
    return (real + 1j * imag) / 32768.0


def adapted_codebook(covariances, loading_log2, lane_mask, codebook, lanes=ELEMENTS):
    """Float64 set of every direction, element and subband.

    covariances: one matrix per subband, as covariance_matrix gives it.
    codebook: the bank's 64 x 16 x 8 words, in the order of the codebook window.
    Masked lanes are zero in the quiescent weights and in the result.
    """
    quiescent = unpack_weights(codebook).reshape(DIRECTIONS, ELEMENTS, SUBBANDS)[:, :lanes, :]
    lane_on = np.array([0.0 if (lane_mask >> lane) & 1 else 1.0 for lane in range(lanes)])
    adapted = np.zeros_like(quiescent)
    for subband in range(SUBBANDS):
        r = np.asarray(covariances[subband])[:lanes, :lanes] * np.outer(lane_on, lane_on)
        for direction in range(DIRECTIONS):
            adapted[direction, :, subband] = mvdr(r, quiescent[direction, :, subband] * lane_on, loading_log2)
    return adapted


def steering(elements, sine):
    return np.exp(-1j * math.pi * np.arange(elements) * sine)


def codebook_column(elements, sine):
    return np.exp(1j * math.pi * np.arange(elements) * sine)


def selftest():
    """Properties of the float MVDR step on synthetic covariances."""
    failures = 0

    def check(condition, what):
        nonlocal failures
        if not condition:
            failures += 1
            print(f"[mvdr] FAIL {what}")

    rng = np.random.default_rng(3)
    noise = 1.0

    # Noise alone leaves the quiescent weights in place
    w = codebook_column(ELEMENTS, 10 / 32)
    adapted = mvdr(noise * np.eye(ELEMENTS), w, 4)
    print(f"[mvdr] white noise: largest change {np.max(np.abs(adapted - w)):.2e}")
    check(np.allclose(adapted, w, atol=1e-12), "white noise keeps the quiescent weights")

    # The response to the quiescent beam is kept
    interferer = steering(ELEMENTS, -0.41)
    r = noise * np.eye(ELEMENTS) + 1000.0 * np.outer(interferer, np.conj(interferer))
    adapted = mvdr(r, w, 4)
    gain = np.vdot(adapted, w) / np.vdot(w, w)
    print(f"[mvdr] distortionless: w'^H w / w^H w = {gain.real:.12f} {gain.imag:+.1e}j")
    check(abs(gain - 1.0) < 1e-9, "w'^H w equals w^H w")

    # A null toward the interferer with the beam sum y = w^T x
    before = abs(np.sum(w * interferer)) ** 2
    after = abs(np.sum(adapted * interferer)) ** 2
    depth = 10 * math.log10(after / before)
    print(f"[mvdr] interferer 30 dB over the noise: response {depth:.1f} dB against the quiescent beam")
    check(depth < -25.0, "null toward the interferer")

    # The mirror direction keeps its response, so the conjugation is the right one
    mirror = np.conj(interferer)
    change = 10 * math.log10(abs(np.sum(adapted * mirror)) ** 2 / abs(np.sum(w * mirror)) ** 2)
    print(f"[mvdr] mirror direction: response changes by {change:+.1f} dB")
    check(abs(change) < 3.0, "mirror direction is not nulled")

    # Deeper loading gives a shallower null
    shallow = abs(np.sum(mvdr(r, w, 0) * interferer)) ** 2
    check(shallow > after, "more loading gives a shallower null")

    # Scaling the covariance leaves the weights unchanged, so the exponent does not matter
    scaled = mvdr(r * 2.0 ** 17, w, 4)
    check(np.allclose(scaled, adapted, rtol=1e-10, atol=1e-12), "weights do not depend on the covariance scale")

    # Record packing round trip
    entries = [complex(rng.normal(), rng.normal() if i != j else 0.0) for i, j in upper_pairs()]
    matrix = covariance_matrix(entries, 3)
    check(np.allclose(matrix, np.conj(matrix.T)), "unpacked covariance is Hermitian")
    check(abs(matrix[0, 1] - 8 * entries[1]) < 1e-12 and abs(matrix[1, 1] - 8 * entries[16]) < 1e-12,
          "record order is row by row over the upper triangle")

    # Masked lanes stay zero and an all-zero estimate keeps the quiescent weights
    words = []
    for direction in range(DIRECTIONS):
        sine = ((direction + 32) % 64 - 32) / 32
        for element in range(ELEMENTS):
            for subband in range(SUBBANDS):
                value = 32767 * np.exp(1j * math.pi * element * sine)
                words.append((int(round(value.imag)) & 0xFFFF) << 16 | (int(round(value.real)) & 0xFFFF))
    covariances = [r] * 4 + [np.zeros((ELEMENTS, ELEMENTS))] * 4
    adapted_set = adapted_codebook(covariances, 4, 0x0003, words)
    quiescent = unpack_weights(words).reshape(DIRECTIONS, ELEMENTS, SUBBANDS)
    check(not np.any(adapted_set[:, :2, :]), "masked lanes are zero")
    check(np.allclose(adapted_set[:, 2:, 4:], quiescent[:, 2:, 4:]), "all-zero estimate keeps the quiescent weights")
    print(f"[mvdr] set of {DIRECTIONS} directions x {SUBBANDS} subbands formed")

    print("PASS: mvdr self-test" if failures == 0 else f"FAIL: mvdr self-test, {failures} failures")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--selftest", action="store_true", help="check the MVDR step on synthetic covariances")
    args = parser.parse_args()
    if args.selftest:
        return selftest()
    parser.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
