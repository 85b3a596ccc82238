#!/usr/bin/python3
"""Flatten a file list for synthesis: macro simulation models are left out (their cells come from
Liberty), or with --macros print the names of the macros that the list's models stand for."""
import sys
from pathlib import Path


def walk(path, out):
    # A comment runs to the end of its line
    for line in Path(path).read_text().splitlines():
        out += line.split("//")[0].split("#")[0].split()


def flatten(path):
    words, out = [], []
    walk(path, words)
    i = 0
    while i < len(words):
        if words[i] in ("-f", "-F"):
            out += flatten(words[i + 1])
            i += 2
        else:
            out.append(words[i])
            i += 1
    return out


mode, path, extra = sys.argv[1], sys.argv[2], sys.argv[3:]
files = flatten(path)
models = [f for f in files if "/macros/" in f and f.endswith(".sv")]
if mode == "--macros":
    print(" ".join(Path(m).stem for m in models))
else:
    print("\n".join([f for f in files if f not in models and not f.endswith(".f")] + [e.replace("+define+", "-D") for e in extra]))
