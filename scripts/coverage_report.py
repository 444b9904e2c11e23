#!/usr/bin/env python3
"""Line, branch and cover point report of the RTL from the coverage data of make test."""

# What the figures count, from Verilator's points (page v_line, v_branch and v_user):
#   line   a source line of rtl/*.v or rtl/include/*.vh named in the S field of a line or
#          branch point. It is hit when every point naming it has a nonzero count, summed
#          over instances and runs.
#   branch one v_branch point (an if, else or case arm, an implied else included), summed
#          over instances and runs. Points of different builds at the same file, line,
#          column and kind are one branch.
#   cover  a v_user point whose label is a cp_ name of doc/test_plan.rst, summed over
#          instances and runs.

import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LIMIT = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
SOURCE = re.compile(r"^rtl/(include/\w+\.vh|\w+\.v)$")
PLAN_ROW = re.compile(r"^\s*(?:\*\s+-\s+|\|\s*)?``(cp_\w+)``")
WRAPPERS = {"sync", "rst", "cdc", "ram", "clkgate"}

failures = []


def fail(message):
    failures.append(message)
    print("FAIL " + message)


def unit_of(path):
    if path.startswith("rtl/include/"):
        return "include"
    name = Path(path).stem.split("_")[1]
    if name in WRAPPERS:
        return "wrappers"
    if name in ("port", "top"):
        return "top"
    return name


def span_of(source, where):
    """Lines of 'first-last', or of the function of that name up to its endfunction."""
    if where[0].isdigit():
        first, _, last = where.partition("-")
        return range(int(first), int(last or first) + 1)
    rows = source.read_text().splitlines()
    for start, row in enumerate(rows):
        if re.match(rf"^\s*function\b.*\b{where}\s*;", row):
            for end in range(start, len(rows)):
                if re.match(r"^\s*endfunction\b", rows[end]):
                    return range(start + 1, end + 2)
    return range(0)


def read_exclusions(path):
    """file -> set of excluded lines, from lines 'rtl/file.v:first[-last] reason' or
    'rtl/file.v:function reason'."""
    excluded = defaultdict(set)
    if not path.exists():
        fail(f"missing {path.relative_to(ROOT)}")
        return excluded
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        match = re.match(r"^(rtl/\S+):(\d+(?:-\d+)?|[A-Za-z_]\w*)\s+(\S.*)$", text)
        if not match or not SOURCE.match(match[1]) or not (ROOT / match[1]).exists():
            fail(f"{path.name}:{number}: unparsed or unknown file: {text}")
            continue
        lines = span_of(ROOT / match[1], match[2])
        if not lines:
            fail(f"{path.name}:{number}: no function {match[2]} in {match[1]}")
        excluded[match[1]].update(lines)
    return excluded


def read_points(path, lines, branches, covers):
    try:
        text = path.read_text()
    except (OSError, UnicodeDecodeError) as error:
        fail(f"unreadable {path}: {error}")
        return
    rows = text.splitlines()
    if not rows or not rows[0].startswith("# SystemC::Coverage"):
        fail(f"{path}: not a coverage data file")
        return
    for row in rows[1:]:
        match = POINT.match(row)
        if not match:
            fail(f"{path}: unparsed line: {row[:120]}")
            return
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
        count = int(match[2])
        kind = fields.get("t")
        if kind == "user":
            covers[fields.get("o", "")] += count
            continue
        source = fields.get("f", "")
        if kind not in ("line", "branch") or not SOURCE.match(source):
            continue
        point = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        if kind == "branch":
            branches[point] += count
        spans = [item for item in fields.get("S", "").split(",") if item]
        for span in spans:
            first, _, last = span.partition("-")
            for line in range(int(first), int(last or first) + 1):
                lines[(source, line)].setdefault(point, 0)
                lines[(source, line)][point] += count


def main():
    out = ROOT / (sys.argv[1] if len(sys.argv) > 1 else "build/tests")
    results = out / "results.txt"
    data = out / "coverage"
    if not results.exists() or not data.is_dir():
        fail(f"no results or coverage data in {out}, run make test first")
        return 1
    known = set()
    known_path = ROOT / "dv/tests/known_failing.txt"
    if known_path.exists():
        known = {row.split()[0] for row in known_path.read_text().splitlines() if row.strip() and not row.startswith("#")}

    # one data file per run
    files = []
    runs = [row.split() for row in results.read_text().splitlines() if row.strip()]
    if not runs:
        fail(f"no runs in {results}")
    for verdict, run, *_ in runs:
        path = data / (run.replace("/", ".", 1) + ".dat")
        if path.exists():
            files.append(path)
        elif verdict != "PASS" and run in known:
            print(f"NOTE {run} is known failing and wrote no coverage data")
        else:
            fail(f"missing coverage data of {run}")

    lines = defaultdict(dict)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for path in files:
        read_points(path, lines, branches, covers)

    # merged data and annotated sources for reading the misses
    merged = out / "coverage_merged.dat"
    command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in files]
    if files and subprocess.run(command, capture_output=True).returncode != 0:
        fail("verilator_coverage could not merge the data files")
    elif files:
        subprocess.run(["verilator_coverage", "--annotate", str(out / "coverage_annotated"),
                        "--annotate-min", "1", str(merged)], capture_output=True, cwd=ROOT)

    excluded = read_exclusions(ROOT / "dv/tests/coverage_exclusions.txt")
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, line), points in lines.items():
        if line in excluded[source]:
            continue
        per_file[source][0] += all(points.values())
        per_file[source][1] += 1
    for (source, line, *_), count in branches.items():
        if line in excluded[source]:
            continue
        per_file[source][2] += count > 0
        per_file[source][3] += 1
    shipped = [line.strip() for line in (ROOT / "rtl/mrt.f").read_text().splitlines()]
    for source in shipped:
        if source.endswith(".v") and source not in per_file:
            print(f"NOTE {source} has no line or branch points")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def show(name, figures):
        line_share, branch_share = percent(*figures[0:2]), percent(*figures[2:4])
        print(f"{name:<24} {figures[0]:>6}/{figures[1]:<6} {line_share:6.1f} %"
              f" {figures[2]:>6}/{figures[3]:<6} {branch_share:6.1f} %")
        return line_share, branch_share

    print(f"{'unit, file':<24} {'lines':>20} {'branches':>22}")
    units = defaultdict(lambda: [0, 0, 0, 0])
    for source in sorted(per_file, key=lambda source: (unit_of(source), source)):
        show("  " + Path(source).name, per_file[source])
        units[unit_of(source)] = [a + b for a, b in zip(units[unit_of(source)], per_file[source])]
    print()
    for unit in sorted(units):
        line_share, branch_share = show(unit, units[unit])
        if line_share < LIMIT or branch_share < LIMIT:
            fail(f"unit {unit} below {LIMIT:.0f} % of lines or branches")
    total = [sum(figures[index] for figures in units.values()) for index in range(4)]
    line_share, branch_share = show("total", total)
    if line_share < LIMIT or branch_share < LIMIT:
        fail(f"total below {LIMIT:.0f} % of lines or branches")

    # cover points of the test plan
    plan = ROOT / "doc/test_plan.rst"
    if not plan.exists():
        fail("missing doc/test_plan.rst")
    else:
        names = []
        for row in plan.read_text().splitlines():
            match = PLAN_ROW.match(row)
            if match and match[1] not in names:
                names.append(match[1])
        if not names:
            fail("no cp_ cover points in doc/test_plan.rst")
        print()
        for name in names:
            if name not in covers:
                fail(f"cover point {name} is not in the coverage data")
            else:
                print(f"{name:<40} {covers[name]:>10}")
                if covers[name] == 0:
                    fail(f"cover point {name} never hit")

    print(f"{len(files)} data files, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
