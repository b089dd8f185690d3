#!/usr/bin/env python3
"""Run one top-level case and the reset-from-X check on the synthesized netlist."""

import argparse
import json
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CELL_FILES = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "empty.v",
]
MACRO_MODELS = "dv/tb/tce_nl_macros.v"
RESET_BENCH = "dv/tb/tb_netlist_reset.v"
# Available memory each check needs before it starts, in GB. The Icarus build of
# the whole block peaks at 7 GB. The Verilator build is estimated from a tce_out
# netlist build at about 22 kB per cell, which is 14 GB for the whole block.
MEMORY_NEEDED = {"top": 16, "reset": 8}
CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed\s*$")


def run_step(name, command, log_path, timeout, memory_gb=0):
    """Run one step with its output in a log. Returns (exit code or None on time-out, output)."""
    def limit():
        if memory_gb:
            size = int(memory_gb * 1e9)
            resource.setrlimit(resource.RLIMIT_AS, (size, size))
    log_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(str(part) for part in command) + "\n\n")
        log.flush()
        try:
            process = subprocess.Popen([str(part) for part in command], cwd=ROOT, stdout=log,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True, preexec_fn=limit)
        except OSError as error:
            log.write(f"\n{error}\n")
            print(f"netlist {name}: cannot start, {error}", flush=True)
            return 127, ""
        code = None
        peak_kb = 0
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                peak_kb = usage.ru_maxrss
                break
            if time.monotonic() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                _, _, usage = os.wait4(process.pid, 0)
                peak_kb = usage.ru_maxrss
                break
            time.sleep(0.5)
    wall = time.monotonic() - start
    ending = f"exit {code}" if code is not None else f"time-out after {timeout} s"
    print(f"netlist {name}: {ending}, {wall:.0f} s, peak memory {peak_kb / 1e6:.2f} GB", flush=True)
    output = log_path.read_text(errors="replace")
    if code != 0:
        print(f"--- {os.path.relpath(log_path, ROOT)}")
        for line in output.splitlines()[-15:]:
            print(f"    {line}")
    return code, output


def closing_line(output):
    counts = None
    for line in output.splitlines():
        match = CLOSING.match(line)
        if match:
            counts = (int(match.group(1)), int(match.group(2)))
    return counts


def judge(code, output):
    """A check passes only with exit 0 and a closing line with checks and no failure."""
    counts = closing_line(output)
    if code is None:
        return False, "wall-clock time-out"
    if counts is None:
        return False, f"no closing line, exit {code}"
    if counts[1] or code != 0:
        return False, f"{counts[1]} of {sum(counts)} checks failed, exit {code}"
    if counts[0] == 0:
        return False, "no check was made"
    return True, f"{counts[0]} checks"


def bench_files():
    """The top-level testbench files of dv/tb/tb_top.f, without the RTL."""
    sys.path.insert(0, str(ROOT / "scripts"))
    from run_tests import expand_list
    return [path for path in expand_list(ROOT, "dv/tb/tb_top.f") if not path.startswith("rtl/")]


def available_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1e6
    return 0.0


def top_case(args, build, netlist, cells):
    """One top-level case on the netlist in Verilator."""
    case_file = ROOT / "dv/tests/cases" / f"{args.case}.json"
    vectors = build / "cases" / args.case
    spec = json.loads(case_file.read_text())
    code, _ = run_step("vectors", [sys.executable, "-m", "tcemodel.gen", "--case", case_file,
                                   "--out", vectors], build / "logs/vectors.log", args.run_timeout)
    if code != 0:
        return False, "vector generation failed"

    command = ["verilator", "--binary", "--assert", "--timing", "--x-assign", "unique",
               "--x-initial", "unique", "-Wno-fatal", "-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD",
               "-DTCE_NETLIST", "-j", args.jobs, "--top-module", "tb_top",
               "--Mdir", build / "tb_top", "-o", "sim", "rtl/tce_pkg.sv", netlist, *cells,
               MACRO_MODELS, *bench_files()]
    code, _ = run_step("tb_top build", command, build / "logs/tb_top_build.log",
                       args.build_timeout, args.memory_limit)
    if code != 0:
        return False, "Verilator build " + ("timed out" if code is None else "failed")

    seed = spec["seed"]
    command = [build / "tb_top/sim", f"+case={os.path.relpath(vectors, ROOT)}",
               f"+seed={seed}", f"+watchdog={spec.get('watchdog', 2000000)}",
               f"+verilator+seed+{max(seed, 1)}", "+verilator+rand+reset+2"]
    code, output = run_step("tb_top run", command, build / "logs/tb_top_run.log",
                            args.run_timeout, args.memory_limit)
    return judge(code, output)


def reset_from_x(args, build, netlist, cells):
    """Leaving reset from an unknown state, in Icarus."""
    command = ["iverilog", "-g2012", "-o", build / "reset.vvp", "-s", "tb_netlist_reset",
               RESET_BENCH, netlist, *cells, MACRO_MODELS]
    code, _ = run_step("reset build", command, build / "logs/reset_build.log",
                       args.build_timeout, args.memory_limit)
    if code != 0:
        return False, "Icarus build " + ("timed out" if code is None else "failed")
    code, output = run_step("reset run", ["vvp", "-n", build / "reset.vvp"],
                            build / "logs/reset_run.log", args.run_timeout, args.memory_limit)
    return judge(code, output)


CHECKS = {"top": top_case, "reset": reset_from_x}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--check", action="append", choices=CHECKS,
                        help="run only this check (repeatable), both by default")
    parser.add_argument("--case", default="basic_4x4_n64")
    parser.add_argument("--build-dir", default="build/netlist")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=4 * 3600)
    parser.add_argument("--run-timeout", type=int, default=2 * 3600)
    parser.add_argument("--memory-limit", type=float, default=0,
                        help="address space limit of each step in GB, 0 for none")
    args = parser.parse_args()
    checks = args.check or list(CHECKS)

    build = (ROOT / args.build_dir).resolve()
    netlist = Path(args.netlist).resolve()
    flow = os.environ.get("FLOW_HOME", "")
    cells = [Path(flow) / "platforms/asap7/verilog/stdcell" / name for name in CELL_FILES]

    # Everything a check needs, before any step runs
    tools = {"top": ["verilator"], "reset": ["iverilog", "vvp"]}
    files = {"top": [ROOT / "dv/tests/cases" / f"{args.case}.json"], "reset": [ROOT / RESET_BENCH]}
    missing = [tool for check in checks for tool in tools[check] if not shutil.which(tool)]
    missing += [] if flow else ["FLOW_HOME"]
    paths = [netlist, ROOT / MACRO_MODELS, *cells] + [path for check in checks for path in files[check]]
    missing += [str(path) for path in paths if not path.is_file()]
    if not missing and "module tce_top" not in netlist.read_text(errors="replace"):
        missing.append(f"module tce_top in {netlist}")
    if missing:
        print("netlist: cannot run, missing " + ", ".join(missing))
        print(f"0 passed, {len(checks)} failed")
        sys.exit(1)

    os.environ["PYTHONPATH"] = os.pathsep.join(
        filter(None, [str(ROOT / "dv/model"), os.environ.get("PYTHONPATH", "")]))
    results = {}
    for check in checks:
        available = available_gb()
        if available < MEMORY_NEEDED[check]:
            results[check] = (False, f"needs {MEMORY_NEEDED[check]} GB of available memory, "
                                     f"{available:.1f} GB available")
        else:
            results[check] = CHECKS[check](args, build, netlist, cells)

    names = {"top": f"tb_top/{args.case} on the netlist", "reset": "reset from X in Icarus"}
    for check, (ok, detail) in results.items():
        print(f"{'PASS' if ok else 'FAIL'} {names[check]}: {detail}")
    passed = sum(ok for ok, _ in results.values())
    print(f"{passed} passed, {len(results) - passed} failed")
    sys.exit(0 if passed == len(results) else 1)


if __name__ == "__main__":
    main()
