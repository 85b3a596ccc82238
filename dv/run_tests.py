#!/usr/bin/python3
"""Build and run the registered tests and print one closing line of counts."""

import argparse
import concurrent.futures
import fcntl
import hashlib
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SUITES = ["lib", "tbase", "fe", "notch", "corr", "sched", "xrate", "acq", "track", "ppm", "ecd", "host", "null", "model", "formal", "top"]
BUILDS = ["default", "reduced"]
# Lint warnings are off in the benches: make lint checks the RTL with -Wall, and testbench code is
# not held to it.
VERILATOR_BUILD = (
    "verilator --binary -j 2 --assert --timing --x-initial unique --x-assign unique "
    "-Wno-fatal -Wno-lint -Wno-style {defines} -f {flist} --top-module {top} -Mdir {dir} -o sim"
)
VERILATOR_RUN = "{dir}/sim +verilator+rand+reset+2 +verilator+seed+{seed}"
CXX = "g++ -O2 -std=c++17"
CXX_INCLUDES = ["dv/model", "dv/synth", "dv/top"]
OBJECT_CACHE = ROOT / "build" / "cache" / "cpp"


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

    def needs(self):
        """Tests to wait for when they are part of the run, such as the harness build"""
        return [n for n in self.opts.get("needs", "").split(",") if n]

    def builds(self):
        return self.opts.get("builds", ",".join(BUILDS)).split(",")

    def sets(self):
        """Named sets the test belongs to: "test" (make test) unless set= names others"""
        return self.opts.get("set", "test").split(",")

    def slots(self):
        """Job slots the test holds while it runs, for a step that compiles in parallel"""
        return int(self.opts.get("slots", 1))


class Run:
    """One test in one build"""

    def __init__(self, test, build, order):
        self.test = test
        self.build = build
        self.order = order
        self.deps = []
        self.users = []
        self.rank = 0


def load(suites, only=None, chosen="test"):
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
    # a test of another set is left out, except a step that a chosen test needs (a harness build)
    wanted = {t.name for t in tests if chosen in t.sets()}
    wanted |= {n for t in tests if t.name in wanted for n in t.needs()}
    tests = [t for t in tests if t.name in wanted]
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


def sh(cmd, log, timeout, cpu, env=None):
    # scripts run under the interpreter that runs this file (Debian's, with NumPy and SciPy)
    if cmd.startswith("python3 "):
        cmd = sys.executable + cmd[len("python3"):]
    with open(log, "a") as out:
        out.write(f"$ {cmd}\n")
        out.flush()
        # a new session, so that a time-out ends the whole process group and no child keeps a core
        proc = subprocess.Popen(cmd, shell=True, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True, env=env)
        # wait4 gives the command's own CPU time (its shell and every child it waited for), which
        # the runner sums per test; a thread pool cannot tell its children apart by getrusage
        deadline = time.time() + timeout
        pause = 0.05
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                proc.returncode = os.waitstatus_to_exitcode(status)
                cpu[0] += usage.ru_utime + usage.ru_stime
                return proc.returncode
            if time.time() > deadline:
                os.killpg(proc.pid, 9)
                _, _, usage = os.wait4(proc.pid, 0)
                proc.returncode = -9
                cpu[0] += usage.ru_utime + usage.ru_stime
                raise subprocess.TimeoutExpired(cmd, timeout)
            time.sleep(pause)
            pause = min(pause * 2, 1.0)


def quoted_includes(path, seen):
    """The project files that a source reads through #include "...", found the way the compiler
    looks for them: beside the including file first, then in each -I folder."""
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r'\s*#\s*include\s*"([^"]+)"', line)
        if not match:
            continue
        for folder in [path.parent] + [ROOT / d for d in CXX_INCLUDES]:
            found = (folder / match.group(1)).resolve()
            if found.is_file():
                if found not in seen:
                    seen.add(found)
                    quoted_includes(found, seen)
                break
    return seen


def compile_object(src, log, timeout, cpu):
    """Compiles one C++ source into the object cache that the model self-tests share, and returns
    the object or None. The key covers the compiler, its options, the source and the project headers
    it includes (system headers are taken as fixed). A lock per key makes a second test wait for the
    object instead of compiling it again."""
    source = (ROOT / src).resolve()
    flags = f"{CXX} {' '.join('-I' + d for d in CXX_INCLUDES)}"
    digest = hashlib.sha256(f"{compiler_version()}\n{flags}\n{source.relative_to(ROOT)}\n".encode())
    for path in [source] + sorted(quoted_includes(source, set())):
        digest.update(str(path.relative_to(ROOT) if path.is_relative_to(ROOT) else path).encode())
        digest.update(path.read_bytes())
    key = digest.hexdigest()[:20]
    OBJECT_CACHE.mkdir(parents=True, exist_ok=True)
    obj = OBJECT_CACHE / f"{source.stem}-{key}.o"
    with open(OBJECT_CACHE / f"{obj.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if obj.exists():
            with open(log, "a") as out:
                out.write(f"# {src}: cached object {obj.relative_to(ROOT)}\n")
            return obj
        part = obj.with_suffix(".part")
        if sh(f"{flags} -c -o {part} {src}", log, timeout, cpu):
            part.unlink(missing_ok=True)
            return None
        os.replace(part, obj)
    return obj


_compiler_version = []


def compiler_version():
    if not _compiler_version:
        out = subprocess.run(CXX.split()[:1] + ["--version"], capture_output=True, text=True)
        if out.returncode != 0:
            raise SystemExit("the C++ compiler does not run")
        _compiler_version.append(out.stdout.splitlines()[0])
    return _compiler_version[0]


def coverage_env(test):
    """A test marked coverage=1 runs with BG_COVERAGE=1 when BG_COVERAGE_DIR names a folder for the
    data; every other test runs without it."""
    env = dict(os.environ)
    env.pop("BG_COVERAGE", None)
    if test.opts.get("coverage") == "1" and env.get("BG_COVERAGE_DIR"):
        env["BG_COVERAGE"] = "1"
    return env


def run_one(test, build_name, args):
    """Runs one test in one build; returns pass, reason, wall seconds and CPU seconds"""
    cpu = [0.0]
    ok, why, secs = run_steps(test, build_name, args, cpu)
    return ok, why, secs, cpu[0]


def run_steps(test, build_name, args, cpu):
    build = ROOT / "build" / "test" / build_name / test.name
    build.mkdir(parents=True, exist_ok=True)
    log = build / "log.txt"
    log.write_text("")
    defines = "+define+BG_BUILD_REDUCED" if build_name == "reduced" else ""
    seed = test.opts.get("seed", "1")
    timeout = int(test.opts.get("timeout", args.timeout))
    start = time.time()
    try:
        if "pre" in test.opts:
            if sh(test.opts["pre"], log, timeout, cpu) != 0:
                return False, "pre step failed", time.time() - start
        if test.kind == "cpp":
            objects = [compile_object(src, log, timeout, cpu) for src in test.args]
            if None in objects:
                return False, "build failed", time.time() - start
            if sh(f"{CXX} -o {build}/bin {' '.join(str(o) for o in objects)}", log, timeout, cpu):
                return False, "build failed", time.time() - start
            rc = sh(f"{build}/bin", log, timeout, cpu)
        elif test.kind == "script":
            rc = sh(" ".join(test.args), log, timeout, cpu, coverage_env(test))
        else:
            top, flist = test.kind, test.args[0]
            if args.sim == "verilator":
                cmd = VERILATOR_BUILD.format(defines=defines, flist=flist, top=top, dir=build)
                if sh(cmd, log, timeout, cpu):
                    return False, "build failed", time.time() - start
                rc = sh(VERILATOR_RUN.format(dir=build, seed=seed), log, timeout, cpu)
            else:
                template = os.environ.get("SIM_RUN_TEMPLATE")
                if not template:
                    return False, "no simulator command given", time.time() - start
                cmd = template.format(flist=f"{flist} {defines}", top=top, dir=build, seed=seed)
                rc = sh(cmd, log, timeout, cpu)
    except subprocess.TimeoutExpired:
        return False, f"time-out after {timeout} s", time.time() - start
    text = log.read_text(errors="replace")
    passed = rc == 0 and re.search(rf"^PASS {re.escape(test.name)}\b", text, re.M) is not None
    failed_line = re.search(rf"^FAIL {re.escape(test.name)}.*$", text, re.M)
    if passed and not failed_line:
        return True, "", time.time() - start
    why = failed_line.group(0) if failed_line else f"exit {rc}, no PASS line"
    return False, why, time.time() - start


def plan(tests, only, builds, timeout):
    """One run per test and build, linked by after= and needs=; each ranked by its longest chain of
    time-outs."""
    names = {t.name for t in tests}
    runs = []
    by_key = {}
    for build in builds:
        for test in tests:
            if only and not re.search(only, test.name):
                continue
            if build in test.builds():
                run = Run(test, build, len(runs))
                runs.append(run)
                by_key[(build, test.name)] = run
    for run in runs:
        for dep in run.test.after():
            if (run.build, dep) not in by_key:
                raise SystemExit(f"{run.test.name}: after={dep} is not a test of this run")
            run.deps.append(by_key[(run.build, dep)])
            by_key[(run.build, dep)].users.append(run)
        for dep in run.test.needs():
            if dep not in names:
                raise SystemExit(f"{run.test.name}: needs={dep} is not a registered test")
            if (run.build, dep) in by_key:
                run.deps.append(by_key[(run.build, dep)])
                by_key[(run.build, dep)].users.append(run)

    # A test's time-out stands for its length. The rank is the longest chain of time-outs from a
    # run to the end, so a step that many long runs wait for (a harness build) starts first.
    state = {}

    def rank(run):
        if state.get(run.order) == "open":
            raise SystemExit(f"{run.test.name}: after= and needs= form a cycle")
        if run.order not in state:
            state[run.order] = "open"
            own = int(run.test.opts.get("timeout", timeout))
            run.rank = own + max((rank(u) for u in run.users), default=0)
            state[run.order] = "done"
        return run.rank

    for run in runs:
        rank(run)
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=["verilator", "team"], default="verilator")
    parser.add_argument("--build", choices=BUILDS, action="append",
                        help="build to test; given twice, both builds share one schedule")
    parser.add_argument("--suite", action="append")
    parser.add_argument("--only")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--set", default="test",
                        help="set of tests to run: test (make test) or targets (make targets)")
    args = parser.parse_args()
    builds = list(dict.fromkeys(args.build or ["default"]))

    tests = load(args.suite or SUITES, chosen=args.set)
    runs = plan(tests, args.only, builds, args.timeout)
    known = known_failures()

    # Highest rank first. A test with after=a,b (a combining step over split runs) starts once
    # those have finished, pass or fail, and reads their results itself; needs= waits the same way
    # but only for tests that are part of this run. The two builds of one test never run at the
    # same time, because some unit tests write their reference files to fixed places.
    started = time.time()
    waiting = sorted(runs, key=lambda r: (-r.rank, r.order))
    finished = set()
    busy_names = set()
    free = args.jobs
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        active = {}
        while waiting or active:
            for run in list(waiting):
                need = min(run.test.slots(), args.jobs)
                if need > free:
                    continue
                if run.test.name in busy_names or any(d.order not in finished for d in run.deps):
                    continue
                waiting.remove(run)
                busy_names.add(run.test.name)
                free -= need
                active[pool.submit(run_one, run.test, run.build, args)] = (run, need)
            if not active:
                raise SystemExit("no test can start")
            done, _ = concurrent.futures.wait(active, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                run, need = active.pop(future)
                ok, why, secs, cpu = future.result()
                free += need
                busy_names.discard(run.test.name)
                finished.add(run.order)
                tag = "PASS" if ok else ("KNOWN" if run.test.name in known else "FAIL")
                where = f"{run.build}, " if len(builds) > 1 else ""
                print(f"{tag} {run.test.suite}/{run.test.name} ({where}{secs:.0f} s, CPU {cpu:.0f} s) {why}".rstrip(),
                      flush=True)
                results.append((run, ok, cpu))

    passed = sum(ok for _, ok, _ in results)
    failed = [r.test.name for r, ok, _ in results if not ok]
    unexpected = [n for n in failed if n not in known]
    if not runs:
        print("no test registered")
        print("0 passed, 1 failed")
        return 1
    print(f"{' and '.join(builds)} build, {args.sim}: {len(failed) - len(unexpected)} failures are listed known issues")
    cpu_total = sum(c for _, _, c in results)
    print(f"{len(results)} runs on {args.jobs} jobs: {(time.time() - started) / 60:.1f} minutes, "
          f"{cpu_total / 60:.1f} core-minutes of CPU")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
