#!/usr/bin/env python3
# Mutant draw

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
RANDOM_SOURCE = os.path.join(HERE, "random_source")
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]
HEADER = [
    "# Mutants: deliberate test bugs, one-line RTL faults drawn by scripts/mutants/draw.py or chosen by hand.",
    "# They are applied to copies of the tree by scripts/mutants/run.sh, never to the design.",
]

UNITS = ["ingress", "framer", "fft", "excise", "beam", "zc", "ifft", "detect", "pdap", "dma", "csr", "coherent", "cov", "null"]

# Shared folders and the tests that exercise them
SHARED = {"xform": "test-fft test-ifft"}

OPERATORS = [
    "invert-condition",
    "swap-equality",
    "constant-step",
    "swap-and-or",
    "reset-value",
    "drop-term",
    "swap-relational",
    "swap-add-sub",
]

CONTROL_WORDS = {
    "state", "fsm", "count", "counter", "cnt", "valid", "ready", "busy", "done", "start",
    "last", "first", "enable", "en", "req", "request", "ack", "grant", "pending", "full",
    "empty", "ptr", "pointer", "addr", "address", "index", "idx", "phase", "stall", "flush",
    "drain", "clear", "mask", "slip", "lock", "locked", "open", "close", "period", "epoch",
    "irq", "err", "error", "stop", "active", "sop", "eop", "sel", "select", "mode", "step",
    "tag", "release", "wrap", "trig", "trigger", "timeout", "hit", "free", "swap", "bank",
    "commit", "apply", "pause", "paused", "event", "flag", "drop", "cancel", "we", "wr", "rd",
    "write", "read", "burst", "beat", "len", "credit", "slot", "run", "idle", "go", "shadow",
    "pop", "push", "head", "tail", "wait", "await", "fresh", "latch", "resp", "bvalid",
    "rvalid", "wvalid", "awvalid", "arvalid", "wlast", "strobe", "sync", "cycle", "timer",
}

DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter|module|endmodule|"
    r"function|endfunction|task|endtask|generate|endgenerate|`|case|casez|endcase|default\s*:|"
    r"for\s*\(|always|initial|begin|end\b|else\s*$|else\s+begin|\)|\.)"
)
NET_ASSIGN = re.compile(r"^\s*(wire|reg|logic)\s*(signed\s*)?(\[[^\]]*\]\s*)?\w+\s*=")
CASE_LABEL = re.compile(r"^\s*[\w'`]+(\s*,\s*[\w'`]+)*\s*:(?!:)")
RESET_BRANCH = re.compile(r"^\s*if\s*\(\s*(rst|reset)\w*\s*\)")
LITERAL = re.compile(r"(?<![\w'$`])(\d+)?'([sS]?)([bBdDhH])([0-9a-fA-F_]+)\b|(?<![\w'$`.])(\d+)\b(?!')")


def run_shuf(items, count):
    """Draw count items with shuf from the committed random source."""
    if not items or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True,
    )
    return result.stdout.splitlines()


def strip_comments(lines):
    """Source lines with comments blanked, keeping the line count."""
    text = "\n".join(lines)
    text = re.sub(r"/\*.*?\*/", lambda match: re.sub(r"[^\n]", " ", match.group(0)), text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    return text.split("\n")


def masked(code):
    """Positions that are inside brackets or replication counts."""
    hidden = [False] * len(code)
    depth = 0
    for position, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth > 0:
            hidden[position] = True
        if char == "]":
            depth = max(depth - 1, 0)
    for match in re.finditer(r"\{\s*(\([^{}]*\)|[\w`]+)\s*\{", code):
        for position in range(match.start(1), match.end(1)):
            hidden[position] = True
    return hidden


def expression_region(code):
    """Start and end of the part of a line that holds an expression."""
    match = re.match(r"^(\s*)(else\s+)?if\s*\(", code)
    if match:
        depth = 0
        for position in range(match.end() - 1, len(code)):
            if code[position] == "(":
                depth += 1
            elif code[position] == ")":
                depth -= 1
                if depth == 0:
                    return match.end(), position, "if"
        return None
    match = re.match(r"^\s*(assign\s+)?([\w]+(\s*\[[^\]]*\])*|\{[^}]*\})\s*(<=|=)(?!=)\s*", code)
    if match:
        return match.end(), len(code), "assign"
    match = NET_ASSIGN.match(code)
    if match:
        return match.end(), len(code), "assign"
    return 0, len(code), "continued"


def operand_end(code, position):
    return position > 0 and re.match(r"[\w)\]}']", code[position - 1]) is not None


def previous_char(code, position):
    position -= 1
    while position >= 0 and code[position] == " ":
        position -= 1
    return code[position] if position >= 0 else ""


def candidates_of(code, start, end, hidden, pattern):
    return [match for match in re.finditer(pattern, code) if start <= match.start() < end and not hidden[match.start()]]


def mutate(operator, code, file_lines, index):
    """New text of a code line under one operator, or None."""
    region = expression_region(code)
    if region is None:
        return None
    start, end, kind = region
    hidden = masked(code)

    if operator == "invert-condition":
        if kind == "if":
            return code[:start] + "!(" + code[start:end] + ")" + code[end:]
        for match in candidates_of(code, start, end, hidden, r"\?"):
            position = match.start() - 1
            while position >= start and code[position] == " ":
                position -= 1
            if position < start:
                continue
            if code[position] == ")":
                depth = 0
                for opening in range(position, start - 1, -1):
                    depth += {")": 1, "(": -1}.get(code[opening], 0)
                    if depth == 0:
                        return code[:opening] + "!" + code[opening:]
                return None
            word = re.search(r"[\w.]+$", code[start:position + 1])
            if word:
                begin = start + word.start()
                return code[:begin] + "!" + code[begin:]
        return None

    if operator == "swap-equality":
        for match in candidates_of(code, start, end, hidden, r"(?<![=!<>])(==|!=)(?!=)"):
            new = "!=" if match.group(1) == "==" else "=="
            return code[:match.start()] + new + code[match.end():]
        return None

    if operator == "swap-relational":
        pattern = r"(?<![<>=!])(<=|>=|<|>)(?![<>=])"
        for match in candidates_of(code, start, end, hidden, pattern):
            new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
            return code[:match.start()] + new + code[match.end():]
        return None

    if operator == "swap-and-or":
        for match in candidates_of(code, start, end, hidden, r"(&&|\|\||(?<![&|~^])[&|](?![&|]))"):
            if len(match.group(1)) == 1 and not operand_end(code.rstrip(), len(code[:match.start()].rstrip())):
                continue
            new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(1)]
            return code[:match.start()] + new + code[match.end():]
        return None

    if operator == "swap-add-sub":
        for match in candidates_of(code, start, end, hidden, r"(?<![+\-])([+\-])(?![+\-:=])"):
            if previous_char(code, match.start()) == "" or not re.match(r"[\w)\]}']", previous_char(code, match.start())):
                continue
            new = "-" if match.group(1) == "+" else "+"
            return code[:match.start()] + new + code[match.end():]
        return None

    if operator == "constant-step":
        for match in LITERAL.finditer(code):
            if not (start <= match.start() < end) or hidden[match.start()]:
                continue
            if match.group(5) is not None:
                value = int(match.group(5))
                return code[:match.start()] + str(value + 1 if value == 0 else value - 1) + code[match.end():]
            width = int(match.group(1)) if match.group(1) else 32
            base = {"b": 2, "d": 10, "h": 16}[match.group(3).lower()]
            digits = match.group(4).replace("_", "")
            if re.search(r"[xXzZ?]", digits):
                continue
            value = int(digits, base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[base]
            sized = match.group(1) or ""
            return code[:match.start()] + f"{sized}'{match.group(2)}{match.group(3)}{text}" + code[match.end():]
        return None

    if operator == "reset-value":
        match = re.match(r"^(\s*)(\w+)\s*<=\s*(.*);\s*$", code)
        if not match or kind != "assign":
            return None
        target, value = match.group(2), match.group(3)
        if re.fullmatch(r"[\s\d'bBdDhH_{}A-Z0-9()+\-*]*", value):
            return None
        for other in file_lines:
            reset = re.match(r"^\s*" + re.escape(target) + r"\s*<=\s*(.*);\s*$", other)
            if reset and re.fullmatch(r"[\s\d'bBdDhHa-fA-F_{}()]*|[A-Z][A-Z0-9_]*|\{[A-Z0-9_]+\s*\{1'b[01]\}\}", reset.group(1)):
                return f"{match.group(1)}{target} <= {reset.group(1)};"
        return None

    if operator == "drop-term":
        pattern = r"(&&|\|\||(?<![&|~^(])[&|](?![&|]))"
        depth = 0
        depths = []
        for char in code:
            if char in "([{":
                depth += 1
            depths.append(depth)
            if char in ")]}":
                depth -= 1
        found = [match for match in candidates_of(code, start, end, hidden, pattern)
                 if operand_end(code.rstrip(), len(code[:match.start()].rstrip())) or len(match.group(1)) == 2]
        if not found:
            return None
        level = min(depths[match.start()] for match in found)
        last = [match for match in found if depths[match.start()] == level][-1]
        stop = last.end()
        while stop < end:
            char = code[stop]
            if depths[stop] < level or (depths[stop] == level and char in "?:,;"):
                break
            if depths[stop] == level and char in ")]}" :
                break
            stop += 1
        if code[last.end():stop].strip() == "":
            return None
        return code[:last.start()].rstrip() + code[stop:]
    raise ValueError(operator)


def classify(code, kind, start):
    """Control or datapath, from the assigned name or the names on the line."""
    if kind == "if":
        return "control"
    text = code[:start] if kind == "assign" else code
    text = re.sub(r"\[[^\]]*\]", " ", text)
    for name in re.findall(r"[A-Za-z_]\w*", text):
        parts = set(part.rstrip("0123456789") for part in name.lower().split("_"))
        if parts & CONTROL_WORDS:
            return "control"
    return "datapath"


def unit_files(root):
    """The units' own RTL files with their unit and catching test."""
    found = []
    folders = sorted(name for name in os.listdir(os.path.join(root, "rtl")) if os.path.isdir(os.path.join(root, "rtl", name)))
    for folder in folders:
        if folder in ("common", "include"):
            continue
        if folder not in UNITS and folder not in SHARED:
            raise SystemExit(f"draw: rtl/{folder} is neither a unit nor a known shared folder")
        test = SHARED.get(folder, f"test-{folder}")
        for name in sorted(os.listdir(os.path.join(root, "rtl", folder))):
            if name.endswith(".v"):
                found.append((folder, f"rtl/{folder}/{name}", test))
    return found


def eligible(root):
    """Every line that can take a fault, as (unit, class, file, line, code, test)."""
    lines = []
    for unit, path, test in unit_files(root):
        source = open(os.path.join(root, path)).read().split("\n")
        if any("generated" in line.lower() for line in source[:3]):
            print(f"draw: skipping {path}, a generated table")
            continue
        code_lines = strip_comments(source)
        reset_indent = None
        for number, code in enumerate(code_lines, 1):
            if not code.strip() or code.strip() != source[number - 1].strip():
                continue

            # Leave out reset branches, whose faults only move the start state
            indent = len(code) - len(code.lstrip())
            if reset_indent is not None and indent > reset_indent:
                continue
            reset_indent = None
            if RESET_BRANCH.match(code):
                reset_indent = indent
                continue

            if DECLARATION.match(code) and not NET_ASSIGN.match(code):
                continue
            if CASE_LABEL.match(code) or not re.search(r"[\w]", code):
                continue
            region = expression_region(code)
            if region is None:
                continue
            if not any(mutate(operator, code, code_lines, number) for operator in OPERATORS):
                continue
            lines.append((unit, classify(code, region[2], region[0]), path, number, code, test))
    return lines


def changed_lines(root, path, revision):
    """Line numbers of a file that were added or changed since a revision, or None for a new file."""
    known = subprocess.run(["git", "-C", root, "cat-file", "-e", f"{revision}:{path}"], capture_output=True)
    if known.returncode != 0:
        return None
    diff = subprocess.run(["git", "-C", root, "diff", "-U0", revision, "--", path],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, flags=re.M):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        lines.update(range(first, first + count))
    return lines


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    for text in open(path):
        text = text.rstrip("\n")
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"draw: {path}: row not understood: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    with open(path, "w") as output:
        output.write("\n".join(HEADER) + "\n")
        output.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            output.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def locate(root, row):
    """Current line number of a row's old text, or None when it is gone."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    source = [line.strip() for line in open(path).read().split("\n")]
    line = int(row["line"])
    if line <= len(source) and source[line - 1] == row["old"]:
        return line
    matches = [number for number, text in enumerate(source, 1) if text == row["old"]]
    if len(matches) > 1:
        raise SystemExit(f"draw: {row['id']} has moved from line {line} of {row['file']}, whose text it "
                         f"shares with lines {', '.join(str(number) for number in matches)}; "
                         "set its line in the table by hand")
    return matches[0] if matches else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--drop", action="append", default=[], metavar="ID",
                        help="remove a row that does not build")
    parser.add_argument("--add", type=int, default=0,
                        help="draw this many new rows, half in control, instead of filling the table to --count")
    parser.add_argument("--unit", action="append", default=[],
                        help="draw only from the RTL of this unit")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only lines added or changed since the revision, and every line of a new file")
    parser.add_argument("--file", action="append", default=[],
                        help="draw only from this RTL file, given from the project root")
    options = parser.parse_args()

    # Keep the rows that still build and whose line is there
    rows = read_table(options.table)
    kept = []
    for row in rows:
        if row["id"] in options.drop:
            print(f"draw: {row['id']} leaves the table, it does not build")
            continue
        line = locate(options.root, row)
        if line is None:
            print(f"draw: {row['id']} leaves the table, its line is gone from {row['file']}")
            continue
        if line != int(row["line"]):
            print(f"draw: {row['id']} moves from line {row['line']} to {line} of {row['file']}")
            row["line"] = str(line)
        kept.append(row)

    # Draw the missing lines, half in control and half in datapath
    pool = eligible(options.root)
    used = {(row["file"], row["old"]) for row in kept}
    pool = [entry for entry in pool if (entry[2], entry[4].strip()) not in used]
    if options.unit:
        pool = [entry for entry in pool if entry[0] in options.unit]
    if options.file:
        pool = [entry for entry in pool if entry[2] in options.file]
    if options.changed_since:
        changed = {path: changed_lines(options.root, path, options.changed_since) for path in {entry[2] for entry in pool}}
        pool = [entry for entry in pool if changed[entry[2]] is None or entry[3] in changed[entry[2]]]
    print(f"draw: {len(pool)} lines can take a fault")
    index = max([int(row["id"][1:]) for row in rows] + [0])
    added = []
    for kind in ("control", "datapath"):
        if options.add:
            need = options.add // 2 if kind == "control" else options.add - options.add // 2
        else:
            want = options.count // 2 if kind == "control" else options.count - options.count // 2
            need = want - sum(1 for row in kept if row["class"] == kind)
        keys = [f"{entry[2]}:{entry[3]}" for entry in pool if entry[1] == kind]
        picked = run_shuf(keys, need)
        if len(picked) < need:
            raise SystemExit(f"draw: only {len(keys)} {kind} lines to draw {need} from")
        for key in picked:
            entry = next(entry for entry in pool if f"{entry[2]}:{entry[3]}" == key)
            added.append(entry)

    # Pick each fault from the operator list in turn
    for entry in added:
        unit, kind, path, number, code, test = entry
        index += 1
        source = strip_comments(open(os.path.join(options.root, path)).read().split("\n"))
        for step in range(len(OPERATORS)):
            operator = OPERATORS[(index + step) % len(OPERATORS)]
            new = mutate(operator, code, source, number)
            if new and new.strip() != code.strip():
                break
        kept.append({
            "id": f"M{index:02d}", "unit": unit, "class": kind, "file": path, "line": number,
            "operator": operator, "old": code.strip(), "new": new.strip(), "test": test,
        })
        print(f"draw: M{index:02d} {path}:{number} {operator}")

    write_table(options.table, kept)
    print(f"draw: {len(kept)} mutants in {options.table}, {len(added)} new")
    return 0


if __name__ == "__main__":
    sys.exit(main())
