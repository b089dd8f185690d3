#!/usr/bin/env python3
"""Summarize an OpenROAD flow run: cells, area, slack per corner, routing and the worst paths."""

import argparse
import json
import re
import sys
from pathlib import Path

ENTRY = re.compile(r"^\s*(\d+)\s+(\S+)( +)(\S+)\s*$")
STAGE_LOG = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+).*Peak memory: (\d+)KB")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} does not exist")
    return path.read_text(errors="replace")


def metrics(path, keys):
    found = json.loads(read(path))
    for key in keys:
        if key not in found:
            raise Missing(f"{path} has no {key}")
    return found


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
    flat = "=== design hierarchy ===" not in text
    body = text.split("=== design hierarchy ===", 1)[-1]
    rows = []
    macros = {}
    in_totals = flat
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


def corner_slack(path, corners):
    """{(check, corner): (worst slack, tns)} and the unrouted net count from the final checks."""
    text = read(path)
    found = {}
    for check, corner, worst, total in re.findall(
            r"^(setup|hold) (\S+) worst_slack (-?[\d.]+) tns (-?[\d.]+)$", text, flags=re.MULTILINE):
        found[(check, corner)] = (float(worst), float(total))
    for check in ("setup", "hold"):
        for corner in corners:
            if (check, corner) not in found:
                raise Missing(f"{path} has no {check} figure at {corner}")
    unrouted = re.search(r"^unrouted_nets (\d+)$", text, flags=re.MULTILINE)
    if not unrouted:
        raise Missing(f"{path} has no unrouted net count")
    return found, int(unrouted.group(1))


def run_cost(log_dir):
    """Wall time in minutes and peak memory in GB over every step of the flow."""
    seconds = 0.0
    peak = 0
    steps = 0
    for log in sorted(log_dir.glob("*.log")):
        for hours, minutes, secs, memory in STAGE_LOG.findall(log.read_text(errors="replace")):
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
            steps += 1
    if not steps:
        raise Missing(f"{log_dir} has no step logs")
    return seconds / 60, peak / 2**20


def synth_report(reports, unit, problems):
    timing_path = reports / "1_Post_synthesis.rpt"
    found = sections(read(timing_path))
    setup = slack(section(found, "report_worst_slack", timing_path), "setup", timing_path)
    print(f"worst setup slack: {setup:.1f} ps")
    if setup < 0:
        problems.append(f"setup slack is negative ({setup:.1f} ps)")
    start, end, value, kind = worst_path(section(found, "report_checks -path_delay max", timing_path),
                                         timing_path)
    print(f"worst setup path: {start} -> {end}, slack {value:.1f} ps ({kind})")


def pnr_report(work, reports, unit, cells, problems):
    logs = work / "logs/asap7" / unit / "base"
    final = metrics(logs / "6_report.json", ["finish__design__instance__area__stdcell",
                                             "finish__design__instance__area__macros",
                                             "finish__design__instance__utilization"])
    route = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    found, unrouted = corner_slack(reports / "6_corners.rpt", ("WC", "BC"))
    violations = int(route["detailedroute__route__drc_errors"])
    minutes, memory = run_cost(logs)

    setup, setup_tns = found[("setup", "WC")]
    hold, hold_tns = found[("hold", "BC")]
    area = final["finish__design__instance__area__stdcell"] + final["finish__design__instance__area__macros"]
    utilization = 100 * final["finish__design__instance__utilization"]
    print(f"{'run':24s} {'cells':>7s} {'area um2':>9s} {'util %':>6s} {'setup WC ps':>12s} "
          f"{'TNS':>9s} {'hold BC ps':>11s} {'TNS':>9s} {'DRC':>5s} {'unrouted':>8s} "
          f"{'GB':>5s} {'min':>5s}")
    print(f"{unit:24s} {cells:7d} {area:9.0f} {utilization:6.1f} {setup:12.1f} {setup_tns:9.1f} "
          f"{hold:11.1f} {hold_tns:9.1f} {violations:5d} {unrouted:8d} {memory:5.1f} {minutes:5.0f}")
    for (check, corner), (worst, total) in sorted(found.items()):
        print(f"{check} at {corner}: worst slack {worst:.1f} ps, TNS {total:.1f} ps")
        if worst < 0:
            problems.append(f"{check} slack at {corner} is negative ({worst:.1f} ps)")

    timing_path = reports / "6_finish.rpt"
    found_sections = sections(read(timing_path))
    for delay, check in (("max", "setup"), ("min", "hold")):
        start, end, value, kind = worst_path(
            section(found_sections, f"report_checks -path_delay {delay}", timing_path), timing_path)
        print(f"worst {check} path: {start} -> {end}, slack {value:.1f} ps ({kind})")
    if violations:
        problems.append(f"{violations} router DRC violations")
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stage", choices=["synth", "pnr"], required=True)
    parser.add_argument("work", type=Path, help="the flow's work folder (WORK_HOME)")
    parser.add_argument("unit", help="the run's name (DESIGN_NICKNAME)")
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
        if args.stage == "synth":
            synth_report(reports, args.unit, problems)
        else:
            pnr_report(args.work, reports, args.unit, modules[0][2], problems)
    except Missing as error:
        print(f"report: {error}")
        return 1

    for problem in problems:
        print(f"report: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
