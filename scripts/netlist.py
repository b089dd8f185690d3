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
from concurrent.futures import ThreadPoolExecutor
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
# Available memory each check needs before it starts, in GB. It is also the
# limit of each step, shared equally by the steps that run side by side. The
# Icarus build of the whole block with the detector needs more than 8 GB, and
# the testbench build of the top-level case peaks near 6 GB.
MEMORY_NEEDED = {"top": 8, "reset": 12}
# Netlist text of one separately built block, its module and everything below
# it. A subtree under the minimum is built inside its parent, to save a
# Verilator run and a compile. Above the maximum its children are split off.
BLOCK_MIN_BYTES = 1_000_000
BLOCK_MAX_BYTES = 12_000_000
NETLIST_MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)", re.MULTILINE)
NETLIST_INSTANCE = re.compile(r"^\s+(\\\S+)\s+\S+\s*\(", re.MULTILINE)
NETLIST_HEAD = re.compile(r"^(module\s+|\s+)(\\\S+)", re.MULTILINE)
OUT_OF_MEMORY = re.compile(r"bad_alloc|[Cc]annot allocate memory|[Oo]ut of memory")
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


def run_step(name, command, log_path, timeout, memory_gb=0, quiet=False):
    """Run one step with its output in a log.

    Returns the exit code (None when stopped), the output, the wall time in
    seconds and the peak memory in GB. A quiet step prints only a failure.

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
            return 127, "", 0.0, 0.0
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
    if code != 0 or not quiet:
        print(f"netlist {name}: {ending}, {wall:.0f} s, peak memory {peak_kb / 1e6:.2f} GB",
              flush=True)
    output = log_path.read_text(errors="replace")
    if code != 0:
        print(f"--- {os.path.relpath(log_path, ROOT)}")
        for line in output.splitlines()[-15:]:
            print(f"    {line}")
        if code and memory_gb and OUT_OF_MEMORY.search(output):
            print(f"netlist {name}: failed at its limit of {memory_gb:g} GB of address space",
                  flush=True)
    return code, output, wall, peak_kb / 1e6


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


def split_netlist(netlist):
    """Module texts of the netlist under plain names, with their netlist children.

    Synthesis names a uniquified module after its instance path, as an
    escaped name (tce_xform_sdf$tce_top.u_xform.u_d4). It is renamed here, in
    its header and at its one instance, to a plain name that can also name a
    file (tce_xform_sdf_tce_top_u_xform_u_d4).
    """
    text = netlist.read_text(errors="replace")
    headers = [(match.start(), match.group(1)) for match in NETLIST_MODULE.finditer(text)]
    plain = {}
    for _, name in headers:
        base = re.sub(r"\W+", "_", name.lstrip("\\")).strip("_")
        plain[name] = base if base not in plain.values() else f"{base}_{len(plain)}"

    def rename(match):
        return match.group(1) + plain.get(match.group(2), match.group(2))

    modules = {}
    children = {}
    for start, name in headers:
        end = text.index("endmodule", start) + len("endmodule")
        body = text[start:end]
        instances = {match.group(1) for match in NETLIST_INSTANCE.finditer(body)}
        children[plain[name]] = sorted(plain[child] for child in instances if child in plain)
        modules[plain[name]] = NETLIST_HEAD.sub(rename, body) + "\n"
    return modules, children


def port_stub(body):
    """A module's header and port declarations only, to read it as a black box."""
    ports = [line for line in body.splitlines()
             if re.match(r"\s*(input|output|inout)\b", line)]
    return "\n".join([body[:body.index(";") + 1], *ports, "endmodule", ""])


def plan_blocks(modules, children):
    """Split the hierarchy into separately built blocks and the top-level build.

    A subtree of at most BLOCK_MAX_BYTES becomes one block. A larger one
    stays in the top-level build with its own logic only, and its children are
    planned again. A subtree under BLOCK_MIN_BYTES is built with its parent.
    """
    def subtree(name):
        return [name] + [module for child in children[name] for module in subtree(child)]

    sizes = {name: sum(len(modules[module]) for module in subtree(name)) for name in modules}
    blocks = {}
    top_build = ["tce_top"]
    pending = list(children["tce_top"])
    while pending:
        name = pending.pop(0)
        if sizes[name] > BLOCK_MAX_BYTES:
            top_build.append(name)
            pending += children[name]
        elif sizes[name] >= BLOCK_MIN_BYTES:
            blocks[name] = subtree(name)
        else:
            top_build += subtree(name)
    return blocks, top_build


def run_steps(label, steps, args, table):
    """Run (name, command, log) steps, args.jobs at a time, each with its share of the limit.

    Each step's time and peak go to a table, and one line sums them up.
    Returns the names of the steps that failed.
    """
    if not steps:
        return []
    start = time.monotonic()
    share = args.step_limit / args.jobs if args.step_limit else 0
    failed = []
    peak = (0.0, "")
    longest = (0.0, "")

    def one(step):
        name, command, log = step
        code, _, seconds, peak_gb = run_step(name, command, log, args.build_timeout, share,
                                             quiet=True)
        return name, code, seconds, peak_gb

    table.parent.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool, open(table, "w") as rows:
        rows.write("step\texit\tseconds\tpeak GB\n")
        for name, code, seconds, peak_gb in pool.map(one, steps):
            rows.write(f"{name}\t{code}\t{seconds:.0f}\t{peak_gb:.2f}\n")
            if code != 0:
                failed.append(name)
            peak = max(peak, (peak_gb, name))
            longest = max(longest, (seconds, name))
    print(f"netlist {label}: {len(steps) - len(failed)} of {len(steps)} passed, "
          f"{args.jobs} at a time, {time.monotonic() - start:.0f} s, largest peak "
          f"{peak[0]:.2f} GB ({peak[1]}), longest {longest[0]:.0f} s ({longest[1]})", flush=True)
    if failed:
        print(f"netlist {label}: failed " + ", ".join(failed), flush=True)
    return failed


def gate_netlist(args, build, netlist):
    """Every netlist module with its standard cells replaced by their Liberty functions.

    Verilator needs about twice the memory for a netlist of cell instances as
    for the same logic in plain gates. Each module is converted in a Yosys run
    of its own, with its netlist children read as black boxes, and written to
    a file of its own. Returns the block plan and the folder of gate files.
    """
    start = time.monotonic()
    modules, children = split_netlist(netlist)
    if "tce_top" not in modules:
        print("netlist gates: no module tce_top in the netlist")
        return None
    gates = build / "gates"
    source = gates / "source"
    stubs = gates / "stubs"
    for folder in (gates / "out", source, stubs, gates / "scripts"):
        folder.mkdir(parents=True, exist_ok=True)
    for name, body in modules.items():
        write_if_changed(source / f"{name}.v", body)
        write_if_changed(stubs / f"{name}.v", port_stub(body))
    print(f"netlist split: {len(modules)} modules, {time.monotonic() - start:.0f} s", flush=True)

    # The cell library is read once and saved in Yosys's own format
    cells = gates / "cells.il"
    library = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
    script = [f"read_liberty -ignore_miss_func {library / name}" for name in GATE_LIBS]
    script.append(f"write_rtlil {cells}")
    (gates / "scripts/cells.ys").write_text("\n".join(script) + "\n")
    if not cells.is_file():
        code, *_ = run_step("cells", ["yosys", "-q", gates / "scripts/cells.ys"],
                            build / "logs/cells.log", args.build_timeout, args.step_limit)
        if code != 0:
            cells.unlink(missing_ok=True)
            return None

    # A module is converted again only when its netlist text has changed
    steps = []
    for name in sorted(modules, key=lambda module: -len(modules[module])):
        if is_newer(gates / "out" / f"{name}.v", [cells, source / f"{name}.v"]):
            continue
        script = [f"read_rtlil {gates / 'cells.il'}",
                  f"read_verilog -sv -lib {ROOT / MACRO_MODELS}",
                  *[f"read_verilog -lib {stubs / child}.v" for child in children[name]],
                  f"read_verilog {source / name}.v",
                  f"hierarchy -check -top {name}",
                  # The bound assertions read the wires between the units
                  "setattr -set keep 1 w:*" if name == "tce_top" else "",
                  "flatten",
                  f"hierarchy -top {name}",
                  "opt_clean -purge",
                  # A cell without a function leaves its output undriven
                  "check -assert",
                  f"write_verilog -noattr {gates / 'out' / name}.v"]
        (gates / "scripts" / f"{name}.ys").write_text(
            "\n".join(line for line in script if line) + "\n")
        steps.append((f"gates {name}", ["yosys", "-q", gates / "scripts" / f"{name}.ys"],
                      build / "logs/gates" / f"{name}.log"))
    print(f"netlist gates: {len(modules) - len(steps)} of {len(modules)} modules up to date",
          flush=True)
    failed = run_steps("gates", steps, args, build / "logs/gates.tsv")
    if failed:
        for name in failed:
            (gates / "out" / f"{name.split()[-1]}.v").unlink(missing_ok=True)
        return None
    if any(name == "gates tce_top" for name, *_ in steps):
        join_split_wires(gates / "out/tce_top.v")
    return plan_blocks(modules, children), gates / "out"


def write_if_changed(path, text):
    """Write a file only when its text differs, so that its time stamp shows a change."""
    if not path.is_file() or path.read_text() != text:
        path.write_text(text)


def is_newer(target, sources):
    return target.is_file() and all(
        target.stat().st_mtime > source.stat().st_mtime for source in sources)


def join_split_wires(path):
    """Add a vector for every wire of tce_top that synthesis split into bits.

    The bound checkers read the wires between the units by their RTL names,
    and synthesis splits a vector into one wire per bit (bank_state[0] to
    bank_state[5]). A vector is added only where every bit from 0 up is there.
    """
    text = path.read_text()
    bits = {}
    for match in re.finditer(r"^\s*wire\s+\\(\w+)\[(\d+)\]\s*;", text, re.MULTILINE):
        bits.setdefault(match.group(1), set()).add(int(match.group(2)))
    declared = set(re.findall(r"^\s*(?:wire|input|output)\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;",
                              text, re.MULTILINE))
    lines = []
    for name, indices in sorted(bits.items()):
        if name in declared or indices != set(range(len(indices))):
            continue
        parts = ", ".join(f"\\{name}[{index}] " for index in reversed(range(len(indices))))
        lines += [f"  wire [{len(indices) - 1}:0] {name};", f"  assign {name} = {{ {parts} }};"]
    end = text.rindex("endmodule")
    path.write_text(text[:end] + "\n".join(lines) + "\n" + text[end:])


def top_case(args, build, netlist):
    """One top-level case on the netlist in Verilator."""
    case_file = ROOT / "dv/tests/cases" / f"{args.case}.json"
    vectors = build / "cases" / args.case
    spec = json.loads(case_file.read_text())
    code, *_ = run_step("vectors", [sys.executable, "-m", "tcemodel.gen", "--case", case_file,
                                    "--out", vectors], build / "logs/vectors.log", args.run_timeout)
    if code != 0:
        return False, "vector generation failed"

    converted = gate_netlist(args, build, netlist)
    if converted is None:
        return False, "conversion to gates failed"
    (blocks, top_build), gates = converted

    # Each block is verilated on its own into a library with a wrapper module of
    # the same name, then compiled in a step of its own, and the top-level build
    # links them. Unoptimized C++, because the run is short and the compile
    # takes most of the time.
    optimize = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
    options = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
               "--x-initial", "unique", "-MAKEFLAGS", " ".join(optimize)]
    libraries = build / "blocks"
    libraries.mkdir(parents=True, exist_ok=True)
    verilate = []
    compile_steps = []
    for name, members in blocks.items():
        work = libraries / name
        if is_newer(work / f"lib{name}.a", [gates / f"{module}.v" for module in members]):
            continue
        shutil.rmtree(work, ignore_errors=True)
        verilate.append((f"verilate {name}",
                         ["verilator", "--cc", "--lib-create", name, "--top-module", name,
                          "--Mdir", work, *options,
                          *[gates / f"{module}.v" for module in members], MACRO_MODELS],
                         build / "logs/verilate" / f"{name}.log"))
        compile_steps.append((f"compile {name}",
                              ["make", "-C", work, "-f", f"V{name}.mk", f"lib{name}.a",
                               *optimize],
                              build / "logs/compile" / f"{name}.log"))
    print(f"netlist blocks: {len(blocks) - len(verilate)} of {len(blocks)} up to date",
          flush=True)
    for label, steps in (("verilate", verilate), ("compile", compile_steps)):
        failed = run_steps(label, steps, args, build / f"logs/{label}.tsv")
        if failed:
            return False, f"Verilator {label} step of " + ", ".join(failed) + " failed"

    work = build / "tb_top"
    shutil.rmtree(work, ignore_errors=True)
    command = ["verilator", "--binary", "--assert", "--timing", *options,
               "-DTCE_NETLIST", "--build-jobs", args.jobs,
               "--top-module", "tb_top", "--Mdir", work, "-o", "sim", "+incdir+dv/tb",
               "rtl/tce_pkg.sv", *[gates / f"{module}.v" for module in top_build],
               *[libraries / name / f"{name}.sv" for name in blocks], MACRO_MODELS,
               *bench_files(), *[libraries / name / f"lib{name}.a" for name in blocks]]
    code, *_ = run_step("tb_top build", command, build / "logs/tb_top_build.log",
                        args.build_timeout, args.step_limit)
    if code != 0:
        return False, "Verilator build " + ("stopped" if code is None else "failed")

    seed = spec["seed"]
    command = [work / "sim", f"+case={os.path.relpath(vectors, ROOT)}",
               f"+seed={seed}", f"+watchdog={spec.get('watchdog', 2000000)}",
               f"+verilator+seed+{max(seed, 1)}", "+verilator+rand+reset+2"]
    code, output, *_ = run_step("tb_top run", command, build / "logs/tb_top_run.log",
                                args.run_timeout, args.step_limit)
    return judge(code, output)


def reset_from_x(args, build, netlist):
    """Leaving reset from an unknown state, in Icarus."""
    command = ["iverilog", "-g2012", "-I", "dv/tb", "-o", build / "reset.vvp",
               "-s", "tb_netlist_reset", RESET_BENCH, netlist,
               *platform_files("verilog/stdcell", CELL_FILES), MACRO_MODELS]
    code, *_ = run_step("reset build", command, build / "logs/reset_build.log",
                       args.build_timeout, args.step_limit)
    if code != 0:
        return False, "Icarus build " + ("stopped" if code is None else "failed")
    code, output, *_ = run_step("reset run", ["vvp", "-n", build / "reset.vvp"],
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
