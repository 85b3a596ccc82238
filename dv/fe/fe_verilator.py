#!/usr/bin/python3
"""Build and run tb_fe_burst under Verilator, with the runner's Verilator options, so that the
bench of consecutive strobes also runs there when the suite runs on the team simulator.

Usage: fe_verilator.py NAME SEED
"""

import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


def main(name, seed):
    work = ROOT / "build" / "verilator" / name
    work.mkdir(parents=True, exist_ok=True)
    vectors = work / "vectors.txt"
    steps = [
        [sys.executable, str(ROOT / "dv" / "fe" / "fe_gen.py"), str(vectors), "3"],
        shlex.split(run_tests.VERILATOR_BUILD.format(
            defines=f"-GVECS='\"{vectors}\"'", flist="dv/fe/tb_fe_burst.f", top="tb_fe_burst",
            dir=work)),
        shlex.split(run_tests.VERILATOR_RUN.format(dir=work, seed=seed)),
    ]
    text = ""
    for step in steps:
        result = subprocess.run(step, cwd=ROOT, capture_output=True, text=True)
        text = result.stdout + result.stderr
        print(text, end="")
        if result.returncode != 0:
            print(f"FAIL {name}: {Path(step[0]).name} exited with {result.returncode}")
            return 1
    if "PASS tb_fe_burst" not in text.splitlines():
        print(f"FAIL {name}: no PASS line from the bench")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2] if len(sys.argv) > 2 else "1"))
