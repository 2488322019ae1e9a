#!/usr/bin/env python3
"""Coherent records of a top-level run against a float64 average, and the tracker's figures."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from bw_float_chain import run_chain  # noqa: E402

RECORD_BEATS = 129
TAIL_BINS = 256


def read_scenario(path):
    keys = {}
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0]
        if "=" not in line:
            continue
        key, value = line.split("=", 1)
        keys.setdefault(key.strip(), []).append(value.split())
    return keys


def scenario_real(keys, key, fallback):
    return float(keys[key][-1][0]) if key in keys else fallback


def decode_records(path):
    """Headers and bodies of the coherent records that the ring holds."""
    raw = np.fromfile(path, dtype=np.uint32) if path.exists() else np.zeros(0, dtype=np.uint32)
    beats = raw.reshape(-1, RECORD_BEATS, 8)
    records = []
    for beats_of_record in beats:
        head = [int(word) for word in beats_of_record[0]]
        body = beats_of_record[1:].reshape(1024)
        values = (body & 0xFFFF).astype(np.int16).astype(float) + 1j * (body >> 16).astype(np.int16).astype(float)
        records.append({
            "type": head[0] & 15,
            "slot": (head[0] >> 4) & 15,
            "direction": (head[0] >> 8) & 63,
            "mode": (head[0] >> 14) & 3,
            "k": (head[0] >> 16) & 15,
            "locked": (head[0] >> 20) & 1,
            "saturated": head[0] >> 21,
            "first": head[1],
            "last": head[2],
            "frequency": head[7] - (1 << 32) if head[7] >> 31 else head[7],
            "values": values,
        })
    return records


def observes(period, record):
    """A valid period whose sweep entry runs the record's direction in its slot."""
    entry = period["sweep"][record["slot"]]
    return bool(period["valid"]) and bool(entry & 4) and 16 * (entry & 3) + record["slot"] == record["direction"]


def peak_to_tail(window, path_bin=None):
    """Power of the strongest bin, or of the path's bin where it is known, and the mean power of the tail."""
    power = np.abs(window) ** 2
    peak = np.max(power) if path_bin is None else power[path_bin]
    return float(peak), float(np.mean(power[-TAIL_BINS:]))


def windows_of_run(run, meta):
    """Float window of every period, in the order that the run's periods came."""
    samples = np.fromfile(run / "chain_samples.bin", dtype=np.int16)
    dc_state = np.zeros(meta["lanes"], dtype=complex)
    windows = []
    for period in meta["periods"]:
        windows.append(run_chain(meta, samples, period, dc_state))
    return windows


def check_accuracy(run, meta, records, cfo, min_db):
    """Every record against the float average of its observations, each de-rotated by the exact phase of the
    channel's offset at its window start. The i-th window start since reset is at i periods of the offset."""
    windows = windows_of_run(run, meta)
    index_of = {period["number"]: i for i, period in enumerate(meta["periods"])}
    worst = math.inf
    failures = 0
    compared = 0
    for record in records:
        slot, direction = record["slot"], record["direction"]
        if record["type"] != 4:
            print(f"[coh-chain] FAIL record of type {record['type']} in the coherent ring")
            failures += 1
            continue
        total = np.zeros(1024, dtype=complex)
        count = 0
        for number in range(record["first"], record["last"] + 1):
            if number not in index_of:
                continue
            i = index_of[number]
            if not observes(meta["periods"][i], record):
                continue
            total += windows[i][slot] * np.exp(-2j * math.pi * cfo * (i + 1))
            count += 1
        if count != 1 << record["k"]:
            print(f"[coh-chain] FAIL direction {direction}, periods {record['first']} to {record['last']}: "
                  f"{count} observations, the header gives k = {record['k']}")
            failures += 1
            continue
        reference = total / count
        energy = float(np.sum(np.abs(reference) ** 2))
        error = float(np.sum(np.abs(record["values"] - reference) ** 2))
        common = math.degrees(np.angle(np.sum(record["values"] * np.conj(reference))))
        accuracy = 10 * math.log10(energy / max(error, 1e-30))
        worst = min(worst, accuracy)
        compared += 1
        print(f"[coh-chain] direction {direction}, periods {record['first']} to {record['last']}: "
              f"{accuracy:.1f} dB, common phase {common:+.3f} deg")
        if accuracy < min_db:
            print(f"[coh-chain] FAIL direction {direction}: {accuracy:.1f} dB < {min_db} dB")
            failures += 1
    if compared == 0:
        print("[coh-chain] FAIL no coherent record to compare")
        failures += 1
    print(f"[coh-chain] coherent record accuracy: worst {worst:.1f} dB over {compared} records (target {min_db} dB)")
    return failures, {"coh_accuracy_db": worst, "coh_records": compared}


def snapshot_windows(run, meta, first_period):
    """Single-period snapshots of the valid periods from a period on, by direction."""
    snapshots = np.fromfile(run / "chain_snapshots.bin", dtype=np.uint32).reshape(-1, 1024)
    windows = {}
    for period in meta["periods"]:
        if not period["valid"] or period["number"] < first_period:
            continue
        for index, slot in enumerate(period["snap_slots"]):
            words = snapshots[period["snap_offset"] + index]
            window = (words & 0xFFFF).astype(np.int16) + 1j * (words >> 16).astype(np.int16)
            direction = 16 * (period["sweep"][slot] & 3) + slot
            windows.setdefault(direction, []).append(window)
    return windows


def snapshot_ratios(run, meta, first_period, path_bins=None):
    """Peak power and tail power of each single-period snapshot, by direction, with the peak taken at the path's
    bin for the directions that path_bins gives."""
    bins = path_bins or {}
    return {direction: [peak_to_tail(window, bins.get(direction)) for window in windows]
            for direction, windows in snapshot_windows(run, meta, first_period).items()}


def check_window_snr(run, meta, target_db, tolerance_db):
    """Path power over the mean noise of one period's window, in the direction with the strongest path. The
    path's bin is the strongest of the snapshots' mean power, its power is that bin's mean power less the mean
    noise, and the mean noise is the mean power of the tail bins."""
    windows = snapshot_windows(run, meta, 0)
    if not windows:
        print("[coh-chain] FAIL no single-period snapshot to measure the window SNR")
        return 1, {}
    profiles = {direction: np.mean(np.abs(np.array(found)) ** 2, axis=0) for direction, found in windows.items()}
    direction = max(profiles, key=lambda d: float(np.max(profiles[d])))
    profile = profiles[direction]
    path_bin = int(np.argmax(profile))
    noise = float(np.mean(profile[-TAIL_BINS:]))
    path = float(profile[path_bin]) - noise
    snr = 10 * math.log10(max(path, 1e-30) / noise)
    print(f"[coh-chain] window SNR {snr:.2f} dB in direction {direction}, path in bin {path_bin}, "
          f"{len(windows[direction])} snapshots (scenario states {target_db} +/- {tolerance_db} dB)")
    if abs(snr - target_db) > tolerance_db:
        print(f"[coh-chain] FAIL window SNR {snr:.2f} dB is not within {tolerance_db} dB of {target_db} dB")
        return 1, {"window_snr_db": snr}
    return 0, {"window_snr_db": snr}


def ratio_db(pairs):
    return 10 * math.log10(np.mean([peak for peak, _tail in pairs]) / np.mean([tail for _peak, tail in pairs]))


def check_gain(run, meta, records, min_gain_db, cfo=None):
    """Strongest path over the tail noise in the locked records of the strongest direction, against the same
    ratio in that direction's single-period snapshots. Peaks and tails are each averaged before the ratio."""
    locked = [r for r in records if r["locked"] and r["type"] == 4]

    # With the tracker read every period, keep the blocks that start after the first locked read
    watch = read_watch(run)
    if watch:
        lock = next((row[0] for row in watch if row[2]), None)
        locked = [r for r in locked if lock is not None and r["first"] > lock]
        print(f"[coh-chain] tracker locked in period {lock}, {len(locked)} locked records start after it")
    if not locked:
        print("[coh-chain] FAIL no record of a locked tracker")
        return 1, {}
    first = min(r["first"] for r in locked)

    # Take the path's bin from the summed records of each direction, where the path stands clear of the noise
    path_bins = {}
    for record in locked:
        path_bins[record["direction"]] = path_bins.get(record["direction"], 0) + np.abs(record["values"]) ** 2
    path_bins = {direction: int(np.argmax(power)) for direction, power in path_bins.items()}
    snapshots = snapshot_ratios(run, meta, first, path_bins)
    by_direction = {}
    for record in locked:
        by_direction.setdefault(record["direction"], []).append(
            peak_to_tail(record["values"], path_bins[record["direction"]]))
    common = [d for d in by_direction if d in snapshots]
    if not common:
        print("[coh-chain] FAIL no single-period snapshot of a direction with locked records")
        return 1, {}
    for direction in sorted(common):
        print(f"[coh-chain] direction {direction}: single period {ratio_db(snapshots[direction]):.2f} dB "
              f"({len(snapshots[direction])} snapshots), records {ratio_db(by_direction[direction]):.2f} dB "
              f"({len(by_direction[direction])} records)")
    strongest = max(common, key=lambda d: np.mean([peak for peak, _tail in by_direction[d]]))
    single = ratio_db(snapshots[strongest])
    averaged = ratio_db(by_direction[strongest])
    gain = averaged - single
    k = max(r["k"] for r in locked)
    print(f"[coh-chain] coherent gain {gain:.2f} dB in direction {strongest} (target {min_gain_db} dB, ideal "
          f"{10 * math.log10(1 << k):.2f} dB), strongest path in bin {path_bins[strongest]} {single:.2f} dB over "
          f"the tail noise in one period and {averaged:.2f} dB in the records")

    # The float64 average of the same observations shows what the channel itself allows
    if cfo is not None:
        windows = windows_of_run(run, meta)
        index_of = {period["number"]: i for i, period in enumerate(meta["periods"])}
        pairs = []
        for record in (r for r in locked if r["direction"] == strongest):
            chosen = [index_of[n] for n in range(record["first"], record["last"] + 1)
                      if n in index_of and observes(meta["periods"][index_of[n]], record)]
            total = sum(windows[i][record["slot"]] * np.exp(-2j * math.pi * cfo * (i + 1)) for i in chosen)
            pairs.append(peak_to_tail(total / max(len(chosen), 1), path_bins[strongest]))
        print(f"[coh-chain] float64 average of the same observations: {ratio_db(pairs) - single:.2f} dB over the "
              f"block's single periods")
    if gain < min_gain_db:
        print(f"[coh-chain] FAIL coherent gain {gain:.2f} dB < {min_gain_db} dB")
        return 1, {"coh_gain_db": gain}
    return 0, {"coh_gain_db": gain, "single_snr_db": single, "record_snr_db": averaged}


def read_watch(run):
    """Reads of the tracker once a period: period, error, lock bit, frequency, phase and the clocks around the
    reads. An empty list without the file."""
    path = run / "coh_watch.txt"
    if not path.exists():
        return []
    return [[int(word) for word in line.split()] for line in path.read_text().splitlines() if line.strip()]


def tracker_phase_errors(watch, meta, cfo):
    """Phase of the tracker against the channel's carrier phase at each read, in turns. A read follows the
    latest window start before it, and the i-th window start since reset carries i + 1 periods of the offset.
    None when a read lies too close to a window start to tell which one it follows."""
    starts = [period["window_start"] for period in meta["periods"]]
    errors = {}
    for row in watch:
        period, phase, first_clock, last_clock = row[0], row[4], row[5], row[6]
        index = sum(1 for start in starts if start + 8 < first_clock) - 1
        if index < 0:
            continue
        if index + 1 < len(starts) and starts[index + 1] <= last_clock:
            print(f"[coh-chain] FAIL the read of period {period} meets the window start in clock {starts[index + 1]}")
            return None
        offset = phase / 2.0 ** 32 - cfo * (index + 1)
        errors[period] = offset - math.floor(offset + 0.5)
    return errors


def check_lock(run, meta, lock_limit, residual_limit, cfo, measure):
    """Period of lock from the per-period reads of COH_STATUS, then the residual phase error after it. The
    residual is the rms of COH_ERROR, or with measure 'phase' the rms of the tracker phase against the
    channel's carrier phase, less its mean."""
    rows = read_watch(run)
    failures = 0
    lock = next((row[0] for row in rows if row[2]), None)
    if lock is None:
        print(f"[coh-chain] FAIL the tracker never locked in {len(rows)} periods")
        return 1, {}
    after = [row[1] for row in rows if row[0] > lock]
    detector = math.sqrt(np.mean(np.square(np.array(after, dtype=float) * 360.0 / 65536.0))) if after else math.inf
    lost = [row[0] for row in rows if row[0] > lock and not row[2]]
    frequency = rows[-1][3] / 2.0 ** 32
    print(f"[coh-chain] tracker locked in period {lock} (target {lock_limit}), final frequency {frequency:.6f} turns "
          f"per window (channel {cfo:.6f})")
    print(f"[coh-chain] COH_ERROR {detector:.2f} deg rms over {len(after)} periods after lock")

    # Remove the constant phase, which the path and the seed set, by the circular mean
    tracker = math.inf
    errors = tracker_phase_errors(rows, meta, cfo) if len(rows[0]) >= 7 else {}
    if errors is None:
        failures += 1
        errors = {}
    settled = np.array([error for period, error in errors.items() if period > lock])
    if len(settled):
        mean = math.atan2(np.mean(np.sin(2 * math.pi * settled)), np.mean(np.cos(2 * math.pi * settled)))
        centred = settled - mean / (2 * math.pi)
        centred -= np.floor(centred + 0.5)
        tracker = math.sqrt(np.mean(np.square(centred * 360.0)))
        print(f"[coh-chain] tracker phase against the carrier {tracker:.2f} deg rms over {len(settled)} periods "
              f"after lock, about a mean of {math.degrees(mean):+.1f} deg")
    residual = tracker if measure == "phase" else detector
    print(f"[coh-chain] residual phase error {residual:.2f} deg rms ({'tracker phase' if measure == 'phase' else 'COH_ERROR'}, "
          f"target {residual_limit} deg)")
    for direction, pairs in sorted(snapshot_ratios(run, meta, 0).items()):
        print(f"[coh-chain] direction {direction}: strongest path {ratio_db(pairs):.1f} dB over the tail noise "
              f"in one period ({len(pairs)} snapshots)")
    if lock > lock_limit:
        print(f"[coh-chain] FAIL lock in period {lock}, later than {lock_limit}")
        failures += 1
    count = len(settled) if measure == "phase" else len(after)
    if count < 8 or residual >= residual_limit:
        print(f"[coh-chain] FAIL residual {residual:.2f} deg rms over {count} periods")
        failures += 1
    if lost:
        print(f"[coh-chain] FAIL the tracker lost lock in periods {lost[:8]}")
        failures += 1
    figures = {"lock_period": lock, "residual_deg": residual, "coh_error_deg": detector}
    if math.isfinite(tracker):
        figures["tracker_phase_deg"] = tracker
    return failures, figures


def check_latency(run, meta, limit):
    """Clock of each coherent record's OKAY response after its last observation's last sample."""
    opens = {period["number"]: (period["open"], 1 << period["log2n"]) for period in meta["periods"]}
    lines = (run / "coh_arrivals.txt").read_text().split("\n")
    if "error" in lines:
        print("[coh-chain] FAIL channel 3 saw an error response, latency not measured")
        return 1, {}
    worst, size, measured = -1, 0, 0
    for line in lines:
        if not line:
            continue
        cycle, _direction, last = (int(word) for word in line.split())
        if last not in opens:
            continue
        open_clock, size = opens[last]
        worst = max(worst, cycle - (open_clock + size - 1))
        measured += 1
    if measured == 0:
        print("[coh-chain] FAIL no coherent record reached memory")
        return 1, {}
    periods = worst / size
    shown = f"limit {limit}" if limit > 0 else "no limit"
    print(f"[coh-chain] coherent record latency to the OKAY response: worst {worst} clocks after the last "
          f"observation's last sample ({periods:.2f} periods, {measured} records, {shown})")
    if limit > 0 and periods > limit:
        print(f"[coh-chain] FAIL coherent records later than {limit} periods")
        return 1, {"coh_latency_periods": periods}
    return 0, {"coh_latency_periods": periods}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", help="output folder of the top-level run")
    parser.add_argument("--scenario", required=True, help="scenario file of the run, for the channel's offset")
    parser.add_argument("--accuracy", type=float, help="least record accuracy in dB")
    parser.add_argument("--gain", type=float, help="least coherent gain in dB")
    parser.add_argument("--lock", nargs=2, type=float, metavar=("PERIODS", "DEGREES"),
                        help="latest lock period and largest residual phase error in degrees rms")
    parser.add_argument("--residual", choices=("error", "phase"), default="error",
                        help="residual phase error from COH_ERROR or from the tracker phase against the carrier")
    parser.add_argument("--window-snr", nargs=2, type=float, metavar=("DB", "TOLERANCE"),
                        help="path power over the mean noise of one period's window that the scenario sets")
    parser.add_argument("--latency", type=float, help="largest record latency in periods, 0 to report it only")
    parser.add_argument("--report", help="file that receives the measured figures")
    args = parser.parse_args()

    run = Path(args.run)
    keys = read_scenario(args.scenario)
    meta = json.loads((run / "chain.json").read_text())
    records = decode_records(run / "coh_records.bin")
    print(f"[coh-chain] {len(meta['periods'])} periods, {len(records)} coherent records")
    failures = 0
    figures = {}
    if args.accuracy is not None:
        count, found = check_accuracy(run, meta, records, scenario_real(keys, "cfo", 0.0), args.accuracy)
        failures += count
        figures.update(found)
    if args.gain is not None:
        count, found = check_gain(run, meta, records, args.gain, scenario_real(keys, "cfo", 0.0))
        failures += count
        figures.update(found)
    if args.window_snr is not None:
        count, found = check_window_snr(run, meta, args.window_snr[0], args.window_snr[1])
        failures += count
        figures.update(found)
    if args.lock is not None:
        count, found = check_lock(run, meta, args.lock[0], args.lock[1], scenario_real(keys, "cfo", 0.0),
                                  args.residual)
        failures += count
        figures.update(found)
    if args.latency is not None:
        count, found = check_latency(run, meta, args.latency)
        failures += count
        figures.update(found)
    if args.report:
        Path(args.report).write_text("".join(f"{key} {value:.2f}\n" for key, value in figures.items()))
    print("PASS: coherent chain" if failures == 0 else f"FAIL: coherent chain, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
