#!/usr/bin/python3
"""Run the gate-level reset check on a netlist of bg_top, or with --mutant on a copy of the
testbench that plants one cycle of X, which must then fail."""
import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TB = ROOT / "dv/netlist/bg_xcheck_tb.sv"
TOP = "bg_xcheck_tb"
CELL_FAMILIES = ["AO", "INVBUF", "OA", "SEQ", "SIMPLE"]

# One cycle of X on bit 0 of the strobe divider's counter, after the second strobe
PLANT = """
  // Planted fault
  initial begin
    wait (strobes == 2);
    @(posedge clk);
    #0.5;
    force u_dut.\\{flop} .QN = 1'bx;
    @(posedge clk);
    #0.5;
    release u_dut.\\{flop} .QN;
  end

endmodule
"""


def cell_models():
    home = os.environ.get("FLOW_HOME")
    if not home:
        sys.exit("xcheck: FLOW_HOME is not set")
    folder = Path(home) / "platforms/asap7/verilog/stdcell"
    files = []
    for family in CELL_FAMILIES:
        found = sorted(folder.glob(f"asap7sc7p5t_{family}_RVT_TT_*.v"))
        if not found:
            sys.exit(f"xcheck: no {family} cell models in {folder}")
        files.append(found[0])
    files.append(folder / "empty.v")
    return files


def macro_models():
    listed = (ROOT / "rtl/lib/macros/models.f").read_text().split()
    return [ROOT / f for f in listed]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--netlist", required=True)
    ap.add_argument("--out", default="build/netlist/xcheck")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--mutant", action="store_true")
    a = ap.parse_args()

    template = os.environ.get("GATE_SIM_TEMPLATE")
    if not template:
        sys.exit("xcheck: GATE_SIM_TEMPLATE is not set")
    netlist = Path(a.netlist).resolve()
    if not netlist.is_file():
        sys.exit(f"xcheck: netlist {netlist} not found")
    out = Path(a.out).resolve() / ("mutant" if a.mutant else "clean")
    out.mkdir(parents=True, exist_ok=True)

    tb = TB
    if a.mutant:
        text = TB.read_text()
        cut = text.rstrip().rfind("endmodule")
        if cut < 0:
            sys.exit("xcheck: no endmodule in the testbench")
        # the flop's name carries the cell type that synthesis chose for it
        flops = sorted(set(re.findall(r"\\(u_tbase\.div_count_q\[0\]\$_\w+) ", netlist.read_text())))
        if len(flops) != 1:
            sys.exit(f"xcheck: {len(flops)} flops of the divider's bit 0 in the netlist, one expected")
        tb = out / TB.name
        tb.write_text(text[:cut].rstrip() + "\n" + PLANT.replace("{flop}", flops[0]))

    flist = out / "files.f"
    flist.write_text("\n".join(str(f) for f in cell_models() + macro_models() + [netlist, tb]) + "\n")
    cmd = template.format(flist=flist, top=TOP, dir=out / "cache", seed=a.seed)
    start = time.time()
    run = subprocess.run(shlex.split(cmd), cwd=ROOT, capture_output=True, text=True)
    seconds = time.time() - start
    log = run.stdout + run.stderr
    (out / "run.log").write_text(log)

    summary = re.search(r"^xcheck: (\d+) cycles checked after reset, (\d+) with an unknown control, (\d+) strobes$",
                        log, re.M)
    release = re.search(r"^xcheck: (\d+) unknown bits on .* at release$", log, re.M)
    first_strobe = re.search(r"^xcheck: first strobe in cycle (\d+) after reset$", log, re.M)
    unknown = re.findall(r"cycle (\d+) after reset: (\w+) is ([01xzXZ]+)", log)
    verdict = "PASS xcheck" in log and "FAIL xcheck" not in log
    if not (summary and release and first_strobe):
        print(f"FAIL netlist-xcheck{'-mutant' if a.mutant else ''}: summary lines missing (exit {run.returncode}), "
              f"log in {out / 'run.log'}")
        return 1
    cycles, unknown_cycles, strobes = (int(g) for g in summary.groups())
    figures = (f"{cycles} cycles checked, {unknown_cycles} with an unknown control, {strobes} strobes "
               f"(first in cycle {first_strobe.group(1)}), {release.group(1)} unknown data output bits "
               f"at release, {seconds:.0f} s")

    if a.mutant:
        if run.returncode != 0 and unknown and not verdict:
            first = unknown[0]
            print(f"PASS netlist-xcheck-mutant: planted X caught, first at cycle {first[0]} on {first[1]} ({figures})")
            return 0
        print(f"FAIL netlist-xcheck-mutant: planted X not caught (exit {run.returncode}; {figures}), "
              f"log in {out / 'run.log'}")
        return 1

    if run.returncode == 0 and verdict and not unknown and unknown_cycles == 0:
        print(f"PASS netlist-xcheck: {figures}")
        return 0
    print(f"FAIL netlist-xcheck: exit {run.returncode}; {figures}; log in {out / 'run.log'}")
    for line in log.splitlines():
        if "rror" in line:
            print("  " + line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
