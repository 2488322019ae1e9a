#!/usr/bin/env python3
"""Floor rise per beam and strongest-path change of a run with interferers against the run without them."""

import argparse
import json
import math
import sys
from pathlib import Path


def scenario_words(path, key):
    lines = []
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if "=" not in line:
            continue
        name, value = line.split("=", 1)
        if name.strip() == key:
            lines.append(value.split())
    return lines


def main_lobe_directions(angles_deg, lanes):
    """Directions whose main lobe, out to the first nulls, holds one of the angles."""
    directions = set()
    for angle in angles_deg:
        sine = math.sin(math.radians(angle))
        for direction in range(64):
            beam = ((direction + 32) % 64 - 32) / 32
            offset = min(abs(sine - beam), abs(sine - beam + 2), abs(sine - beam - 2))
            if offset < 2.0 / lanes:
                directions.add(direction)
    return directions


def figures(run, numbers=None):
    """Mean floor per direction and mean strongest path over the chosen periods."""
    meta = json.loads((Path(run) / "chain.json").read_text())
    floors = {}
    strongest = {}
    for number, _slot, direction, rank, _delay_bin, power, floor in meta["paths"]:
        if numbers is not None and number not in numbers:
            continue
        if rank == 0:
            floors.setdefault(direction, []).append(floor)
            strongest[number] = max(strongest.get(number, 0), power)
    sets = {period["number"]: period.get("set", 0) for period in meta["periods"] if period["valid"]}
    mean_floor = {d: sum(values) / len(values) for d, values in floors.items()}
    mean_path = sum(strongest.values()) / len(strongest) if strongest else 0.0
    return mean_floor, mean_path, sorted(strongest), sets, meta["lanes"]


def decibels(ratio):
    return 10 * math.log10(max(ratio, 1e-12))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reference", help="run without the interferers")
    parser.add_argument("nulled", help="run with the interferers, held to the limits")
    parser.add_argument("--measured", action="append", default=[],
                        help="run with the interferers whose figures are reported only, as NAME=FOLDER")
    parser.add_argument("--scenario", required=True, help="scenario of the nulled run, for the interferer angles")
    parser.add_argument("--adapted-only", action="store_true",
                        help="take only the periods that used adapted weights in the nulled run")
    parser.add_argument("--settle", type=int, default=0, help="periods left out at the start")
    parser.add_argument("--floor-rise-db", type=float, default=3.0)
    parser.add_argument("--path-change-db", type=float, default=0.5)
    parser.add_argument("--report", help="file that receives the measured figures")
    args = parser.parse_args()

    angles = [float(words[1]) for words in scenario_words(args.scenario, "interferer")]
    _floor, _path, numbers, sets, lanes = figures(args.nulled)
    numbers = numbers[args.settle:]
    if args.adapted_only:
        numbers = [n for n in numbers if sets.get(n, 0) != 0]
    chosen = set(numbers)
    failures = 0
    if not chosen:
        print("[null] FAIL no period of the nulled run is left to compare")
        return 1
    excluded = main_lobe_directions(angles, lanes)
    print(f"[null] interferers at {angles} deg, {lanes} lanes: directions {sorted(excluded)} hold one in their "
          f"main lobe and are reported only")
    print(f"[null] {len(chosen)} periods compared, {min(chosen)} to {max(chosen)}")

    reference_floor, reference_path, reference_numbers, _sets, _lanes = figures(args.reference, chosen)
    if set(reference_numbers) != chosen:
        print(f"[null] FAIL the reference run has path records for {len(reference_numbers)} of the periods")
        failures += 1
    report = []
    runs = [("nulled", args.nulled, True)] + [tuple(item.split("=", 1)) + (False,) for item in args.measured]
    for name, folder, held in runs:
        floor, path, run_numbers, _sets, _lanes = figures(folder, chosen)
        worst = -math.inf
        worst_outside = -math.inf
        for direction in sorted(reference_floor):
            if direction not in floor:
                print(f"[null] FAIL {name}: direction {direction} has no path record")
                failures += held
                continue
            rise = decibels(floor[direction] / max(reference_floor[direction], 1e-9))
            inside = direction in excluded
            print(f"[null] {name}: direction {direction:2d} floor {reference_floor[direction]:.1f} -> "
                  f"{floor[direction]:.1f}, rise {rise:+.2f} dB{' (main lobe holds an interferer)' if inside else ''}")
            worst = max(worst, rise)
            if not inside:
                worst_outside = max(worst_outside, rise)
        change = decibels(path / max(reference_path, 1e-9))
        print(f"[null] {name}: worst floor rise {worst_outside:+.2f} dB outside the interferers' main lobes, "
              f"{worst:+.2f} dB over every beam, strongest path {change:+.2f} dB ({len(run_numbers)} periods)")
        report += [f"{name}_floor_rise_db {worst_outside:.2f}", f"{name}_floor_rise_all_db {worst:.2f}",
                   f"{name}_path_change_db {change:.2f}"]
        if not held:
            continue
        if worst_outside > args.floor_rise_db:
            print(f"[null] FAIL the floor rose {worst_outside:.2f} dB, the limit is {args.floor_rise_db} dB")
            failures += 1
        if abs(change) > args.path_change_db:
            print(f"[null] FAIL the strongest path moved {change:.2f} dB, the limit is {args.path_change_db} dB")
            failures += 1
    if args.report:
        Path(args.report).write_text("\n".join(report) + "\n")
    print("PASS: nulling comparison" if failures == 0 else f"FAIL: nulling comparison, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
