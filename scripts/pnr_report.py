#!/usr/bin/env python3
"""Layout figures per run, from the flow's reports."""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
NICKNAME = "broadway"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SIGNOFF_WIRING = re.compile(r"^wiring faults (\d+)$")
SIGNOFF_SLACK = re.compile(
    r"^corner (\w+) (setup|hold) worst (-?\d+(?:\.\d+)?) tns (-?\d+(?:\.\d+)?) failing (\d+)$")
STATUS_LINE = re.compile(r"^(layout|equivalence) exit (\d+)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"no {key} in {path}")
        try:
            values[key] = float(metrics[key])
        except (TypeError, ValueError) as error:
            raise ReportError(f"cannot parse {key} = {metrics[key]!r} in {path}") from error
    return values


def read_signoff(path):
    wiring = None
    slacks = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        match = SIGNOFF_WIRING.match(line)
        if match:
            wiring = int(match.group(1))
            continue
        match = SIGNOFF_SLACK.match(line)
        if match:
            corner, check = match.group(1), match.group(2)
            slacks[(corner, check)] = (float(match.group(3)), float(match.group(4)),
                                       int(match.group(5)))
            continue
        raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    if wiring is None:
        raise ReportError(f"no wiring section in {path}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"no {check} slack for corner {corner} in {path}")
    return wiring, slacks


def read_status(path):
    exits = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        match = STATUS_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        exits[match.group(1)] = int(match.group(2))
    for step in ("layout", "equivalence"):
        if step not in exits:
            raise ReportError(f"no {step} exit in {path}")
    return exits


def read_seconds(path):
    text = read_text(path).strip()
    if not text.isdigit():
        raise ReportError(f"cannot parse '{text}' in {path}")
    return int(text)


def report_run(folder):
    name = folder.name
    logs = folder / "logs" / PLATFORM / NICKNAME / name
    reports = folder / "reports" / PLATFORM / NICKNAME / name
    print(f"pnr report: {name}, reading {folder}")

    exits = read_status(folder / "status.txt")
    wall = read_seconds(folder / "end.txt") - read_seconds(folder / "start.txt")
    finish = read_metrics(logs / "6_report.json", (
        "finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
        "finish__design__instance__count__macros", "finish__design__instance__area__macros",
        "finish__design__nets"))
    route = read_metrics(logs / "5_2_route.json", (
        "detailedroute__route__net", "detailedroute__route__net__special",
        "detailedroute__route__drc_errors"))
    read_text(reports / "5_route_drc.rpt")
    wiring, slacks = read_signoff(reports / "6_signoff.rpt")

    cells = finish["finish__design__instance__count__stdcell"]
    macros = finish["finish__design__instance__count__macros"]
    area = finish["finish__design__instance__area__stdcell"] + \
        finish["finish__design__instance__area__macros"]
    nets = finish["finish__design__nets"]
    routed = route["detailedroute__route__net"]
    special = route["detailedroute__route__net__special"]
    drc = route["detailedroute__route__drc_errors"]

    print(f"  cells {cells:.0f} standard and {macros:.0f} macros, area {area:.1f} um2")
    print(f"  nets {nets:.0f}, routed {routed:.0f} and {special:.0f} supply, wiring faults {wiring}, "
          f"router DRC {drc:.0f}")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total, failing = slacks[(corner, check)]
            print(f"  {corner} {check:5s} worst {worst:9.1f} ps, total negative {total:11.1f} ps, "
                  f"{failing} failing endpoints")
    print(f"  layout exit {exits['layout']}, equivalence exit {exits['equivalence']}, "
          f"wall time {wall // 60} min {wall % 60} s")

    misses = []
    if exits["layout"] != 0:
        misses.append("the flow failed")
    if routed + special != nets:
        misses.append(f"{nets - routed - special:.0f} nets not routed")
    if wiring != 0:
        misses.append(f"{wiring} wiring faults")
    if drc != 0:
        misses.append(f"{drc:.0f} router DRC violations")
    for (corner, check), (worst, _, _) in slacks.items():
        if worst < 0:
            misses.append(f"negative {check} slack at {corner}")
    if exits["equivalence"] != 0:
        misses.append(f"no equivalence proof (exit {exits['equivalence']})")
    if misses:
        print(f"pnr report: {name} FAILED: " + ", ".join(misses))
        return False
    print(f"pnr report: {name} passed")
    return True


def main(arguments):
    if not arguments:
        print("usage: pnr_report.py RUN_FOLDER...", file=sys.stderr)
        return 2
    passed = True
    for argument in arguments:
        try:
            passed = report_run(Path(argument)) and passed
        except ReportError as error:
            print(f"pnr report: {Path(argument).name} FAILED: {error}")
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
