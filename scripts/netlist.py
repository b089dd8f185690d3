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
# Liberty views whose cell functions replace the Verilog cell models in Verilator
GATE_LIBS = [
    "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib",
]
MACRO_MODELS = "dv/tb/tce_nl_macros.v"
RESET_BENCH = "dv/tb/tb_netlist_reset.v"
# Available memory each check needs before it starts, in GB, which is also the
# limit of each of its steps. The Icarus build of the whole block peaks at 7 GB.
# The top-level case is held to what a machine running layout has free.
MEMORY_NEEDED = {"top": 7, "reset": 8}
# Netlist modules smaller than this are built inside their parent block, to
# save a Verilator run and a compile each
BLOCK_BYTES = 1_000_000
NETLIST_MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)", re.MULTILINE)
PAGE_KB = os.sysconf("SC_PAGE_SIZE") // 1024
CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed\s*$")


def session_rss_kb(session):
    """Resident memory of every process in one session, in kB."""
    total = 0
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            total += int(fields[21]) * PAGE_KB
    return total


def run_step(name, command, log_path, timeout, memory_gb=0):
    """Run one step with its output in a log. Returns (exit code or None when stopped, output).

    The peak is the largest sum of resident memory over the step's processes,
    sampled twice a second. With a limit, each process gets it as its address
    space and the step is stopped when the sum passes it.
    """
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
        stopped = ""
        peak_kb = 0
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                peak_kb = max(peak_kb, usage.ru_maxrss)
                break
            peak_kb = max(peak_kb, session_rss_kb(process.pid))
            if memory_gb and peak_kb > memory_gb * 1e6:
                stopped = f"stopped above {memory_gb} GB"
            elif time.monotonic() - start > timeout:
                stopped = f"time-out after {timeout} s"
            if stopped:
                os.killpg(process.pid, signal.SIGKILL)
                os.wait4(process.pid, 0)
                log.write(f"\n{stopped}\n")
                break
            time.sleep(0.5)
    wall = time.monotonic() - start
    ending = f"exit {code}" if code is not None else stopped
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
        return False, "stopped by its time-out or memory limit"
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


def platform_files(folder, names):
    return [Path(os.environ.get("FLOW_HOME", "")) / "platforms/asap7" / folder / name
            for name in names]


def available_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1e6
    return 0.0


def gate_netlist(args, build, netlist):
    """The netlist with every standard cell replaced by its Liberty function.

    Verilator needs about twice the memory for a netlist of cell instances as
    for the same logic in plain gates, so Yosys flattens the cells into the
    netlist's own modules. Those keep their hierarchy under plain names, and
    each large one becomes a hierarchical block that Verilator builds on its
    own, which bounds the memory of one build step by the largest module.
    """
    text = netlist.read_text(errors="replace")
    headers = [(match.start(), match.group(1)) for match in NETLIST_MODULE.finditer(text)]
    ends = [start for start, _ in headers[1:]] + [len(text)]
    sizes = {name: end - start for (start, name), end in zip(headers, ends)}
    modules = [name for name in sizes if name != "tce_top"]
    plain = {}
    for name in modules:
        base = re.sub(r"\W+", "_", name.lstrip("\\")).strip("_")
        plain[name] = base if base not in plain.values() else f"{base}_{len(plain)}"

    gates = build / "gates"
    gates.mkdir(parents=True, exist_ok=True)
    library = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
    script = [f"read_liberty -ignore_miss_func {library / name}" for name in GATE_LIBS]
    script += [f"read_verilog -sv -lib {ROOT / MACRO_MODELS}",
               f"read_verilog {netlist}",
               "hierarchy -check -top tce_top"]
    for name in modules:
        script += [f"rename {name} {plain[name]}", f"chtype -map {name} {plain[name]}"]
    script += [f"setattr -mod -set keep_hierarchy 1 {' '.join(plain.values())}" if plain else "",
               # The bound assertions read the wires between the units
               "setattr -set keep 1 tce_top/w:*",
               "flatten",
               "opt_clean -purge",
               # A cell without a function leaves its output undriven
               "check -assert",
               f"write_verilog -noattr {gates / 'tce_top.v'}"]
    (gates / "gates.ys").write_text("\n".join(line for line in script if line) + "\n")
    code, _ = run_step("gates", ["yosys", "-q", "-l", gates / "yosys.log", gates / "gates.ys"],
                       build / "logs/gates.log", args.build_timeout, args.step_limit)
    if code != 0:
        return None
    config = ["`verilator_config"] + [f'hier_block -module "{plain[name]}"' for name in modules
                                       if sizes[name] >= BLOCK_BYTES]
    (gates / "blocks.vlt").write_text("\n".join(config) + "\n")
    return [gates / "blocks.vlt", gates / "tce_top.v"]


def top_case(args, build, netlist):
    """One top-level case on the netlist in Verilator."""
    case_file = ROOT / "dv/tests/cases" / f"{args.case}.json"
    vectors = build / "cases" / args.case
    spec = json.loads(case_file.read_text())
    code, _ = run_step("vectors", [sys.executable, "-m", "tcemodel.gen", "--case", case_file,
                                   "--out", vectors], build / "logs/vectors.log", args.run_timeout)
    if code != 0:
        return False, "vector generation failed"

    design = gate_netlist(args, build, netlist)
    if design is None:
        return False, "conversion to gates failed"

    # Unoptimized C++, because the run is short and the compile takes most of the time
    work = build / "tb_top"
    command = ["verilator", "--binary", "--hierarchical", "--assert", "--timing",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
               "-DTCE_NETLIST", "--verilate-jobs", "1", "--build-jobs", args.jobs,
               "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
               "--top-module", "tb_top", "--Mdir", work, "-o", "sim", "+incdir+dv/tb",
               "rtl/tce_pkg.sv", *design, MACRO_MODELS, *bench_files()]
    code, _ = run_step("tb_top build", command, build / "logs/tb_top_build.log",
                       args.build_timeout, args.step_limit)
    if code != 0:
        return False, "Verilator build " + ("stopped" if code is None else "failed")

    seed = spec["seed"]
    command = [work / "sim", f"+case={os.path.relpath(vectors, ROOT)}",
               f"+seed={seed}", f"+watchdog={spec.get('watchdog', 2000000)}",
               f"+verilator+seed+{max(seed, 1)}", "+verilator+rand+reset+2"]
    code, output = run_step("tb_top run", command, build / "logs/tb_top_run.log",
                            args.run_timeout, args.step_limit)
    return judge(code, output)


def reset_from_x(args, build, netlist):
    """Leaving reset from an unknown state, in Icarus."""
    command = ["iverilog", "-g2012", "-I", "dv/tb", "-o", build / "reset.vvp",
               "-s", "tb_netlist_reset", RESET_BENCH, netlist,
               *platform_files("verilog/stdcell", CELL_FILES), MACRO_MODELS]
    code, _ = run_step("reset build", command, build / "logs/reset_build.log",
                       args.build_timeout, args.step_limit)
    if code != 0:
        return False, "Icarus build " + ("stopped" if code is None else "failed")
    code, output = run_step("reset run", ["vvp", "-n", build / "reset.vvp"],
                            build / "logs/reset_run.log", args.run_timeout, args.step_limit)
    return judge(code, output)


# The short check first
CHECKS = {"reset": reset_from_x, "top": top_case}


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
                        help="memory limit of each step in GB instead of the check's own")
    args = parser.parse_args()
    checks = args.check or list(CHECKS)

    build = (ROOT / args.build_dir).resolve()
    netlist = Path(args.netlist).resolve()

    # Everything a check needs, before any step runs
    tools = {"top": ["verilator", "yosys"], "reset": ["iverilog", "vvp"]}
    files = {"top": [ROOT / "dv/tests/cases" / f"{args.case}.json",
                     *platform_files("lib/NLDM", GATE_LIBS)],
             "reset": [ROOT / RESET_BENCH, *platform_files("verilog/stdcell", CELL_FILES)]}
    missing = [tool for check in checks for tool in tools[check] if not shutil.which(tool)]
    missing += [] if os.environ.get("FLOW_HOME") else ["FLOW_HOME"]
    paths = [netlist, ROOT / MACRO_MODELS] + [path for check in checks for path in files[check]]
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
        args.step_limit = args.memory_limit or MEMORY_NEEDED[check]
        available = available_gb()
        if available < args.step_limit:
            results[check] = (False, f"needs {args.step_limit} GB of available memory, "
                                     f"{available:.1f} GB available")
        else:
            results[check] = CHECKS[check](args, build, netlist)

    names = {"top": f"tb_top/{args.case} on the netlist", "reset": "reset from X in Icarus"}
    for check, (ok, detail) in results.items():
        print(f"{'PASS' if ok else 'FAIL'} {names[check]}: {detail}")
    passed = sum(ok for ok, _ in results.values())
    print(f"{passed} passed, {len(results) - passed} failed")
    sys.exit(0 if passed == len(results) else 1)


if __name__ == "__main__":
    main()
