#!/usr/bin/python3
"""Print one row of layout figures per unit from the flow's reports and judge each unit:
make pnr-report [UNIT=...]"""
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_LINE = re.compile(r"^(\S+) \((\S+)\)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
HEADER = re.compile(r"^((max_delay/setup|min_delay/hold) group \S+|\s*Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+|No paths found\.|)$")
MARK = re.compile(r"^(worst|failing) (setup|hold) (WC|BC)$")
UNROUTED = re.compile(r"^unrouted nets (\d+)$")
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
PORT_DELAY = re.compile(r"^set_(input|output)_delay \S+ .*-(min|max) .*\[get_ports \{(\S+)\}\]$")
CLOCK_PORT = re.compile(r"^create_clock .*\[get_ports \{(\S+)\}\]$")


class ReportError(Exception):
    pass


def metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as err:
        raise ReportError(f"{path}: {err}") from err


def metric(table, key, path):
    if key not in table:
        raise ReportError(f"{path}: no {key}")
    try:
        value = float(table[key])
    except (TypeError, ValueError) as err:
        raise ReportError(f"{path}: {key} is not a number: {table[key]!r}") from err
    if not math.isfinite(value):
        raise ReportError(f"{path}: {key} is {value}")
    return value


def count(table, key, path):
    value = metric(table, key, path)
    if value < 0 or value != int(value):
        raise ReportError(f"{path}: {key} is not a count: {value}")
    return int(value)


def slack_figures(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slacks, block, unrouted = {}, None, None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.rstrip()
        mark = MARK.match(line)
        if mark:
            block = mark.groups()
            slacks.setdefault(block, [])
            continue
        found = UNROUTED.match(line)
        if found:
            unrouted = int(found.group(1))
            continue
        found = PATH_LINE.match(line)
        if found and block:
            slacks[block].append(float(found.group(5)))
            continue
        if HEADER.match(line):
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {line}")
    figures = {}
    for check in CHECKS:
        for corner in CORNERS:
            worst = slacks.get(("worst", check, corner))
            failing = slacks.get(("failing", check, corner))
            if not worst or failing is None:
                raise ReportError(f"{path}: no {check} section for {corner}")
            figures[check, corner] = (min(worst), sum(s for s in failing if s < 0))
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    return figures, unrouted


def port_bits(netlist, unit):
    if not netlist.is_file():
        raise ReportError(f"missing {netlist}")
    bits, inside = [], False
    for line in netlist.read_text().splitlines():
        if line.startswith(f"module {unit} "):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        found = PORT_DECL.match(line) if inside else None
        if found:
            direction, msb, lsb, name = found.groups()
            if msb is None:
                bits.append(name)
            else:
                low, high = sorted((int(msb), int(lsb)))
                bits += [f"{name}[{i}]" for i in range(low, high + 1)]
    if not bits:
        raise ReportError(f"{netlist}: no ports of {unit}")
    return bits


def port_check(sdc, netlist, unit):
    # Every port but the clock needs its own minimum and maximum delay
    if not sdc.is_file():
        raise ReportError(f"missing {sdc}")
    delays, clocks = {}, set()
    for line in sdc.read_text().splitlines():
        found = PORT_DELAY.match(line)
        if found:
            delays.setdefault(found.group(3), set()).add(found.group(2))
            continue
        found = CLOCK_PORT.match(line)
        if found:
            clocks.add(found.group(1))
    ports = [p for p in port_bits(netlist, unit) if p not in clocks]
    missing = [p for p in ports if delays.get(p) != {"min", "max"}]
    if missing:
        raise ReportError(f"{sdc}: {len(missing)} of {len(ports)} ports without both a minimum "
                          f"and a maximum delay, first {missing[0]}")
    return len(ports)


def wall_minutes(folder):
    wall = folder / "wall_s"
    if not wall.is_file():
        return "-"
    try:
        return f"{int(wall.read_text()) / 60:.1f}"
    except ValueError as err:
        raise ReportError(f"{wall}: {err}") from err


def misses(slacks, drc, unrouted):
    # The targets: no negative slack at either corner, no router violation, every net routed
    found = []
    for check in CHECKS:
        for corner in CORNERS:
            worst, total = slacks[check, corner]
            if worst < 0:
                found.append(f"{check} slack {worst:.1f} ps at {corner} ({total:.1f} ps in total)")
    if drc:
        found.append(f"{drc} router violations")
    if unrouted:
        found.append(f"{unrouted} unrouted nets")
    return found


def unit_row(folder):
    unit = folder.name
    logs = folder / "flow" / "logs" / "asap7" / unit / "base"
    reports = folder / "flow" / "reports" / "asap7" / unit / "base"
    final = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    cells = metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json")
    macros = metric(final, "finish__design__instance__count__macros", logs / "6_report.json")
    area = metric(final, "finish__design__instance__area", logs / "6_report.json")
    util = metric(final, "finish__design__instance__utilization", logs / "6_report.json")
    drc = count(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")
    if "detailedroute__route__drc_errors_not_counted" in route:
        drc += count(route, "detailedroute__route__drc_errors_not_counted", logs / "5_2_route.json")
    slacks, unrouted = slack_figures(reports / "6_figures.rpt")
    results = folder / "flow" / "results" / "asap7" / unit / "base"
    ports = port_check(results / "6_final.sdc", results / "6_final.v", unit)
    minutes = wall_minutes(folder)
    row = [unit, f"{cells:.0f}", f"{macros:.0f}", f"{area:.0f}", f"{100 * util:.1f}"]
    for check in CHECKS:
        for corner in CORNERS:
            worst, total = slacks[check, corner]
            row += [f"{worst:.1f}", f"{total:.1f}"]
    missed = misses(slacks, drc, unrouted)
    row += [str(drc), str(unrouted), str(ports), minutes, "FAIL" if missed else "pass"]
    return row, missed


def main():
    head = ["unit", "cells", "macros", "area_um2", "util_%"]
    for check in CHECKS:
        for corner in CORNERS:
            head += [f"{check}_ws_{corner}", f"{check}_tns_{corner}"]
    head += ["drc", "unrouted", "ports_min_max", "wall_min", "result"]
    rows, faults = [head], []
    for arg in sys.argv[1:]:
        unit = Path(arg).name
        try:
            row, missed = unit_row(Path(arg))
        except ReportError as err:
            faults.append(f"{unit}: {err}")
            continue
        rows.append(row)
        faults += [f"{unit}: {miss}" for miss in missed]
    widths = [max(len(r[i]) for r in rows) for i in range(len(head))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    for fault in faults:
        print(f"FAIL {fault}", file=sys.stderr)
    return 1 if faults or len(rows) == 1 else 0


if __name__ == "__main__":
    sys.exit(main())
