#!/usr/bin/python3
"""Line, branch and cover-point coverage of rtl/ from the top-level test runs of both builds."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
OUT = ROOT / "build" / "coverage"
TEST_LIST = ROOT / "dv" / "top" / "tests.txt"
EXCLUDE_LIST = ROOT / "dv" / "top" / "coverage_exclude.txt"
KNOWN_LIST = ROOT / "dv" / "known_failures.txt"
RUNS = ROOT / "build" / "test"
BUILDS = ["default", "reduced"]
MIN_PERCENT = 90.0

# Cover points the test plan asks for (verification document, "Cover points")
PLAN_POINTS = [
    "axil.write.aw_first",
    "axil.write.w_first",
    "axil.write.together",
    "axil.read_write_same_cycle_same_address",
    "axil.write.resp2",
    "axil.read.resp2",
    "reset.during_register_access",
    "reset.during_ring_burst",
    "adc.latency0",
    "adc.latency_max",
    "adc.missing_valid",
    "adc.extra_valid",
    "axi.four_outstanding",
    "axi.aw_long_stall",
    "axi.b_in_stall_window",
    "axi.w_before_aw",
    "axi.resp.slverr",
    "axi.resp.decerr",
    "ring.records_dropped",
    "record.flag.start",
    "record.flag.lock",
    "record.flag.slip",
    "record.flag.time_step",
    "record.flag.dropped_before",
    "record.flag.adaptive",
    "record.flag.fallback",
    "record.flag.sig_switch",
]
PPS_FINE_MIN = 16

# Unit testbenches that reach what the top level cannot, by their name in dv/<suite>/tests.txt
UNIT_TESTS = [
    ("lib", "tb_bg_ram_sp"),
    ("lib", "tb_bg_ram_tp"),
]


class Failure(Exception):
    pass


def rel(path):
    full = Path(path) if Path(path).is_absolute() else ROOT / path
    full = full.resolve()
    return str(full.relative_to(ROOT)) if full.is_relative_to(ROOT) else str(full)


def test_lines():
    tests = {}
    for line in TEST_LIST.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            words = shlex.split(line)
            tests[words[0]] = words
    return tests


def known_failures():
    if not KNOWN_LIST.exists():
        return set()
    return {l.split()[0] for l in KNOWN_LIST.read_text().splitlines() if l.strip() and not l.startswith("#")}


def function_span(path, name):
    """Lines of a function or task, from its header to its end keyword."""
    source = (ROOT / path).read_text().splitlines()
    for first, text in enumerate(source, 1):
        if re.search(rf"\b(function|task)\b.*\b{re.escape(name)}\s*[(;]", text):
            for last in range(first, len(source) + 1):
                if re.match(r"\s*end(function|task)\b", source[last - 1]):
                    return first, last
    raise Failure(f"{rel(EXCLUDE_LIST)}: no function {name} in {path}")


def load_exclusions():
    """Rows of 'pattern reason'; a pattern is a path glob, path:first-last, path@function, or
    cover:point for a cover point of the plan that no legal run can reach."""
    if not EXCLUDE_LIST.exists():
        raise Failure(f"{rel(EXCLUDE_LIST)} is missing")
    rows = []
    for number, line in enumerate(EXCLUDE_LIST.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2 or len(words[1].split()) < 3:
            raise Failure(f"{rel(EXCLUDE_LIST)} line {number}: exclusion without a reason")
        pattern, reason = words
        text = pattern
        span = None
        if pattern.startswith("cover:"):
            point = pattern[len("cover:"):]
            if point not in PLAN_POINTS:
                raise Failure(f"{rel(EXCLUDE_LIST)} line {number}: {point} is not a cover point of the plan")
            rows.append({"text": text, "point": point, "pattern": None, "span": None, "reason": reason,
                         "line": number, "used": 0})
            continue
        match = re.fullmatch(r"(.+):(\d+)-(\d+)", pattern)
        if match:
            pattern, span = match.group(1), (int(match.group(2)), int(match.group(3)))
        match = re.fullmatch(r"(.+)@(\w+)", pattern)
        if match:
            pattern, span = match.group(1), function_span(match.group(1), match.group(2))
        rows.append({"text": text, "pattern": pattern, "span": span, "reason": reason, "line": number, "used": 0})
    return rows


def excluded(rows, path, line):
    for row in rows:
        if row["pattern"] is not None and fnmatch.fnmatch(path, row["pattern"]):
            if row["span"] is None or row["span"][0] <= line <= row["span"][1]:
                return row
    return None


def harness_runs(builds):
    """Runs of the harness marked coverage=1 in tests.txt: (name, build, harness test, seed), each
    of which writes <harness test>-<build>-<seed>.dat."""
    runs = []
    for name, words in test_lines().items():
        options = dict(w.split("=", 1) for w in words[2:] if "=" in w and not w.startswith("+"))
        if words[1] != "script" or words[2] != "dv/top/run.sh" or options.get("coverage") != "1":
            continue
        command = [w for w in words[2:] if "=" not in w or w.startswith("+")]
        build, harness_test = command[1], command[2]
        seed = command[3] if len(command) > 3 and not command[3].startswith("+") else "1"
        if build not in options.get("builds", build).split(","):
            raise Failure(f"{name} runs the {build} harness but is registered for {options['builds']}")
        if build in builds:
            runs.append((name, build, harness_test, seed))
    return runs


def harness_binary(build):
    """Newest coverage harness of a build; data older than it came from an earlier design."""
    found = sorted(ROOT.glob(f"build/top-*-{build}-cov/obj/bg_tb_sim"), key=lambda p: p.stat().st_mtime)
    if not found:
        raise Failure(f"no coverage harness of the {build} build (build/top-*-{build}-cov): run make test first")
    return found[-1]


def collect(data_dir, builds):
    """Data files and cover points of the test runs, with a problem for each run that wrote no
    data, wrote stale data or failed outside the known failures."""
    known = known_failures()
    problems = []
    data = defaultdict(list)
    points = defaultdict(int)
    for build in builds:
        built = harness_binary(build).stat().st_mtime
        for name, _, harness_test, seed in harness_runs([build]):
            dat = data_dir / f"{harness_test}-{build}-{seed}.dat"
            log = RUNS / build / name / "log.txt"
            if not log.exists():
                problems.append(f"{name} ({build}) has no log {rel(log)}")
                continue
            text = log.read_text(errors="replace")
            tag = harness_test + ("_reduced" if build == "reduced" else "")
            if not re.search(rf"^PASS {re.escape(tag)}\b", text, re.M) and name not in known:
                problems.append(f"{name} ({build}) did not pass")
            if not dat.exists():
                problems.append(f"{name} ({build}) wrote no coverage file {rel(dat)}")
                continue
            if dat.stat().st_mtime < built:
                problems.append(f"{rel(dat)} is older than the {build} harness {rel(harness_binary(build))}")
                continue
            data[build].append(dat)
            for point, count in re.findall(r"^COVER (\S+) (\d+)$", text, re.M):
                points[point] += int(count)
    return data, points, problems


def shell(command, out, env, timeout):
    """Runs a command in its own process group; a time-out ends the group and returns None."""
    proc = subprocess.Popen(command, shell=isinstance(command, str), cwd=ROOT, env=env, stdout=out,
                            stderr=subprocess.STDOUT, start_new_session=True)
    try:
        return proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        return None


def unit_sources(flist):
    """Sources that a file list names, through nested -f lists"""
    words = (ROOT / flist).read_text().split()
    files = []
    for index, word in enumerate(words):
        if word == "-f":
            files += [words[index + 1]] + unit_sources(words[index + 1])
        elif word.endswith((".sv", ".v", ".svh", ".vh")) and (index == 0 or words[index - 1] != "-f"):
            files.append(word)
    return files


def unit_digest(flist, build, run):
    """Digest of a unit testbench's coverage data: the tool's version, the commands and every source.
    None where a source includes another file, which the digest would not see."""
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout
    digest = hashlib.sha256(f"{version}\n{build}\n{run}\n".encode())
    for name in [flist] + unit_sources(flist):
        text = (ROOT / name).read_bytes()
        if b"`include" in text:
            return None
        digest.update(f"{name}\n".encode() + text + b"\0")
    return digest.hexdigest()


def run_unit(suite, name, logs):
    """Builds one unit testbench with coverage, the way the test runner builds it, and runs it. Data
    that a passing run of the same digest left is taken as it is."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests as runner

    test = next((t for t in runner.load([suite]) if t.name == name), None)
    if test is None or test.kind in ("cpp", "script"):
        raise Failure(f"{name} is not a testbench in dv/{suite}/tests.txt")
    folder = OUT / "unit" / name
    folder.mkdir(parents=True, exist_ok=True)
    data = OUT / "unit" / f"{name}.dat"
    stamp = OUT / "unit" / f"{name}.digest"
    log = logs / f"{name}.log"
    seed = test.opts.get("seed", "1")
    build = runner.VERILATOR_BUILD.format(defines="", flist=test.args[0], top=test.kind, dir=folder / "obj")
    run = runner.VERILATOR_RUN.format(dir=folder / "obj", seed=seed)
    start = time.time()
    digest = unit_digest(test.args[0], f"{build} --coverage-line --coverage-user", run)
    if digest and data.exists() and stamp.exists() and stamp.read_text() == digest:
        return name, True, "data of an earlier run of the same sources", data, time.time() - start
    data.unlink(missing_ok=True)
    stamp.unlink(missing_ok=True)
    with open(log, "w") as out:
        rc = shell(f"{build} --coverage-line --coverage-user", out, os.environ, None)
        if rc == 0:
            rc = shell(f"{run} +verilator+coverage+file+{data}", out, os.environ, int(test.opts.get("timeout", 300)))
    text = log.read_text(errors="replace")
    passed = rc == 0 and re.search(rf"^PASS {re.escape(name)}\b", text, re.M)
    why = "" if passed else ("time-out" if rc is None else f"exit {rc}, no PASS line")
    if passed and digest and data.exists():
        stamp.write_text(digest)
    return name, bool(passed), why, data, time.time() - start


def run_units(jobs):
    logs = OUT / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    problems = []
    data = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for run in [pool.submit(run_unit, suite, name, logs) for suite, name in UNIT_TESTS]:
            name, passed, why, dat, seconds = run.result()
            print(f"{'PASS' if passed else 'FAIL':5} {name} ({seconds:.0f} s){' ' + why if why else ''}", flush=True)
            if not passed:
                problems.append(f"{name} failed: {why}")
            if not dat.exists():
                problems.append(f"{name} wrote no coverage file {rel(dat)}")
            else:
                data.append(dat)
    return data, problems


def merge(name, data, annotate=False):
    """Merges data files into NAME.dat and its lcov file NAME.info."""
    merged = OUT / f"{name}.dat"
    info = OUT / f"{name}.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    if annotate:
        annotated = OUT / "annotated"
        shutil.rmtree(annotated, ignore_errors=True)
        subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
                       check=True, stdout=subprocess.DEVNULL)
    return merged, info


def parse_info(info):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for row in info.read_text().splitlines():
        if row.startswith("SF:"):
            source = rel(row[3:])
        elif row.startswith("DA:"):
            line, hits = row[3:].split(",")[:2]
            lines[source][int(line)] = max(lines[source].get(int(line), 0), int(hits))
        elif row.startswith("BRDA:"):
            line, block, kind, hits = row[5:].split(",")[:4]
            key = (int(line), block, kind)
            count = 0 if hits == "-" else int(hits)
            branches[source][key] = max(branches[source].get(key, 0), count)
        elif row and row.split(":")[0] not in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH") \
                and row != "end_of_record":
            raise Failure(f"unparsed line in {rel(info)}: {row}")
    return lines, branches


def report(lines, branches, exclusions):
    rows = []
    excluded_points = 0
    for src in sorted(set(lines) | set(branches)):
        if not src.startswith("rtl/"):
            continue
        kept_l = {}
        kept_b = {}
        for line, hits in lines.get(src, {}).items():
            row = excluded(exclusions, src, line)
            if row:
                row["used"] += 1
                excluded_points += 1
            else:
                kept_l[line] = hits
        for key, hits in branches.get(src, {}).items():
            row = excluded(exclusions, src, key[0])
            if row:
                row["used"] += 1
                excluded_points += 1
            else:
                kept_b[key] = hits
        if not kept_l and not kept_b:
            continue
        missed = sorted({k[0] for k, v in kept_b.items() if v == 0} | {l for l, v in kept_l.items() if v == 0})
        rows.append({
            "file": src,
            "lines": len(kept_l),
            "lines_hit": sum(1 for v in kept_l.values() if v > 0),
            "branches": len(kept_b),
            "branches_hit": sum(1 for v in kept_b.values() if v > 0),
            "missed_at": missed,
        })
    return rows, excluded_points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def write_report(rows, exclusions, points, path):
    with open(path, "w") as out:
        out.write(f"{'file':52} {'lines':>15} {'branches':>15}  lines with a miss\n")
        for r in rows:
            at = ",".join(str(n) for n in r["missed_at"][:40]) + (" ..." if len(r["missed_at"]) > 40 else "")
            out.write(f"{r['file']:52} {r['lines_hit']:5}/{r['lines']:<5} {percent(r['lines_hit'], r['lines']):4.0f}%"
                      f" {r['branches_hit']:5}/{r['branches']:<5} {percent(r['branches_hit'], r['branches']):4.0f}%  {at}\n")
        out.write("\nexclusions\n")
        for e in exclusions:
            if e.get("point"):
                continue
            span = f" (lines {e['span'][0]}-{e['span'][1]})" if e["span"] else ""
            out.write(f"  {e['text']}{span}: matched {e['used']}, {e['reason']}\n")
        out.write("\ncover points\n")
        for point in sorted(points):
            out.write(f"  {point} {points[point]}\n")
        out.write("\nplan cover points\n")
        unreachable = {e["point"]: e["reason"] for e in exclusions if e.get("point")}
        for point in PLAN_POINTS:
            state = f"reached {points[point]}" if points.get(point) else "not reached"
            why = f", excluded: {unreachable[point]}" if point in unreachable else ""
            out.write(f"  {point}: {state}{why}\n")


def check_points(points, exclusions):
    """Plan points that were not reached. An excluded point still fails if a run reaches it, so
    that its exclusion is dropped rather than kept beside a reached point."""
    unreachable = {}
    for row in exclusions:
        if row.get("point"):
            unreachable[row["point"]] = row
            row["used"] += 1
    problems = [f"cover point {p} not reached" for p in PLAN_POINTS if not points.get(p) and p not in unreachable]
    problems += [f"cover point {p} is excluded as unreachable but was reached {points[p]} times" for p in unreachable
                 if points.get(p)]
    fine = {p for p, n in points.items() if re.fullmatch(r"pps\.fine\d+", p) and n}
    if len(fine) < PPS_FINE_MIN:
        problems.append(f"only {len(fine)} distinct pps.fine codes reached, the plan asks for {PPS_FINE_MIN}")
    return problems


def unelaborated(rows, exclusions):
    """Sources of rtl/top.f with no coverage point and no exclusion row."""
    flist = []
    pending = [ROOT / "rtl" / "top.f"]
    while pending:
        for word in pending.pop().read_text().split():
            if word == "-f":
                continue
            if word.endswith(".f"):
                pending.append(ROOT / word)
            elif word.endswith(".sv"):
                flist.append(word)
    measured = {r["file"] for r in rows}
    problems = []
    for src in flist:
        if src in measured:
            continue
        row = excluded(exclusions, src, 0)
        if row and row["span"] is None:
            row["used"] += 1
        else:
            problems.append(f"{src} has no coverage point and no exclusion")
    return problems


def totals(rows):
    hit_l = sum(r["lines_hit"] for r in rows)
    total_l = sum(r["lines"] for r in rows)
    hit_b = sum(r["branches_hit"] for r in rows)
    total_b = sum(r["branches"] for r in rows)
    return (f"lines {percent(hit_l, total_l):.1f} % ({hit_l}/{total_l}), "
            f"branches {percent(hit_b, total_b):.1f} % ({hit_b}/{total_b})")


def main():
    global OUT
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", choices=BUILDS, action="append", help="build whose test runs are merged")
    parser.add_argument("--data", default=str(ROOT / "build" / "coverage" / "data"),
                        help="folder the test runs wrote their coverage files to (BG_COVERAGE_DIR)")
    parser.add_argument("--out", default=str(OUT), help="folder for the merged data and the report")
    parser.add_argument("--units-only", action="store_true",
                        help="run the unit testbenches alone, ahead of the test runs, for a later merge")
    args = parser.parse_args()
    OUT = Path(args.out).resolve()
    builds = list(dict.fromkeys(args.build or BUILDS))
    start = time.time()
    try:
        for tool in ("verilator", "verilator_coverage"):
            if not shutil.which(tool):
                raise Failure(f"{tool} not found")
        if args.units_only:
            OUT.mkdir(parents=True, exist_ok=True)
            _, problems = run_units(args.jobs)
            for problem in problems:
                print(f"FAIL coverage units: {problem}")
            return 1 if problems else 0
        exclusions = load_exclusions()
        OUT.mkdir(parents=True, exist_ok=True)
        data, points, problems = collect(Path(args.data).resolve(), builds)
        unit_data, unit_problems = run_units(args.jobs)
        problems += unit_problems

        # each build alone, then both builds and the unit testbenches together
        per_build = {}
        merged = []
        for build in builds:
            if not data[build]:
                raise Failure(f"no coverage files of the {build} build in {rel(args.data)}")
            dat, info = merge(build, data[build])
            merged.append(dat)
            per_build[build] = report(*parse_info(info), exclusions)[0]
        _, info = merge("merged", merged + unit_data, annotate=True)
        lines, branches = parse_info(info)
        rows, excluded_points = report(lines, branches, exclusions)
        if not rows:
            raise Failure("no rtl/ points in the coverage data")
        problems += unelaborated(rows, exclusions)
        problems += check_points(points, exclusions)
        problems += [f"exclusion on line {e['line']} of {rel(EXCLUDE_LIST)} matches nothing" for e in exclusions
                     if not e["used"]]
        write_report(rows, exclusions, points, OUT / "report.txt")

        total_l = sum(r["lines"] for r in rows)
        hit_l = sum(r["lines_hit"] for r in rows)
        total_b = sum(r["branches"] for r in rows)
        hit_b = sum(r["branches_hit"] for r in rows)
        if not total_b:
            raise Failure("no branch points in the coverage data")
        pl, pb = percent(hit_l, total_l), percent(hit_b, total_b)

        print(f"\nfewest branches covered (of {len(rows)} files, full table in {rel(OUT / 'report.txt')})")
        worst = sorted(rows, key=lambda r: r["branches_hit"] - r["branches"])[:10]
        for r in worst:
            print(f"  {r['file']:52} branches {r['branches_hit']}/{r['branches']}, missed {r['branches'] - r['branches_hit']}")
        runs = sum(len(d) for d in data.values())
        print(f"{runs} test runs and {len(unit_data)} unit testbenches, {excluded_points} points excluded, "
              f"{time.time() - start:.0f} s")
        for build in builds:
            print(f"{build} build alone: {totals(per_build[build])}")
        print(f"both builds and the unit testbenches: {totals(rows)}")
        if pl < MIN_PERCENT:
            problems.append(f"lines {pl:.1f} % below {MIN_PERCENT:.0f} %")
        if pb < MIN_PERCENT:
            problems.append(f"branches {pb:.1f} % below {MIN_PERCENT:.0f} %")
        if set(builds) != set(BUILDS):
            problems.append(f"only the {' and '.join(builds)} build measured")
    except (Failure, subprocess.CalledProcessError, OSError) as error:
        print(f"FAIL coverage: {error}")
        return 1
    for problem in problems:
        print(f"FAIL coverage: {problem}")
    if problems:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
