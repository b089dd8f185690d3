#!/usr/bin/env python3
"""Merge the Verilator coverage data of a test run and check it against the target."""

import argparse
import fnmatch
import json
import math
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

RECORD = re.compile(r"^C '(.*)' (\d+)$")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
DIRECTIVE = re.compile(r"^\s*`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_points(path):
    """Points of a coverage file as {(file, line, column, type, comment): count}."""
    points = defaultdict(int)
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = RECORD.match(text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01")[1:])
        try:
            key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
        except (KeyError, ValueError):
            fail(f"{path}:{number}: point without file, line, column, type or comment")
        points[key] += int(match.group(2))
    return points


def read_lines(path):
    """Source lines of the lcov export as {(file, line): count}, the highest point on each line."""
    lines = {}
    source = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            try:
                line, count = (int(field) for field in text[3:].split(",")[:2])
            except ValueError:
                fail(f"{path}:{number}: unparsed line")
            if source is None:
                fail(f"{path}:{number}: line count outside a source file")
            lines[(source, line)] = max(lines.get((source, line), 0), count)
        elif not text.startswith(("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "end_of_record")):
            fail(f"{path}:{number}: unparsed line")
    return lines


def simulation_only_lines(path):
    """Lines that are compiled only when SYNTHESIS is not defined."""
    lines = set()
    stack = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        match = DIRECTIVE.match(text)
        if match:
            word, name = match.groups()
            if word in ("ifdef", "ifndef"):
                stack.append((name, word == "ifndef"))
            elif word == "else" and stack:
                stack[-1] = (stack[-1][0], not stack[-1][1])
            elif word == "elsif" and stack:
                stack[-1] = (name, True)
            elif word == "endif" and stack:
                stack.pop()
            continue
        if any(name == "SYNTHESIS" and active for name, active in stack):
            lines.add(number)
    return lines


def read_waivers(path, root):
    """Waivers as (file pattern, line set or None for simulation-only code, reason, origin)."""
    waivers = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r'^(\S+)\s+(\S+)\s+(?:"([^"]*)"\s+)?(.+)$', text)
        if not match:
            fail(f"{path}:{number}: expected <file> <lines> [\"anchor\"] <reason>")
        pattern, where, anchor, reason = match.groups()
        if where == "simulation-only":
            lines = None
        else:
            span = RANGE.match(where)
            if not span:
                fail(f"{path}:{number}: '{where}' is neither a line range nor simulation-only")
            first = int(span.group(1))
            lines = set(range(first, int(span.group(2) or first) + 1))
            source = root / pattern
            if not source.is_file():
                fail(f"{path}:{number}: {pattern} is missing")
            if not anchor:
                fail(f"{path}:{number}: a line range needs the text of its first line")
            body = source.read_text().splitlines()
            if first > len(body) or anchor not in body[first - 1]:
                fail(f"{path}:{number}: line {first} of {pattern} no longer holds '{anchor}'")
        waivers.append((pattern, lines, reason, f"{path.name}:{number}"))
    return waivers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of the runs' .dat files")
    parser.add_argument("--summary", required=True, help="summary.json of the test run")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotation")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--root", default=Path(__file__).resolve().parent.parent)
    args = parser.parse_args()
    root = Path(args.root).resolve()
    data = Path(args.data)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Runs and their data
    try:
        results = json.loads(Path(args.summary).read_text())
    except (OSError, ValueError) as error:
        fail(f"no test summary: {error}")
    runs = [result for result in results if result["name"].startswith("tb_")]
    if not runs:
        fail("the test summary lists no testbench run")
    files = []
    for run in runs:
        dat = data / (run["name"].replace("/", ".") + ".dat")
        if run["status"] == "PASS":
            if not dat.is_file():
                fail(f"{run['name']} passed but wrote no coverage data")
            files.append(dat)
        else:
            print(f"not counted: {run['name']} ({run['status']}, {run['detail'][:80]})")

    # Merge with verilator_coverage
    merged = out / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in files]
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0 or not merged.is_file():
        fail("verilator_coverage could not merge the data")
    annotate = ["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                str(merged)]
    if subprocess.run(annotate, stdout=subprocess.DEVNULL).returncode != 0:
        fail("verilator_coverage could not annotate the sources")
    info = out / "merged.info"
    if subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)],
                      stdout=subprocess.DEVNULL).returncode != 0 or not info.is_file():
        fail("verilator_coverage could not write the line export")
    points = read_points(merged)
    source_lines = read_lines(info)

    # Exclusions
    waivers = read_waivers(Path(args.waivers), root)
    simulation_only = {}
    used = defaultdict(int)
    figures = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    cover_points = []

    def waiver_of(name, line):
        for index, (pattern, lines, _, _) in enumerate(waivers):
            if not fnmatch.fnmatch(name, pattern):
                continue
            if lines is None:
                if name not in simulation_only:
                    simulation_only[name] = simulation_only_lines(root / name)
                lines = simulation_only[name]
            if line in lines:
                return index
        return None

    def count_in(name, line, kind, count, label):
        entry = figures[name]
        waiver = waiver_of(name, line)
        if waiver is not None:
            used[waiver] += 1
            entry["excluded"] += 1
            return
        entry[kind][1] += 1
        if count > 0:
            entry[kind][0] += 1
        else:
            missed.append(f"{name}:{line} {label}")

    for (name, line, column, kind, comment), count in sorted(points.items()):
        if kind == "user" and name.startswith("dv/"):
            cover_points.append((comment, count))
        elif kind == "branch" and name.startswith("rtl/"):
            count_in(name, line, "branch", count, f"branch {comment}")
    for (name, line), count in sorted(source_lines.items()):
        if name.startswith("rtl/"):
            count_in(name, line, "line", count, "line")
    missed.sort(key=lambda entry: (entry.split(":")[0], int(entry.split(":")[1].split()[0])))

    stale = [waivers[index][3] for index in range(len(waivers)) if not used[index]]
    if not figures:
        fail("the merged data holds no point in rtl/")

    # Report
    # Figures are rounded down, so 99.96% never shows as 100%
    def percent(pair):
        return math.floor(1000.0 * pair[0] / pair[1]) / 10.0 if pair[1] else 100.0

    total = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'module':28s} {'lines':>16s} {'branches':>16s} {'excluded':>9s}")
    for name, entry in sorted(figures.items()):
        for kind in total:
            total[kind][0] += entry[kind][0]
            total[kind][1] += entry[kind][1]
        print(f"{Path(name).stem:28s} {entry['line'][0]:5d}/{entry['line'][1]:<5d}"
              f"{percent(entry['line']):5.1f}% {entry['branch'][0]:5d}/{entry['branch'][1]:<5d}"
              f"{percent(entry['branch']):5.1f}% {entry['excluded']:9d}")
    both = [total["line"][0] + total["branch"][0], total["line"][1] + total["branch"][1]]
    print(f"{'total':28s} {total['line'][0]:5d}/{total['line'][1]:<5d}{percent(total['line']):4.1f}%"
          f" {total['branch'][0]:5d}/{total['branch'][1]:<5d}{percent(total['branch']):5.1f}%"
          f" {sum(entry['excluded'] for entry in figures.values()):9d}")
    print(f"lines and branches together: {both[0]}/{both[1]} {percent(both):.1f}%")

    (out / "missed.txt").write_text("".join(f"{entry}\n" for entry in missed))
    unhit = [comment for comment, count in cover_points if count == 0]
    print(f"cover points: {len(cover_points) - len(unhit)} of {len(cover_points)} hit")
    for comment in unhit:
        print(f"  not hit: {comment}")
    print(f"{len(missed)} points missed, listed in {out / 'missed.txt'}; "
          f"annotated sources in {out / 'annotated'}")

    # Verdict
    problems = []
    for kind in ("line", "branch"):
        if percent(total[kind]) < args.target:
            problems.append(f"{kind} coverage {percent(total[kind]):.1f}% is below {args.target:g}%")
    if not cover_points:
        problems.append("no cover point was found in the data")
    if unhit:
        problems.append(f"{len(unhit)} cover points were not hit")
    if stale:
        problems.append(f"waivers that match no point: {', '.join(stale)}")
    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        sys.exit(1)
    print("PASS coverage")


if __name__ == "__main__":
    main()
