#!/usr/bin/env python3
# Mutant application

import sys


def main():
    tree, path, line, old, new = sys.argv[1:6]
    full = f"{tree}/{path}"
    try:
        source = open(full).read().split("\n")
    except FileNotFoundError:
        print(f"apply: {path} is gone")
        return 3

    # Find the line, where it was drawn or where it has moved
    number = int(line)
    if not (number <= len(source) and source[number - 1].strip() == old):
        matches = [index for index, text in enumerate(source, 1) if text.strip() == old]
        if len(matches) > 1:
            print(f"apply: the line of {path}:{line} has moved, and its text is on {len(matches)} lines")
            return 3
        if not matches:
            print(f"apply: the line of {path}:{line} is gone")
            return 3
        number = matches[0]

    # Replace it, keeping its indent
    text = source[number - 1]
    source[number - 1] = text[: len(text) - len(text.lstrip())] + new
    with open(full, "w") as output:
        output.write("\n".join(source))
    print(f"apply: {path}:{number} changed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
