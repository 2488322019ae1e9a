#!/usr/bin/env python3
"""Compare the noise floor and the strongest path of a run with a tone against the same run without it."""

import argparse
import json
import math
import sys
from pathlib import Path


def figures(run, settle):
    """Mean floor and mean strongest-path power over the periods after the settling ones."""
    meta = json.loads((Path(run) / "chain.json").read_text())
    periods = {}
    for number, slot, _direction, rank, _delay_bin, power, floor in meta["paths"]:
        if rank == 0:
            periods.setdefault(number, []).append((power, floor, slot))
    numbers = sorted(periods)[settle:]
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
    parser.add_argument("--floor-rise-db", type=float, default=3.0)
    parser.add_argument("--path-change-db", type=float, default=0.5)
    args = parser.parse_args()

    reference = figures(args.without_tone, args.settle)
    toned = figures(args.with_tone, args.settle)
    if reference is None or toned is None:
        print("FAIL: tone comparison, a run has no path records after the settling periods")
        return 1
    rise = 10 * math.log10(max(toned[0], 1e-9) / max(reference[0], 1e-9))
    change = 10 * math.log10(max(toned[1], 1e-9) / max(reference[1], 1e-9))
    print(f"[tone] floor {reference[0]:.1f} without the tone, {toned[0]:.1f} with it: rise {rise:.2f} dB")
    print(f"[tone] strongest path {reference[1]:.0f} without, {toned[1]:.0f} with: change {change:.2f} dB "
          f"({toned[2]} periods)")
    Path(args.with_tone, "figures.txt").write_text(f"floor_rise_db {rise:.2f}\npath_change_db {change:.2f}\n")
    failures = 0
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
