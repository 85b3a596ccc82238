#!/usr/bin/python3
"""Build and run the registered tests and print one closing line of counts."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SUITES = ["lib", "tbase", "fe", "notch", "corr", "sched", "xrate", "acq", "track", "ppm", "ecd", "host", "model", "formal", "top"]
VERILATOR_BUILD = (
    "verilator --binary -j 2 --assert --timing --x-initial unique --x-assign unique "
    "-Wno-fatal -Wno-lint -Wno-style {defines} -f {flist} --top-module {top} -Mdir {dir} -o sim"
)
VERILATOR_RUN = "{dir}/sim +verilator+rand+reset+2 +verilator+seed+{seed}"


class Test:
    def __init__(self, suite, line):
        words = shlex.split(line)
        self.suite = suite
        self.name = words[0]
        self.kind = words[1]
        self.args = [w for w in words[2:] if "=" not in w or w.startswith("-")]
        self.opts = dict(w.split("=", 1) for w in words[2:] if "=" in w and not w.startswith("-"))

    def after(self):
        return [n for n in self.opts.get("after", "").split(",") if n]

    def builds(self):
        return self.opts.get("builds", "default,reduced").split(",")


def load(suites, only):
    tests = []
    for suite in suites:
        listing = ROOT / "dv" / suite / "tests.txt"
        if not listing.exists():
            raise SystemExit(f"missing test list {listing.relative_to(ROOT)}")
        for line in listing.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            test = Test(suite, line)
            if only and not re.search(only, test.name):
                continue
            tests.append(test)
    # build folders and the known-failures list go by name, so a name may appear once in all suites
    seen = {}
    for test in tests:
        if test.name in seen:
            raise SystemExit(f"test name {test.name} is in both {seen[test.name]} and {test.suite}")
        seen[test.name] = test.suite
    return tests


def known_failures():
    """Names listed in dv/known_failures.txt: they run, and their failure does not fail the run."""
    path = ROOT / "dv" / "known_failures.txt"
    if not path.exists():
        return set()
    lines = path.read_text().splitlines()
    return {l.split()[0] for l in lines if l.strip() and not l.startswith("#")}


def sh(cmd, log, timeout):
    # scripts run under the interpreter that runs this file (Debian's, with NumPy and SciPy)
    if cmd.startswith("python3 "):
        cmd = sys.executable + cmd[len("python3"):]
    with open(log, "a") as out:
        out.write(f"$ {cmd}\n")
        out.flush()
        proc = subprocess.run(cmd, shell=True, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                              timeout=timeout)
    return proc.returncode


def run_one(test, args):
    build = ROOT / "build" / "test" / args.build / test.name
    build.mkdir(parents=True, exist_ok=True)
    log = build / "log.txt"
    log.write_text("")
    defines = "+define+BG_BUILD_REDUCED" if args.build == "reduced" else ""
    seed = test.opts.get("seed", "1")
    timeout = int(test.opts.get("timeout", args.timeout))
    start = time.time()
    try:
        if "pre" in test.opts:
            if sh(test.opts["pre"], log, timeout) != 0:
                return test, False, "pre step failed", time.time() - start
        if test.kind == "cpp":
            srcs = " ".join(test.args)
            if sh(f"g++ -O2 -std=c++17 -Idv/model -Idv/synth -Idv/top -o {build}/bin {srcs}", log, timeout):
                return test, False, "build failed", time.time() - start
            rc = sh(f"{build}/bin", log, timeout)
        elif test.kind == "script":
            rc = sh(" ".join(test.args), log, timeout)
        else:
            top, flist = test.kind, test.args[0]
            if args.sim == "verilator":
                cmd = VERILATOR_BUILD.format(defines=defines, flist=flist, top=top, dir=build)
                if sh(cmd, log, timeout):
                    return test, False, "build failed", time.time() - start
                rc = sh(VERILATOR_RUN.format(dir=build, seed=seed), log, timeout)
            else:
                template = os.environ.get("SIM_RUN_TEMPLATE")
                if not template:
                    return test, False, "no simulator command given", time.time() - start
                cmd = template.format(flist=f"{flist} {defines}", top=top, dir=build, seed=seed)
                rc = sh(cmd, log, timeout)
    except subprocess.TimeoutExpired:
        return test, False, f"time-out after {timeout} s", time.time() - start
    text = log.read_text(errors="replace")
    passed = rc == 0 and re.search(rf"^PASS {re.escape(test.name)}\b", text, re.M) is not None
    failed_line = re.search(rf"^FAIL {re.escape(test.name)}.*$", text, re.M)
    if passed and not failed_line:
        return test, True, "", time.time() - start
    why = failed_line.group(0) if failed_line else f"exit {rc}, no PASS line"
    return test, False, why, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=["verilator", "team"], default="verilator")
    parser.add_argument("--build", choices=["default", "reduced"], default="default")
    parser.add_argument("--suite", action="append")
    parser.add_argument("--only")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    tests = [t for t in load(args.suite or SUITES, args.only) if args.build in t.builds()]
    known = known_failures()

    # Long runs start first. A test with after=a,b (a combining step over split runs) starts once
    # those have finished, pass or fail, and reads their results itself.
    names = {t.name for t in tests}
    done = {t.name: threading.Event() for t in tests}
    for t in tests:
        for dep in t.after():
            if dep not in names:
                raise SystemExit(f"{t.name}: after={dep} is not a test of this run")
            if any(d.name == dep and d.after() for d in tests):
                raise SystemExit(f"{t.name}: after={dep} is itself a combining step")
    ordered = sorted([t for t in tests if not t.after()], key=lambda t: -int(t.opts.get("timeout", args.timeout)))
    ordered += [t for t in tests if t.after()]

    def run_in_order(test):
        for dep in test.after():
            done[dep].wait()
        try:
            return run_one(test, args)
        finally:
            done[test.name].set()

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_in_order, t) for t in ordered]
        for future in concurrent.futures.as_completed(futures):
            test, ok, why, secs = future.result()
            tag = "PASS" if ok else ("KNOWN" if test.name in known else "FAIL")
            print(f"{tag} {test.suite}/{test.name} ({secs:.0f} s) {why}".rstrip(), flush=True)
            results.append((test, ok))

    passed = sum(ok for _, ok in results)
    failed = [t.name for t, ok in results if not ok]
    unexpected = [n for n in failed if n not in known]
    if not tests:
        print("no test registered")
        print("0 passed, 1 failed")
        return 1
    print(f"{args.build} build, {args.sim}: {len(failed) - len(unexpected)} failures are listed known issues")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
