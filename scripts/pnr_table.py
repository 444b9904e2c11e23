#!/usr/bin/env python3
"""Cells, area, utilization, slack and DRC count of each unit from make pnr.

Fails after the table on a negative setup, hold, recovery or removal slack, a
nonzero total negative slack, router DRC violations, a unit left at global
route, a module placed in mrt_top or mrt_port that is in no unit or a cell of
mrt_top or mrt_port themselves, and at once on a DRC count that differs from
the router's own or a Yosys run that fails."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

STEPS = {"route": "6", "grt": "5"}
FIGURE = re.compile(r"^mrt (cells|macros|area|utilization) ([0-9.]+)$")
SLACK = re.compile(r"^mrt (setup|hold) (WC|BC) (\S+) (-?\d+|none)$")
TNS = re.compile(r"^mrt (setup|hold)_tns (WC|BC) (-?\d+)$")
RESET = re.compile(r"^mrt (recovery|removal) (WC|BC) (-?\d+|none)$")
SETTING = re.compile(r"^[A-Z][A-Z0-9_]*=[^\s:]+$")
ROUTE_DRC = "detailedroute__route__drc_errors"
MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(mrt_\w+)\s*(?:#\s*\(|\w+\s*\()", re.MULTILINE)
DRC_LINE = re.compile(r"^(violation type: .+|\s*srcs:.*|\s*bbox = .*|\s*congestion information:.*|\s*)$")

# mrt_top and mrt_port only connect units, so any cell of their own is laid out
# in no unit. Yosys names the elaborated ports mrt_port$<instance path>.
HOLDERS = ("mrt_top", "mrt_port")
HOLDER_CELLS = " ".join(f"{holder}/t:$* {holder}$*/t:$*" for holder in HOLDERS)


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def read_blocks(path, selected):
    blocks = []
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if len(fields) < 2 or fields[1] not in STEPS:
                fail(f"{path}:{number}: expected a unit and route or grt: {line.strip()}")
            for setting in fields[2:]:
                if not SETTING.match(setting):
                    fail(f"{path}:{number}: expected VAR=value: {setting}")
            if not selected or fields[0] in selected:
                blocks.append((fields[0], fields[1]))
    missing = set(selected) - {unit for unit, _ in blocks}
    if missing:
        fail(f"not in {path}: {' '.join(sorted(missing))}")
    return blocks


def uncovered(file_list, units):
    """Modules placed in mrt_top or mrt_port that no unit lays out."""
    children = {}
    with open(file_list) as listing:
        sources = [line.strip() for line in listing if line.strip()[:1] not in ("", "+", "#")]
    for source in sources:
        with open(source) as verilog:
            text = verilog.read()
        module = MODULE.search(text)
        if not module:
            fail(f"{source}: no module")
        children[module.group(1)] = set(INSTANCE.findall(text))
    missing = []
    for holder in HOLDERS:
        if holder not in children:
            fail(f"{file_list}: no {holder}")
        for module in sorted(children[holder] - set(units) - set(HOLDERS)):
            missing.append(f"{module} in {holder}")
    return missing


def holder_cells(file_list):
    """Cells that mrt_top and mrt_port hold outside their unit instances."""
    with tempfile.TemporaryDirectory() as folder:
        listing = os.path.join(folder, "cells.txt")
        script = (f"read_slang -Irtl/include -f {file_list} --top mrt_top --keep-hierarchy; "
                  f"hierarchy -top mrt_top; proc; opt_clean; select -write {listing} {HOLDER_CELLS}")
        try:
            run = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
        except OSError as error:
            fail(f"yosys: {error}")
        if run.returncode != 0 or not os.path.exists(listing):
            fail(f"yosys did not list the cells of mrt_top and mrt_port:\n{run.stdout}{run.stderr}")
        with open(listing) as cells:
            return [cell.strip() for cell in cells if cell.strip()]


def read_unit(path):
    figures = {}
    setup = {}
    hold = {}
    if not os.path.exists(path):
        fail(f"missing report {path}")
    with open(path) as report:
        text = report.read()
    if text and not text.endswith("\n"):
        fail(f"{path}: cut short inside its last line")
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        match = FIGURE.match(line)
        if match:
            figures[match.group(1)] = float(match.group(2))
            continue
        match = SLACK.match(line)
        if match:
            check, _, clock, slack = match.groups()
            if slack != "none":
                (setup if check == "setup" else hold)[clock] = int(slack)
            continue
        match = TNS.match(line)
        if match:
            figures[match.group(1) + "_tns"] = int(match.group(3))
            continue
        match = RESET.match(line)
        if match:
            figures[match.group(1)] = None if match.group(3) == "none" else int(match.group(3))
            continue
        fail(f"{path}:{number}: unparsed line: {line}")
    for name in ("cells", "macros", "area", "utilization", "setup_tns", "hold_tns",
                 "recovery", "removal"):
        if name not in figures:
            fail(f"{path}: no {name} figure")
    if not setup or not hold:
        fail(f"{path}: no setup or hold slack")
    return figures, setup, hold


def count_drc(path):
    if not os.path.exists(path):
        fail(f"missing report {path}")
    count = 0
    with open(path) as report:
        for number, line in enumerate(report, 1):
            if not DRC_LINE.match(line.rstrip("\n")):
                fail(f"{path}:{number}: unparsed line: {line.strip()}")
            count += line.startswith("violation type:")
    return count


# An empty DRC report also means a clean route, so the count is held against
# the router's own figure in the metrics of its step.
def route_drc(path):
    if not os.path.exists(path):
        fail(f"missing log {path}")
    with open(path) as log:
        try:
            metrics = json.load(log)
        except ValueError as error:
            fail(f"{path}: unparsable: {error}")
    if not isinstance(metrics, dict) or type(metrics.get(ROUTE_DRC)) is not int:
        fail(f"{path}: no {ROUTE_DRC} figure")
    return metrics[ROUTE_DRC]


def worst(slacks):
    clock = min(slacks, key=slacks.get)
    text = f"{slacks[clock]:+,}"
    return f"{text} ({clock})" if len(slacks) > 1 else text


def signed(slack):
    return "no paths" if slack is None else f"{slack:+,}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", default="syn/pnr_blocks.txt")
    parser.add_argument("--work", default="build/pnr", help="folder of the unit runs")
    parser.add_argument("--rtl", default="rtl/mrt.f", help="file list of the design")
    parser.add_argument("units", nargs="*", help="only these units")
    args = parser.parse_args()

    print("| Unit | Step | Cells | Area (um2) | Utilization | Worst setup WC (ps) "
          "| Total setup WC (ps) | Worst hold BC (ps) | Recovery WC (ps) | Removal BC (ps) | DRC |")
    print("|---|---|---|---|---|---|---|---|---|---|---|")
    failures = []
    for unit, step in read_blocks(args.blocks, args.units):
        base = os.path.join(args.work, unit, "reports", "asap7", unit, "base")
        figures, setup, hold = read_unit(os.path.join(base, f"{STEPS[step]}_mrt_unit.rpt"))
        drc = None
        if step == "route":
            drc = count_drc(os.path.join(base, "5_route_drc.rpt"))
            log = os.path.join(args.work, unit, "logs", "asap7", unit, "base", "5_2_route.json")
            routed = route_drc(log)
            if routed != drc:
                fail(f"{unit}: {drc:,} violations in 5_route_drc.rpt and {routed:,} in {log}")
        cells = f"{int(figures['cells']):,}"
        if figures["macros"]:
            cells += f" ({int(figures['macros'])} macros)"
        print(f"| {unit} | {'routed' if step == 'route' else 'global route'} | {cells} "
              f"| {figures['area']:,.0f} | {figures['utilization']:.0f} % | {worst(setup)} "
              f"| {figures['setup_tns']:,} | {worst(hold)} | {signed(figures['recovery'])} "
              f"| {signed(figures['removal'])} | {'not routed' if drc is None else f'{drc:,}'} |")

        slacks = [("setup", min(setup.values())), ("hold", min(hold.values())),
                  ("total setup", figures["setup_tns"]), ("total hold", figures["hold_tns"]),
                  ("recovery", figures["recovery"]), ("removal", figures["removal"])]
        failures += [f"{unit}: {name} slack {slack:+,} ps" for name, slack in slacks
                     if slack is not None and slack < 0]
        if drc:
            failures.append(f"{unit}: DRC violations after detailed route: {drc:,}")
        if drc is None:
            failures.append(f"{unit}: left at global route")

    listed = [unit for unit, _ in read_blocks(args.blocks, [])]
    failures += [f"{module}: in no unit of {args.blocks}"
                 for module in uncovered(args.rtl, listed)]
    held = {}
    for cell in holder_cells(args.rtl):
        held.setdefault(cell.split("/")[0], []).append(cell.split("/", 1)[1])
    failures += [f"{holder}: {len(cells):,} cells of its own, in no unit (such as {', '.join(cells[:3])})"
                 for holder, cells in sorted(held.items())]

    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
