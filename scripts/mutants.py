#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, and run them on copies of the tree."""

import argparse
import concurrent.futures
import json
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNITS = ["ingest", "xform", "tapdet", "refill", "seq", "mem", "out", "csr"]
UNIT_TESTS = {"xform": "tb_xform", "tapdet": "tb_tapdet"}
DEFAULT_TEST = "tb_top/default"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "result", "waiver"]
MAX_WAIVED = 2
PROOF_TEST = "make equiv"

HEADER = """\
# Mutant table. Every row is a deliberate test bug: a one-line fault in the RTL
# that scripts/mutants.py applies to a copy of the tree under build/mutants/,
# never to the design itself. The rows were drawn with shuf from a seeded
# random source and are run by make mutants. make mutants-draw drew M01 to
# M31 across the units. make mutants-draw-lines drew M32 to M43 from the new
# lines listed in dv/mutant_lines.txt, and all twelve fell in
# tce_ingest_detect.sv, which holds most of those lines. make
# mutants-draw-groups then drew M44 on from the same lines with a stated count
# per file (tce_seq, tce_ingest_detect_near and the power sums of tce_ingest),
# so that each of these files has rows of its own.
# A group of six for tce_tapdet.sv, added later, drew M52 to M57 from the
# lines of its tests beyond the prefix. The noise and excess tests moved those
# lines, and the group drew M58 to M63 from the lines of these tests. When
# the floor tests replaced those, the group drew M64 to M69 from their lines.
# test names the runs that must catch the fault, as scripts/run_tests.py
# selections separated by spaces (tb_xform, tb_top/default/<case>), or make
# equiv for a row that is proved equivalent with eqy (formal/eqy/tce_mut_<id>.eqy).
# result is killed (a failed check, assertion or the cycle watchdog),
# equivalent (proved), survived, not-equivalent, no-build, timeout, line-gone
# or error. A survivor gets a new test or an equivalence proof, or a waiver
# with its reason in the last column (at most two in the table).
"""

SKIP_START = re.compile(
    r"^\s*((module|endmodule|import|input|output|inout|parameter|localparam|typedef|logic|bit|int|"
    r"genvar|function|endfunction|task|endtask|package|endpackage|endcase|generate|endgenerate)\b|"
    r"(end|begin|else|end else)\s*(begin)?\s*(:\s*\w+)?\s*$|`|\)|\(|\.|default:\s*;)")
SKIP_ANY = re.compile(r"\b(initial|final|for)\b|i_rst_n|\$(error|fatal|display|info|warning)")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence)\b|\|->|\|=>|##|"
                       r"\$(past|rose|fell|stable)")
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|state|valid|ready|==|!=|(?<=\s)(<|>|>=)(?=\s)")


def literal_increment(match):
    width, signed, base, digits = match.group(1), match.group(2), match.group(3).lower(), match.group(4)
    digits = digits.replace("_", "")
    if not re.fullmatch(r"[0-9a-f]+", digits):
        return None
    value = int(digits, {"d": 10, "h": 16, "b": 2, "o": 8}[base]) + 1
    if width:
        value %= 1 << int(width)
    text = {"d": str(value), "h": f"{value:x}", "b": f"{value:b}", "o": f"{value:o}"}[base]
    return f"{width or ''}'{signed}{match.group(3)}{text}"


def inverted_condition(code, start):
    """The condition of the if at start, wrapped in !( ), or None when its parentheses do not close."""
    opening = code.index("(", start)
    depth = 0
    for position in range(opening, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            return opening, position + 1, f"(!{code[opening:position + 1]})"
    return None


# Fault operators: name, pattern, and the replacement of a match
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", lambda m: "!="),
    ("ne-to-eq", r"!=(?!=)", lambda m: "=="),
    ("lt-to-le", r"(?<=\s)<(?=\s)", lambda m: "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", lambda m: ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", lambda m: ">"),
    ("add-to-sub", r"(?<=\s)\+(?=\s)", lambda m: "-"),
    ("sub-to-add", r"(?<=\s)-(?=\s)", lambda m: "+"),
    ("and-to-or", r"(?<=\s)&(?=\s)", lambda m: "|"),
    ("or-to-and", r"(?<=\s)\|(?=\s)", lambda m: "&"),
    ("land-to-lor", r"&&", lambda m: "||"),
    ("lor-to-land", r"\|\|", lambda m: "&&"),
    ("drop-not", r"!(?=[\w(])", lambda m: ""),
    ("constant-plus-one", r"(\d+)?'([sS]?)([dDhHbBoO])([0-9a-fA-F_]+)", literal_increment),
    ("constant-plus-one", r"(?<![\w'.\[:$])\d+(?![\w'.\]:])", lambda m: str(int(m.group(0)) + 1)),
    ("index-changed", r"(?<=[\w\]])\[(\d+)\]",
     lambda m: f"[{int(m.group(1)) - 1 if int(m.group(1)) > 0 else 1}]"),
    ("reset-value", r"(?<=<= )('0|'1|1'b0|1'b1)(?=;)",
     lambda m: {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}[m.group(1)]),
    ("condition-inverted", r"\bif \(", None),
]


def faults(code):
    """Every (operator, start, end, replacement) that applies to a line of code."""
    found = []
    for name, pattern, replace in OPERATORS:
        for match in re.finditer(pattern, code):
            if replace is None:
                edit = inverted_condition(code, match.start())
                if edit:
                    found.append((name,) + edit)
                continue
            text = replace(match)
            if text is not None:
                found.append((name, match.start(), match.end(), text))
    return found


def split_comment(line):
    position = line.find("//")
    return (line, "") if position < 0 else (line[:position], line[position:])


def unit_files(root, unit):
    """A unit's module files. Its packages hold types and constant tables, and are left out."""
    list_path = root / f"rtl/tce_{unit}.f"
    if not list_path.is_file():
        return []
    files = []
    for line in list_path.read_text().splitlines():
        line = re.sub(r"//.*|#.*", "", line).strip()
        if line and not line.startswith(("-", "+")) and not line.endswith("_pkg.sv"):
            files.append(line)
    return files


def candidates(root):
    """(unit, file, line number, kind) of every line that can carry a fault."""
    found = []
    for unit in UNITS:
        for path in unit_files(root, unit):
            skipping = 0
            in_assertion = False
            for number, line in enumerate((root / path).read_text().splitlines(), start=1):
                code = split_comment(line)[0]
                stripped = code.strip()
                if re.match(r"`ifn?def", stripped):
                    skipping += 1 if skipping or "SYNTHESIS" in stripped else 0
                    continue
                if stripped.startswith("`endif") and skipping:
                    skipping -= 1
                    continue
                if in_assertion:
                    in_assertion = not stripped.endswith(";")
                    continue
                if ASSERTION.search(code):
                    in_assertion = not stripped.endswith(";")
                    continue
                if skipping or SKIP_ANY.search(code) or not stripped or SKIP_START.match(code):
                    continue
                operators = {fault[0] for fault in faults(code)}
                kind = "control" if CONTROL.search(code) else "data"

                # A data register's reset value is mostly overwritten before use, so such a
                # line is drawn only when it carries another fault too
                if operators and (kind == "control" or operators != {"reset-value"}):
                    found.append((unit, path, number, kind))
    return found


def read_table(path):
    rows = []
    if not path.is_file():
        return rows
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) < len(COLUMNS):
            fields += [""] * (len(COLUMNS) - len(fields))
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"mutant table: cannot parse line: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row[column]).replace("\t", " ") for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def table_path(name):
    path = Path(name)
    return path if path.is_absolute() else ROOT / path


def anchor(row):
    """The number of the line that holds the row's old text, nearest its recorded number, or None."""
    source = ROOT / row["file"]
    lines = source.read_text().splitlines() if source.is_file() else []
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda match: abs(match - int(row["line"])))


def line_ranges(name):
    """(file, first, last) of every range in a list of file:first-last lines."""
    ranges = []
    for text in table_path(name).read_text().splitlines():
        text = re.sub(r"#.*", "", text).strip()
        if not text:
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", text)
        if not match:
            raise SystemExit(f"mutants draw: cannot parse line range: {text}")
        first = int(match.group(2))
        ranges.append((match.group(1), first, int(match.group(3) or first)))
    return ranges


def shuffled(keys, count, source, what):
    """count of the keys, drawn by shuf from the seeded source."""
    if count <= 0:
        return []
    if len(keys) < count:
        print(f"mutants draw: only {len(keys)} {what} lines for {count} rows")
    if not keys:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as listing:
        listing.write("\n".join(keys) + "\n")
    drawn = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", listing.name],
                           check=True, capture_output=True, text=True).stdout.split()
    Path(listing.name).unlink()
    return drawn


def draw_groups(groups, ranges, rows, pool, source):
    """(kind, key) picks that bring each file of groups up to its stated count of rows."""
    wanted = []
    for text in groups.split():
        path, _, count = text.rpartition(":")
        if not path or not count.isdigit():
            raise SystemExit(f"mutants draw: cannot parse group {text}, expected file:count")
        if not any(path in unit_files(ROOT, unit) for unit in UNITS):
            raise SystemExit(f"mutants draw: group {path} is no unit's RTL file")
        wanted.append((path, int(count)))

    # Rows already on a group's lines count towards it, so a second run adds nothing
    def inside(path, number):
        return not ranges or any(path == file and first <= number <= last for file, first, last in ranges)

    held = {path: [row for row in rows if row["file"] == path and inside(path, int(row["line"]))]
            for path, _ in wanted}
    needed = {path: max(0, count - len(held[path])) for path, count in wanted}
    available = {(path, kind): [f"{path}:{number}" for _, file, number, entry_kind in pool
                                if file == path and entry_kind == kind]
                 for path, _ in wanted for kind in ("control", "data")}

    # Half of the group rows go on control lines. Each file starts at half its own rows, within
    # what its candidates allow, and the files then give or take control rows in the listed
    # order until the total is half, because a file can have lines of one kind only.
    total = sum(count for _, count in wanted)
    control_target = total // 2 - sum(row["kind"] == "control" for path in held for row in held[path])
    low = {path: max(0, needed[path] - len(available[(path, "data")])) for path in needed}
    high = {path: min(needed[path], len(available[(path, "control")])) for path in needed}
    control = {path: min(max(needed[path] // 2, low[path]), high[path]) for path in needed}
    for path, _ in wanted:
        gap = control_target - sum(control.values())
        control[path] = min(max(control[path] + gap, low[path]), high[path])

    picks = []
    for path, _ in wanted:
        for kind, count in (("control", control[path]), ("data", needed[path] - control[path])):
            keys = available[(path, kind)]
            picks += [(kind, key) for key in shuffled(keys, count, source, f"{path} {kind}")]
    return picks


def draw(args):
    table = table_path(args.table)
    rows = read_table(table)

    # Rows keep their faults and move with their lines, and a row leaves only when its line is gone
    kept = []
    for row in rows:
        number = anchor(row)
        if number is None:
            print(f"mutants draw: {row['id']} leaves the table, {row['file']}:{row['line']} is gone")
            continue
        if number != int(row["line"]):
            print(f"mutants draw: {row['id']} moves from {row['file']}:{row['line']} to line {number}")
        row["line"] = number
        kept.append(row)
    rows = kept
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [entry for entry in candidates(ROOT) if (entry[1], entry[2]) not in taken]

    # A later draw can be held to the lines of new logic
    ranges = []
    if args.lines:
        ranges = line_ranges(args.lines)
        known = {path for unit in UNITS for path in unit_files(ROOT, unit)}
        for path, first, last in ranges:
            if path not in known:
                raise SystemExit(f"mutants draw: {path} in {args.lines} is no unit's RTL file")
        pool = [entry for entry in pool
                if any(entry[1] == path and first <= entry[2] <= last for path, first, last in ranges)]
    if not pool:
        raise SystemExit("mutants draw: no candidate line in the units' RTL files")

    # Seeded byte stream for shuf, so the draw can be repeated
    work = ROOT / "build/mutants"
    work.mkdir(parents=True, exist_ok=True)
    source = work / "random-source"
    source.write_bytes(random.Random(args.seed).randbytes(1 << 20))

    if args.groups:
        picks = draw_groups(args.groups, ranges, rows, pool, source)
    else:
        control_target = args.count // 2
        needed = {
            "control": max(0, control_target - sum(row["kind"] == "control" for row in rows)),
            "data": max(0, args.count - control_target - sum(row["kind"] == "data" for row in rows)),
        }
        picks = []
        for kind, count in needed.items():
            keys = [f"{path}:{number}" for unit, path, number, entry_kind in pool if entry_kind == kind]
            picks += [(kind, key) for key in shuffled(keys, count, source, kind)]

    units = {(path, number): unit for unit, path, number, _ in pool}
    next_id = max([int(row["id"].lstrip("M")) for row in rows] + [0]) + 1
    for kind, key in picks:
        path, number = key.rsplit(":", 1)
        number = int(number)
        line = (ROOT / path).read_text().splitlines()[number - 1]
        code, comment = split_comment(line)
        chooser = random.Random(f"{args.seed}:{key}")
        options = faults(code)
        operator = chooser.choice(sorted({option[0] for option in options}))
        name, start, end, text = chooser.choice([option for option in options if option[0] == operator])
        mutated = code[:start] + text + code[end:] + comment
        unit = units[(path, number)]
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number, "kind": kind,
                     "operator": operator, "old": line.strip(), "new": mutated.strip(),
                     "test": UNIT_TESTS.get(unit, DEFAULT_TEST), "result": "", "waiver": ""})
        next_id += 1
    write_table(table, rows)
    print(f"mutants draw: {len(picks)} rows added, {len(rows)} in {args.table}")


def run_tests(root, tests, jobs, build_dir="build", cases_from=None):
    """Runs the tests in root with quick builds. Returns the process and the summary of its runs."""
    command = [sys.executable, str(root / "scripts/run_tests.py"), "--root", str(root), "-j", str(jobs),
               "--build-dir", build_dir, "--quick-build"]
    if cases_from:
        command += ["--cases-from", str(cases_from), "--first-failure"]
    # One compiler cache for every copy, so unchanged modules are not compiled again
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build/ccache")))
    summary = root / build_dir / "test/summary.json"
    summary.unlink(missing_ok=True)
    process = subprocess.run(command + tests, cwd=root, env=env, capture_output=True, text=True)
    results = json.loads(summary.read_text()) if summary.is_file() else []
    return process, results


def verdict(results):
    """The mutant's result from the runs of its catching test."""
    if not results:
        return "error"
    if any(result["category"] == "build" for result in results):
        return "no-build"
    if any(result["status"] == "FAIL" and result["category"] in ("checks", "watchdog", "assertion", "crash")
           for result in results):
        return "killed"
    if any(result["category"] == "timeout" for result in results):
        return "timeout"
    if any(result["status"] == "FAIL" for result in results):
        return "error"
    return "survived"


def mutate(row, copy_root):
    """Writes the row's file with its fault under copy_root, or returns None when its line is gone."""
    number = anchor(row)
    if number is None:
        return None
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target = copy_root / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(lines))
    return number


def prove(row, jobs):
    """Runs the row's eqy proof of the original file against the faulty copy in build/equiv/<id>."""
    config = ROOT / f"formal/eqy/tce_mut_{row['id'].lower()}.eqy"
    if shutil.which("eqy") is None:
        print(f"{row['id']}: eqy not found on PATH")
        return "error"
    if not config.is_file():
        print(f"{row['id']}: {config.relative_to(ROOT)} is missing")
        return "error"
    work = ROOT / "build/equiv" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    number = mutate(row, work)
    if number is None:
        return "line-gone"
    row["line"] = number
    process = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(config)],
                             cwd=ROOT, capture_output=True, text=True)
    (work / "eqy.log").write_text(process.stdout + process.stderr)
    if process.returncode == 0 and "DONE (PASS" in process.stdout:
        return "equivalent"
    if "DONE (FAIL" in process.stdout:
        return "not-equivalent"
    print(process.stdout[-2000:] + process.stderr[-2000:])
    return "error"


def prove_rows(args):
    """make equiv: the eqy proofs of the rows whose test is make equiv."""
    rows = [row for row in read_table(table_path(args.table)) if row["test"] == PROOF_TEST
            and (not args.ids or row["id"] in args.ids.split(","))]
    if not rows:
        raise SystemExit(f"equiv: no row of {args.table} is proved by {PROOF_TEST}")
    failed = 0
    for row in rows:
        result = prove(row, args.jobs)
        print(f"equiv {row['id']} {row['file']}:{row['line']} {row['operator']}: {result}", flush=True)
        failed += result != "equivalent"
    return 1 if failed else 0


def run(args):
    table = table_path(args.table)
    if not table.is_file():
        raise SystemExit(f"mutants: {args.table} does not exist, run make mutants-draw first")
    rows = read_table(table)
    units = args.units.split()
    selected = [row for row in rows if (not units or row["unit"] in units)
                and (not args.ids or row["id"] in args.ids.split(","))]
    if not selected:
        raise SystemExit(f"mutants: no row of the units '{args.units}' in {args.table}")

    # The catching tests must pass on the unchanged tree, or a kill means nothing. This run
    # also fills the compiler cache that the copies' builds draw on.
    baseline_dir = "build/mutants/baseline"
    tests = sorted({test for row in selected if row["test"] != PROOF_TEST for test in row["test"].split()})
    if tests:
        started = time.monotonic()
        baseline, results = run_tests(ROOT, tests, args.jobs, baseline_dir)
        print(f"mutants: catching tests on the unchanged tree in {time.monotonic() - started:.0f} s",
              flush=True)
        if baseline.returncode != 0:
            print(baseline.stdout)
            raise SystemExit("mutants: the catching tests fail on the unchanged tree")

    # Rows run JOBS at a time with one job each, because a copy's build is mostly serial
    table_lock = threading.Lock()

    def finish(row, text):
        with table_lock:
            print(text, flush=True)
            write_table(table, rows)

    def run_row(row):
        started = time.monotonic()
        if row["test"] == PROOF_TEST:
            row["result"] = prove(row, 1)
            finish(row, f"{row['id']} {row['file']}:{row['line']} {row['operator']}: {row['result']}"
                        f"  [{time.monotonic() - started:.0f} s]")
            return

        # Edits above a drawn line move it, so the nearest line with its text is taken
        copy = ROOT / "build/mutants" / row["id"]
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
        number = mutate(row, copy)
        if number is None:
            row["result"] = "line-gone"
            finish(row, f"{row['id']} {row['file']}:{row['line']}: line-gone")
            return
        row["line"] = number

        process, results = run_tests(copy, row["test"].split(), 1, cases_from=ROOT / baseline_dir / "cases")
        seconds = time.monotonic() - started
        (copy / "run.log").write_text(process.stdout + process.stderr)
        row["result"] = verdict(results)
        failing = [result["name"] + ": " + result["detail"] for result in results if result["status"] == "FAIL"]
        builds = copy / "build/test/builds.json"
        built = sum(json.loads(builds.read_text()).values()) if builds.is_file() else 0.0
        ran = sum(result.get("seconds", 0.0) for result in results)
        if not args.keep:
            shutil.rmtree(copy / "build/tb", ignore_errors=True)
        finish(row, f"{row['id']} {row['file']}:{number} {row['operator']}: {row['result']}"
                    + (f" ({failing[0]})" if failing else "")
                    + f"  [{seconds:.0f} s: build {built:.0f} s, run {ran:.0f} s]")

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for task in [pool.submit(run_row, row) for row in selected]:
            task.result()

    killed = sum(row["result"] == "killed" for row in selected)
    proved = sum(row["result"] == "equivalent" for row in selected)
    waived = [row for row in rows if row["result"] == "survived" and row["waiver"]]
    open_rows = [row for row in selected if row["result"] not in ("killed", "equivalent") and not
                 (row["result"] == "survived" and row["waiver"])]
    print(f"mutants: {killed} killed, {proved} proved equivalent, {len(waived)} waived, "
          f"{len(open_rows)} open, of {len(selected)} run")
    for row in open_rows:
        print(f"mutants: {row['id']} {row['file']}:{row['line']} is {row['result']}")
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    return 0 if not open_rows and len(waived) <= MAX_WAIVED else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the table up to the count")
    draw_parser.add_argument("--table", default="dv/mutants.tsv")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--lines", default="", help="draw only from the file:first-last ranges listed here")
    draw_parser.add_argument("--groups", default="",
                             help="space-separated file:count, rows per file instead of --count")
    run_parser = commands.add_parser("run", help="run the rows of the given units")
    run_parser.add_argument("--table", default="dv/mutants.tsv")
    run_parser.add_argument("--units", default="", help="space-separated unit names, all when empty")
    run_parser.add_argument("--ids", default="", help="comma-separated row ids")
    run_parser.add_argument("-j", "--jobs", type=int, default=2)
    run_parser.add_argument("--keep", action="store_true", help="keep the copies' simulation builds")
    prove_parser = commands.add_parser("prove", help="run the eqy proofs of the rows tested by make equiv")
    prove_parser.add_argument("--table", default="dv/mutants.tsv")
    prove_parser.add_argument("--ids", default="", help="comma-separated row ids")
    prove_parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prove":
        return prove_rows(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
