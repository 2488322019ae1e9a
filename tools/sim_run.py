#!/usr/bin/env python3
# Simulator run with shared C++ models

import fcntl
import hashlib
import os
import re
import subprocess
import sys

SIMULATOR = ["poppy", "sim"]
MODEL_SUFFIXES = (".c", ".cc", ".cpp", ".cxx")
COMPILE = ["c++", "-w", "-O1", "-shared", "-fPIC"]


def read_options(path, relative):
    """Words of an option file, with comments removed."""
    text = open(path).read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    words = text.split()
    if relative:
        base = os.path.dirname(path)
        return words, base
    return words, ""


def include_folders(words, base, found):
    """Include folders of the words and of the option files that they name."""
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            path = os.path.join(base, words[index + 1])
            inner, inner_base = read_options(path, word == "-F")
            include_folders(inner, inner_base or base, found)
            index += 2
            continue
        if word in ("-I", "-isystem", "-incdir") and index + 1 < len(words):
            found.append(os.path.join(base, words[index + 1]))
            index += 2
            continue
        if word.startswith("+incdir+"):
            found.extend(os.path.join(base, folder) for folder in word[len("+incdir+"):].split("+") if folder)
        elif word.startswith("-I") and len(word) > 2:
            found.append(os.path.join(base, word[2:]))
        index += 1
    return found


def header_folder():
    """Folder of the standard DPI header, from the Verilator installation."""
    root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True,
                          check=True).stdout.strip()
    folder = os.path.join(root, "include", "vltstd")
    if not os.path.exists(os.path.join(folder, "svdpi.h")):
        raise SystemExit(f"sim_run: no svdpi.h in {folder}")
    return folder


def model_library(models, folders, library_dir):
    """Build the models once into a shared library, keyed by every file that they read."""
    flags = COMPILE + [f"-I{header_folder()}"] + [f"-I{folder}" for folder in folders]

    # List the headers with the preprocessor, so that a change to any of them makes a new library
    depends = subprocess.run(["c++", "-MM", "-x", "c++"] + flags[1:] + models, capture_output=True, text=True)
    if depends.returncode != 0:
        sys.stderr.write(depends.stderr)
        raise SystemExit(depends.returncode)
    files = sorted(set(re.findall(r"[^\s\\:]+", re.sub(r"^[^:\n]*:", "", depends.stdout, flags=re.M))))
    digest = hashlib.sha256()
    digest.update(subprocess.run(["c++", "--version"], capture_output=True, text=True).stdout.encode())
    digest.update("\0".join(flags + models).encode())
    for path in files:
        digest.update(path.encode())
        digest.update(open(path, "rb").read())
    key = digest.hexdigest()[:16]

    # Build under a lock, so that tests that start together wait for one build
    os.makedirs(library_dir, exist_ok=True)
    base = os.path.join(library_dir, key)
    with open(base + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not os.path.exists(base + ".so"):
            print(f"sim_run: building the C++ models into {base}.so", file=sys.stderr, flush=True)
            result = subprocess.run(flags + ["-o", base + ".tmp.so", "-x", "c++"] + models)
            if result.returncode != 0:
                raise SystemExit(result.returncode)
            os.replace(base + ".tmp.so", base + ".so")
    return base


def main():
    words = sys.argv[1:]
    library_dir = os.environ.get("SIM_LIB_DIR", "")
    models = [word for word in words if word.endswith(MODEL_SUFFIXES) and not word.startswith(("-", "+"))]

    # Without a library folder, or without models, the simulator builds everything itself
    if not library_dir or not models:
        os.execvp(SIMULATOR[0], SIMULATOR + words)

    folders = include_folders(words, "", [])
    base = model_library(models, folders, library_dir)
    others = [word for word in words if word not in models]
    os.execvp(SIMULATOR[0], SIMULATOR + others + ["-sv_lib", base])


if __name__ == "__main__":
    main()
