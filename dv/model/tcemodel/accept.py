"""Acceptance runs on the RTL, or on the bit-accurate model alone: accuracy, tap count and interference."""

import argparse
import math
import multiprocessing
import os
import re
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from . import algo
from . import gen
from . import packet as block_model
from . import stim

ROOT = Path(__file__).resolve().parents[3]

SNRS = (0.0, 5.0, 10.0, 15.0, 20.0, 25.0, 30.0)
PROFILE_TAPS = (5, 8, 12)
SIZES = (0, 3)
NRX = NSS = NSYM = 4
NITER = 3
LINKS = NRX * NSS
HEADER_BEATS = 6
BEATS_PER_TONE = LINKS // 4
BACKOFF = 8.0

# Register settings of every run, clean or jammed. All but N_LOG are the reset
# values.
REGISTERS = dict(cp_eighth=0, nrx=NRX, nss=NSS, nsym=NSYM, niter=NITER, precursor=0, lmin=1,
                 out_scale=0, beta=0x600, long_ratio=0x18, sigma2_floor=[0, 0], cover=0x6CA0)
REGISTER_WORDS = (("CFG0", 0x010), ("CFG1", 0x014), ("CFG2", 0x018), ("SIGMA2_FLOOR", 0x01C),
                  ("COVER", 0x024), ("CFG3", 0x028))

INTERFERER_DB = 20.0
INTERFERER_TONES = (1, 2, 3, 4)
INTERFERENCE_PROFILE = 8
EDGE_TONES = 4

ACCURACY_LIMIT_DB = 0.5
TAP_SHARE_LIMIT = 95.0
TAP_SNR_FROM = 10.0
INTERFERENCE_LIMIT_DB = 1.0

VERILATOR_FLAGS = [
    "--binary",
    "--assert",
    "--timing",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
]

CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed(?:, \d+ skipped)?\s*$")
WATCHDOG = re.compile(r"watchdog fired", re.IGNORECASE)


# what produced the figures, the RTL or the model alone
SOURCE = ["RTL"]


class RunError(Exception):
    pass


@dataclass(frozen=True)
class Point:
    n_log: int
    taps: int
    snr: float
    tones: int
    packets: int
    # random: acceptance interferer; edge: interferer on the top tones of the
    # positive band edge; erased: the same tones erased, no interferer
    placement: str = "random"

    @property
    def size(self):
        return 64 << self.n_log

    @property
    def name(self):
        base = "n%d_taps%d_snr%02d" % (self.size, self.taps, int(self.snr))
        if not self.tones:
            return base
        suffix = dict(random="jam", edge="edge", erased="erase")[self.placement]
        return base + "_%s%d" % (suffix, self.tones)


# Stimulus and expected packets

class AcceptGenerator(gen.Generator):
    """Takes each packet's samples from its step, so we keep the true channel."""

    def packet_samples(self, step, cfg):
        return step["samples"]


def point_seed(seed, point, *extra):
    return [seed, point.n_log, point.taps, int(round(point.snr * 10))] + list(extra)


def edge_tones(used, count):
    """The last `count` used tones below N/2, where the positive band ends."""
    size = len(used)
    positive = [int(k) for k in np.flatnonzero(used) if k < size // 2]
    return positive[-count:]


def generate(point, seed, folder, gamma=None, faded=False):
    """Writes script and expected files; returns truth and double-model data per packet."""
    training = stim.random_training(np.random.default_rng(point_seed(seed, point)))
    case = dict(seed=seed, builds=["default"])
    generator = AcceptGenerator(case, "default")
    registers = dict(REGISTERS)
    if gamma is not None:
        registers["gamma"] = gamma
    generator.run([
        dict(op="reset"),
        dict(op="sink", percent=100),
        dict(op="config", n_log=point.n_log, tone_map="standard", training=training, **registers),
    ])
    cfg = block_model.config_from_registers(generator.block.active)
    registers = {name: generator.block.active[addr] for name, addr in REGISTER_WORDS}
    used = np.flatnonzero(cfg.used())

    records = []
    for index in range(point.packets):
        # Channel and noise come from a seed without the interferer, so a
        # jammed run sees exactly the channels and noise of its clean run.
        rng = np.random.default_rng(point_seed(seed, point, index))
        response = stim.channel_taps(rng, NRX, NSS, point.taps, cfg.size)
        interferers = []
        tones = []
        erase = None
        if point.tones and point.placement == "random":
            tone_rng = np.random.default_rng(point_seed(seed, point, index, point.tones, 7))
            tones = sorted(int(k) for k in tone_rng.choice(used, point.tones, replace=False))
            interferers = [(tones, INTERFERER_DB)]
        elif point.placement == "edge":
            tones = edge_tones(cfg.used(), point.tones)
            interferers = [(tones, INTERFERER_DB)]
        elif point.placement == "erased":
            # one erased symbol is enough to make a tone unknown on every link
            erase = np.zeros((NSYM, 4, cfg.size), dtype=bool)
            erase[0, :, edge_tones(cfg.used(), point.tones)] = True
        yi, yq, erase, truth = stim.receive(rng, cfg, response, point.snr, BACKOFF, interferers,
                                            erase=erase, faded=faded)
        double = algo.estimate_packet(cfg, yi, yq, erase, excision_en=True, double=True)
        records.append(dict(
            truth=truth.reshape(LINKS, cfg.size),
            double=np.array([link["response"] for link in double["links"]]),
            double_taps=[int(link["taps"]) for link in double["links"]],
            jammed=double["jammed"],
            tones=tones))
        generator.run([dict(op="packet", samples=(yi, yq, erase), label="%s %d" % (point.name, index))])

    generator.run([dict(op="waitout"), dict(op="end")])
    if len(generator.expected) != point.packets:
        raise RunError("the model expects %d packets, not %d" % (len(generator.expected), point.packets))
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "script.txt").write_text("\n".join(generator.lines) + "\n")
    (folder / "expected.txt").write_text(gen.render_expected(generator.expected))
    return cfg, used, records, registers


# RTL output

def read_dump(path):
    packets = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "PKT":
            if current is not None:
                raise RunError("%s line %d: packet without ENDPKT" % (path.name, number))
            current = []
        elif fields[0] == "ENDPKT":
            if current is None or len(fields) > 1:
                raise RunError("%s line %d: %s" % (path.name, number, line.strip()))
            packets.append(current)
            current = None
        elif len(fields) == 3 and current is not None:
            try:
                current.append((int(fields[0], 16), int(fields[1]), int(fields[2], 16)))
            except ValueError:
                raise RunError("%s line %d: unparsed beat %r" % (path.name, number, line)) from None
        else:
            raise RunError("%s line %d: unparsed line %r" % (path.name, number, line))
    if current is not None:
        raise RunError("%s ends inside a packet" % path.name)
    return packets


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def decode(beats, used, size, sequence):
    """Tap counts, excised counts and the response of every link of one output packet."""
    if len(beats) != HEADER_BEATS + BEATS_PER_TONE * len(used):
        raise RunError("packet %d has %d beats, expected %d"
                       % (sequence, len(beats), HEADER_BEATS + BEATS_PER_TONE * len(used)))
    for index, (tuser, tlast, _) in enumerate(beats):
        if tlast != (index == len(beats) - 1):
            raise RunError("packet %d: TLAST on beat %d" % (sequence, index))
        if index < HEADER_BEATS and tuser != (1 | index << 1):
            raise RunError("packet %d: header beat %d has TUSER %04x" % (sequence, index, tuser))
    if beats[0][2] & 0xFFFF != sequence & 0xFFFF:
        raise RunError("packet %d carries sequence number %d" % (sequence, beats[0][2] & 0xFFFF))

    taps = []
    excised = []
    for link in range(LINKS):
        record = beats[2 + link // 4][2] >> (32 * (link % 4)) & 0xFFFFFFFF
        taps.append(record & 0xFF)
        excised.append(record >> 12 & 0x3FF)
    flagged = [beats[1][2] >> (32 * antenna + 24) & 0xFF for antenna in range(NRX)]

    response = np.zeros((LINKS, size), dtype=complex)
    data = beats[HEADER_BEATS:]
    for position, tone in enumerate(used):
        for j in range(BEATS_PER_TONE):
            tuser, _, tdata = data[BEATS_PER_TONE * position + j]
            if tuser != (int(tone) << 4 | j << 1):
                raise RunError("packet %d: beat for tone %d, sub-beat %d has TUSER %04x"
                               % (sequence, tone, j, tuser))
            for lane in range(4):
                word = tdata >> (32 * lane)
                response[4 * j + lane, tone] = complex(signed16(word), signed16(word >> 16))
    return taps, excised, flagged, response


# Simulation

def build_bench(build_dir, jobs, timeout):
    work = build_dir / "tb_top"
    work.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(build_dir / "ccache"))
        env.setdefault("CCACHE_BASEDIR", str(ROOT))
    if not shutil.which("verilator"):
        raise RunError("verilator is not on PATH")
    command = ["verilator"] + VERILATOR_FLAGS + ["-j", str(jobs), "--top-module", "tb_top",
                                                 "--Mdir", str(work), "-o", "sim",
                                                 "-f", "dv/tb/tb_top.f"]
    log = build_dir / "build.log"
    binary = work / "sim"

    # Remove the old binary first, so a failed link cannot leave it to be run.
    if binary.exists():
        binary.unlink()
    with open(log, "w") as handle:
        try:
            code = subprocess.run(command, cwd=ROOT, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            raise RunError("testbench build timed out after %d s" % timeout) from None
    if code != 0 or not binary.is_file():
        lines = log.read_text(errors="replace").splitlines()
        errors = [line for line in lines if line.startswith("%Error")]
        raise RunError("testbench build failed (%s), see %s"
                       % (errors[0][:100] if errors else "exit %d" % code, log))
    return binary


def simulate(binary, folder, seed, watchdog, timeout):
    dump = folder / "dump.txt"
    if dump.exists():
        dump.unlink()
    command = [str(binary), "+case=%s" % folder, "+seed=%d" % seed, "+watchdog=%d" % watchdog,
               "+dump=%s" % dump, "+verilator+seed+%d" % seed, "+verilator+rand+reset+2"]
    log = folder / "sim.log"
    with open(log, "w") as handle:
        try:
            code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            raise RunError("wall-clock time-out after %d s" % timeout) from None
    lines = log.read_text(errors="replace").splitlines()
    closing = None
    for line in lines:
        match = CLOSING.match(line)
        if match:
            closing = (int(match.group(1)), int(match.group(2)))
    if any(WATCHDOG.search(line) for line in lines):
        raise RunError("the testbench watchdog fired, see %s" % log)
    if closing is None:
        raise RunError("no closing line, exit %d, see %s" % (code, log))
    if not dump.is_file():
        raise RunError("the testbench wrote no dump file")
    return closing, code


# One point

def run_point(task):
    point, options = task
    folder = Path(options["run_dir"]) / point.name
    started = time.time()
    result = dict(point=point, error=None)
    try:
        cfg, used, records, registers = generate(point, options["seed"], folder, options["gamma"],
                                                 options["faded"])
        expected = read_dump(folder / "expected.txt")
        if options["binary"] is None:
            # model alone: the bit-accurate model's packets stand for the RTL's
            closing, code, received = None, 0, expected
        else:
            watchdog = 200000 + 50000 * point.packets
            closing, code = simulate(Path(options["binary"]), folder, options["seed"], watchdog,
                                     options["timeout"])
            received = read_dump(folder / "dump.txt")
        if len(received) != point.packets:
            raise RunError("received %d packets, expected %d" % (len(received), point.packets))
    except RunError as error:
        result["error"] = str(error)
        return result
    except (gen.CaseError, OSError) as error:
        result["error"] = "%s: %s" % (type(error).__name__, error)
        return result

    rtl_error = double_error = power = 0.0
    excised = []
    mismatched_packets = 0
    taps = []
    detector = dict(flagged=0, false=0, missed=0, interferer=0, antennas=0, header=0)
    for index, (beats, record) in enumerate(zip(received, records)):
        if beats != expected[index]:
            mismatched_packets += 1
        try:
            rtl_taps, rtl_excised, rtl_flagged, response = decode(beats, used, cfg.size, index)
        except RunError as error:
            result["error"] = str(error)
            return result
        jammed = record["jammed"]
        interferer = np.zeros(cfg.size, dtype=bool)
        interferer[record["tones"]] = True
        detector["antennas"] += NRX
        detector["flagged"] += int(jammed.sum())
        detector["false"] += int((jammed & ~interferer).sum())
        detector["missed"] += int((~jammed & interferer).sum())
        detector["interferer"] += NRX * len(record["tones"])
        detector["header"] += int(sum(rtl_flagged))
        truth = record["truth"][:, used]
        rtl_error += float(np.sum(np.abs(response[:, used] - truth) ** 2))
        double_error += float(np.sum(np.abs(record["double"][:, used] - truth) ** 2))
        power += float(np.sum(np.abs(truth) ** 2))
        excised += rtl_excised
        for link in range(LINKS):
            taps.append((index * LINKS + link, rtl_taps[link], record["double_taps"][link]))

    result.update(rtl=rtl_error / power, double=double_error / power, taps=taps,
                  excised=excised, detector=detector, registers=registers, checks=closing, exit=code, mismatched=mismatched_packets,
                  seconds=time.time() - started)
    return result


# Tables

def db(value):
    return 10 * math.log10(value) if value > 0 else -math.inf


def describe(point):
    text = "N = %d, %d taps, %g dB" % (point.size, point.taps, point.snr)
    if point.tones:
        text += ", interferer on %d tone%s" % (point.tones, "" if point.tones == 1 else "s")
    return text


def accuracy_table(results):
    """Prints one row per point; returns (difference, point) per completed point."""
    print("Accuracy: NMSE of the %s output and of the double-precision model against the true channel"
          % SOURCE[0])
    print("%5s %7s %5s %8s %10s %10s %8s  %s" % ("SNR", "profile", "N", "channels", SOURCE[0] + " dB",
                                                   "double dB", "diff", "checks"))
    figures = []
    for result in results:
        point = result["point"]
        if result["error"]:
            print("%5g %7d %5d %8d  could not complete: %s" % (point.snr, point.taps, point.size,
                                                             point.packets * LINKS, result["error"]))
            continue
        rtl, double = db(result["rtl"]), db(result["double"])
        figures.append((rtl - double, point))
        checks = "%d passed, %d failed" % result["checks"] if result["checks"] else "model alone"
        print("%5g %7d %5d %8d %10.2f %10.2f %+8.2f  %s" % (
            point.snr, point.taps, point.size, point.packets * LINKS, rtl, double, rtl - double,
            checks))
    print()
    return figures


def tap_table(results):
    """Prints agreement per point and every miss; returns (share, point) per point."""
    print("Tap count: %s against the double-precision model, SNR of %g dB and above"
          % (SOURCE[0], TAP_SNR_FROM))
    print("%5s %7s %5s %8s %8s %8s" % ("SNR", "profile", "N", "trials", "agree", "share"))
    figures = []
    misses = []
    for result in results:
        point = result["point"]
        if point.snr < TAP_SNR_FROM or result["error"]:
            continue
        trials = len(result["taps"])
        agree = sum(1 for _, rtl, double in result["taps"] if rtl == double)
        figures.append((agree, trials, point))
        misses += [(point, channel, rtl, double) for channel, rtl, double in result["taps"]
                   if rtl != double]
        print("%5g %7d %5d %8d %8d %7.1f%%" % (point.snr, point.taps, point.size, trials, agree,
                                               100.0 * agree / trials))
    for point, channel, rtl, double in misses:
        print("  miss: profile %d taps, N = %d, %g dB, channel %d: %s L = %d, double L = %d"
              % (point.taps, point.size, point.snr, channel, SOURCE[0], rtl, double))
    print()
    return figures


def interference_table(clean, jammed):
    """Prints one row per jammed point; returns (degradation, point) per completed point."""
    print("Interference: %g dB interferer, excision on, %d-tap profile, NMSE with and without it"
          % (INTERFERER_DB, INTERFERENCE_PROFILE))
    print("%5s %5s %6s %8s %9s %9s %8s %8s %8s %8s" % (
        "SNR", "N", "tones", "channels", "clean dB", "jammed dB", "degrad.", "double", "excised",
        "clean"))
    figures = []
    for result in jammed:
        point = result["point"]
        reference = clean.get((point.n_log, point.snr))
        if result["error"] or reference is None or reference["error"]:
            reason = result["error"] or "the clean run could not complete"
            print("%5g %5d %6d %8d  could not complete: %s" % (point.snr, point.size, point.tones,
                                                             point.packets * LINKS, reason))
            continue
        degradation = db(result["rtl"]) - db(reference["rtl"])
        double_degradation = db(result["double"]) - db(reference["double"])
        figures.append((degradation, point))
        channels = point.packets * LINKS
        print("%5g %5d %6d %8d %9.2f %9.2f %+8.2f %+8.2f %8.2f %8.2f" % (
            point.snr, point.size, point.tones, channels, db(reference["rtl"]), db(result["rtl"]),
            degradation, double_degradation, sum(result["excised"]) / channels,
            sum(reference["excised"]) / channels))
    print("  degrad.: %s NMSE with the interferer less the same without it" % SOURCE[0])
    print("  double: the same difference for the double-precision model")
    print("  excised, clean: tones excised per link with and without the interferer (%s header)"
          % SOURCE[0])
    print()
    return figures


def edge_table(clean, edge, erased):
    """Prints the band-edge points against their clean runs; no limit applies to them."""
    tones = ", ".join("%d to %d at N = %d" % (ends[0], ends[-1], 64 << n_log)
                      for n_log in SIZES
                      for ends in [edge_tones(stim.standard_used(n_log), EDGE_TONES)])
    print("Band-edge interferer, outside the acceptance points: %g dB interferer on the %d used tones"
          % (INTERFERER_DB, EDGE_TONES))
    print("where the positive band ends (%s), %d-tap profile," % (tones, INTERFERENCE_PROFILE))
    print("and the same tones erased on every antenna with no interferer")
    print("%5s %5s %8s %9s %9s %9s %8s %8s %8s %8s %9s %6s" % (
        "N", "SNR", "channels", "clean dB", "edge dB", "erased dB", "edge", "erased", "edge dbl",
        "eras dbl", "flagged", "false"))
    for point, jammed in edge.items():
        key = (point.n_log, point.snr)
        reference, erasure = clean[key], erased[key]
        failed = [run["error"] for run in (reference, jammed, erasure) if run["error"]]
        if failed:
            print("%5d %5g  could not complete: %s" % (point.size, point.snr, failed[0]))
            continue
        figures = jammed["detector"]
        found = figures["interferer"] - figures["missed"]
        print("%5d %5g %8d %9.2f %9.2f %9.2f %+8.2f %+8.2f %+8.2f %+8.2f %4d/%-4d %6d" % (
            point.size, point.snr, point.packets * LINKS, db(reference["rtl"]), db(jammed["rtl"]),
            db(erasure["rtl"]), db(jammed["rtl"]) - db(reference["rtl"]),
            db(erasure["rtl"]) - db(reference["rtl"]),
            db(jammed["double"]) - db(reference["double"]),
            db(erasure["double"]) - db(reference["double"]), found, figures["interferer"],
            figures["false"]))
    print("  edge, erased: %s NMSE less the clean run's; dbl: the same for the double-precision model"
          % SOURCE[0])
    print("  flagged: interferer antenna tones that the model's detector flags; false: other tones")
    print("  it flags")
    print()


def detector_table(results):
    """Prints the detector's flags per point, from the model's flags and the header counts."""
    print("Interference detector: flagged tones per antenna, interferer tones missed, "
          "clean tones flagged")
    print("%5s %5s %7s %6s %8s %9s %8s %8s %8s" % ("N", "SNR", "profile", "tones", "antennas",
                                                   "flagged", "missed", "false", "header"))
    for result in sorted(results, key=lambda r: (r["point"].size, r["point"].snr, r["point"].tones,
                                                 r["point"].taps)):
        point = result["point"]
        if result["error"]:
            continue
        figures = result["detector"]
        print("%5d %5g %7d %6d %8d %9.3f %8d %8d %8s" % (
            point.size, point.snr, point.taps, point.tones, figures["antennas"],
            figures["flagged"] / figures["antennas"], figures["missed"], figures["false"],
            "agrees" if figures["header"] == figures["flagged"] else "differs"))
    print("  missed: interferer tones not flagged, over every antenna; false: other tones flagged")
    print("  header: the header counts of the %s output against the model's flags" % SOURCE[0])
    print()


def excision_table(results):
    """Prints the tones excised per link on clean channels, per size and SNR."""
    print("Excisions without an interferer: tones excised per link (%s header), mean and largest"
          % SOURCE[0])
    print("%5s %5s %13s %13s %13s %13s %9s" % ("N", "SNR", "5 taps", "8 taps", "12 taps", "all",
                                               "links > 0"))
    rows = {}
    for result in results:
        point = result["point"]
        if point.tones or result["error"]:
            continue
        rows.setdefault((point.size, point.snr), {})[point.taps] = result["excised"]
    for (size, snr), by_taps in sorted(rows.items()):
        cells = []
        for taps in PROFILE_TAPS + (None,):
            counts = sum(by_taps.values(), []) if taps is None else by_taps.get(taps)
            cells.append("%6.3f %6d" % (np.mean(counts), max(counts)) if counts else "%13s" % "-")
        everything = sum(by_taps.values(), [])
        share = 100.0 * sum(1 for count in everything if count) / len(everything)
        print("%5d %5g %s %8.1f%%" % (size, snr, " ".join(cells), share))
    print("  links > 0: share of links with at least one excised tone, over every profile")
    print()


def settings(results):
    """Prints the iteration count and register words; returns False if runs differ."""
    words = {}
    for result in results:
        if result["error"]:
            continue
        registers = dict(result["registers"])
        registers["CFG0"] &= ~0x3
        words.setdefault(tuple(sorted(registers.items())), []).append(result["point"].name)
    reset = {name: block_model.SHADOW[addr][1] for name, addr in REGISTER_WORDS}
    reset["CFG0"] &= ~0x3
    for key in words:
        text = ", ".join("%s 0x%08x%s" % (name, value, "" if value == reset[name] else " (not reset)")
                         for name, value in key)
        at_reset = all(value == reset[name] for name, value in key)
        print("registers: %s, %s, %d runs" % (
            text, "all at reset but N_LOG" if at_reset else "N_LOG per size", len(words[key])))
    print("iterations: %d, the same in every run with and without the interferer" % NITER
          if len(words) == 1 else "registers: the runs used %d different settings" % len(words))
    return len(words) <= 1


def verdict(incomplete, failed):
    if incomplete:
        return "incomplete"
    return "missed" if failed else "met"


def summary(accuracy, taps, interference, incomplete):
    missed = 0
    if accuracy:
        worst = max(accuracy, key=lambda item: abs(item[0]))
        failed = [item for item in accuracy if abs(item[0]) > ACCURACY_LIMIT_DB]
        print("accuracy: %s, %d of %d points beyond %g dB, largest difference %+.2f dB at %s"
              % (verdict(incomplete, failed), len(failed), len(accuracy), ACCURACY_LIMIT_DB,
                 worst[0], describe(worst[1])))
        missed += bool(failed)
    else:
        print("accuracy: not measured")

    if taps:
        agree = sum(item[0] for item in taps)
        trials = sum(item[1] for item in taps)
        share = 100.0 * agree / trials
        worst = min(taps, key=lambda item: item[0] / item[1])
        print("tap count: %s, %d of %d trials agree (%.1f%%, limit %g%%), %d misses, "
              "lowest point %.1f%% at %s"
              % (verdict(incomplete, share < TAP_SHARE_LIMIT), agree, trials, share, TAP_SHARE_LIMIT,
                 trials - agree, 100.0 * worst[0] / worst[1], describe(worst[2])))
        missed += share < TAP_SHARE_LIMIT
    else:
        print("tap count: not measured")

    if interference:
        worst = max(interference, key=lambda item: item[0])
        failed = [item for item in interference if item[0] > INTERFERENCE_LIMIT_DB]
        print("interference: %s, %d of %d points above %g dB, largest degradation %+.2f dB at %s"
              % (verdict(incomplete, failed), len(failed), len(interference), INTERFERENCE_LIMIT_DB,
                 worst[0], describe(worst[1])))
        missed += bool(failed)
    else:
        print("interference: not measured")
    return 1 if missed else 0


def bit_exact_verdict(results, model, started):
    """Print the bit-exact verdict and the incomplete runs, and return 1 if either fails."""
    incomplete = [r for r in results.values() if r["error"]]
    mismatched = [r for r in results.values()
                  if not r["error"] and r["checks"] and (r["checks"][1] or r["mismatched"])]
    if model:
        print("bit-exact: not checked, the model's output stands for the RTL's")
    elif mismatched:
        names = sorted(r["point"].name for r in mismatched)
        print("bit-exact: %d of %d completed runs differ from the model (%s)"
              % (len(mismatched), len(results) - len(incomplete), ", ".join(names)))
    else:
        print("bit-exact: every received packet of %d completed runs matches the model"
              % (len(results) - len(incomplete)))
    for result in sorted(incomplete, key=lambda r: r["point"].name):
        print("could not complete: %s: %s" % (result["point"].name, result["error"]))
    print("%d runs in %.0f s" % (len(results), time.time() - started))
    return 1 if incomplete or mismatched else 0


# Run

def run_all(points, options, jobs):
    results = {}
    with multiprocessing.Pool(jobs) as pool:
        for result in pool.imap_unordered(run_point, [(point, options) for point in points]):
            results[result["point"]] = result
            state = "could not complete" if result["error"] else "%.0f s" % result["seconds"]
            print("  ran %-26s %s" % (result["point"].name, state), flush=True)
    print()
    return results


def edge_run(args, snrs, packets, options, started):
    clean_points = [Point(n_log, INTERFERENCE_PROFILE, snr, 0, packets)
                    for n_log in SIZES for snr in snrs]
    edge_points = [Point(n_log, INTERFERENCE_PROFILE, snr, EDGE_TONES, packets, "edge")
                   for n_log in SIZES for snr in snrs]
    erased_points = [Point(n_log, INTERFERENCE_PROFILE, snr, EDGE_TONES, packets, "erased")
                     for n_log in SIZES for snr in snrs]
    results = run_all(clean_points + edge_points + erased_points, options, args.jobs)

    clean = {(p.n_log, p.snr): results[p] for p in clean_points}
    erased = {(p.n_log, p.snr): results[p] for p in erased_points}
    edge_table(clean, {p: results[p] for p in edge_points}, erased)
    print("acceptance figures: not measured, the band-edge points lie outside them")
    same_settings = settings(results.values())
    return 1 if bit_exact_verdict(results, args.model, started) or not same_settings else 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=200,
                        help="channels per point, rounded up to whole packets of %d links" % LINKS)
    parser.add_argument("--quick", action="store_true", help="smoke run with 20 channels per point")
    parser.add_argument("--jobs", "-j", type=int, default=2)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--build-dir", default="build/accept")
    parser.add_argument("--sim", help="use this testbench binary instead of building one")
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit of one run, seconds")
    parser.add_argument("--model", action="store_true",
                        help="take the bit-accurate model's output instead of the RTL's, no build")
    parser.add_argument("--gamma", type=int, help="GAMMA for every run instead of its reset value")
    parser.add_argument("--faded", action="store_true",
                        help="Rayleigh-fade the interferer on each antenna, same mean level")
    parser.add_argument("--interference-only", action="store_true",
                        help="run the interference points and their clean runs only")
    parser.add_argument("--interference-snrs", default="all",
                        help="comma-separated SNR points of the interference run, or 'all'")
    parser.add_argument("--edge", action="store_true",
                        help="run only the band-edge interferer and erasure points and their clean "
                             "runs, at the interference SNR points; no acceptance figure")
    args = parser.parse_args(argv)

    channels = 20 if args.quick else args.channels
    packets = max(1, -(-channels // LINKS))
    if args.interference_snrs == "all":
        jam_snrs = SNRS
    else:
        try:
            jam_snrs = tuple(float(value) for value in args.interference_snrs.split(","))
        except ValueError:
            parser.error("--interference-snrs takes numbers separated by commas, or 'all'")
    build_dir = (ROOT / args.build_dir).resolve()
    run_dir = build_dir / "runs"
    started = time.time()

    if args.model:
        SOURCE[0] = "model"
    print("Acceptance runs on the %s: 4x4, four symbols, %d iterations, standard tone map, "
          "random training, sink always ready"
          % ("bit-accurate model alone" if args.model else "RTL", NITER))
    print("%d packets of %d links per point (%d channels), seed %d, %d jobs"
          % (packets, LINKS, packets * LINKS, args.seed, args.jobs))
    print("interferer: %g dB above the signal, %s"
          % (INTERFERER_DB, "Rayleigh-faded per antenna and tone, same mean" if args.faded
             else "the same level on every antenna"))
    if args.edge:
        print("band-edge points only, outside the acceptance points: no acceptance figure is measured")
    elif args.interference_only:
        print("interference points only: accuracy and tap count on the %d-tap profile alone"
              % INTERFERENCE_PROFILE)
    print()

    binary = None
    if not args.model:
        try:
            binary = Path(args.sim).resolve() if args.sim else build_bench(build_dir, args.jobs, 3600)
        except RunError as error:
            print("accept: %s" % error)
            print("accept: no figure was measured")
            return 1
        if not binary.is_file():
            print("accept: %s is missing" % binary)
            return 1

    profiles = (INTERFERENCE_PROFILE,) if args.interference_only else PROFILE_TAPS
    accuracy_points = [Point(n_log, taps, snr, 0, packets)
                       for n_log in SIZES for taps in profiles for snr in SNRS]
    clean_keys = {(p.n_log, p.snr) for p in accuracy_points if p.taps == INTERFERENCE_PROFILE}
    extra_clean = [Point(n_log, INTERFERENCE_PROFILE, snr, 0, packets)
                   for n_log in SIZES for snr in jam_snrs if (n_log, snr) not in clean_keys]
    jammed_points = [Point(n_log, INTERFERENCE_PROFILE, snr, tones, packets)
                     for n_log in SIZES for snr in jam_snrs for tones in INTERFERER_TONES]

    options = dict(run_dir=str(run_dir), seed=args.seed, binary=str(binary) if binary else None,
                   timeout=args.timeout, gamma=args.gamma, faded=args.faded)
    if args.edge:
        return edge_run(args, jam_snrs, packets, options, started)
    points = accuracy_points + extra_clean + jammed_points
    results = run_all(points, options, args.jobs)

    accuracy = [results[p] for p in accuracy_points]
    clean = {(p.n_log, p.snr): results[p] for p in accuracy_points + extra_clean
             if p.taps == INTERFERENCE_PROFILE}
    accuracy_figures = accuracy_table(accuracy)
    tap_figures = tap_table(accuracy)
    interference_figures = interference_table(clean, [results[p] for p in jammed_points])
    excision_table(accuracy + [results[p] for p in extra_clean])
    detector_table(list(results.values()))

    incomplete = [r for r in results.values() if r["error"]]
    missed = summary(accuracy_figures, tap_figures, interference_figures, incomplete)
    same_settings = settings(results.values())
    return 1 if bit_exact_verdict(results, args.model, started) or missed or not same_settings else 0


if __name__ == "__main__":
    sys.exit(main())
