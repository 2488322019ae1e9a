#!/usr/bin/env python3
"""Compare the noise floor and the strongest path of a run with a tone against the same run without it."""

import argparse
import json
import math
import sys
from pathlib import Path


def strongest_paths(run):
    """Rank-0 path records of every period that wrote any, by period number."""
    meta = json.loads((Path(run) / "chain.json").read_text())
    periods = {}
    for number, slot, _direction, rank, _delay_bin, power, floor in meta["paths"]:
        if rank == 0:
            periods.setdefault(number, []).append((power, floor, slot))
    return periods


def figures(periods, numbers):
    """Mean floor and mean strongest-path power over the given periods."""
    if not numbers:
        return None
    floor = sum(sum(f for _p, f, _s in periods[n]) / len(periods[n]) for n in numbers) / len(numbers)
    strongest = sum(max(p for p, _f, _s in periods[n]) for n in numbers) / len(numbers)
    return floor, strongest, len(numbers)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("without_tone")
    parser.add_argument("with_tone")
    parser.add_argument("--settle", type=int, default=8, help="periods left out while the canceller locks")
    parser.add_argument("--first-period", type=int,
                        help="measure the periods from this period number on, in place of --settle")
    parser.add_argument("--all-valid", action="store_true",
                        help="fail unless every measured period of the run without the tone has records in the "
                        "run with it")
    parser.add_argument("--floor-rise-db", type=float, default=3.0)
    parser.add_argument("--path-change-db", type=float, default=0.5)
    args = parser.parse_args()

    reference_paths = strongest_paths(args.without_tone)
    toned_paths = strongest_paths(args.with_tone)
    if args.first_period is None:
        reference_numbers = sorted(reference_paths)[args.settle:]
        toned_numbers = sorted(toned_paths)[args.settle:]
    else:
        reference_numbers = [n for n in sorted(reference_paths) if n >= args.first_period]
        toned_numbers = [n for n in sorted(toned_paths) if n >= args.first_period]
        print(f"[tone] periods from {args.first_period} on with path records: {len(reference_numbers)} without "
              f"the tone, {len(toned_numbers)} with it")
        print(f"[tone] with the tone, periods with records: {sorted(toned_paths)}")

    # Count the settled periods that stayed invalid under the tone
    missing = [n for n in reference_numbers if n not in toned_paths]
    if args.all_valid and missing:
        print(f"[tone] FAIL {len(missing)} settled periods have no path records with the tone: {missing}")

    reference = figures(reference_paths, reference_numbers)
    toned = figures(toned_paths, toned_numbers)
    if reference is None or toned is None:
        print("FAIL: tone comparison, a run has no path records after the settling periods")
        return 1
    rise = 10 * math.log10(max(toned[0], 1e-9) / max(reference[0], 1e-9))
    change = 10 * math.log10(max(toned[1], 1e-9) / max(reference[1], 1e-9))
    print(f"[tone] floor {reference[0]:.1f} without the tone, {toned[0]:.1f} with it: rise {rise:.2f} dB")
    print(f"[tone] strongest path {reference[1]:.0f} without, {toned[1]:.0f} with: change {change:.2f} dB "
          f"({toned[2]} periods)")
    text = f"floor_rise_db {rise:.2f}\npath_change_db {change:.2f}\n"
    if args.first_period is not None:
        text += f"valid_periods {len(toned_numbers)}\nsettled_periods {len(reference_numbers)}\n"
    Path(args.with_tone, "figures.txt").write_text(text)
    failures = 1 if args.all_valid and missing else 0
    if rise > args.floor_rise_db:
        print(f"[tone] FAIL the floor rose {rise:.2f} dB, the limit is {args.floor_rise_db} dB")
        failures += 1
    if abs(change) > args.path_change_db:
        print(f"[tone] FAIL the strongest path moved {change:.2f} dB, the limit is {args.path_change_db} dB")
        failures += 1
    print("PASS: tone comparison" if failures == 0 else f"FAIL: tone comparison, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
