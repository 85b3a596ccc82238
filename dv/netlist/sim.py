#!/usr/bin/python3
"""Run one top-level test on a gate-level netlist of bg_top through the C++ harness, with the
reference model at the layout configuration, and with --rtl also on the RTL at that configuration,
whose records must be the same."""
import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / "dv/netlist/build.sh"


def build(source, verilate):
    env = dict(os.environ, BG_VERILATE=verilate, BG_TB_TAG="verilator" if verilate == "verilator" else "sim")
    start = time.time()
    run = subprocess.run([str(BUILD), source], cwd=ROOT, env=env, capture_output=True, text=True)
    if run.returncode != 0:
        sys.stderr.write(run.stderr)
        return None, time.time() - start
    return ROOT / run.stdout.strip().splitlines()[-1], time.time() - start


def run_test(binary, test, seed, extra, log):
    cmd = [str(binary), test, f"+seed+{seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}", "+verbose+1"]
    start = time.time()
    run = subprocess.run(cmd + extra, cwd=ROOT, capture_output=True, text=True)
    seconds = time.time() - start
    Path(log).write_text(run.stdout + run.stderr)
    out = run.stdout
    verdict = re.search(rf"^(PASS|FAIL) {re.escape(test)}\b.*$", out, re.M)
    cycles = re.search(r"^cycles: (\d+)$", out, re.M)
    records = re.findall(r"^record (\d+): (.*)$", out, re.M)
    return {
        "exit": run.returncode,
        "verdict": verdict.group(0) if verdict else None,
        "passed": bool(verdict) and verdict.group(1) == "PASS" and run.returncode == 0,
        "cycles": int(cycles.group(1)) if cycles else None,
        "records": [r[1] for r in records],
        "seconds": seconds,
    }


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--netlist", required=True)
    ap.add_argument("--test", default="e2e_short")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--rtl", action="store_true", help="also run the RTL and compare the records")
    a, extra = ap.parse_known_args()

    out = ROOT / "build/netlist"
    out.mkdir(parents=True, exist_ok=True)
    runs = {}
    # The netlist runs in the simulator's Verilator-compatible mode when the make include names
    # it, the RTL in Verilator
    netlist_verilate = os.environ.get("BG_NETLIST_VERILATE") or "verilator"
    sources = [("netlist", a.netlist, netlist_verilate)] + ([("rtl", "rtl", "verilator")] if a.rtl else [])
    for name, source, verilate in sources:
        binary, build_seconds = build(source, verilate)
        if binary is None:
            print(f"FAIL netlist-sim: {name} harness did not build")
            return 1
        log = out / f"{a.test}-{a.seed}-{name}.log"
        r = run_test(binary, a.test, a.seed, extra, log)
        runs[name] = r
        if r["verdict"] is None or r["cycles"] is None:
            print(f"FAIL netlist-sim: {name} run of {a.test} ended with no verdict or cycle count "
                  f"(exit {r['exit']}), log in {log}")
            return 1
        print(f"{name}: {r['verdict']}; {len(r['records'])} records compared with the model, "
              f"{r['cycles']} cycles, {r['seconds']:.0f} s run, {build_seconds:.0f} s build; log in {log}")

    ok = all(r["passed"] for r in runs.values())
    if not runs["netlist"]["records"]:
        print(f"FAIL netlist-sim: {a.test} wrote no record on the netlist")
        ok = False
    if a.rtl:
        same = runs["netlist"]["records"] == runs["rtl"]["records"]
        print(f"records of netlist and RTL {'identical' if same else 'differ'} "
              f"({len(runs['netlist']['records'])} and {len(runs['rtl']['records'])})")
        ok = ok and same
    print(f"{'PASS' if ok else 'FAIL'} netlist-sim {a.test}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
