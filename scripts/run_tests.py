#!/usr/bin/env python3
"""Build the Verilator testbenches, generate the vectors and run every test."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

BUILDS = {
    "default": [],
    "no_excision": ["EXCISION_EN=0"],
    "one_bank": ["NUM_BANKS=1"],
}
UNIT_BENCHES = ["xform", "tapdet"]
DESIGN_FILES = ["rtl/tce_pkg.sv", "rtl/tce_ram_sp.sv", "rtl/tce_rf_2p.sv"]

# The generated model is large, and -O1 compiles it in well under Verilator's
# default -Os time while it runs at least as fast. OPT_SLOW keeps its empty
# default: with the same flags the fast and slow precompiled headers share one
# ccache entry, and every fast object then misses the cache.
VERILATOR_FLAGS = [
    "--binary",
    "--assert",
    "--timing",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Builds that are rebuilt after a one-line change (mutants) keep one object per
# piece of generated C++, so that ccache reuses every piece the change left alone
QUICK_FLAGS = ["--output-groups", "0", "--output-split", "5000"]
COVER_POINTS = {"top": ["dv/tb/tce_tb_cover.sv"]}

CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed(?:, \d+ skipped)?\s*$")
LATENCY = re.compile(r"^\s*LATENCY (\S+) (\d+) limit (\d+)\s*$")
WATCHDOG = re.compile(r"watchdog fired", re.IGNORECASE)
ASSERTION = re.compile(r"Assertion failed")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def run_command(command, log_path, timeout, cwd, env=None):
    """Run a command with its output in a log. Returns (exit code or None on time-out, output)."""
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        log.write(" ".join(str(part) for part in command) + "\n\n")
        log.flush()
        try:
            process = subprocess.run(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                     stdin=subprocess.DEVNULL, timeout=timeout)
            code = process.returncode
        except subprocess.TimeoutExpired:
            code = None
        except OSError as error:
            log.write(f"\n{error}\n")
            code = 127
    return code, log_path.read_text(errors="replace")


def expand_list(root, list_path, seen=None):
    """Paths named by a Verilator-style file list, with nested -f lists expanded."""
    seen = seen if seen is not None else set()
    if list_path in seen:
        raise ValueError(f"{list_path} includes itself")
    seen.add(list_path)
    paths = []
    tokens = []
    for line in (root / list_path).read_text().splitlines():
        line = re.sub(r"//.*|#.*", "", line)
        tokens += line.split()
    index = 0
    while index < len(tokens):
        if tokens[index] in ("-f", "-F"):
            paths += expand_list(root, tokens[index + 1], seen)
            index += 2
            continue
        if not tokens[index].startswith(("-", "+")):
            paths.append(tokens[index])
        index += 1
    return paths


class Result:
    def __init__(self, name, status, detail, category="", known=""):
        self.name = name
        self.status = status
        self.detail = detail
        self.category = category
        self.known = known
        self.log = ""
        self.seconds = 0.0


class Runner:
    def __init__(self, args):
        self.args = args
        self.root = Path(args.root).resolve()
        self.build = self.root / args.build_dir
        self.env = dict(os.environ)
        self.env["PYTHONPATH"] = os.pathsep.join(
            filter(None, [str(self.root / "dv/model"), self.env.get("PYTHONPATH", "")]))
        if shutil.which("ccache"):
            self.env["OBJCACHE"] = "ccache"
            self.env.setdefault("CCACHE_DIR", str(self.root / args.build_dir / "ccache"))
            self.env.setdefault("CCACHE_BASEDIR", str(self.root))
            self.env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros")
        self.results = []
        self.build_seconds = {}
        self.results_lock = threading.Lock()
        self.stopping = False

    # Selection
    def selected(self, bench, build=None, case=None):
        if not self.args.select:
            return True
        for spec in self.args.select:
            parts = spec.split("/")
            if parts[0] != bench:
                continue
            if len(parts) > 1 and build is not None and parts[1] != build:
                continue
            if len(parts) > 2 and case is not None and parts[2] != case:
                continue
            return True
        return False

    def record(self, result):
        tags = {"PASS": "PASS ", "FAIL": "FAIL ", "KNOWN": "KNOWN"}
        say(f"{tags[result.status]} {result.name:40s} {result.seconds:6.1f} s  {result.detail}")
        with self.results_lock:
            self.results.append(result)
            self.stopping = self.stopping or (self.args.first_failure and result.status == "FAIL")

    # Testbench builds
    def build_bench(self, bench, build):
        name = f"tb_{bench}" if build is None else f"tb_{bench}/{build}"
        bench_list = f"dv/tb/tb_{bench}.f"
        if not (self.root / bench_list).is_file():
            return None, f"{bench_list} is missing"
        try:
            named = expand_list(self.root, bench_list)
        except (OSError, ValueError, IndexError) as error:
            return None, f"{bench_list}: {error}"

        # A bench list that names no design file gets the design's own list
        design = []
        if not any(path.startswith("rtl/") for path in named):
            design = ["-f", "rtl/tce_top.f"] if bench == "top" else \
                DESIGN_FILES + ["-f", f"rtl/tce_{bench}.f"]
        work = self.build / "tb" / (bench if build is None else f"{bench}_{build}")
        work.mkdir(parents=True, exist_ok=True)
        parameters = [f"-G{value}" for value in BUILDS.get(build, [])]
        coverage, cover_points = [], []
        if self.args.coverage:
            coverage, cover_points = COVERAGE_FLAGS, COVER_POINTS.get(bench, [])
        quick = QUICK_FLAGS if self.args.quick_build else []
        command = ["verilator"] + VERILATOR_FLAGS + quick + coverage + [
            "-j", str(self.args.jobs), "--top-module", f"tb_{bench}",
            "--Mdir", str(work), "-o", "sim"] + parameters + design + ["-f", bench_list] + cover_points
        started = time.monotonic()
        code, output = run_command(command, self.build / "test" / "build" / f"{name}.log",
                                   self.args.build_timeout, self.root, self.env)
        seconds = time.monotonic() - started
        with self.results_lock:
            self.build_seconds[name] = round(seconds, 1)
        say(f"BUILD {name:40s} {seconds:.0f} s")
        if code is None:
            return None, f"build of {name} timed out after {self.args.build_timeout} s"
        if code != 0 or not (work / "sim").is_file():
            errors = [line for line in output.splitlines() if line.startswith("%Error")]
            first = errors[0] if errors else f"exit {code}"
            return None, f"build of {name} failed: {first[:120]}"
        return work / "sim", ""

    # Vector generation
    def generate_case(self, case_path):
        name = case_path.stem
        out = self.build / "cases" / name
        if self.args.cases_from:
            out = Path(self.args.cases_from).resolve() / name
        else:
            command = [sys.executable, "-m", "tcemodel.gen", "--case", str(case_path), "--out", str(out)]
            code, output = run_command(command, self.build / "test" / "gen" / f"{name}.log",
                                       self.args.timeout, self.root, self.env)
            if code != 0:
                reason = "timed out" if code is None else f"exit {code}"
                return None, [], f"vector generation failed ({reason})"
        for needed in ("script.txt", "expected.txt", "misses.txt"):
            if not (out / needed).is_file():
                return None, [], f"vector generation wrote no {needed}"
        misses = (out / "misses.txt").read_text().splitlines()
        return out, misses, ""

    def generate_unit_vectors(self):
        script = self.root / "dv/tests/gen_unit_vectors.py"
        if not script.is_file():
            return "dv/tests/gen_unit_vectors.py is missing"
        code, _ = run_command([sys.executable, str(script), "--out", str(self.build / "unit")],
                              self.build / "test" / "gen" / "unit.log",
                              self.args.timeout, self.root, self.env)
        if code != 0:
            return "unit vector generation " + ("timed out" if code is None else f"failed, exit {code}")
        return ""

    # Simulation runs
    def simulate(self, name, binary, plusargs, known="", misses=()):
        if self.stopping:
            return
        seed = plusargs.get("seed", 1)
        arguments = [f"+{key}={value}" for key, value in plusargs.items()]
        arguments += [f"+verilator+seed+{seed if seed > 0 else 1}", "+verilator+rand+reset+2"]
        if self.args.coverage:
            data = Path(self.args.coverage).resolve() / f"{name.replace('/', '.')}.dat"
            data.parent.mkdir(parents=True, exist_ok=True)
            data.unlink(missing_ok=True)
            arguments.append(f"+verilator+coverage+file+{os.path.relpath(data, self.root)}")
        started = time.monotonic()
        code, output = run_command([str(binary)] + arguments,
                                   self.build / "test" / "runs" / f"{name.replace('/', '.')}.log",
                                   self.args.timeout, self.root, self.env)
        result = self.judge(name, code, output, known, misses)
        result.seconds = round(time.monotonic() - started, 1)
        result.log = str(self.build / "test" / "runs" / f"{name.replace('/', '.')}.log")
        self.record(result)

    def judge(self, name, code, output, known="", misses=()):
        lines = output.splitlines()
        closing = None
        latencies = []
        for line in lines:
            match = CLOSING.match(line)
            if match:
                closing = (int(match.group(1)), int(match.group(2)))
            match = LATENCY.match(line)
            if match:
                latencies.append((match.group(1), int(match.group(2)), int(match.group(3))))
        late = [entry for entry in latencies if entry[1] > entry[2]]
        figures = "".join(f"  LATENCY {label} {cycles}/{limit}" for label, cycles, limit in latencies)
        watchdog = any(WATCHDOG.search(line) for line in lines[1:])
        assertion = next((line.strip() for line in lines if ASSERTION.search(line)), "")

        if code is None:
            status, detail, category = "FAIL", f"wall-clock time-out after {self.args.timeout} s", "timeout"
        elif closing is None:
            category = "watchdog" if watchdog else "assertion" if assertion else "crash"
            status, detail = "FAIL", f"no closing line, exit {code}" + (", watchdog" if watchdog else "")
            if assertion:
                detail += f", {assertion[:100]}"
        elif closing[1] > 0 or code != 0 or late:
            category = "watchdog" if watchdog else "checks"
            status = "FAIL"
            detail = f"{closing[1]} of {sum(closing)} checks failed, exit {code}"
            if late:
                detail += f", {len(late)} latency figures over the limit"
            if watchdog:
                detail += ", watchdog"
        elif closing[0] == 0:
            status, detail, category = "FAIL", "no check was made", "checks"
        else:
            status, detail, category = "PASS", f"{closing[0]} checks", ""
        detail += figures

        # A known issue never excuses a failed run
        if status == "PASS" and misses and known:
            status = "KNOWN"
            count = f" (first of {len(misses)})" if len(misses) > 1 else ""
            detail += f", expectation missed on the model{count}: {misses[0]}  (known issue: {known})"
        elif status == "PASS" and misses:
            status, category = "FAIL", "setup"
            detail += f", expectation missed on the model with no known issue: {misses[0]}"
        elif status == "PASS" and known:
            detail += f", known issue did not show, so its entry can be removed  (known issue: {known})"
        return Result(name, status, detail, category, known)

    # Whole run
    def run(self):
        cases = []
        case_errors = []
        for path in sorted((self.root / "dv/tests/cases").glob("*.json")):
            try:
                spec = json.loads(path.read_text())
                builds = spec["builds"]
                if not isinstance(builds, list) or not builds or any(build not in BUILDS for build in builds):
                    raise ValueError(f"builds must be a list of {', '.join(BUILDS)}")
                if not isinstance(spec["seed"], int):
                    raise ValueError("seed must be an integer")
                if not isinstance(spec.get("watchdog", 0), int):
                    raise ValueError("watchdog must be an integer")
                if not isinstance(spec.get("known_issue", ""), str):
                    raise ValueError("known_issue must be a string")
            except (OSError, ValueError, KeyError) as error:
                case_errors.append((path.stem, f"unreadable case file: {error}"))
                continue
            if any(self.selected("top", build, path.stem) for build in builds):
                cases.append((path, spec))

        benches = []
        if self.selected("top"):
            benches += [("top", build) for build in BUILDS
                        if any(self.selected("top", build, path.stem) and build in spec["builds"]
                               for path, spec in cases)]
        benches += [(bench, None) for bench in UNIT_BENCHES if self.selected(bench)]

        for name, error in case_errors:
            if self.selected("top", None, name):
                self.record(Result(f"tb_top/{name}", "FAIL", error, "setup"))
        if self.selected("top") and not cases and not case_errors:
            self.record(Result("tb_top", "FAIL", "no test case in dv/tests/cases", "setup"))

        with concurrent.futures.ThreadPoolExecutor(max_workers=1) as builder, \
                concurrent.futures.ThreadPoolExecutor(max_workers=1) as generator, \
                concurrent.futures.ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            built = {bench: builder.submit(self.build_bench, *bench) for bench in benches}
            generated = {path: generator.submit(self.generate_case, path) for path, _ in cases}
            unit_vectors = None
            if any(bench in UNIT_BENCHES for bench, _ in benches):
                unit_vectors = generator.submit(self.generate_unit_vectors)
            if self.selected("model"):
                generator.submit(self.selftest)

            tasks = []
            for bench, _ in benches:
                if bench in UNIT_BENCHES:
                    tasks.append(pool.submit(self.unit_task, bench, built[(bench, None)], unit_vectors))
            for path, spec in cases:
                for build in spec["builds"]:
                    if self.selected("top", build, path.stem):
                        tasks.append(pool.submit(self.case_task, path.stem, spec, build,
                                                 built[("top", build)], generated[path]))
            for task in tasks:
                task.result()

        self.finish()

    def selftest(self):
        code, output = run_command([sys.executable, "-m", "tcemodel.selftest"],
                                   self.build / "test" / "runs" / "model.selftest.log",
                                   self.args.timeout, self.root, self.env)
        result = self.judge("model/selftest", code, output, "")
        result.log = str(self.build / "test" / "runs" / "model.selftest.log")
        self.record(result)

    def unit_task(self, bench, build_future, vectors_future):
        binary, error = build_future.result()
        vector_error = vectors_future.result()
        name = f"tb_{bench}"
        if binary is None or vector_error:
            self.record(Result(name, "FAIL", error or vector_error, "build" if binary is None else "setup"))
            return
        vectors = os.path.relpath(self.build / "unit" / f"{bench}.txt", self.root)
        self.simulate(name, binary, {"vectors": vectors, "seed": self.args.unit_seed})

    def case_task(self, case, spec, build, build_future, generate_future):
        name = f"tb_top/{build}/{case}"
        binary, error = build_future.result()
        if binary is None:
            self.record(Result(name, "FAIL", error, "build"))
            return
        vectors, misses, error = generate_future.result()
        known = spec.get("known_issue", "")
        if vectors is None:
            self.record(Result(name, "FAIL", error, "setup", known))
            return
        plusargs = {"case": os.path.relpath(vectors, self.root), "seed": spec["seed"],
                    "watchdog": spec.get("watchdog", self.args.watchdog)}
        self.simulate(name, binary, plusargs, known, misses)

    def finish(self):
        failed = [result for result in self.results if result.status == "FAIL"]
        for result in failed[:10]:
            if result.log and Path(result.log).is_file():
                tail = Path(result.log).read_text(errors="replace").splitlines()[-8:]
                say(f"--- {result.name} ({os.path.relpath(result.log, self.root)})")
                for line in tail:
                    say(f"    {line}")
        if len(failed) > 10:
            logs = os.path.relpath(self.build / "test" / "runs", self.root)
            say(f"--- {len(failed) - 10} more failing runs, logs in {logs}")
        summary = self.build / "test" / "summary.json"
        summary.parent.mkdir(parents=True, exist_ok=True)
        summary.write_text(json.dumps([vars(result) for result in self.results], indent=1))
        (summary.parent / "builds.json").write_text(json.dumps(self.build_seconds, indent=1))
        passed = len(self.results) - len(failed)
        if not self.results:
            say("no test was selected")
        say(f"{passed} passed, {len(failed)} failed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("select", nargs="*",
                        help="model, tb_xform, tb_tapdet, tb_top, tb_top/<build> or tb_top/<build>/<case>")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--root", default=Path(__file__).resolve().parent.parent)
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--cases-from", help="use vectors generated earlier in this folder")
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit of one run, seconds")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--watchdog", type=int, default=2000000, help="cycles, unless the case sets it")
    parser.add_argument("--unit-seed", type=int, default=1)
    parser.add_argument("--first-failure", action="store_true", help="start no run after the first failure")
    parser.add_argument("--quick-build", action="store_true",
                        help="builds that reuse unchanged objects through ccache")
    parser.add_argument("--coverage", metavar="DIR",
                        help="build with line and user coverage, one coverage file per run in DIR")
    args = parser.parse_args()
    args.select = [spec.removeprefix("tb_") if spec.startswith("tb_") else spec for spec in args.select]

    runner = Runner(args)
    runner.run()
    sys.exit(0 if runner.results and all(result.status != "FAIL" for result in runner.results) else 1)


if __name__ == "__main__":
    main()
