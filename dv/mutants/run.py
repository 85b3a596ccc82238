#!/usr/bin/python3
"""Apply each mutant of table.tsv to a copy of the tree and run the test that should catch it.

Only units listed in units.txt (those whose own tests pass) are run. A mutant is killed when its
test reports FAIL, which includes the testbench's cycle watchdog. A build error, a missing PASS/FAIL
line or a wall-clock time-out is no kill and counts as a failure of this check. A mutant that survives
passes only where the table's proof column names an equivalence proof and that proof ends in a pass
(team: the mutated module's netlist against the module as written, by the equivalence checker of
tools/tools.mk, and team-reduced the same in the reduced build's configuration; eqy: the committed
RTL job in proved/), or where waived.txt gives a reason.

A passed proof is written to proved/records.tsv with a digest of everything it read: the sources,
the mutated text, the job and the tools' versions. A later survivor whose digest matches its row
takes the record in place of the proof, because the same inputs give the same verdict; any other
survivor runs its proof.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "mutants"
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import SUITES, known_failures, load  # noqa: E402

RECORDS = HERE / "proved" / "records.tsv"
RECORDS_HEAD = ("# Written by dv/mutants/run.py: one row per surviving mutant whose equivalence proof passed,\n"
                "# with the digest of the proof's inputs. Commit it with the change that made the proof run.\n"
                "id\tproof\tdigest\n")


def rows():
    lines = (HERE / "table.tsv").read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, l.split("\t"))) for l in lines[1:] if l.strip()]


def waived():
    path = HERE / "waived.txt"
    if not path.exists():
        return {}
    out = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            ident, reason = line.split(None, 1)
            out[ident] = reason
    return out


def run(row, args):
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for part in ("rtl", "dv", "Makefile", "tools"):
        src = ROOT / part
        if src.is_dir():
            shutil.copytree(src, work / part, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy(src, work / part)
    target = work / row["file"]
    text = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(text) or row["old"] not in text[index]:
        return row, "error", "line is gone or no longer holds the old text"
    text[index] = text[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))
    # The steps that the test needs (a harness build) run with it, in the mutated copy
    steps = args.needs.get(row["test"], [])
    only = "^(" + "|".join(re.escape(name) for name in [row["test"]] + steps) + ")$"
    cmd = [sys.executable, "dv/run_tests.py", "--sim", args.sim, "--only", only, "--jobs", "1"]
    # MUTANTS_NICE lowers the priority of the test runs alone, so that they fill idle cores
    nice = int(os.environ.get("MUTANTS_NICE", "0"))
    if nice:
        cmd = ["nice", "-n", str(nice)] + cmd
    try:
        proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True, timeout=args.timeout,
                              env=os.environ)
    except subprocess.TimeoutExpired:
        return row, "error", "wall-clock time-out"
    out = proc.stdout
    (work / "log.txt").write_text(out + proc.stderr)
    if "0 passed, 0 failed" in out or "no test registered" in out:
        return row, "error", f"test {row['test']} not found"
    if "build failed" in out:
        return row, "error", "build failed"
    if "time-out" in out:
        return row, "error", "time-out"
    for step in steps:
        if not re.search(rf"^PASS \S+/{re.escape(step)} ", out, re.M):
            return row, "error", f"step {step} failed"
    if proc.returncode != 0 and re.search(rf"^FAIL \S+/{re.escape(row['test'])} ", out, re.M):
        return row, "killed", ""
    return row, "survived", ""


def prove(row, args):
    """Run the equivalence proof that the table names for a surviving mutant, or take its record: None
    where it names none."""
    how = row.get("proof", "")
    if how not in ("team", "team-reduced", "eqy"):
        return None
    try:
        digest = proof_digest(row, how, args.budget)
    except (RuntimeError, OSError, subprocess.CalledProcessError) as error:
        return False, f"inputs of the proof not read: {error}"
    if read_records().get(row["id"]) == (how, digest):
        return True, f"record {digest[:12]} of the proof matches the mutated text"
    ok, note = prove_rtl(row, args) if how == "eqy" else prove_netlist(row, args)
    if ok:
        write_record(row["id"], how, digest)
        note += f", record {digest[:12]} written"
    return ok, note


def read_records():
    if not RECORDS.exists():
        return {}
    out = {}
    for line in RECORDS.read_text().splitlines():
        if line.strip() and not line.startswith(("#", "id\t")):
            ident, how, digest = line.split("\t")
            out[ident] = (how, digest)
    return out


def write_record(ident, how, digest):
    records = read_records()
    records[ident] = (how, digest)
    rows = "".join(f"{i}\t{h}\t{d}\n" for i, (h, d) in sorted(records.items()))
    RECORDS.write_text(RECORDS_HEAD + rows)


def tool_versions(how):
    """Version lines of the proof's tools; a tool that does not answer fails the check."""
    if how == "eqy":
        commands = [["eqy", "--version"], ["yosys", "-V"]]
    else:
        # the equivalence flow's own tools are named in the tool include alone
        mk = ROOT / "build" / "mutants" / "versions.mk"
        mk.parent.mkdir(parents=True, exist_ok=True)
        mk.write_text(f"include {ROOT}/tools/tools.mk\n\nversions:\n\t@$(EQ_VERSIONS)\n")
        commands = [["make", "-s", "--no-print-directory", "-f", str(mk), "versions"]]
    lines = []
    for command in commands:
        proc = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if proc.returncode != 0 or not proc.stdout.strip():
            raise RuntimeError(f"no version from {' '.join(command)}")
        lines.append(proc.stdout.strip())
    return "\n".join(lines)


def proof_digest(row, how, budget):
    """Digest of every input of a survivor's proof: each source as written and as mutated, the job
    or the tool include and constraints, the budget and the tools' versions."""
    work = ROOT / "build" / "mutants" / row["id"]
    digest = hashlib.sha256(f"{how}\n{tool_versions(how)}\n{os.environ.get('FLOW_HOME', '')}\n".encode())

    def add(name, gold, gate):
        digest.update(f"{name}\n".encode())
        digest.update(gold.read_bytes())
        digest.update(b"\0")
        digest.update(gate.read_bytes())

    if how != "eqy":
        unit_list = f"rtl/{row['unit']}.f"
        files = subprocess.run([sys.executable, "syn/flatten.py", "--synthesis", unit_list], cwd=ROOT,
                               capture_output=True, text=True, check=True).stdout.split()
        macros = subprocess.run([sys.executable, "syn/flatten.py", "--macros", unit_list], cwd=ROOT,
                                capture_output=True, text=True, check=True).stdout.split()
        digest.update(f"{Path(row['file']).stem}\n{' '.join(macros)}\n{budget}\n".encode())
        for name in files:
            add(name, ROOT / name, work / name)
        for name in ("tools/tools.mk", "syn/bg_unit.sdc"):
            add(name, ROOT / name, ROOT / name)
    else:
        job = HERE / "proved" / f"{row['id']}.eqy"
        text = job.read_text()
        add(str(job.relative_to(ROOT)), job, job)
        names = ["rtl/bg_pkg.sv", row["file"]] + re.findall(r"\{root\}/(\S+)", text)
        for name in dict.fromkeys(names):
            add(name, ROOT / name, work / name)
    return digest.hexdigest()



def prove_netlist(row, args):
    # The mutated module is synthesized on its own and its netlist is proved against the module as
    # written. The commands come from the tool include, through a small makefile in the work folder.
    work = (ROOT / "build" / "mutants" / row["id"]).resolve()
    proof = work / "proof"
    shutil.rmtree(proof, ignore_errors=True)
    proof.mkdir(parents=True)
    unit_list = f"rtl/{row['unit']}.f"
    files = subprocess.run([sys.executable, "syn/flatten.py", "--synthesis", unit_list], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    macros = subprocess.run([sys.executable, "syn/flatten.py", "--macros", unit_list], cwd=ROOT,
                            capture_output=True, text=True, check=True).stdout.split()
    # team-reduced elaborates both sides in the reduced build's configuration, for a fault in a
    # branch that only that build has
    config = ["-D BG_BUILD_REDUCED", "-G CFG=bg_pkg::BG_CFG_REDUCED"] if row["proof"] == "team-reduced" else []
    (proof / "gold.f").write_text("".join(f"{ROOT / f}\n" for f in files) + "".join(f"{c}\n" for c in config))
    (proof / "gate.f").write_text("".join(f"{work / f}\n" for f in files) + "".join(f"{c}\n" for c in config))
    top = Path(row["file"]).stem
    call = ",".join([top, str(proof / "gold.f"), str(proof / "gate.f"), str(ROOT / "syn" / "bg_unit.sdc"),
                     str(proof), " ".join(macros), str(args.budget)])
    (proof / "prove.mk").write_text(f"include {ROOT}/tools/tools.mk\n\nprove:\n\t$(call EQ_PROVE,{call})\n")
    start = time.time()
    with subprocess.Popen(["make", "-s", "--no-print-directory", "-f", str(proof / "prove.mk"), "prove"],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          start_new_session=True) as proc:
        try:
            out, _ = proc.communicate(timeout=args.budget + 600)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.communicate()
            return False, "netlist proof: wall-clock time-out"
    (proof / "prove.log").write_text(out)
    lines = out.strip().splitlines()
    seen = lines[-1] if lines else "no output"
    return proc.returncode == 0, f"netlist proof: {seen}, exit {proc.returncode}, {time.time() - start:.0f} s"


def prove_rtl(row, args):
    job = HERE / "proved" / f"{row['id']}.eqy"
    if not job.exists():
        return False, f"no RTL proof job {job.name}"
    work = ROOT / "build" / "mutants" / row["id"]
    text = job.read_text().format(root=ROOT, pkg=ROOT / "rtl" / "bg_pkg.sv", gold=ROOT / row["file"],
                                  gate=work / row["file"])
    (work / "proof").mkdir(exist_ok=True)
    (work / "proof" / "job.eqy").write_text(text)
    start = time.time()
    try:
        proc = subprocess.run(["eqy", "-f", "job.eqy"], cwd=work / "proof", capture_output=True,
                              text=True, timeout=args.timeout)
    except (subprocess.TimeoutExpired, FileNotFoundError):
        return False, "RTL proof (eqy): time-out or missing tool"
    ok = proc.returncode == 0 and "DONE (PASS" in proc.stdout
    return ok, f"RTL proof (eqy): {'pass' if ok else 'failed or undecided'}, {time.time() - start:.0f} s"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--unit", action="append", help="run only these units' rows")
    parser.add_argument("--only", action="append", help="run only these rows, e.g. M36")
    parser.add_argument("--budget", type=int, default=300, help="wall-clock budget of a netlist proof in s")
    args = parser.parse_args()
    if args.sim != "verilator" and not os.environ.get("SIM_RUN_TEMPLATE"):
        # A mutant whose test cannot start would look killed
        sys.exit("mutants: no simulator command given (SIM_RUN_TEMPLATE); run them through make mutants")
    args.needs = {test.name: test.needs() for test in load(SUITES)}
    units_file = HERE / "units.txt"
    units = set(units_file.read_text().split()) if units_file.exists() else set()
    todo = [r for r in rows() if r["unit"] in units and (not args.unit or r["unit"] in args.unit)
            and (not args.only or r["id"] in args.only)]
    skip = waived()
    known = known_failures()
    passed = failed = listed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, why in pool.map(lambda r: run(r, args), todo):
            proof = prove(row, args) if verdict == "survived" else None
            is_waived = verdict == "survived" and proof is None and row["id"] in skip
            ok = verdict == "killed" or (proof is not None and proof[0]) or is_waived
            note = f"waived: {skip[row['id']]}" if is_waived else why
            if proof is not None:
                note = ("proved equivalent; " if proof[0] else "not proved; ") + proof[1]
            is_known = not ok and f"mutant-{row['id']}" in known
            tag = "PASS" if ok else ("KNOWN" if is_known else "FAIL")
            print(f"{tag} mutant-{row['id']} {row['unit']} {verdict} {note}".rstrip(), flush=True)
            passed += ok
            failed += not ok
            listed += is_known
    if not todo:
        print("no mutant enabled")
    print(f"{listed} of the failures are listed known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed > listed or not todo else 0


if __name__ == "__main__":
    sys.exit(main())
