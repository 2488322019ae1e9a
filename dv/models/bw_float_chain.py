#!/usr/bin/env python3
"""Float64 receive chain on the samples of a top-level run, against the block's snapshots and path records."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

from bw_mvdr import covariance_matrix, mvdr


def zc_reference(zc, size):
    root, prime, first_bin, length, shift, amplitude = zc
    reference = np.zeros(size, dtype=complex)
    if prime == 0:
        return reference
    for k in range(size):
        offset = (k - first_bin) % size
        if offset >= length:
            continue
        m = (offset + shift) % prime
        phase = (root * ((m * (m + 1) // 2) % prime)) % prime
        reference[k] = amplitude / 65536.0 * np.exp(2j * math.pi * phase / prime)
    return reference


def unpack_weights(words):
    words = np.asarray(words, dtype=np.uint32)
    real = (words & 0xFFFF).astype(np.int16).astype(float)
    imag = (words >> 16).astype(np.int16).astype(float)
    return (real + 1j * imag) / 32768.0


def adapted_weights(weight_set, weights, lane_on):
    """Float64 MVDR weights of every slot from the covariance records of the period's set."""
    lanes = len(lane_on)
    adapted = np.zeros_like(weights)
    for subband, record in enumerate(weight_set["covariance"]):
        pairs = np.asarray(record, dtype=float).reshape(-1, 2)
        matrix = covariance_matrix(pairs[:, 0] + 1j * pairs[:, 1])[:lanes, :lanes] * np.outer(lane_on, lane_on)
        for slot in range(weights.shape[0]):
            adapted[slot, :, subband] = mvdr(matrix, weights[slot, :, subband] * lane_on, weight_set["loading"])
    return adapted


def run_chain(meta, samples, period, dc_state):
    """Window of every slot for one period, in the units of the block's window."""
    lanes = meta["lanes"]
    slots = meta["slots"]
    size = 1 << period["log2n"]
    start = period["sample_offset"]
    codes = samples[2 * start:2 * (start + size * lanes)].reshape(size, lanes, 2).astype(float)
    x = (codes[:, :, 0] + 1j * codes[:, :, 1]) * 16.0

    # Remove DC with the same leaky integrator in float
    shift = period["dc_shift"]
    y = np.empty_like(x)
    if shift == 0:
        y[:] = x
        dc_state[:] = 0
    else:
        saturated = (np.abs(codes[:, :, 0]) >= 2047) | (np.abs(codes[:, :, 1]) >= 2047)
        for n in range(size):
            y[n] = x[n] - dc_state
            clean = ~saturated[n]
            dc_state[clean] += (x[n, clean] - dc_state[clean]) / (1 << shift)

    halvings = bin(period["fft_scale"] & (size - 1)).count("1")
    bins = np.fft.fft(y, axis=0) / (1 << halvings)

    weights = unpack_weights(period["weights"]).reshape(slots, lanes, 8)
    mask = period["mask"]
    lane_on = np.array([0.0 if (mask >> lane) & 1 else 1.0 for lane in range(lanes)])
    if period.get("set", 0):
        weights = adapted_weights(meta["sets"][str(period["set"])], weights, lane_on)
    subband = np.arange(size) >> (period["log2n"] - 3)
    beams = np.zeros((slots, size), dtype=complex)
    for slot in range(slots):
        if not period["sweep"][slot] & 4:
            continue
        w = weights[slot][:, subband].T * lane_on
        beams[slot] = np.sum(w * bins, axis=1) / (1 << period["beam_shift"])

    reference = zc_reference(period["zc"], size)
    impulse = np.fft.ifft(beams * reference, axis=1)
    w0 = period["win_start"]
    return impulse[:, w0:w0 + 1024]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", help="output folder of the top-level run")
    parser.add_argument("--min-db", type=float, default=45.0, help="least CIR accuracy per beam")
    parser.add_argument("--floor", action="store_true",
                        help="also check that every bin but the path's stays at the quantization floor")
    parser.add_argument("--report", help="file that receives the measured figures")
    parser.add_argument("--require-set", action="store_true",
                        help="fail on a snapshot of a period that used its quiescent weights")
    args = parser.parse_args()

    run = Path(args.run)
    meta = json.loads((run / "chain.json").read_text())
    samples = np.fromfile(run / "chain_samples.bin", dtype=np.int16)
    snapshots = np.fromfile(run / "chain_snapshots.bin", dtype=np.uint32).reshape(-1, 1024)
    print(f"[chain] {len(meta['periods'])} periods, {snapshots.shape[0]} snapshots")

    dc_state = np.zeros(meta["lanes"], dtype=complex)
    worst_db = math.inf
    failures = 0
    compared = 0
    direction_checks = 0
    floor_worst = 0.0
    paths = {}
    for number, slot, direction, rank, delay_bin, power, _floor in meta["paths"]:
        if rank == 0:
            paths.setdefault(number, []).append((power, slot, direction, delay_bin))

    for period in meta["periods"]:
        window = run_chain(meta, samples, period, dc_state)
        if not period["valid"]:
            continue

        if args.require_set and period["snap_slots"] and not period.get("set", 0):
            print(f"[chain] FAIL period {period['number']} has snapshots but used no set")
            failures += 1
        weight_set = meta.get("sets", {}).get(str(period.get("set", 0)))
        if weight_set and not weight_set["from_ring"] and not meta.get("model_only", 0):
            print(f"[chain] FAIL period {period['number']}: set {period['set']} has covariance records that the "
                  f"block did not write, so its weights come from the model's records")
            failures += 1

        # CIR error energy of every snapshot against the float window
        for index, slot in enumerate(period["snap_slots"]):
            words = snapshots[period["snap_offset"] + index]
            block = (words & 0xFFFF).astype(np.int16) + 1j * (words >> 16).astype(np.int16)
            reference = window[slot]
            energy = float(np.sum(np.abs(reference) ** 2))
            error = float(np.sum(np.abs(block - reference) ** 2))
            if energy == 0.0:
                print(f"[chain] FAIL period {period['number']} slot {slot}: the float window is empty")
                failures += 1
                continue
            accuracy = 10 * math.log10(energy / max(error, 1e-30))
            worst_db = min(worst_db, accuracy)
            compared += 1
            strongest_float = int(np.argmax(np.abs(reference)))
            strongest_block = int(np.argmax(np.abs(block)))
            print(f"[chain] period {period['number']} slot {slot}: {accuracy:.1f} dB, "
                  f"strongest bin {strongest_block} (float {strongest_float})")
            if accuracy < args.min_db:
                print(f"[chain] FAIL period {period['number']} slot {slot}: {accuracy:.1f} dB < {args.min_db} dB")
                failures += 1
            if strongest_block != strongest_float:
                print(f"[chain] FAIL period {period['number']} slot {slot}: strongest bin differs")
                failures += 1

            # Every bin but the path's carries only quantization error
            if args.floor:
                power = (words & 0xFFFF).astype(np.int16).astype(np.int64) ** 2 + \
                    (words >> 16).astype(np.int16).astype(np.int64) ** 2
                others = np.delete(power, strongest_float)
                floor_worst = max(floor_worst, float(np.max(others)))

        # Strongest path over all beams, from the path records
        records = paths.get(period["number"], [])
        if records:
            power, slot, direction, delay_bin = max(records)
            powers = np.max(np.abs(window) ** 2, axis=1)
            best = int(np.argmax(powers))
            best_bin = int(np.argmax(np.abs(window[best])))
            best_direction = 16 * (period["sweep"][best] & 3) + best
            direction_checks += 1
            if (best_direction, best_bin) != (direction, delay_bin):
                print(f"[chain] FAIL period {period['number']}: strongest path at direction {direction} bin "
                      f"{delay_bin}, float chain has direction {best_direction} bin {best_bin}")
                failures += 1

    if compared == 0:
        print("[chain] FAIL no snapshot to compare")
        failures += 1
    print(f"[chain] worst CIR accuracy {worst_db:.1f} dB over {compared} snapshots, "
          f"{direction_checks} periods checked for the strongest path")
    if args.floor:
        limit = 2.0
        print(f"[chain] largest power outside the path bin: {floor_worst:.1f} (limit {limit})")
        if floor_worst > limit:
            print("[chain] FAIL bins outside the path are above the quantization floor")
            failures += 1
    if args.report:
        Path(args.report).write_text(f"accuracy_db {worst_db:.1f}\nfloor_power {floor_worst:.1f}\n")
    print("PASS: float chain" if failures == 0 else f"FAIL: float chain, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
