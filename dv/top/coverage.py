#!/usr/bin/python3
"""Line and branch coverage of rtl/ from the harness's coverage files (Verilator build)."""

import argparse
import glob
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default=str(ROOT / "build/harness/coverage"))
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()
    data = sorted(glob.glob(f"{args.dir}/*.dat"))
    if not data:
        print("FAIL coverage: no coverage files in", args.dir)
        return 1
    info = Path(args.dir) / "merged.info"
    subprocess.run(["verilator_coverage", "-write-info", str(info)] + data, check=True)

    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for row in info.read_text().splitlines():
        if row.startswith("SF:"):
            source = row[3:]
        elif row.startswith("DA:"):
            line, hits = row[3:].split(",")[:2]
            lines[source][line] = max(lines[source].get(line, 0), int(hits))
        elif row.startswith("BRDA:"):
            line, block, kind, hits = row[5:].split(",")[:4]
            key = (line, block, kind)
            count = 0 if hits == "-" else int(hits)
            branches[source][key] = max(branches[source].get(key, 0), count)

    def rel(path):
        full = Path(path) if Path(path).is_absolute() else ROOT / path
        full = full.resolve()
        return str(full.relative_to(ROOT)) if full.is_relative_to(ROOT) else str(full)

    def in_rtl(path):
        return rel(path).startswith("rtl/")

    total_l = hit_l = total_b = hit_b = 0
    print(f"{'file':60} {'lines':>12} {'branches':>12}")
    for src in sorted(set(lines) | set(branches)):
        if not in_rtl(src):
            continue
        l = lines.get(src, {})
        b = branches.get(src, {})
        lh = sum(1 for v in l.values() if v > 0)
        bh = sum(1 for v in b.values() if v > 0)
        total_l += len(l)
        hit_l += lh
        total_b += len(b)
        hit_b += bh
        print(f"{rel(src):60} {lh:5}/{len(l):<6} {bh:5}/{len(b):<6}")
    if not total_l:
        print("FAIL coverage: no rtl/ lines in the coverage data")
        return 1
    pl = 100.0 * hit_l / total_l
    pb = 100.0 * hit_b / total_b if total_b else 100.0
    print(f"line coverage {pl:.1f} % ({hit_l}/{total_l}), branch coverage {pb:.1f} % ({hit_b}/{total_b})")
    ok = pl >= args.min and pb >= args.min
    print(f"{'PASS' if ok else 'FAIL'} coverage: lines {pl:.1f} %, branches {pb:.1f} %, target {args.min:.0f} %")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
