#!/usr/bin/env python3
"""Summarize an OpenROAD flow run: cells per module, macros, slack and the worst paths."""

import argparse
import json
import re
import sys
from pathlib import Path

ENTRY = re.compile(r"^\s*(\d+)\s+(\S+)( +)(\S+)\s*$")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} does not exist")
    return path.read_text(errors="replace")


def sections(text):
    """The flow's report split at its ==== banners, keyed by the title line."""
    found = {}
    for block in re.split(r"^=+\s*$", text, flags=re.MULTILINE):
        lines = block.strip("\n").splitlines()
        if len(lines) >= 2 and set(lines[1].strip()) == {"-"}:
            found[lines[0].strip()] = "\n".join(lines[2:])
    return found


def section(found, title, path):
    for name, body in found.items():
        if name.endswith(title):
            return body
    raise Missing(f"{path} has no '{title}' section")


def module_cells(stat_path, unit):
    """(module, instance, cells) of the top and each of its children, and the macro counts."""
    text = read(stat_path)
    body = text.split("=== design hierarchy ===", 1)[-1]
    rows = []
    macros = {}
    in_totals = False
    for line in body.splitlines():
        match = ENTRY.match(line)
        if not match or match.group(2) == "-":
            continue
        count, name, gap = int(match.group(1)), match.group(4), len(match.group(3))
        if name == "cells":
            in_totals = True
            if not rows:
                rows.append((gap, count, unit))
        elif in_totals and name.startswith(("fakeram", "fakeregfile")):
            macros[name] = macros.get(name, 0) + count
        elif not in_totals:
            rows.append((gap, count, name))
    if not rows or not in_totals:
        raise Missing(f"{stat_path} has no cell counts")
    top_gap = rows[0][0]
    modules = [rows[0][1:]] + [row[1:] for row in rows[1:] if row[0] == top_gap]
    return [(name.split("$")[0], name.split("$")[1].split(".", 1)[1] if "$" in name else "", count)
            for count, name in modules], macros


def slack(body, label, path):
    match = re.search(r"worst slack(?: max| min)?\s+(-?[\d.]+(?:e[-+]?\d+)?)", body)
    if not match:
        raise Missing(f"{path}: no {label} slack figure")
    return float(match.group(1))


def worst_path(body, path):
    start = re.search(r"^Startpoint: (.+)$", body, flags=re.MULTILINE)
    end = re.search(r"^Endpoint: (.+)$", body, flags=re.MULTILINE)
    value = re.search(r"^\s*(-?[\d.]+)\s+slack \((\w+)\)", body, flags=re.MULTILINE)
    if not (start and end and value):
        raise Missing(f"{path}: the path report cannot be read")
    return start.group(1), end.group(1), float(value.group(1)), value.group(2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stage", choices=["synth", "pnr"], required=True)
    parser.add_argument("work", type=Path, help="the flow's work folder (WORK_HOME)")
    parser.add_argument("unit")
    args = parser.parse_args()

    reports = args.work / "reports/asap7" / args.unit / "base"
    problems = []
    try:
        modules, macros = module_cells(reports / "synth_stat.txt", args.unit)
        print(f"{'module':24s} {'instance':36s} {'cells':>9s}")
        for module, instance, count in modules:
            print(f"{module:24s} {instance:36s} {count:9d}")
        listing = ", ".join(f"{count} {name}" for name, count in sorted(macros.items()))
        print(f"macros: {sum(macros.values())} ({listing or 'none'})")

        timing_path = reports / ("1_Post_synthesis.rpt" if args.stage == "synth" else "6_finish.rpt")
        found = sections(read(timing_path))
        setup = slack(section(found, "report_worst_slack", timing_path), "setup", timing_path)
        print(f"worst setup slack: {setup:.1f} ps")
        if setup < 0:
            problems.append(f"setup slack is negative ({setup:.1f} ps)")
        start, end, value, kind = worst_path(section(found, "report_checks -path_delay max", timing_path),
                                             timing_path)
        print(f"worst setup path: {start} -> {end}, slack {value:.1f} ps ({kind})")

        if args.stage == "pnr":
            start, end, value, kind = worst_path(section(found, "report_checks -path_delay min", timing_path),
                                                 timing_path)
            print(f"worst hold path: {start} -> {end}, slack {value:.1f} ps ({kind})")
            if value < 0:
                problems.append(f"hold slack is negative ({value:.1f} ps)")
            route_log = args.work / "logs/asap7" / args.unit / "base/5_2_route.json"
            metrics = json.loads(read(route_log))
            if "detailedroute__route__drc_errors" not in metrics:
                raise Missing(f"{route_log} has no DRC count")
            violations = int(metrics["detailedroute__route__drc_errors"])
            print(f"router DRC violations: {violations}")
            if violations:
                problems.append(f"{violations} router DRC violations")
    except Missing as error:
        print(f"report: {error}")
        return 1

    for problem in problems:
        print(f"report: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
