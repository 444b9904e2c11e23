#!/usr/bin/env python3
"""Deliberate one-line faults in the unit RTL, drawn once and run against the unit testbenches."""

import argparse
import concurrent.futures
import hashlib
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = "dv/tests/mutants.tsv"
WRAPPERS = {"mrt_sync", "mrt_rst_sync", "mrt_cdc_bus", "mrt_ram_sp", "mrt_clkgate"}
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test"]
MAX_WAIVED = 2

# A line is control logic when it holds an if or case condition, is a case
# item, assigns a name with one of these words (sb_tx_count, rx_valid,
# state_next) or assigns a truth value (1'b0, 1'b1, or an expression with &&,
# ||, !, ==, !=, < or >). A line continuing a statement is control when the
# statement's first line is or when it holds such an expression itself. Every
# other mutable line is datapath.
CONTROL_WORDS = {
    "state", "valid", "ready", "ptr", "pointer", "cnt", "count", "en", "req",
    "ack", "grant", "busy", "done", "lock", "locked", "timer", "wait", "take",
    "full", "empty", "head", "tail", "stall", "credit", "credits", "pending",
    "base", "next",
}

SKIP_START = re.compile(
    r"(module|endmodule|input|output|inout|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|task|endtask|generate|endgenerate|always|initial|for|"
    r"begin|end|endcase)\b|[)`.]"
)
INSTANCE = re.compile(r"[A-Za-z_]\w*\s+(#|[A-Za-z_]\w*\s*\()")
KEYWORDS = {"if", "else", "case", "casez", "assign", "wire", "default"}

# fault operators: name, pattern, replacement
OPERATORS = [
    ("eq", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne", re.compile(r"!=(?!=)"), "=="),
    ("lt", re.compile(r"(?<![<])<(?![<=])"), "<="),
    ("gt", re.compile(r"(?<![>=-])>(?![>=])"), ">="),
    ("ge", re.compile(r"(?<![>])>="), ">"),
    ("add", re.compile(r"(?<![+])\+(?![+:])"), "-"),
    ("sub", re.compile(r"(?<![-])-(?![-:>])"), "+"),
    ("land", re.compile(r"&&"), "||"),
    ("lor", re.compile(r"\|\|"), "&&"),
    ("and", re.compile(r"(?<![&~])&(?!&)"), "|"),
    ("or", re.compile(r"(?<![|~])\|(?!\|)"), "&"),
    ("xor", re.compile(r"(?<![~])\^(?!~)"), "|"),
    ("not", re.compile(r"~(?![&|^])"), ""),
    ("lnot", re.compile(r"!(?!=)"), ""),
]
LITERAL = re.compile(r"(?<![\w'])(\d+)'([bdhBDH])([0-9a-fA-F_]+)\b")
TRUTH = re.compile(r"&&|\|\||!|==|[<>]")
RESET = re.compile(r"\s*!?\s*\w*rst\w*\s*$")
INDEX = re.compile(r"\[\s*([A-Za-z_]\w*|\d+)\s*\]")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def code_part(line, in_comment):
    """Line text outside comments, and whether a block comment stays open."""
    code = ""
    rest = line
    while rest:
        if in_comment:
            end = rest.find("*/")
            if end < 0:
                return code, True
            rest = rest[end + 2:]
            in_comment = False
            continue
        match = re.search(r"//|/\*", rest)
        if not match:
            return code + rest, False
        code += rest[:match.start()]
        if match.group() == "//":
            return code, False
        rest = rest[match.end():]
        in_comment = True
    return code, in_comment


def condition_span(text):
    """Span of the condition of a leading if or else if, inside its parentheses."""
    match = re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", text)
    if not match:
        return None
    depth = 1
    for pos in range(match.end(), len(text)):
        depth += {"(": 1, ")": -1}.get(text[pos], 0)
        if depth == 0:
            return match.end(), pos
    return None


def faults(code):
    """Every (start, end, replacement) fault that fits this line."""
    # part-select bounds are left alone, since a wider select is mostly cut back on assignment
    ranges = [m.span() for m in re.finditer(r"\[[^\[\]]*[^+\-\[\]]:[^\[\]]*\]", code)]
    found = []
    for _, pattern, replacement in OPERATORS:
        found += [(m.start(), m.end(), replacement) for m in pattern.finditer(code)]

    for m in LITERAL.finditer(code):
        width, base, digits = m.groups()
        digits = digits.replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base.lower()]) ^ 1
        text = format(value, {"b": "b", "d": "d", "h": "x"}[base.lower()])
        if base.lower() != "d":
            text = text.zfill(len(digits))
        found.append((m.start(), m.end(), f"{width}'{base}{text}"))

    for m in INDEX.finditer(code):
        inner = m.group(1)
        if inner.isdigit():
            number = int(inner)
            shifted = str(number - 1 if number > 0 else 1)
        else:
            shifted = f"{inner} + 1"
        found.append((m.start(1), m.end(1), shifted))

    span = condition_span(code)
    if span and code[span[0]:span[1]].strip() not in ("1'b0", "1'b1"):
        found.append((span[0], span[1], "1'b0"))
        found.append((span[0], span[1], "1'b1"))
    return [f for f in found if not any(low <= f[0] < high for low, high in ranges)]


def assigned_name(code):
    """Name assigned first on the line, the text left of it and the value."""
    span = condition_span(code)
    rest = code[span[1] + 1:] if span else code
    match = re.search(r"(?<![=!<>])(<=|=)(?!=)", rest)
    if not match:
        return None, rest, ""
    left = re.sub(r"\[[^\]]*\]", "", rest[:match.start()])
    names = re.findall(r"[A-Za-z_]\w*", left)
    return (names[-1] if names else ""), left, rest[match.end():]


def line_class(head, code):
    if re.match(r"(if|case|casez)\s*\(", head) or re.search(r":\s*begin$", head):
        return "control"
    name, left, right = assigned_name(code)
    if name is None:
        return None
    if ":" in left and "?" not in left:
        return "control"
    if CONTROL_WORDS & set(name.lower().split("_")):
        return "control"
    if TRUTH.search(right) or re.match(r"\s*1'b[01]\s*;", right):
        return "control"
    return "datapath"


def candidate_lines(path):
    """(line number, code, class) of every line that can take a fault."""
    in_comment = False
    in_skip = False
    reset_depth = 0
    depth = 0
    carried = "datapath"
    result = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code, in_comment = code_part(line, in_comment)
        code = code.rstrip()
        stripped = code.strip()
        if not stripped:
            continue
        if in_skip:
            in_skip = not stripped.endswith(";")
            continue

        # reset values are mostly overwritten before use, so reset branches are passed over
        if reset_depth:
            for word in re.findall(r"\b(begin|end)\b", code):
                if reset_depth:
                    reset_depth += 1 if word == "begin" else -1
            if reset_depth or not re.match(r"end\s+else\s+if\b", stripped):
                continue

        # declarations, instances and block keywords take no fault
        head = re.sub(r"^(end\s+)?(else\s+)?", "", stripped)
        words = head.split() or [""]
        declared_wire = words[0] == "wire" and "=" in head
        instance = INSTANCE.match(head) and words[0] not in KEYWORDS
        if not head.startswith("if") and not declared_wire and (
                SKIP_START.match(head) or instance or words[0] == "wire" or not head):
            opens = not re.match(r"(end|begin|endcase|always|initial|for|generate|endgenerate|else)\b", stripped)
            in_skip = opens and not stripped.endswith(";")
            continue

        kind = line_class(head, code) if depth == 0 else None
        if kind is None:
            kind = "control" if carried == "control" or TRUTH.search(code) else "datapath"
        depth = max(0, depth + code.count("(") - code.count(")"))
        carried = kind if depth or not stripped.endswith(";") else "datapath"
        span = condition_span(code)
        if span and RESET.match(code[span[0]:span[1]]):
            reset_depth = len(re.findall(r"\bbegin\b", code[span[1]:]))
            continue
        if "$" in stripped or "\t" in line:
            continue
        if faults(code):
            result.append((number, code, kind))
    return result


def unit_of(path):
    parts = path.stem.split("_")
    return "_".join(parts[:2])


def unit_files(units):
    files = {}
    for path in sorted((ROOT / "rtl").glob("mrt_*.v")):
        if path.stem in WRAPPERS:
            continue
        unit = unit_of(path)
        if units and unit not in units:
            continue
        files.setdefault(unit, []).append(path)
    return files


def testbench_for(unit, path):
    """tb_<unit> when it exists, else the smallest unit testbench that lists the file."""
    name = f"tb_{unit[4:]}"
    if (ROOT / f"dv/tb/{name}.f").exists() and (ROOT / f"dv/tests/{name}.runs").exists():
        return name
    listed = []
    for file_list in sorted((ROOT / "dv/tb").glob("tb_*.f")):
        entries = file_list.read_text().split()
        if f"rtl/{path.name}" in entries and (ROOT / f"dv/tests/{file_list.stem}.runs").exists():
            listed.append((sum(e.startswith("rtl/") for e in entries), file_list.stem))
    return min(listed)[1] if listed else None


def read_table(table):
    rows = []
    if table.exists():
        for line in table.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                fields = line.split("\t")
                if len(fields) != len(COLUMNS):
                    fail(f"{table}: unparsed row: {line}")
                rows.append(dict(zip(COLUMNS, fields)))
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        fail(f"{table}: repeated ids")
    return rows


def seeded_bytes(seed, label, size):
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest()
        counter += 1
    return bytes(stream)


def shuffle(items, seed, label):
    """shuf permutation of the items, driven by a byte stream made from the seed."""
    with tempfile.TemporaryDirectory() as scratch:
        items_path = Path(scratch) / "items"
        source_path = Path(scratch) / "source"
        items_path.write_text("".join(f"{item}\n" for item in items))
        source_path.write_bytes(seeded_bytes(seed, label, 64 * len(items) + 4096))
        picked = subprocess.run(
            ["shuf", f"--random-source={source_path}", str(items_path)],
            capture_output=True, text=True)
    if picked.returncode != 0:
        fail(f"shuf: {picked.stderr.strip()}")
    return picked.stdout.splitlines()


def compiles(row):
    with tempfile.TemporaryDirectory() as scratch:
        dest = Path(scratch) / "tree"
        if apply_row(dict(zip(COLUMNS, ["draw"] + row)), dest):
            return False
        bench = row[-1].split("/")[0]
        lint = subprocess.run(
            ["verilator", "--lint-only", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", bench, "-f", f"dv/tb/{bench}.f"], cwd=dest, capture_output=True)
    return lint.returncode == 0


def new_lines(path, commit):
    """Numbers of the lines of the file on the new side of git diff -U0 against the commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True)
    if diff.returncode != 0:
        fail(f"git diff {commit}: {diff.stderr.strip()}")
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.M):
        numbers.update(range(int(start), int(start) + int(count or 1)))
    return numbers


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}
    units = {u if u.startswith("mrt_") else f"mrt_{u}" for u in args.units.split(",")} if args.units else set()
    files = unit_files(units)
    if units - files.keys():
        fail(f"no RTL for {', '.join(sorted(units - files.keys()))}")

    # --files narrows the draw to the named RTL files
    if args.files:
        named = {name.strip() for name in args.files.split(",") if name.strip()}
        known = {f"rtl/{path.name}" for paths in files.values() for path in paths}
        if named - known:
            fail(f"not a unit RTL file: {', '.join(sorted(named - known))}")
        files = {unit: [path for path in paths if f"rtl/{path.name}" in named] for unit, paths in files.items()}
        files = {unit: paths for unit, paths in files.items() if paths}

    candidates = {"control": [], "datapath": []}
    for unit, paths in files.items():
        for path in paths:
            test = testbench_for(unit, path)
            if not test:
                fail(f"no unit testbench lists rtl/{path.name}; leave {unit} out with --units")
            changed = new_lines(path, args.since) if args.since else None
            for number, code, kind in candidate_lines(path):
                relative = f"rtl/{path.name}"
                if changed is not None and number not in changed:
                    continue
                if (relative, code.strip()) not in taken:
                    candidates[kind].append(f"{unit}\t{relative}\t{number}\t{test}")

    # faults that do not compile are passed over
    wanted = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    new_rows = []
    for kind, count in wanted.items():
        drawn = []
        for item in shuffle(candidates[kind], args.seed, kind):
            if len(drawn) == count:
                break
            unit, relative, number, test = item.split("\t")
            line = (ROOT / relative).read_text().splitlines()[int(number) - 1]
            code = code_part(line, False)[0].rstrip()
            chooser = random.Random(f"{args.seed}:{relative}:{number}")
            start, end, replacement = chooser.choice(faults(code))
            row = [unit, kind, relative, number, code.strip(), (code[:start] + replacement + code[end:]).strip(), test]
            if compiles(row):
                drawn.append(row)
        if len(drawn) < count:
            fail(f"only {len(drawn)} {kind} faults compile, {count} wanted")
        for row in drawn:
            new_rows.append([f"M{next_id:03d}"] + row)
            next_id += 1

    command = f"scripts/mutants.py draw {args.count} --seed {args.seed}"
    if args.units:
        command += f" --units {args.units}"
    if args.files:
        command += f" --files {args.files}"
    if args.since:
        command += f" --since {args.since}"
    with table.open("a") as out:
        if not rows:
            out.write("# Deliberate test bugs: each row is one faulty RTL line. scripts/mutants.py run\n")
            out.write("# applies a row to its own copy of the tree, never to the product RTL, and\n")
            out.write("# expects the named test (tb or tb/run) to fail. Faults that did not compile\n")
            out.write("# were passed over, and the class follows the rule in scripts/mutants.py.\n")
        out.write(f"# drawn with {command} ({new_rows[0][0]} to {new_rows[-1][0]})\n")
        if not rows:
            out.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            out.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {table}")


def copy_tree(dest, test):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for folder in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / folder, dest / folder)
    shutil.copy2(ROOT / "Makefile", dest / "Makefile")

    # a single run: keep only its line in the copied run list
    if "/" in test:
        bench, run = test.split("/", 1)
        runs = dest / f"dv/tests/{bench}.runs"
        kept = [line for line in runs.read_text().splitlines() if line.split(" ", 1)[0] == run]
        if not kept:
            return False
        runs.write_text("\n".join(kept) + "\n")
    return True


def run_test(dest, test, timeout, keep):
    """Run the test in a copy: passed, failed, timeout, no build or no test."""
    # Build with the options and the object cache of make test, so that only the files
    # of the faulty module are compiled again.
    env = dict(os.environ, BUILD_DIR="build/tests", JOBS="2", RUN_TIMEOUT=str(timeout),
               LONG="1" if "/" in test else "0", COVERAGE="1")
    env.setdefault("CACHE_DIR", str(ROOT / "build/ccache"))
    process = subprocess.Popen(["scripts/run_tests.sh", test.split("/")[0]], cwd=dest, env=env,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "timeout", ""
    (dest / "runner.log").write_text(output)

    results = dest / "build/tests/results.txt"
    codes = {}
    if results.exists():
        for line in results.read_text().splitlines():
            fields = line.split()
            codes[fields[1]] = fields[-1]
    if not keep:
        for build in (dest / "build/tests").glob("tb_*"):
            for item in build.iterdir():
                if item.name != "build.log":
                    shutil.rmtree(item) if item.is_dir() else item.unlink()

    failed = [line.split()[1] for line in output.splitlines() if line.startswith("FAIL  ")]
    if "BUILD FAILED" in output:
        return "no build", ""
    if process.returncode == 0 and not failed:
        return "passed", ""
    if not failed:
        return "no test", ""
    if all(codes.get(run) == "rc=124" for run in failed):
        return "timeout", ""
    more = f" and {len(failed) - 1} more" if len(failed) > 1 else ""
    return "failed", f"by {failed[0]}{more}"


def locate(row, root):
    """Line number of the row's old text in its file, or why it cannot be placed.

    The text is looked up among the lines a fault can be drawn from, so a reset
    value with the same text does not make it ambiguous. The line column is only
    a hint, since the RTL keeps moving under the table."""
    path = root / row["file"]
    if not path.exists():
        return None, "gone"
    found = [number for number, code, _ in candidate_lines(path) if code.strip() == row["old"]]
    if not found:
        return None, "gone"
    if len(found) > 1:
        return None, f"ambiguous at lines {', '.join(map(str, found))}"
    return found[0], None


def apply_row(row, dest):
    """Copy the tree and put the fault in; None when done, else why not."""
    if not copy_tree(dest, row["test"]):
        return "no test"
    number, problem = locate(row, dest)
    if problem:
        return problem
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    line = lines[number - 1].rstrip("\n")
    code = code_part(line, False)[0].rstrip()
    indent = line[:len(line) - len(line.lstrip())]
    comment = line[len(code):] if line.startswith(code) else ""
    lines[number - 1] = indent + row["new"] + comment + "\n"
    path.write_text("".join(lines))
    row["at"] = number
    return None


def judge(row, out, timeout, keep, baseline):
    dest = out / row["id"]
    problem = apply_row(row, dest)
    if problem:
        return problem, ""
    started = time.monotonic()
    outcome, detail = run_test(dest, row["test"], timeout, keep)
    detail = f"{time.monotonic() - started:.0f} s {detail}"
    base = baseline.result()
    if base != "passed":
        return "base fails", f"unmutated {row['test']}: {base}"
    return {"failed": "killed", "passed": "survived"}.get(outcome, outcome), detail


def recorded_baseline(test, results):
    """Outcome of the unmutated test from a make test results file, None when not there."""
    entries = [line.split()[:2] for line in results.read_text().splitlines() if line.strip()]
    if "/" in test:
        verdicts = [verdict for verdict, run in entries if run == test]
    else:
        verdicts = [verdict for verdict, run in entries if run.startswith(test + "/")]
    if not verdicts:
        return None
    return "passed" if all(verdict == "PASS" for verdict in verdicts) else "failed"


def fresh(results):
    """True when the results file is newer than every source it was made from."""
    sources = [ROOT / "scripts/run_tests.sh", ROOT / "scripts/model_bundles.py"]
    for folder in ("rtl", "dv"):
        sources += [path for path in (ROOT / folder).rglob("*") if path.is_file()]
    return results.exists() and results.stat().st_mtime > max(path.stat().st_mtime for path in sources)


def baseline_run(test, out, timeout, keep):
    dest = out / ("base-" + test.replace("/", "-"))
    if not copy_tree(dest, test):
        return "no test"
    return run_test(dest, test, timeout, keep)[0]


def read_waived(table, rows):
    """Rows allowed to survive, from mutants_waived.txt next to the table."""
    path = table.parent / "mutants_waived.txt"
    waived = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                fields = line.split(None, 1)
                if len(fields) < 2:
                    fail(f"{path}: no reason given for {fields[0]}")
                waived[fields[0]] = fields[1]
    if len(waived) > MAX_WAIVED:
        fail(f"{path} lists {len(waived)} rows, at most {MAX_WAIVED} allowed")
    unknown = set(waived) - {row["id"] for row in rows}
    if unknown:
        fail(f"{path} names rows not in the table: {', '.join(sorted(unknown))}")
    return waived


def run(args):
    table = Path(args.table)
    rows = read_table(table)
    if not rows:
        fail(f"no rows in {table}")
    waived = read_waived(table, rows)
    known = {row["id"] for row in rows}
    missing = set(args.ids) - known
    if missing:
        fail(f"not in the table: {', '.join(sorted(missing))}")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    # waived rows are only placed, unless named
    bad = 0
    if not args.ids:
        for row in rows:
            if row["id"] in waived:
                number, problem = locate(row, ROOT)
                bad += problem is not None
                print(f"{row['id']} {problem or 'waived':<10} {row['unit']} {row['file']}:{number or row['line']} "
                      f"not run: {waived[row['id']]}")
        rows = [row for row in rows if row["id"] not in waived]
    if args.units:
        units = {u if u.startswith("mrt_") else f"mrt_{u}" for u in args.units.split(",")}
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        fail("no rows selected")

    out = Path(args.out).resolve()
    most = max(1, (os.cpu_count() or 2) // 2)
    jobs = min(args.jobs or most, most)
    counts = {"killed": 0, "survived": 0, "other": 0}
    # the unmutated tests: taken from a fresh make test when it ran them, else run here
    results = Path(args.baseline) if args.baseline else None
    if results and not fresh(results):
        print(f"{results} is missing or older than the sources, so the unmutated tests run here")
        results = None
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        baselines = {}
        for test in sorted({row["test"] for row in rows}):
            recorded = recorded_baseline(test, results) if results else None
            if recorded:
                baselines[test] = concurrent.futures.Future()
                baselines[test].set_result(recorded)
            else:
                baselines[test] = pool.submit(baseline_run, test, out, args.timeout, args.keep)
        futures = {pool.submit(judge, row, out, args.timeout, args.keep, baselines[row["test"]]): row
                   for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, detail = future.result()
            kind = verdict if verdict in counts else "other"
            counts[kind] += 1
            note = f" (waived: {waived[row['id']]})" if row["id"] in waived else ""
            if kind != "killed" and row["id"] not in waived:
                bad += 1
            print(f"{row['id']} {verdict:<10} {row['unit']} {row['class']} {row['file']}:{row.get('at', row['line'])} "
                  f"{row['test']} {detail.strip()}{note}".rstrip(), flush=True)

    print(f"{counts['killed']} killed, {counts['survived']} survived, {counts['other']} other")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / TABLE))
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--units", default="")
    draw_parser.add_argument("--files", default="", help="comma-separated RTL files, for example rtl/mrt_lrx_fix.v")
    draw_parser.add_argument("--since", default="", help="only lines added or changed since this commit")
    draw_parser.add_argument("--table", default=argparse.SUPPRESS)

    run_parser = commands.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--table", default=argparse.SUPPRESS)
    run_parser.add_argument("--out", default=str(ROOT / "build/mutants"))
    run_parser.add_argument("--jobs", type=int, default=0)
    run_parser.add_argument("--timeout", type=int, default=1200)
    run_parser.add_argument("--keep", action="store_true")
    run_parser.add_argument("--baseline", default="")

    args = parser.parse_args()
    if args.command == "draw":
        if args.count < 1:
            fail("draw at least one row")
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
