#!/usr/bin/env python3
# Coverage report

import argparse
import fnmatch
import glob
import os
import re
import sys


def read_list(path, files):
    """Expand a file list into its sources."""
    words = re.sub(r"//.*", "", open(path).read()).split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            index += 1
            read_list(words[index], files)
        elif word.startswith("+incdir+"):
            pass
        elif word.startswith(("-", "+")):
            raise SystemExit(f"coverage: {path}: unknown option {word}")
        elif word not in files:
            files.append(word)
        index += 1


def read_info(path):
    """Lines and branches of every source in an lcov file."""
    lines = {}
    branches = {}
    source = None
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        key, _, value = text.partition(":")
        if key == "SF":
            source = os.path.normpath(value)
            lines.setdefault(source, {})
            branches.setdefault(source, {})
        elif key == "DA":
            line, count = value.split(",")[:2]
            points = lines[source]
            points[int(line)] = points.get(int(line), 0) + int(count)
        elif key == "BRDA":
            line, block, branch, count = value.split(",")
            points = branches[source]
            point = (int(line), block, branch)
            hits = 0 if count == "-" else int(count)
            points[point] = points.get(point, 0) + hits
        elif key in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH") or text in ("", "end_of_record"):
            pass
        else:
            raise SystemExit(f"coverage: {path}:{number}: line not understood: {text}")
    return lines, branches


def read_user_points(path):
    """Cover properties and covergroup bins of a coverage data file."""
    points = {}
    for number, text in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        if not text.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
        if not match:
            raise SystemExit(f"coverage: {path}:{number}: line not understood")
        fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if "\x02" in field)
        if fields.get("t") not in ("user", "covergroup"):
            continue
        source = os.path.normpath(fields.get("f", ""))
        if not source.startswith(("rtl/", "dv/")):
            continue
        name = fields.get("h", "?")
        if fields.get("t") == "covergroup" and "bin" in fields:
            name = f"{name} ({fields['bin']})"
        key = (name, source, int(fields.get("l", 0)))
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def read_cover_labels(paths):
    """Labels of the cover properties that the checkers declare."""
    labels = []
    for path in paths:
        text = re.sub(r"//.*", "", open(path).read())
        for match in re.finditer(r"(\w+)\s*:\s*cover\s+property", text):
            labels.append((match.group(1), path))
        unlabeled = len(re.findall(r"cover\s+property", text)) - sum(1 for _, source in labels if source == path)
        if unlabeled:
            raise SystemExit(f"coverage: {path}: {unlabeled} cover properties without a label")
    return labels


def read_exclusions(path):
    """Exclusions as (pattern, first, last, reason, uses, function), and cover point names."""
    entries = []
    covers = []
    if not os.path.exists(path):
        raise SystemExit(f"coverage: no exclusion file {path}")
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2 or len(parts[1].split()) < 3:
            raise SystemExit(f"coverage: {path}:{number}: an exclusion needs a reason of a few words")
        target, reason = parts
        if target.startswith("cover:"):
            covers.append([target[6:], reason, 0])
            continue
        match = re.fullmatch(r"([^:]+)(?::(?:(\d+)(?:-(\d+))?|([A-Za-z_]\w*)))?", target)
        if not match:
            raise SystemExit(f"coverage: {path}:{number}: not understood: {target}")
        first = int(match.group(2)) if match.group(2) else None
        last = int(match.group(3)) if match.group(3) else first
        entries.append([match.group(1), first, last, reason, 0, match.group(4)])
    return entries, covers


def function_lines(source, name):
    """First and last line of a function in a source, or None."""
    if not os.path.exists(source):
        return None
    first = None
    for number, text in enumerate(open(source), 1):
        code = re.sub(r"//.*", "", text)
        if first is None:
            if re.search(rf"\bfunction\b.*\b{name}\s*[;(]", code):
                first = number
        elif re.search(r"\bendfunction\b", code):
            return first, number
    return None


def resolve_functions(entries, sources, failures):
    """Give each function exclusion the line range of its function in every matching source."""
    resolved = []
    for entry in entries:
        pattern, function = entry[0], entry[5]
        if function is None:
            resolved.append(entry)
            continue
        matches = [source for source in sources if fnmatch.fnmatch(source, pattern)]
        if not matches:
            failures.append(f"exclusion {pattern}:{function} matches no measured file")
        for source in matches:
            lines = function_lines(source, function)
            if lines is None:
                failures.append(f"exclusion {pattern}:{function} finds no function {function} in {source}")
                continue
            resolved.append([source, lines[0], lines[1], entry[3], 0, function])
    return resolved


def excluded(entries, source, line=None, hits=0, failures=None):
    for entry in entries:
        pattern, first, last = entry[:3]
        if not fnmatch.fnmatch(source, pattern):
            continue
        if first is None or (line is not None and first <= line <= last):
            entry[4] += 1
            # Fail an excluded function that a run reached
            if entry[5] is not None and hits and failures is not None:
                failures.append(f"exclusion {source}:{entry[5]} covers line {line}, which a run reached")
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--tests", required=True, help="every test that must have a result")
    parser.add_argument("--checkers", required=True, help="checker files whose cover points must be built")
    parser.add_argument("--known", help="known failures, where a run is named coverage_<name>")
    options = parser.parse_args()

    failures = []
    report = []

    def say(text):
        print(text)
        report.append(text)

    # Check that every run passed
    results = sorted(glob.glob(os.path.join(options.dir, "*.result")))
    if not results:
        failures.append("no coverage run recorded a result")
    for name in options.tests.split():
        if not os.path.exists(os.path.join(options.dir, f"{name}.result")):
            failures.append(f"test {name} recorded no result")
    known = {}
    if options.known and os.path.exists(options.known):
        for text in open(options.known):
            name, _, reason = text.strip().partition(" ")
            if name.startswith("coverage_") and reason:
                known[name[len("coverage_"):]] = reason
    for result in results:
        name = os.path.basename(result)[: -len(".result")]
        verdict = open(result).read().strip()
        if verdict == "pass":
            if name in known:
                say(f"coverage: {name} passes but is listed as a known failure")
        elif name in known:
            say(f"coverage: {name} known failure ({known[name]}), its data is merged if it wrote any")
        else:
            failures.append(f"test {name} {verdict}")

    info = os.path.join(options.dir, "merged.info")
    data = os.path.join(options.dir, "merged.dat")
    missing = [path for path in (info, data) if not os.path.exists(path)]
    if missing:
        for failure in failures + [f"no merged coverage in {path}" for path in missing]:
            say(f"coverage: FAILED, {failure}")
        return 1

    entries, covers = read_exclusions(options.exclusions)
    lines, branches = read_info(info)
    design = []
    read_list(options.design, design)
    design = [os.path.normpath(source) for source in design]

    # Measure the RTL's own files
    sources = sorted(set(design) | {source for source in lines if source.startswith("rtl/")})
    entries = resolve_functions(entries, sources, failures)
    say(f"{'file':48} {'lines':>16} {'branches':>16}")
    line_hit = line_total = branch_hit = branch_total = 0
    for source in sources:
        if excluded(entries, source):
            say(f"{source:48} {'excluded':>16} {'excluded':>16}")
            continue
        if source not in lines:
            failures.append(f"no test reaches {source}")
            say(f"{source:48} {'not reached':>16} {'not reached':>16}")
            continue
        file_lines = {
            line: hits for line, hits in lines[source].items() if not excluded(entries, source, line, hits, failures)
        }
        file_branches = {
            point: hits
            for point, hits in branches[source].items()
            if not excluded(entries, source, point[0], hits, failures)
        }
        hit = sum(1 for hits in file_lines.values() if hits)
        taken = sum(1 for hits in file_branches.values() if hits)
        line_hit += hit
        line_total += len(file_lines)
        branch_hit += taken
        branch_total += len(file_branches)
        line_text = f"{hit}/{len(file_lines)} {percent(hit, len(file_lines)):5.1f}%" if file_lines else "none left"
        branch_text = (
            f"{taken}/{len(file_branches)} {percent(taken, len(file_branches)):5.1f}%" if file_branches else "none left"
        )
        say(f"{source:48} {line_text:>16} {branch_text:>16}")

    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    say(f"{'total':48} {line_hit}/{line_total} {line_percent:5.1f}% {branch_hit}/{branch_total} {branch_percent:5.1f}%")
    if line_total == 0:
        failures.append("no RTL line was measured")
    if line_percent < options.goal:
        failures.append(f"line coverage {line_percent:.1f}% is under the goal of {options.goal:g}%")
    if branch_percent < options.goal:
        failures.append(f"branch coverage {branch_percent:.1f}% is under the goal of {options.goal:g}%")

    # Check the cover points
    points = read_user_points(data)
    missed = []
    for (name, source, line), hits in sorted(points.items()):
        if hits:
            continue
        waived = False
        for cover in covers:
            if fnmatch.fnmatch(name, cover[0]):
                cover[2] += 1
                waived = True
        if not waived:
            missed.append(f"{name} ({source}:{line})")
    built = {name.rsplit(".", 1)[-1].split(" ")[0] for name, _, _ in points}
    for label, source in read_cover_labels(options.checkers.split()):
        if label not in built:
            failures.append(f"cover point {label} of {source} is in no coverage build")
    hit_points = sum(1 for hits in points.values() if hits)
    say(f"cover points: {hit_points} of {len(points)} hit")
    for name in missed:
        say(f"cover point never hit: {name}")
        failures.append(f"cover point never hit: {name}")

    # Refuse exclusions that match nothing
    present = set()
    for root in ("rtl", "dv"):
        for folder, _, names in os.walk(root):
            present.update(os.path.normpath(os.path.join(folder, name)) for name in names)
    for pattern, first, last, reason, uses, function in entries:
        if first is None:
            uses = any(fnmatch.fnmatch(source, pattern) for source in present)
        if not uses:
            where = pattern if first is None else f"{pattern}:{function or f'{first}-{last}'}"
            failures.append(f"exclusion {where} matches nothing")
    for name, reason, uses in covers:
        if not uses:
            failures.append(f"exclusion cover:{name} matches no missed cover point")

    for failure in dict.fromkeys(failures):
        say(f"coverage: FAILED, {failure}")
    if not failures:
        say(f"coverage: passed, lines {line_percent:.1f}%, branches {branch_percent:.1f}%, goal {options.goal:g}%")
    with open(os.path.join(options.dir, "report.txt"), "w") as output:
        output.write("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
