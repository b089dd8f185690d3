#!/usr/bin/env python3
"""Vectors for the tce_xform and tce_tapdet unit testbenches, from the bit-exact model."""

import argparse
import math
import os
import sys

import numpy as np

from tcemodel import algo, fixed, stim

LANES = 8
LINKS = 16
NRX_MAX = 4


def word_hex(values_i, values_q):
    """Eight complex samples as one word_t, lane 7 first."""
    text = ""
    for lane in reversed(range(LANES)):
        text += "%04x%04x" % (int(values_q[lane]) & 0xFFFF, int(values_i[lane]) & 0xFFFF)
    return text


def block_words(values_i, values_q):
    size = len(values_i)
    return [word_hex(values_i[8 * w:8 * w + 8], values_q[8 * w:8 * w + 8])
            for w in range(size // LANES)]


def float_hex(value):
    return "%06x" % fixed.float_to_bits(value)


def random_float(rng):
    if rng.random() < 0.1:
        return fixed.FLOAT_ZERO
    return (int(rng.integers(1 << 15, 1 << 16)), int(rng.integers(-40, 40)))


# Transform engine

def xform_patterns(rng, size):
    """Directed and random inputs: (name, I, Q)."""
    t = np.arange(size)
    full = 32767

    position = int(rng.integers(size))
    impulse_i = np.zeros(size, dtype=np.int64)
    impulse_q = np.zeros(size, dtype=np.int64)
    impulse_i[position] = full
    impulse_q[position] = -full - 1

    bin_index = int(rng.integers(size))
    angle = 2 * np.pi * bin_index * t / size
    tone_i = np.floor(30000 * np.cos(angle) + 0.5).astype(np.int64)
    tone_q = np.floor(30000 * np.sin(angle) + 0.5).astype(np.int64)

    signs_i = rng.integers(0, 2, size)
    signs_q = rng.integers(0, 2, size)
    full_i = np.where(signs_i == 1, full, -full - 1)
    full_q = np.where(signs_q == 1, full, -full - 1)

    amplitude_i = int(rng.integers(1, full + 1))
    amplitude_q = int(rng.integers(-full - 1, full + 1))
    alternate = np.where(t % 2 == 0, 1, -1)

    scale = 1 << int(rng.integers(0, 16))
    random_i = rng.integers(-scale, scale, size)
    random_q = rng.integers(-scale, scale, size)

    return [
        ("impulse", impulse_i, impulse_q),
        ("tone", tone_i, tone_q),
        ("full_scale", full_i, full_q),
        ("alternating", amplitude_i * alternate, amplitude_q * alternate),
        ("random", random_i, random_q),
    ]


def numpy_check(x_i, x_q, n_log, inverse, halve, e_in, y_i, y_q, e_out):
    """Compares the model with NumPy's FFT where no internal value can saturate.

    Returns None when the block can saturate, else the error over its bound.
    The bound allows the output rounding, the rounding of every stage at the
    internal step of 2^(e_in - 4 + halve), less n for the inverse, grown by the stages that do not halve,
    and the 14-bit twiddle constants.
    """
    size = 64 << n_log
    n = size.bit_length() - 1
    peak = max(int(np.max(np.abs(x_i))), int(np.max(np.abs(x_q))), 1)
    if peak * 16 * math.sqrt(2) * 2.0 ** (n - halve) * 1.01 >= 2.0 ** 21:
        return None

    # the output exponent already holds the halving, and 1/N for the inverse
    x = (x_i.astype(np.float64) + 1j * x_q.astype(np.float64)) * 2.0 ** e_in
    exact = np.fft.ifft(x) if inverse else np.fft.fft(x)
    got = (y_i.astype(np.float64) + 1j * y_q.astype(np.float64)) * 2.0 ** e_out

    error = math.sqrt(np.mean(np.abs(got - exact) ** 2))
    step = 2.0 ** (e_in - 4 + halve - (n if inverse else 0))
    bound = 4 * (2.0 ** e_out + step * math.sqrt(n * 2.0 ** (n - halve))) \
        + 2.0 ** -12 * math.sqrt(np.mean(np.abs(exact) ** 2))
    return error / bound


def xform_vectors(rng, path):
    blocks = 0
    compared = 0
    worst = 0.0
    with open(path, "w") as out:
        out.write("# tce_xform vectors from gen_unit_vectors.py\n")
        for n_log in range(4):
            size = 64 << n_log
            n = size.bit_length() - 1
            words = size // LANES
            out.write("SIZE %d\n" % n_log)

            # every direction, halving count and pattern, with the directions taking turns
            jobs = []
            for inverse in (0, 1):
                same = [(inverse, halve, pattern)
                        for halve in range(n + 1)
                        for pattern in xform_patterns(rng, size)]
                jobs.append([same[k] for k in rng.permutation(len(same))])
            for index in range(len(jobs[0]) + len(jobs[1])):
                inverse, halve, (name, x_i, x_q) = jobs[index % 2][index // 2]
                e_in = int(rng.integers(-16, 17))
                y_i, y_q, e_out = fixed.xform(x_i, x_q, n_log, inverse, halve, e_in)

                ratio = numpy_check(x_i, x_q, n_log, inverse, halve, e_in, y_i, y_q, e_out)
                if ratio is not None:
                    compared += 1
                    worst = max(worst, ratio)
                    if ratio > 1.0:
                        print("ERROR model and NumPy differ: N %d inverse %d halve %d %s, "
                              "error %.2f of its bound" % (size, inverse, halve, name, ratio),
                              file=sys.stderr)
                        sys.exit(1)

                draw = rng.random()
                gap = 0 if draw < 0.7 else int(rng.integers(1, 20)) if draw < 0.95 \
                    else int(rng.integers(100, 300))
                start_word = int(rng.integers(words))
                out.write("BLOCK %d %d %d %d %d %d %d %d %d %d %d %s\n" % (
                    inverse, halve, e_in, gap, int(rng.integers(LINKS)), int(rng.integers(8)),
                    int(rng.integers(4)), int(rng.integers(2)), int(rng.integers(1024)),
                    start_word, e_out, name))
                for word in block_words(x_i, x_q):
                    out.write("IN %s\n" % word)
                for word in block_words(y_i, y_q):
                    out.write("OUT %s\n" % word)
                blocks += 1
        out.write("END\n")
    print("xform: %d blocks, %d compared with NumPy, worst error %.3f of the bound"
          % (blocks, compared, worst))


# Tap detector

def tap_block(rng, size, cp, precursor, kind):
    """Impulse-response mantissas for one inverse block."""
    def noise(level):
        return (rng.normal(0, level, size), rng.normal(0, level, size))

    def channel(length, decay, amplitude):
        profile = amplitude * np.exp(-np.arange(length) / decay)
        phase = rng.uniform(0, 2 * np.pi, length)
        gains = rng.rayleigh(1.0, length) / math.sqrt(2)
        values = profile * gains * np.exp(1j * phase)
        return values.real, values.imag

    h_i = np.zeros(size)
    h_q = np.zeros(size)
    noise_level = 10.0 ** rng.uniform(0.5, 3)

    if kind == "zero":
        pass
    elif kind == "noise_only":
        h_i, h_q = noise(noise_level)
    elif kind == "full_scale":
        h_i[:] = -32768
        h_q[:] = -32768
    else:
        n_i, n_q = noise(noise_level)
        h_i += n_i
        h_q += n_q
        if kind == "channel":
            length = int(rng.integers(2, max(3, cp)))
            c_i, c_q = channel(length, rng.uniform(1, 4), 20000)
            h_i[:length] += c_i
            h_q[:length] += c_q
        elif kind == "long_channel":
            length = min(size - precursor, cp + int(rng.integers(4, 3 * cp)))
            c_i, c_q = channel(length, length / 2, 20000)
            h_i[:length] += c_i
            h_q[:length] += c_q
        elif kind == "excess":
            c_i, c_q = channel(3, 1.5, 8 * noise_level)
            h_i[:3] += c_i
            h_q[:3] += c_q
        elif kind == "hit_at_cp":
            h_i[:2] += 20000
            h_i[cp - 1] += 25000
            h_q[cp - 2] -= 15000
        elif kind == "precursor":
            c_i, c_q = channel(6, 2, 15000)
            h_i[:6] += c_i
            h_q[:6] += c_q
            h_i[size - 1] += 30000
            h_q[size - 2] -= 20000
        elif kind == "echo":
            c_i, c_q = channel(4, 2, 20000)
            h_i[:4] += c_i
            h_q[:4] += c_q
            h_i[cp + int(rng.integers(0, size - precursor - cp))] += 12000
        elif kind == "short":
            h_i[0] += 25000
            h_q[1] += 9000

    h_i = np.clip(np.floor(h_i + 0.5), -32768, 32767).astype(np.int64)
    h_q = np.clip(np.floor(h_q + 0.5), -32768, 32767).astype(np.int64)
    return h_i, h_q


TAP_KINDS = ["channel", "noise_only", "long_channel", "excess", "hit_at_cp", "precursor",
             "echo", "short", "zero", "full_scale"]


def tapdet_config(rng, n_log, cp_eighth, kind=None):
    size = 64 << n_log
    cp = size // 8 if cp_eighth else size // 4
    precursor = int(rng.integers(0, min(cp, 8) + 1))
    if kind == "precursor":
        precursor = max(precursor, 2)
    if kind == "large_lmin":
        lmin = int(rng.integers(cp - 2, cp + 1))
    else:
        lmin = int(rng.integers(1, min(cp, 8) + 1))
    long_ratio = int(rng.choice([0, 0x18, int(rng.integers(1, 256))]))
    nss = int(rng.integers(1, 5))
    nsym = int(rng.integers(nss, 5))
    nrx = int(rng.integers(1, 5))
    return dict(n_log=n_log, cp_eighth=cp_eighth, cp=cp, size=size, precursor=precursor,
                lmin=lmin, long_ratio=long_ratio, nrx=nrx, nss=nss, nsym=nsym,
                out_scale=int(rng.integers(-8, 8)), niter=int(rng.integers(1, 5)))


def write_config(out, cfg):
    out.write("CFG %d %d %d %d %d %d %d %d %d %d\n" % (
        cfg["n_log"], cfg["cp_eighth"], cfg["precursor"], cfg["lmin"], cfg["long_ratio"],
        cfg["nrx"] - 1, cfg["nss"] - 1, cfg["nsym"] - 1, cfg["niter"] - 1, cfg["out_scale"]))


def write_tap_block(out, rng, cfg, kind, gap, link, e_h=None, known=None, tally=None):
    h_i, h_q = tap_block(rng, cfg["size"], cfg["cp"], cfg["precursor"], kind)
    return write_taps(out, rng, cfg, h_i, h_q, kind, gap, link, e_h, known, tally)


def write_taps(out, rng, cfg, h_i, h_q, label, gap, link, e_h=None, known=None, tally=None):
    size = cfg["size"]
    cp = cfg["cp"]
    if e_h is None:
        e_h = int(rng.integers(-24, 8))
    if known is None:
        known = int(rng.choice([1, size, int(rng.integers(1, size + 1))]))
    result = fixed.tapdet(h_i, h_q, e_h, cfg["n_log"], cfg["cp_eighth"], cfg["precursor"],
                          cfg["lmin"], cfg["long_ratio"], known)
    out.write("BLOCK 1 %d %d %d %d %d %d %d %s\n" % (
        e_h, gap, link, known, int(rng.integers(8)), int(rng.integers(4)), cp // LANES, label))
    for word in block_words(h_i, h_q):
        out.write("IN %s\n" % word)
    out.write("EXPECT %d %d %s %s\n" % (result["taps"], result["flags"],
                                         float_hex(result["sigma2"]), float_hex(result["level"])))
    if tally is not None:
        tally.add(cfg, h_i, h_q, result, label)
    return result


def write_forward_block(out, rng, cfg, gap):
    size = cfg["size"]
    h_i = rng.integers(-32768, 32768, size)
    h_q = rng.integers(-32768, 32768, size)
    out.write("BLOCK 0 %d %d %d %d %d %d %d forward\n" % (
        int(rng.integers(-20, 20)), gap, int(rng.integers(LINKS)), int(rng.integers(1, size + 1)),
        int(rng.integers(8)), int(rng.integers(4)), int(rng.integers(size // LANES))))
    for word in block_words(h_i, h_q):
        out.write("IN %s\n" % word)


def write_antenna(out, rng, cfg):
    sigma2 = [random_float(rng) for _ in range(LINKS)]
    no_tones = [bool(rng.random() < 0.08) for _ in range(LINKS)]
    # equal exponents and a shared exponent spread both matter to the alignment
    if rng.random() < 0.3:
        exponent = int(rng.integers(-30, 30))
        sigma2 = [(m, exponent) if m else (m, e) for m, e in sigma2]
    expected = []
    for antenna in range(NRX_MAX):
        if antenna < cfg["nrx"]:
            links = range(antenna * cfg["nss"], (antenna + 1) * cfg["nss"])
            expected.append(fixed.antenna_noise([sigma2[k] for k in links],
                                                [no_tones[k] for k in links],
                                                cfg["nsym"], cfg["nss"], cfg["out_scale"]))
        else:
            expected.append(fixed.FLOAT_ZERO)
    mask = sum(1 << k for k in range(LINKS) if no_tones[k])
    out.write("ANTENNA %04x %s %s\n" % (mask, " ".join(float_hex(v) for v in sigma2),
                                        " ".join(float_hex(v) for v in expected)))



FLAG_NAMES = {0: "none", 1: "NOISE_ONLY", 2: "LONG", 4: "EXCESS"}
RULE_FLAGS = {1: fixed.FLAG_EXCESS, 2: fixed.FLAG_LONG, 3: fixed.FLAG_NOISE_ONLY,
              4: fixed.FLAG_LONG, 5: fixed.FLAG_EXCESS, 6: fixed.FLAG_NOISE_ONLY,
              7: fixed.FLAG_LONG, 8: 0}
SIDE_BITS = 52
SIDE_NAMES = {
    "tail": ("Snoise - Sinner", "2 Sin"),
    "echo": ("Xmax (|Omega'| - 1)", "LONG_RATIO (Sinner - Xmax)"),
    "floor": ("S1", "4 S2"),
    "flat": ("2 Sinner N/4", "5 |Omega'| Sfar"),
    "noise_a": ("Sin N/4", "8 (CP + P) Sfar"),
    "noise_c": ("Sfar |Omega'|", "3 Sinner N/4"),
    "noise_d": ("Sfirst", "Slast + 2 Sfar"),
    "head": ("Shead (|Omega'| + 2 CP)", "3 CP Sinner"),
    "excess": ("4 (Sinner N/4 - |Omega'| Sfar)", "Sin N/4 - (CP + P) Sfar"),
    "excess_tail": ("2 ((Snoise - Sinner) N/4 - N/16 Sfar)", "Sin N/4 - (CP + P) Sfar"),
}
RULE3_TESTS = ("flat", "noise_a", "noise_c", "noise_d")


def fail(text):
    print("ERROR " + text, file=sys.stderr)
    sys.exit(1)


class Layout:
    """Tap regions of one configuration, and disjoint parts that cover the block.

    Every part lies wholly inside or outside each region of the decision, so
    once the floor is chosen every margin is linear in the part sums.
    """

    def __init__(self, cfg):
        size, cp, precursor = cfg["size"], cfg["cp"], cfg["precursor"]
        self.size, self.cp = size, cp
        self.quarter = size // 4
        self.inside_count = cp + precursor
        self.omega = size - precursor - cp
        self.inner = size - precursor - size // 16 - cp
        self.head_end = 2 * cp
        self.omega_end = size - precursor
        self.inner_end = self.omega_end - size // 16
        edge = size // 16
        middle, late, late_end = 7 * edge, 11 * edge, 15 * edge

        self.inside = list(range(cp)) + list(range(self.omega_end, size))
        self.tail = list(range(self.inner_end, self.omega_end))
        self.middle = list(range(middle, late))
        self.late = list(range(late, late_end))
        self.first = list(range(edge))
        self.last = list(range(late_end, size))
        self.parts = {
            "first": self.first,
            "lead": list(range(edge, cp)),
            "head": list(range(cp, min(self.head_end, middle))),
            "gap": list(range(self.head_end, middle)),
            "middle_head": list(range(middle, max(middle, min(self.head_end, late)))),
            "middle": list(range(max(middle, self.head_end), late)),
            "late_inner": [t for t in self.late if t < self.inner_end],
            "late_tail": [t for t in self.late if self.inner_end <= t < self.omega_end],
            "late_pre": [t for t in self.late if t >= self.omega_end],
            "last_tail": [t for t in self.last if t < self.omega_end],
            "last_pre": [t for t in self.last if t >= self.omega_end],
        }
        self.lead = self.parts["lead"]
        self.near = self.parts["head"] + self.parts["gap"]
        self.precursor = self.parts["late_pre"] + self.parts["last_pre"]

    def largest(self, names):
        """The part with the most taps among the named ones."""
        return max(names, key=lambda name: len(self.parts[name]))


def decision(cfg, power):
    """Statistics, comparison sides and rule of one block, from the tap powers."""
    lay = Layout(cfg)
    cp, ratio = cfg["cp"], cfg["long_ratio"]
    power = [int(p) for p in power]
    noise = power[cp:lay.omega_end]
    stats = dict(emax=max(noise), snoise=sum(noise), head=sum(power[cp:lay.head_end]),
                 inner=sum(power[cp:lay.inner_end]), inner_max=max(power[cp:lay.inner_end]),
                 late=sum(power[t] for t in lay.late), middle=sum(power[t] for t in lay.middle),
                 first=sum(power[t] for t in lay.first), last=sum(power[t] for t in lay.last))
    stats["sin"] = sum(power) - stats["snoise"]
    hits = [i for i in range(3, cp + 1) if sum(power[i - 3:i]) > 3 * stats["emax"]]
    stats["hit"] = hits[-1] if hits else None

    snoise, sin, sinner = stats["snoise"], stats["sin"], stats["inner"]
    xmax, hit = stats["inner_max"], stats["hit"]
    late, middle = stats["late"], stats["middle"]
    sfar = late if late <= 4 * middle else middle
    quarter, inside, inner = lay.quarter, lay.inside_count, lay.inner
    sides = {
        "tail": (snoise - sinner, 2 * sin),
        "echo": (xmax * (inner - 1), ratio * (sinner - xmax)),
        "floor": (late, 4 * middle),
        "flat": (2 * sinner * quarter, 5 * inner * sfar),
        "noise_a": (sin * quarter, 8 * inside * sfar),
        "noise_c": (sfar * inner, 3 * sinner * quarter),
        "noise_d": (stats["first"], stats["last"] + 2 * sfar),
        "head": (stats["head"] * (inner + 2 * cp), 3 * cp * sinner),
        "excess": (4 * (sinner * quarter - inner * sfar), sin * quarter - inside * sfar),
        "excess_tail": (2 * ((snoise - sinner) * quarter - lay.size // 16 * sfar),
                        sin * quarter - inside * sfar),
    }
    terms = {"Sinner N/4": sinner * quarter, "|Omega'| Sfar": inner * sfar,
             "(CP + P) Sfar": inside * sfar, "(Snoise - Sinner) N/4": (snoise - sinner) * quarter,
             "N/16 Sfar": lay.size // 16 * sfar}
    margin = {name: left - right for name, (left, right) in sides.items()}

    # the floor test picks S1 at a margin of zero or less, and every condition of rule 3
    # holds at a margin of zero or less
    flat = margin["flat"] <= 0
    if margin["tail"] > 0:
        rule = 1
    elif ratio and margin["echo"] > 0:
        rule = 2
    elif all(margin[test] <= 0 for test in RULE3_TESTS):
        rule = 3
    elif ratio and margin["head"] > 0:
        rule = 4
    elif (not flat and margin["excess"] > 0) or margin["excess_tail"] > 0:
        rule = 5
    elif hit is None:
        rule = 6
    elif hit == cp:
        rule = 7
    else:
        rule = 8
    taps = cfg["lmin"] if rule in (3, 6) else max(hit, cfg["lmin"]) if rule == 8 else cp
    return dict(stats=stats, sides=sides, terms=terms, margin=margin, rule=rule, taps=taps,
                flags=RULE_FLAGS[rule], floor="late" if margin["floor"] <= 0 else "middle")


def signed_bits(value):
    return (value if value >= 0 else -value - 1).bit_length() + 1


def side_values(ours):
    for name, (left, right) in ours["sides"].items():
        yield SIDE_NAMES[name][0], left
        yield SIDE_NAMES[name][1], right
    yield from ours["terms"].items()


def full_configs():
    """Sizes, prefixes and P = 0 and P = CP, the corners of the full-scale blocks."""
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in (0, cp):
                yield n_log, cp_eighth, dict(size=size, cp=cp, precursor=precursor,
                                             long_ratio=0xFF, lmin=1)


def part_masks(lay):
    """The parts that hold taps, and every subset of them as a bit mask."""
    parts = [name for name, taps in lay.parts.items() if taps]
    return parts, range(1 << len(parts))


def widest_possible():
    """Widest value of every side with each part of the block at zero or at a power of 2^31.

    Every side is linear in the part sums once the floor is chosen, with counts
    that only grow or only shrink with P, so the corners at P = 0 and P = CP
    hold the widest values.
    """
    widest = {}
    for _, _, cfg in full_configs():
        lay = Layout(cfg)
        parts, masks = part_masks(lay)
        for mask in masks:
            power = [0] * cfg["size"]
            for index, name in enumerate(parts):
                if mask >> index & 1:
                    for tap in lay.parts[name]:
                        power[tap] = 1 << 31
            for name, value in side_values(decision(cfg, power)):
                widest[name] = max(widest.get(name, 0), signed_bits(value))
    return widest


class DecisionTally:
    """Counts decisions by flag, by rule and by group of blocks.

    The rule is worked out here from the tap powers, and the model's statistics
    and decision must agree with it.
    """

    def __init__(self):
        self.flags = {}
        self.rules = {}
        self.boundary = {}
        self.sections = {}
        self.section = "directed kinds"
        self.widest = {}
        self.left_out = []

    def add(self, cfg, h_i, h_q, result, label):
        power = [int(i) * int(i) + int(q) * int(q) for i, q in zip(h_i, h_q)]
        ours = decision(cfg, power)
        theirs = {key: result[key] for key in ours["stats"]}
        if ours["stats"] != theirs:
            fail("%s: model statistics %s, expected %s" % (label, theirs, ours["stats"]))
        if (ours["taps"], ours["flags"]) != (result["taps"], result["flags"]):
            fail("%s: model decided L %d flags %d, rule %d gives L %d flags %d"
                 % (label, result["taps"], result["flags"], ours["rule"], ours["taps"],
                    ours["flags"]))
        for name, value in side_values(ours):
            bits = signed_bits(value)
            if bits > SIDE_BITS:
                fail("%s: %s is %d, wider than %d bits signed" % (label, name, value, SIDE_BITS))
            self.widest[name] = max(self.widest.get(name, 0), bits)

        rule = ours["rule"]
        self.flags[ours["flags"]] = self.flags.get(ours["flags"], 0) + 1
        self.rules[rule] = self.rules.get(rule, 0) + 1
        section = self.sections.setdefault(self.section, {})
        section[rule] = section.get(rule, 0) + 1
        return ours

    def mark(self, kind, rule):
        rules = self.boundary.setdefault(kind, {})
        rules[rule] = rules.get(rule, 0) + 1

    def text(self):
        def by_rule(counts):
            return ", ".join("%d: %d" % (k, v) for k, v in sorted(counts.items()))

        blocks = sum(self.flags.values())
        lines = ["tapdet: %d blocks, decisions by flag: %s" % (
            blocks, ", ".join("%s %d" % (FLAG_NAMES.get(k, str(k)), v)
                              for k, v in sorted(self.flags.items())))]
        lines.append("tapdet: decisions by rule: %s" % ", ".join(
            "%d: %d" % (k, self.rules.get(k, 0)) for k in range(1, 9)))
        lines.append("tapdet: blocks by group (rule: count):")
        for name, counts in self.sections.items():
            lines.append("  %-28s %5d   %s" % (name, sum(counts.values()), by_rule(counts)))
        lines.append("tapdet: boundary blocks (rule: count):")
        for name, counts in sorted(self.boundary.items()):
            lines.append("  %-28s %5d   %s" % (name, sum(counts.values()), by_rule(counts)))
        if self.left_out:
            lines.append("tapdet: boundary blocks left out, because no block can meet them:")
            lines.extend("  " + text for text in self.left_out)
        possible = widest_possible()
        lines.append("tapdet: widest side in bits signed, reached of possible (limit %d):"
                     % SIDE_BITS)
        for name in possible:
            lines.append("  %-38s %2d of %2d" % (name, self.widest.get(name, 0), possible[name]))
        return "\n".join(lines)



# Blocks built tap by tap

MANT_MAX = 32767
POWER_CAP = 2 * MANT_MAX * MANT_MAX
ADJUST_CAP = 0.9 * MANT_MAX * MANT_MAX


def two_squares(value):
    """Mantissas (i, q) with i * i + q * q == value, or None."""
    if value < 0 or value > POWER_CAP:
        return None
    first = np.arange(min(math.isqrt(value), MANT_MAX), -1, -1, dtype=np.int64)
    rest = value - first * first
    root = np.sqrt(rest.astype(np.float64)).astype(np.int64)
    root = np.where((root + 1) * (root + 1) <= rest, root + 1, root)
    root = np.where(root * root > rest, root - 1, root)
    match = np.flatnonzero((root * root == rest) & (root <= MANT_MAX))
    if not len(match):
        return None
    return int(first[match[0]]), int(root[match[0]])


def two_taps(value, cap):
    """Mantissas of two taps whose powers, each at most cap, add up to value."""
    if value < 0:
        return None
    middle = value // 2
    for step in range(4000):
        first = middle + (step + 1) // 2 * (1 if step % 2 else -1)
        second = value - first
        if first < 0 or second < 0 or first > cap or second > cap:
            continue
        a = two_squares(first)
        b = two_squares(second) if a else None
        if a and b:
            return a, b
    return None


def split_power(value, first, rng):
    """Mantissas of two taps whose powers add up to value, the first with a power near first."""
    if value < 0 or value > 2 * POWER_CAP:
        return None
    low, high = max(0, value - POWER_CAP), min(POWER_CAP, value)
    for _ in range(300):
        target = min(max(first * rng.uniform(0.9, 1.1), low), high)
        amplitude = math.sqrt(target)

        # near full scale only angles close to 45 degrees keep both mantissas in range
        edge = math.acos(min(1.0, MANT_MAX / amplitude)) if amplitude else 0.0
        angle = rng.uniform(edge, math.pi / 2 - edge)
        i = min(MANT_MAX, math.floor(amplitude * math.cos(angle) + 0.5))
        q = min(MANT_MAX, math.floor(amplitude * math.sin(angle) + 0.5))
        if low <= i * i + q * q <= high:
            other = two_squares(value - i * i - q * q)
            if other:
                return (i, q), other
    return None


def mantissa(value):
    return max(-MANT_MAX - 1, min(MANT_MAX, math.floor(value + 0.5)))


class Taps:
    """Impulse-response mantissas built tap by tap."""

    def __init__(self, rng, size):
        self.rng = rng
        self.h_i = np.zeros(size, dtype=np.int64)
        self.h_q = np.zeros(size, dtype=np.int64)

    @classmethod
    def of(cls, rng, pair):
        taps = cls(rng, len(pair[0]))
        taps.h_i[:] = pair[0]
        taps.h_q[:] = pair[1]
        return taps

    def put(self, tap, pair):
        """Sets a tap to (i, q) with random signs and order, which keeps its power."""
        i, q = pair
        if self.rng.random() < 0.5:
            i, q = q, i
        self.h_i[tap] = -i if self.rng.random() < 0.5 else i
        self.h_q[tap] = -q if self.rng.random() < 0.5 else q

    def polar(self, tap, amplitude):
        angle = self.rng.uniform(0, 2 * np.pi)
        self.h_i[tap] = mantissa(amplitude * math.cos(angle))
        self.h_q[tap] = mantissa(amplitude * math.sin(angle))

    def set_power(self, tap, power):
        """Sets a tap near a power at a random phase. Near full scale the phase is kept
        at 45 degrees, where both mantissas stay in range."""
        amplitude = math.sqrt(min(max(power, 0), POWER_CAP))
        angle = self.rng.uniform(0, 2 * np.pi)
        if amplitude * max(abs(math.cos(angle)), abs(math.sin(angle))) > MANT_MAX:
            angle = math.pi / 4 + math.pi / 2 * int(self.rng.integers(4))
        self.h_i[tap] = mantissa(amplitude * math.cos(angle))
        self.h_q[tap] = mantissa(amplitude * math.sin(angle))

    def noise(self, taps, level, spread=0.1):
        for tap in taps:
            self.polar(tap, level * self.rng.uniform(1 - spread, 1 + spread))

    def noise_power(self, taps, mean, spread=0.1):
        for tap in taps:
            self.set_power(tap, mean * self.rng.uniform(1 - spread, 1 + spread) ** 2)

    def channel(self):
        for tap, amplitude in enumerate((20000, 14000, 9000, 5000)):
            self.polar(tap, amplitude)

    def power(self, taps):
        return sum(int(self.h_i[t]) ** 2 + int(self.h_q[t]) ** 2 for t in taps)

    def powers(self):
        return self.h_i.astype(np.int64) ** 2 + self.h_q.astype(np.int64) ** 2

    def clear(self, taps):
        taps = list(taps)
        self.h_i[taps] = 0
        self.h_q[taps] = 0

    def take(self, other, taps):
        """Copies the given taps from another block."""
        taps = list(taps)
        self.h_i[taps] = other.h_i[taps]
        self.h_q[taps] = other.h_q[taps]

    def copy(self):
        other = Taps(self.rng, len(self.h_i))
        other.h_i[:] = self.h_i
        other.h_q[:] = self.h_q
        return other

    def pair(self):
        return self.h_i.copy(), self.h_q.copy()


def fill(taps, places, total, weights=None, offsets=(0,), spread=0.05):
    """Copies of a block whose powers over places add up to exactly total + offset, one per offset.

    Every place takes its share of total by weight, with some spread, and the
    two largest shares are then split exactly. Few powers near 2 * 32767^2 are
    sums of two squares of mantissas in range, so the two split taps take at
    most ADJUST_CAP each and the others carry the rest, up to full scale.
    """
    rng = taps.rng
    places = list(places)
    base = np.ones(len(places)) if weights is None else np.asarray(weights, dtype=float)
    base = base * rng.uniform(1 - spread, 1 + spread, len(places)) ** 2
    order = np.argsort(-base, kind="stable")
    adjust = [places[j] for j in order[:2]]
    others = [places[j] for j in order[2:]]
    shares = base / base.sum()
    lead = shares[order[0]] / (shares[order[0]] + shares[order[1]])
    split = min(total * (shares[order[0]] + shares[order[1]]), 2 * ADJUST_CAP)
    scale = (total - split) / max(total * (1 - shares[order[0]] - shares[order[1]]), 1)
    for _ in range(100):
        block = taps.copy()
        for j in order[2:]:
            block.set_power(places[j], total * shares[j] * scale)
        left = total - block.power(others)
        found = [split_power(left + offset, (left + offset) * lead, rng) for offset in offsets]
        if all(found):
            break
        if left < 0:
            scale *= 0.98
        elif left > 2 * POWER_CAP:
            scale *= 1.02
    else:
        fail("no taps for a power of %d over %d places" % (total, len(places)))
    blocks = []
    for first, second in found:
        copy = block.copy()
        copy.put(adjust[0], first)
        copy.put(adjust[1], second)
        blocks.append(copy)
    return blocks



def one_strong(rng, places, share=300.0):
    """Weights with one random place far above the rest."""
    weights = np.ones(len(places))
    weights[int(rng.integers(len(places)))] = share
    return weights


def regions(cfg):
    size, cp, precursor = cfg["size"], cfg["cp"], cfg["precursor"]
    return 2 * cp, size - precursor - size // 16, size - precursor


def precursors(rng, cp):
    """P = 0, an odd P, a P that is no multiple of 8, and P = CP."""
    odd = 2 * int(rng.integers(min(cp, 8) // 2)) + 1
    other = odd
    while other == odd or other % 8 == 0:
        other = int(rng.integers(cp // 2, cp))
    return [0, odd, other, cp]


def outcome(ours):
    return ours["taps"], ours["flags"]


class Sender:
    """Writes directed blocks, with a check that each sits where it was built to."""

    def __init__(self, out, rng, tally, blocks):
        self.out, self.rng, self.tally, self.blocks = out, rng, tally, blocks

    def config(self, n_log, cp_eighth, precursor, long_ratio):
        cfg = tapdet_config(self.rng, n_log, cp_eighth)
        cfg["precursor"], cfg["long_ratio"] = precursor, long_ratio
        write_config(self.out, cfg)
        return cfg

    def send(self, cfg, kind, pair, margins=None, rules=None, holds=(), floor=None):
        """Sends a block whose margins (left less right side), rule and floor must be as given,
        and whose tests named in holds must not be over their tie."""
        power = pair[0].astype(np.int64) ** 2 + pair[1].astype(np.int64) ** 2
        ours = decision(cfg, power)
        for test, value in (margins or {}).items():
            if ours["margin"][test] != value:
                fail("%s block at N %d CP %d P %d: %s margin %d, built for %d"
                     % (kind, cfg["size"], cfg["cp"], cfg["precursor"], test,
                        ours["margin"][test], value))
        for test in holds:
            if ours["margin"][test] > 0:
                fail("%s block at N %d CP %d P %d: %s margin %d, built for at most 0"
                     % (kind, cfg["size"], cfg["cp"], cfg["precursor"], test,
                        ours["margin"][test]))
        if floor is not None and ours["floor"] != floor:
            fail("%s block at N %d CP %d P %d: the floor is the %s region, built for the %s"
                 % (kind, cfg["size"], cfg["cp"], cfg["precursor"], ours["floor"], floor))
        if rules is not None and ours["rule"] not in rules:
            fail("%s block at N %d CP %d P %d LONG_RATIO %d: rule %d, built for %s, margins %s, "
                 "hit %s" % (kind, cfg["size"], cfg["cp"], cfg["precursor"], cfg["long_ratio"],
                             ours["rule"], sorted(rules), ours["margin"], ours["stats"]["hit"]))
        self.tally.mark(kind, ours["rule"])
        write_taps(self.out, self.rng, cfg, pair[0], pair[1], kind, int(self.rng.integers(0, 4)),
                   self.blocks % LINKS, tally=self.tally)
        self.blocks += 1
        return ours

    def steps(self, cfg, kind, blocks, test, step, rules, holds=(), floor=None):
        """Sends blocks one step under the tie of a test, at it and one step over.

        blocks and rules are keyed by under, at and over. The block at the tie and
        the one over must differ in L or flags.
        """
        margins = {"under": -step, "at": 0, "over": step}
        seen = {}
        for edge, pair in blocks.items():
            ours = self.send(cfg, "%s_%s" % (kind, edge), pair, {test: margins[edge]}, rules[edge],
                             holds, floor)
            seen[edge] = outcome(ours)
        if "over" in seen and seen["at"] == seen["over"]:
            fail("%s at N %d CP %d P %d: the tie and one step over both give L %d flags %d"
                 % (kind, cfg["size"], cfg["cp"], cfg["precursor"], *seen["at"]))



# Head and echo tests

def background(rng, cfg, level, with_channel):
    """Low noise on every tap and, when asked, a short channel in the prefix."""
    taps = Taps(rng, cfg["size"])
    taps.noise(range(cfg["size"]), level)
    if with_channel:
        taps.channel()
    return taps


def head_pair(rng, cfg, shape, with_channel):
    """Blocks with Shead (|Omega'| + 2 CP) equal to 3 CP Sinner, and one above.

    The head test reduces to a head mean three times the mean of the rest of Omega'.
    Two taps of the rest make its sum a multiple that gives an integer head
    sum, and two head taps then make the head sum exact.
    """
    cp = cfg["cp"]
    head_end, inner_end, _ = regions(cfg)
    rest = inner_end - head_end
    level = 10 ** rng.uniform(1.5, 2.5)
    taps = background(rng, cfg, level, with_channel)

    rest_adjust = [int(t) for t in rng.choice(np.arange(head_end, inner_end), 2, replace=False)]
    for tap in rest_adjust:
        taps.h_i[tap] = taps.h_q[tap] = 0
    rest_sum = taps.power(range(head_end, inner_end))
    step = rest // math.gcd(rest, 3 * cp)
    extra = int(2 * level * level) // step * step + (-rest_sum) % step
    while True:
        found = two_taps(extra, 2 * int(1.3 * level * level) + 4 * step)
        if found:
            break
        extra += step
    for tap, value in zip(rest_adjust, found):
        taps.put(tap, value)
    rest_sum += extra
    if (3 * cp * rest_sum) % rest:
        fail("head test construction: rest sum %d not a multiple" % rest_sum)
    head_sum = 3 * cp * rest_sum // rest

    head_adjust = [int(t) for t in rng.choice(np.arange(cp, head_end), 2, replace=False)]
    others = [t for t in range(cp, head_end) if t not in head_adjust]
    if shape == "flat":
        weights = rng.uniform(0.98, 1.02, len(others)) ** 2
    else:
        weights = np.exp(-2.0 * (np.asarray(others) - cp) / cp)
    scale = head_sum * (1 - 2.0 / cp) / weights.sum()
    mean = head_sum / cp
    for _ in range(200):
        for tap, weight in zip(others, weights):
            taps.polar(tap, math.sqrt(scale * weight))
        left = head_sum - taps.power(others)
        at = two_taps(left, 4 * mean)
        above = two_taps(left + 1, 4 * mean)
        if at and above:
            break
        scale *= 0.99 if left < 2 * mean else 1.01
    else:
        fail("head test construction: no head taps for a head sum of %d" % head_sum)

    blocks = []
    for found in (at, above):
        block = taps.copy()
        for tap, value in zip(head_adjust, found):
            block.put(tap, value)
        blocks.append(block.pair())
    return blocks


def echo_pair(rng, cfg, with_channel):
    """Blocks with Xmax (|Omega'| - 1) equal to LONG_RATIO (Sinner - Xmax), and one above.

    The other taps of Omega' then hold a mean of Xmax / LONG_RATIO, which every
    LONG_RATIO from 1 up can reach.
    """
    cp, ratio = cfg["cp"], cfg["long_ratio"]
    head_end, inner_end, _ = regions(cfg)
    width = inner_end - cp

    if ratio == 1:
        # every tap of Omega' equal, then one of them lower by one
        amplitude = int(rng.integers(100, 3000))
        taps = background(rng, cfg, amplitude / 2, with_channel)
        for tap in range(cp, inner_end):
            taps.put(tap, (amplitude, 1))
        above = taps.copy()
        above.put(int(rng.integers(cp, inner_end)), (amplitude, 0))
        return [taps.pair(), above.pair()]

    # one strong tap of power LONG_RATIO^2 (a^2 + b^2) outside the head
    unit = max(1, int(rng.integers(6000, 30000)) // ratio)
    pair = (ratio * unit, ratio * int(rng.integers(0, unit // 2 + 1)))
    strong = pair[0] ** 2 + pair[1] ** 2
    position = int(rng.integers(head_end, inner_end))
    rest_sum = strong * (width - 1) // ratio
    mean = rest_sum / (width - 1)
    taps = background(rng, cfg, math.sqrt(mean), with_channel)
    taps.put(position, pair)
    adjust = [int(t) for t in rng.choice([t for t in range(cp, inner_end) if t != position], 2,
                                         replace=False)]
    others = [t for t in range(cp, inner_end) if t != position and t not in adjust]
    scale = 1 - 2.0 / (width - 1)
    for _ in range(200):
        taps.noise(others, math.sqrt(mean * scale), spread=0.02)
        left = rest_sum - taps.power(others)
        at = two_taps(left, min(strong, 4 * mean))
        above = two_taps(left - 1, min(strong, 4 * mean))
        if at and above:
            break
        scale *= 0.99 if left < 2 * mean else 1.01
    else:
        fail("echo test construction: no taps for a sum of %d" % rest_sum)

    blocks = []
    for found in (at, above):
        block = taps.copy()
        for tap, value in zip(adjust, found):
            block.put(tap, value)
        blocks.append(block.pair())
    return blocks


def placed_blocks(rng, cfg):
    """Named blocks with energy placed around the head and the end of Omega."""
    cp = cfg["cp"]
    head_end, inner_end, omega_end = regions(cfg)
    level = 30
    blocks = []

    def add(name, with_channel, places, amplitude, noise_level=level):
        taps = background(rng, cfg, noise_level, with_channel)
        for tap in places:
            taps.polar(tap, amplitude)
        blocks.append((name, taps.pair()))

    # end of Omega: the last N/16 taps are left out of the head and echo tests, the tap before
    # them is not
    add("tail_last", True, [omega_end - 1], 12000)
    add("tail_last2", True, [omega_end - 2], 12000)
    add("tail_pair", True, [omega_end - 1, omega_end - 2], 6000)
    add("tail_pair_alone", False, [omega_end - 1, omega_end - 2], 6000)
    add("tail_pair_clean", True, [omega_end - 1, omega_end - 2], 6000, noise_level=0)
    add("tail_first", True, [inner_end], 12000)
    add("inner_last", True, [inner_end - 1], 12000)
    add("inner_last_alone", False, [inner_end - 1], 3000)

    # dense continuation past the prefix, equal powers
    amplitude = int(rng.integers(2000, 12000))
    for name, places, with_channel in (("dense_cp8", range(cp, cp + 8), True),
                                       ("dense_head", range(cp, head_end), True),
                                       ("dense_across", range(0, cp + 8), False)):
        taps = background(rng, cfg, level, with_channel)
        for tap in places:
            taps.put(tap, (amplitude, amplitude // 3))
        blocks.append((name, taps.pair()))

    # one strong tap at the end of the head, just after it and in the middle of Omega'
    for name, tap in (("tap_head_end", head_end - 1), ("tap_after_head", head_end),
                      ("tap_inner_mid", (cp + inner_end) // 2)):
        add(name, True, [tap], 8000)
    return blocks


def trip_blocks(rng, cfg):
    """Blocks that trip the head or echo test at a nonzero LONG_RATIO, for a LONG_RATIO of 0."""
    blocks = []
    head = head_pair(rng, cfg, "flat", True)
    blocks.append(("off_head_above", head[1]))
    reset = dict(cfg, long_ratio=0x18)
    echo = echo_pair(rng, reset, True)
    blocks.append(("off_echo_above", echo[-1]))
    named = dict(placed_blocks(rng, cfg))
    for name in ("dense_cp8", "dense_head", "tap_head_end", "tap_after_head", "inner_last"):
        blocks.append(("off_" + name, named[name]))
    return blocks


AFTER_HEAD = {5, 6, 7, 8}


def beyond_prefix_vectors(sender):
    """Head and echo tests at their ties at every size, prefix and precursor."""
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in (0, int(rng.integers(1, 5)), cp // 2, cp):
                inner = size - precursor - size // 16 - cp

                # head test, with a channel inside so that the noise test fails
                cfg = sender.config(n_log, cp_eighth, precursor, 0x18)
                for shape in ("flat", "decay"):
                    at, over = head_pair(rng, cfg, shape, True)
                    sender.steps(cfg, "head_" + shape, {"at": at, "over": over}, "head", inner - cp,
                                 {"at": AFTER_HEAD, "over": {4}})

                # echo test. Without a channel inside, a quiet precursor window in the late
                # region can leave Omega' not flat, so rule 5 may end the tie as well.
                for long_ratio in (1, 0x18, 0xFF):
                    cfg = sender.config(n_log, cp_eighth, precursor, long_ratio)
                    for with_channel in (False, True):
                        at, over = echo_pair(rng, cfg, with_channel)
                        kind = "echo_channel" if with_channel else "echo_noise"
                        sender.steps(cfg, kind, {"at": at, "over": over}, "echo", long_ratio,
                                     {"at": {3} | AFTER_HEAD, "over": {2}})

                # energy placed at the end of Omega, past the prefix and as one echo
                cfg = sender.config(n_log, cp_eighth, precursor,
                                    int(rng.choice([0x18, int(rng.integers(1, 256))])))
                for name, pair in placed_blocks(rng, cfg):
                    sender.send(cfg, name, pair)

                # the same with both tests off
                cfg = sender.config(n_log, cp_eighth, precursor, 0)
                for name, pair in trip_blocks(rng, cfg):
                    power = pair[0].astype(np.int64) ** 2 + pair[1].astype(np.int64) ** 2
                    margin = decision(dict(cfg, long_ratio=0x18), power)["margin"]
                    if margin["head"] <= 0 and margin["echo"] <= 0:
                        fail("%s does not trip the head or echo test at the reset LONG_RATIO"
                             % name)
                    sender.send(cfg, name, pair)



# Blocks against the floor

LATE_PARTS = ("late_inner", "late_tail", "late_pre")


def floor_block(rng, cfg, floor, level, means=None, check=True):
    """A block with the floor regions, Omega' and the last N/16 taps near the floor's mean power.

    The floor's mean per tap is level. With the late floor the middle region
    sits within a factor of 1.25 of it. With the middle floor the late region
    holds 4.3 to 4.6 times the middle's power, and where the late region meets
    the tail the extra power goes to its other taps, so that the tail stays at
    the floor mean. The first N/16 taps hold the floor mean as well, and the
    rest of the taps inside are left at zero. means sets the mean of a part as
    a multiple of level, and a late part set there leaves the late region as
    set. With check, the floor test must pick the floor asked for by 2.5% or
    more.
    """
    lay = Layout(cfg)
    scale = dict(first=1.0, lead=0.0, head=1.0, gap=1.0, middle_head=1.0, middle=1.0,
                 late_inner=1.0, late_tail=1.0, late_pre=1.0, last_tail=1.0, last_pre=1.0)
    if floor == "late":
        middle = rng.uniform(0.8, 1.25)
        scale.update(middle_head=middle, middle=middle)
    scale.update(means or {})
    taps = Taps(rng, cfg["size"])
    for name, factor in scale.items():
        taps.noise_power(lay.parts[name], factor * level)

    if floor == "middle" and not any(name in (means or {}) for name in LATE_PARTS):
        hot = lay.parts["late_inner"] + lay.parts["late_pre"]
        target = (rng.uniform(4.3, 4.6) * taps.power(lay.middle)
                  - taps.power(lay.parts["late_tail"]))
        for _ in range(100):
            taps.noise_power(hot, target / len(hot))
            if abs(taps.power(hot) / target - 1) < 0.01:
                break
        else:
            fail("floor block at %s: no late region near %.0f" % (where(cfg), target))
    if check:
        late, middle = taps.power(lay.late), taps.power(lay.middle)
        if (late > 0.975 * 4 * middle) if floor == "late" else (late < 1.025 * 4 * middle):
            fail("floor block at %s: S1 %d and S2 %d do not pick the %s floor"
                 % (where(cfg), late, middle, floor))
    return taps


def pair_decision(cfg, pair):
    return decision(cfg, np.asarray(pair[0], dtype=np.int64) ** 2 +
                    np.asarray(pair[1], dtype=np.int64) ** 2)


def floor_part(lay, floor):
    """The part of the floor region that takes an exact sum."""
    return "middle" if floor == "middle" else lay.largest(LATE_PARTS)


def floor_sum(taps, lay, floor):
    return taps.power(lay.late if floor == "late" else lay.middle)


def lead_weights(lay, shape):
    """Shares of the power over the taps inside from N/16 to CP: a short channel from tap N/16,
    which ends three taps before CP so that the hit stays below CP, three taps just below CP,
    or flat."""
    weights = np.full(len(lay.lead), 0.001)
    if shape == "channel":
        length = min(4, len(lay.lead) - 3)
        weights[:length] = (1.0, 0.6, 0.35, 0.2)[:length]
    elif shape == "cp":
        weights[-3:] = (0.5, 0.7, 1.0)
    else:
        weights[:] = 1.0
    return weights


def first_weights(lay):
    """A short channel from tap 0 over the first N/16 taps."""
    weights = np.full(len(lay.first), 0.001)
    weights[:4] = (1.0, 0.6, 0.35, 0.2)
    return weights


def set_sin(taps, lay, sin, shape):
    """Puts the part of Sin that the first N/16 taps and the precursor window leave into the
    taps from N/16 to CP."""
    rest = int(sin) - taps.power(lay.first + lay.precursor)
    return fill(taps, lay.lead, max(rest, 0), lead_weights(lay, shape))[0]


def capacity(places):
    """The largest sum that a fill over places can take: the two split taps take at most
    ADJUST_CAP each and the others full scale."""
    return 2 * ADJUST_CAP + (len(places) - 2) * POWER_CAP


def tie(cfg, taps, test, places, weights=None, helper=None, spread=0.05):
    """Blocks one step under the tie of a test, at it and one step over, by the exact power sum
    over places, and the step of the margin.

    The margin is linear in the sum over places and over the helper part, a part
    of the floor, whose sum is moved up from its present value until the tie is
    a whole number. Returns None and the reason when no block meets the tie.
    """
    places = list(places)
    base = taps.copy()
    base.clear(places)

    def margin(block):
        return decision(cfg, block.powers())["margin"][test]

    def slope(block, part):
        probe = block.copy()
        probe.put(part[0], (1, 0))
        return margin(probe) - margin(block)

    if helper:
        helper = list(helper)
        total = base.power(helper)
        base.clear(helper)
        offset, unit, scale = margin(base), slope(base, helper), slope(base, places)
        for _ in range(4 * abs(scale) + 1):
            if scale and (offset + unit * total) % scale == 0:
                break
            total += 1
        else:
            return None, "no sum of the floor makes the tie whole"
        base = fill(base, helper, total)[0]
    offset, scale = margin(base), slope(base, places)
    if scale == 0 or offset % scale:
        return None, "the tie is not a whole sum"
    total = -offset // scale
    sign = 1 if scale > 0 else -1
    if total < 1:
        return None, "the tie needs a negative power sum"
    if total + 1 > capacity(places):
        return None, "the tie needs more than full scale"
    blocks = fill(base, places, total, weights, (-sign, 0, sign), spread)
    return dict(zip(("under", "at", "over"), (block.pair() for block in blocks))), abs(scale)


def each_config(rng):
    """Every size and prefix, with P = 0, an odd P, a P that is no multiple of 8 and P = CP."""
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in precursors(rng, cp):
                yield n_log, cp_eighth, precursor


def where(cfg):
    return "N %d CP %d P %d" % (cfg["size"], cfg["cp"], cfg["precursor"])


# Tail test

def tail_places(lay):
    """The tail taps that take the tail's power: those past the late region when there are two
    or more of them, and otherwise the whole tail."""
    beyond = lay.parts["last_tail"]
    return beyond if len(beyond) >= 2 else lay.tail


def tail_floor_block(rng, cfg, floor, level, means=None):
    """A floor block for a hot tail. When the tail lies in the late region, the floor is the
    middle region and the late region is left at the floor mean, because the tail alone lifts
    it over 4 S2."""
    lay = Layout(cfg)
    if tail_places(lay) is lay.tail:
        if floor != "middle":
            fail("hot tail at %s: the tail lies in the late region, so the floor is the middle"
                 % where(cfg))
        return floor_block(rng, cfg, floor, level,
                           dict(dict.fromkeys(LATE_PARTS, 1.0), **(means or {})), check=False)
    return floor_block(rng, cfg, floor, level, means)


def tail_blocks(rng, cfg, variant, stamp=None, share=(0.75, 0.95)):
    """Blocks with the tail one under 2 Sin, at it and one over.

    Omega' sits near the floor mean, so it is flat, and Sin is a share of the
    bound of the first condition of rule 3. Below 1 rule 3 ends the tie, and
    above 1 the tail condition of rule 5 does, which needs far less tail power
    than rule 1.
    """
    lay = Layout(cfg)
    places = tail_places(lay)
    floor = "middle" if places is lay.tail else str(rng.choice(["late", "middle"]))
    if variant == "full":
        sin = int((len(places) - 1.2) * POWER_CAP / 2)
        shape = "flat"
    else:
        sin = int(rng.uniform(1e7, 9e8))
        shape = str(rng.choice(["channel", "flat"]))
    level = sin / (8 * lay.inside_count * rng.uniform(*share))
    taps = tail_floor_block(rng, cfg, floor, level, dict(first=0.1, last_pre=0.1))
    taps = set_sin(taps, lay, sin, shape)
    if stamp:
        stamp(taps, lay, sin)
    weights = one_strong(rng, places) if variant == "single" else None
    blocks, step = tie(cfg, taps, "tail", places, weights,
                       spread=0.01 if variant == "full" else 0.05)
    if blocks is None:
        fail("tail test construction at %s: %s" % (where(cfg), step))
    return blocks


def echo_stamp(taps, lay, sin):
    """Omega' at a low mean and one echo 60 times above it."""
    mean = min(sin / lay.inside_count, POWER_CAP / 80) * taps.rng.uniform(0.2, 1.0)
    inner = [t for t in range(lay.cp, lay.inner_end)]
    taps.noise_power(inner, mean)
    taps.set_power(int(taps.rng.choice(inner)), 60 * mean)


def head_stamp(taps, lay, sin):
    """A hot head over a quiet Omega', which is then not flat."""
    mean = sin / lay.inside_count / 40
    taps.noise_power(range(lay.cp, lay.inner_end), mean)
    taps.noise_power(range(lay.cp, lay.head_end), 14 * mean)


def tail_vectors(sender):
    """Tail test at its tie at every size, prefix and precursor, then against the echo and
    head tests. At the tie the tail condition of rule 5 holds unless rule 3 does, and it has
    the outcome of rule 1, so rule 3 takes the tie here."""
    rng = sender.rng
    for n_log, cp_eighth, precursor in each_config(rng):
        cfg = sender.config(n_log, cp_eighth, precursor, int(rng.choice([0, 0x18])))
        for variant in ("single", "spread", "full"):
            sender.steps(cfg, "tail_" + variant, tail_blocks(rng, cfg, variant), "tail", 1,
                         {"under": {3}, "at": {3}, "over": {1}})

        cfg = sender.config(n_log, cp_eighth, precursor, 0x18)
        for name, stamp, rule in (("echo", echo_stamp, 2), ("head", head_stamp, 4)):
            blocks = tail_blocks(rng, cfg, "spread", stamp)
            del blocks["under"]
            sender.steps(cfg, "order_tail_" + name, blocks, "tail", 1,
                         {"at": {rule}, "over": {1}})


# Floor selection

def floor_selection_blocks(rng, cfg, level):
    """Blocks with S1 one under 4 S2, at it and one over.

    Sin lies halfway between the ties of the first condition of rule 3 under S2
    and under S1 = 4 S2, so rule 3 holds with S1 as the floor and fails with S2.
    The largest late part is tuned and the others hold twice the middle's mean.
    The head and the gap then set the mean of Omega' halfway between the bounds
    that keep it flat under S2 and within the third condition under S1, 2.5 and
    4/3 times the middle's mean.
    """
    lay = Layout(cfg)
    tuned = lay.largest(LATE_PARTS)
    late = dict.fromkeys(LATE_PARTS, 2.0)
    rest = len(lay.middle) + (4 * lay.quarter - 2.0 * (len(lay.late) - len(lay.parts[tuned]))
                              if tuned == "late_inner" else 2.0 * len(lay.parts["late_inner"]))
    near = len(lay.near)
    head = max(0.0, ((4 / 3 + 2.5) / 2 * lay.inner - rest) / near) if near else 0.0
    taps = floor_block(rng, cfg, "late", level,
                       dict(late, head=head, gap=head, middle_head=1.0, middle=1.0))
    sin = 2.5 * 8 * lay.inside_count * taps.power(lay.middle) / lay.quarter
    taps = set_sin(taps, lay, sin, "channel")
    return tie(cfg, taps, "floor", lay.parts[tuned])


def floor_vectors(sender):
    """The floor test S1 <= 4 S2 at its tie at every size, prefix and precursor."""
    rng = sender.rng
    for n_log, cp_eighth, precursor in each_config(rng):
        cfg = sender.config(n_log, cp_eighth, precursor, 0)
        blocks, step = floor_selection_blocks(rng, cfg, 10 ** rng.uniform(2, 4.5))
        if blocks is None:
            fail("floor test construction at %s: %s" % (where(cfg), step))
        sender.steps(cfg, "floor", blocks, "floor", step,
                     {"under": {3}, "at": {3}, "over": {5, 7, 8}}, ("flat", "noise_c", "noise_d"))


# Rule 3

def rule3_blocks(rng, cfg, floor, test, level, shape="channel", head=1.0):
    """Blocks one step under the tie of a condition of rule 3, at it and one step over, with the
    other conditions true under the given floor.

    The condition's own part is tuned: the taps inside from N/16 for Sin, the
    taps of Omega' before the middle region for Sinner, the first N/16 taps for
    Sfirst. The third condition needs a thin Omega', so there the middle region
    sits as low as the floor allows and the late power lies outside Omega'
    where it can. head sets the head's mean as a multiple of the floor mean,
    and with a hot head and the middle floor the late power lies outside
    Omega' as well, so that Omega' can stay flat.
    """
    lay = Layout(cfg)
    quarter, inside = lay.quarter, lay.inside_count
    means = dict(head=head)
    thin = test == "noise_c"
    outside_late = False
    if thin or (head != 1.0 and floor == "middle"):
        inner = len(lay.parts["late_inner"])
        beyond = len(lay.late) - inner
        low = 0.05 if thin else 1.0
        late = 1.0 if floor == "late" else 5.5
        outside = (late * quarter - low * inner) / beyond if beyond else math.inf
        if outside * level < POWER_CAP / 2:
            means.update(late_inner=low, late_tail=outside, late_pre=outside)
            outside_late = True
    if thin:
        means.update(gap=0.3)
        if floor == "late":
            means.update(middle=0.3, middle_head=0.3)
    taps = floor_block(rng, cfg, floor, level, means)
    sfar = floor_sum(taps, lay, floor)
    if test != "noise_a":
        # a hot tail must stay under 2 Sin
        share = rng.uniform(0.75, 0.9) if outside_late else rng.uniform(0.5, 0.8)
        taps = set_sin(taps, lay, share * 8 * inside * sfar / quarter, shape)
    weights = None
    if test == "noise_a":
        weights = lead_weights(lay, shape)
    elif test == "noise_d":
        taps.noise_power(lay.lead, level * rng.uniform(0.5, 1.0))
        weights = None if shape == "flat" else first_weights(lay)
    places = {"noise_a": lay.lead, "noise_d": lay.first}.get(test, lay.near)
    helper = None if test == "noise_d" else lay.parts[floor_part(lay, floor)]
    return tie(cfg, taps, test, places, weights, helper)


def joint_tie(cfg, taps, ties, helper):
    """Blocks with two tests at their ties together and both one step over, by the exact sums
    over their own places. ties holds (test, places, weights) for each, whose margins must
    not depend on each other's places. The helper part takes the sum that makes both ties
    whole."""
    base = taps.copy()
    for _, places, _ in ties:
        base.clear(places)
    helper = list(helper)
    total = base.power(helper)
    base.clear(helper)

    def margin(block, test):
        return decision(cfg, block.powers())["margin"][test]

    def slope(block, test, part):
        probe = block.copy()
        probe.put(part[0], (1, 0))
        return margin(probe, test) - margin(block, test)

    terms = [(margin(base, test), slope(base, test, helper), slope(base, test, places))
             for test, places, _ in ties]
    for _ in range(4 * math.prod(abs(scale) for _, _, scale in terms) + 1):
        if all(scale and (offset + unit * total) % scale == 0 for offset, unit, scale in terms):
            break
        total += 1
    else:
        return None, "no sum of the floor makes both ties whole"
    base = fill(base, helper, total)[0]
    blocks = {"at": base, "over": base.copy()}
    steps = []
    for test, places, weights in ties:
        offset, scale = margin(base, test), slope(base, test, places)
        if offset % scale:
            return None, "the tie of %s is not a whole sum" % test
        tie_total = -offset // scale
        if tie_total < 1 or tie_total + 1 > capacity(places):
            return None, "the tie of %s is out of range" % test
        sign = 1 if scale > 0 else -1
        blocks = {"at": fill(blocks["at"], places, tie_total, weights)[0],
                  "over": fill(blocks["over"], places, tie_total + sign, weights)[0]}
        steps.append(abs(scale))
    return {edge: block.pair() for edge, block in blocks.items()}, steps


def flat_noise_a_blocks(rng, cfg, floor, level, shape="channel"):
    """The flat test and the first condition of rule 3 at their ties together, and both one
    step over."""
    lay = Layout(cfg)
    taps = floor_block(rng, cfg, floor, level)
    return joint_tie(cfg, taps, (("flat", lay.near, None),
                                 ("noise_a", lay.lead, lead_weights(lay, shape))),
                     lay.parts[floor_part(lay, floor)])


def one_true_blocks(rng, cfg, floor, level):
    """Blocks with the flat test true and the first condition of rule 3 false, and the other
    way round, each clear of its tie."""
    lay = Layout(cfg)
    blocks = {}
    for name, near, sin in (("noise_a_true_flat_false", 10.0, 0.5), ("noise_a_false_flat_true",
                                                                     1.0, 2.0)):
        taps = floor_block(rng, cfg, floor, level, dict(head=near, gap=near))
        sfar = floor_sum(taps, lay, floor)
        taps = set_sin(taps, lay, sin * 8 * lay.inside_count * sfar / lay.quarter, "channel")
        blocks[name] = taps.pair()
    return blocks


NOT_RULE3 = {"noise_a": {7, 8}, "flat": {5, 7, 8}, "noise_c": {5, 7, 8}, "noise_d": {7, 8}}


def rule3_vectors(sender):
    """Each condition of rule 3 at its tie at every size, prefix and precursor, under each
    floor, then near full scale, and the first and last conditions against the head test."""
    rng = sender.rng
    for n_log, cp_eighth, precursor in each_config(rng):
        for floor in ("late", "middle"):
            cfg = sender.config(n_log, cp_eighth, precursor, 0)
            for test in RULE3_TESTS:
                others = tuple(name for name in RULE3_TESTS if name != test)
                kind = "%s_%s" % (test, floor)
                blocks, step = rule3_blocks(rng, cfg, floor, test, 10 ** rng.uniform(2, 4.5))
                if blocks is None:
                    sender.tally.left_out.append("%s at %s: %s" % (kind, where(cfg), step))
                    continue
                sender.steps(cfg, kind, blocks, test, step,
                             {"under": {3}, "at": {3}, "over": NOT_RULE3[test]}, others, floor)

            # the flat test and the first condition together, then each alone false
            for kind, level, shape in (("flat_noise_a", 10 ** rng.uniform(2, 4.5), "channel"),
                                       ("full_flat_noise_a", POWER_CAP / 60, "flat")):
                kind = "%s_%s" % (kind, floor)
                blocks, steps = flat_noise_a_blocks(rng, cfg, floor, level, shape)
                if blocks is None:
                    sender.tally.left_out.append("%s at %s: %s" % (kind, where(cfg), steps))
                    continue
                sender.send(cfg, kind + "_at", blocks["at"], {"flat": 0, "noise_a": 0}, {3},
                            ("noise_c", "noise_d"), floor)
                sender.send(cfg, kind + "_over", blocks["over"],
                            {"flat": steps[0], "noise_a": steps[1]}, {5, 6, 7, 8}, (), floor)
            for name, pair in one_true_blocks(rng, cfg, floor, 10 ** rng.uniform(2, 4.5)).items():
                holds = ("noise_a",) if name.startswith("noise_a_true") else ("flat",)
                ours = sender.send(cfg, "%s_%s" % (name, floor), pair, None, {5, 6, 7, 8}, holds,
                                   floor)
                failed = "flat" if name.startswith("noise_a_true") else "noise_a"
                if ours["margin"][failed] <= 0:
                    fail("%s_%s at %s: %s holds" % (name, floor, where(cfg), failed))

            # near full scale, with flat taps inside, at the tie and one step over
            for test in ("noise_a", "flat", "noise_d"):
                others = tuple(name for name in RULE3_TESTS if name != test)
                kind = "full_%s_%s" % (test, floor)
                blocks, step = rule3_blocks(rng, cfg, floor, test, POWER_CAP / 60, "flat")
                if blocks is None:
                    sender.tally.left_out.append("%s at %s: %s" % (kind, where(cfg), step))
                    continue
                sender.send(cfg, kind + "_at", blocks["at"], {test: 0}, {3}, others, floor)
                sender.send(cfg, kind + "_over", blocks["over"], {test: step}, {5, 6, 7, 8},
                            others, floor)

            # against the head test: rule 3 first, rule 4 one step over
            cfg = sender.config(n_log, cp_eighth, precursor, 0x18)
            for test in ("noise_a", "noise_d"):
                others = tuple(name for name in RULE3_TESTS if name != test)
                kind = "order_%s_head_%s" % (test, floor)
                for head in (4.0, 5.0, 3.5, 6.0):
                    blocks, step = rule3_blocks(rng, cfg, floor, test, 10 ** rng.uniform(2, 4),
                                                head=head)
                    if blocks is None:
                        break
                    if all(pair_decision(cfg, pair)["margin"]["head"] > 0 and
                           pair_decision(cfg, pair)["margin"]["flat"] <= 0
                           for pair in blocks.values()):
                        break
                else:
                    blocks, step = None, "no head mean passes the head test and keeps Omega' flat"
                if blocks is None:
                    sender.tally.left_out.append("%s at %s: %s" % (kind, where(cfg), step))
                    continue
                del blocks["under"]
                sender.steps(cfg, kind, blocks, test, step, {"at": {3}, "over": {4}}, others,
                             floor)


# Rule 5

def excess_blocks(rng, cfg, floor, hit, level):
    """Blocks one step under the tie of rule 5, at it and one step over.

    Omega' before the middle region holds several times the floor mean, so
    Omega' is not flat, and Sin is tuned: a short channel from tap 0, three taps
    just below CP, or flat over every tap inside from tap 0. When the scan must
    find no hit, one strong tap before the middle region raises Emax.
    """
    lay = Layout(cfg)
    taps = floor_block(rng, cfg, floor, level, dict(head=0.0, gap=0.0))
    hot = level * rng.uniform(8, 12) * len(lay.near)
    weights = one_strong(rng, lay.near, 3000.0) if hit == "none" else None
    taps = fill(taps, lay.near, int(hot), weights)[0]
    helper = lay.parts[floor_part(lay, floor)]
    if hit == "cp":
        return tie(cfg, taps, "excess", lay.lead, lead_weights(lay, "cp"), helper)
    places = lay.first + lay.lead
    weights = None
    if hit == "inside":
        weights = np.concatenate([first_weights(lay), np.full(len(lay.lead), 0.001)])
    return tie(cfg, taps, "excess", places, weights, helper)


def flat_excess_blocks(rng, cfg, floor, level):
    """Blocks at the tie of the flat test and a step either side, with the condition of rule 5
    true and the first N/16 taps three times over the last N/16 and twice the floor, so that
    rule 3 fails."""
    lay = Layout(cfg)
    taps = floor_block(rng, cfg, floor, level)
    sfar = floor_sum(taps, lay, floor)
    taps = fill(taps, lay.first, 3 * (taps.power(lay.last) + 2 * sfar), first_weights(lay))[0]
    taps.noise_power(lay.lead, level)
    return tie(cfg, taps, "flat", lay.near, None, lay.parts[floor_part(lay, floor)])


def one_side_negative(rng, cfg, side):
    """One side of the rule 5 test below zero: the right side, with Sin under (CP + P) Sfar / (N/4)
    and Omega' not flat, which rule 5 takes, or the left side, with Omega' below the floor
    mean and a strong channel inside, which the scan takes."""
    lay = Layout(cfg)
    level = 10 ** rng.uniform(3, 5)
    if side == "right":
        taps = floor_block(rng, cfg, "late", level,
                           dict(first=0.2, last_pre=0.2, late_pre=0.2, head=10.0, gap=10.0))
        sfar = floor_sum(taps, lay, "late")
        return set_sin(taps, lay, 0.5 * lay.inside_count * sfar / lay.quarter, "flat").pair()
    taps = floor_block(rng, cfg, "late", level, dict(head=0.3, gap=0.3))
    taps = set_sin(taps, lay, 12 * lay.inside_count * level, "channel")
    return taps.pair()


EXCESS_HITS = (("none", 6), ("inside", 8), ("cp", 7))


def excess_vectors(sender):
    """Rule 5 at its tie at every size, prefix and precursor, under each floor, with and without
    a hit, then the flat test at its tie with rule 5's condition true, and one side of it
    below zero."""
    rng = sender.rng
    for n_log, cp_eighth, precursor in each_config(rng):
        quarter = (64 << n_log) // 4
        for floor in ("late", "middle"):
            cfg = sender.config(n_log, cp_eighth, precursor, 0)
            for hit, rule in EXCESS_HITS:
                kind = "excess_%s_%s" % ("no_hit" if hit == "none" else "hit_" + hit, floor)
                blocks, step = excess_blocks(rng, cfg, floor, hit, 10 ** rng.uniform(2, 4))
                if blocks is None:
                    fail("%s construction at %s: %s" % (kind, where(cfg), step))
                sender.steps(cfg, kind, blocks, "excess", step,
                             {"under": {rule}, "at": {rule}, "over": {5}}, (), floor)

            kind = "excess_flat_" + floor
            blocks, step = flat_excess_blocks(rng, cfg, floor, 10 ** rng.uniform(2, 4))
            if blocks is None:
                fail("%s construction at %s: %s" % (kind, where(cfg), step))
            for edge, pair in blocks.items():
                ours = sender.send(cfg, "%s_%s" % (kind, edge), pair,
                                   {"flat": {"under": -2, "at": 0, "over": 2}[edge] * quarter},
                                   {5} if edge == "over" else {7, 8}, (), floor)
                if ours["margin"]["excess"] <= 0:
                    fail("%s_%s at %s: rule 5's condition does not hold" % (kind, edge, where(cfg)))

        for side, rules in (("right", {5}), ("left", {6, 7, 8})):
            cfg = sender.config(n_log, cp_eighth, precursor, 0)
            name = "excess_%s_negative" % side
            ours = sender.send(cfg, name, one_side_negative(rng, cfg, side), None, rules)
            left, right = ours["sides"]["excess"]
            negative = right if side == "right" else left
            if not negative < 0 < left + right - negative:
                fail("%s: sides %d and %d" % (name, left, right))


def head_excess_blocks(rng, cfg, level):
    """Blocks at the tie of the head test and one step over, with rule 5 true: the gap holds
    three times the middle's mean, which is the floor, the late region over four times the
    middle's power, and the head is tuned."""
    lay = Layout(cfg)
    taps = floor_block(rng, cfg, "middle", level, dict(gap=3.0))
    taps = set_sin(taps, lay, 2 * lay.inside_count * level, "channel")
    helper = [name for name in ("gap", "late_inner", "middle") if len(lay.parts[name]) >= 2][0]
    return tie(cfg, taps, "head", lay.parts["head"], None, lay.parts[helper])


def head_excess_vectors(sender):
    """Head test at its tie with rule 5 true, at every size, prefix and precursor."""
    rng = sender.rng
    for n_log, cp_eighth, precursor in each_config(rng):
        cfg = sender.config(n_log, cp_eighth, precursor, 0x18)
        blocks, step = head_excess_blocks(rng, cfg, 10 ** rng.uniform(2, 4))
        if blocks is None:
            fail("order_head_excess construction at %s: %s" % (where(cfg), step))
        del blocks["under"]
        if pair_decision(cfg, blocks["at"])["margin"]["flat"] <= 0:
            sender.tally.left_out.append("order_head_excess at %s: Omega' is flat at the head "
                                         "test's tie" % where(cfg))
            continue
        sender.steps(cfg, "order_head_excess", blocks, "head", step, {"at": {5}, "over": {4}})


# Rule 5, tail condition

def sin_places(lay, hit):
    """Places and weights that carry Sin, for a scan with no hit, a hit below CP or a hit at
    CP."""
    if hit == "cp":
        return lay.lead, lead_weights(lay, "cp")
    if hit == "inside":
        return lay.first + lay.lead, np.concatenate([first_weights(lay),
                                                     np.full(len(lay.lead), 0.001)])
    return lay.first + lay.lead, None


def hot_tail(taps, lay, total, weights=None, spread=0.05):
    """The block with its tail places filled so that the whole tail holds total."""
    places = tail_places(lay)
    rest = taps.power([t for t in lay.tail if t not in places])
    return fill(taps, places, int(total - rest), weights, spread=spread)[0]


def tail_excess_blocks(rng, cfg, floor, hit, level):
    """Blocks one step under the tie of the tail condition of rule 5, at it and one step over.

    Omega' is flat, so the other condition cannot hold, and Sin is tuned. The
    tail holds about half of Sin, and Sin lies above the bound of the first
    condition of rule 3, so rule 3 fails. With the late floor and the tail in
    the late region the floor holds the tail, and rule 3 fails on its third
    condition instead: the late region is mostly tail, and Omega' and the
    middle region sit below a third of the floor mean. When the scan must find
    no hit, the tail's power goes to one tap and Sin is spread.
    """
    lay = Layout(cfg)
    places = tail_places(lay)
    quarter, inside = lay.quarter, lay.inside_count
    sin_at, weights = sin_places(lay, hit)
    tail_weights = one_strong(rng, places) if hit == "none" else None
    if places is lay.tail and floor == "late":
        quiet = dict(head=0.2, gap=0.2, middle_head=0.0, middle=0.0, late_inner=0.2,
                     late_tail=0.0, late_pre=0.2)
        taps = floor_block(rng, cfg, "late", level, quiet, check=False)
        taps = hot_tail(taps, lay, 0.8 * quarter * level, tail_weights)
        taps.noise_power(lay.middle, 0.28 * taps.power(lay.late) / len(lay.middle), 0.03)
        helper = lay.parts[lay.largest(("late_inner", "late_pre"))]
    else:
        taps = tail_floor_block(rng, cfg, floor, level)
        sfar = floor_sum(taps, lay, floor)
        above = inside * sfar / quarter
        sin = rng.uniform(1.3, 2.5) * 8 * above
        taps = hot_tail(taps, lay, (sin - above + sfar / 2) / 2, tail_weights)
        helper = lay.parts[floor_part(lay, floor)]
    return tie(cfg, taps, "excess_tail", sin_at, weights, helper)


def tail_rule3_blocks(rng, cfg, floor, level):
    """Blocks one step under the tie of the first condition of rule 3, at it and one step over,
    with the tail condition of rule 5 true: the tail holds 5 to 8 times (CP + P) Sfar / (N/4)."""
    lay = Layout(cfg)
    if tail_places(lay) is lay.tail and floor == "late":
        if lay.parts["last_tail"]:
            return None, "one tail tap lies past the late region, and the block needs two"
        return None, ("the late floor holds the tail, and the tail condition then needs Sin "
                      "below the tie of the first condition")
    taps = tail_floor_block(rng, cfg, floor, level)
    sfar = floor_sum(taps, lay, floor)
    above = lay.inside_count * sfar / lay.quarter
    taps = hot_tail(taps, lay, rng.uniform(5, 8) * above + sfar / 4)
    return tie(cfg, taps, "noise_a", lay.lead, lead_weights(lay, "channel"),
               lay.parts[floor_part(lay, floor)])


def tail_head_blocks(rng, cfg, level):
    """Blocks at the tie of the head test and one step over, with the tail condition of rule 5
    true and Sin above the bound of the first condition of rule 3. The floor is the late
    region unless the tail lies in it."""
    lay = Layout(cfg)
    floor = "middle" if tail_places(lay) is lay.tail else "late"
    taps = tail_floor_block(rng, cfg, floor, level)
    sfar = floor_sum(taps, lay, floor)
    above = lay.inside_count * sfar / lay.quarter
    sin = rng.uniform(1.3, 2.0) * 8 * above
    taps = set_sin(taps, lay, sin, "channel")
    taps = hot_tail(taps, lay, min(rng.uniform(1.5, 2.5) * (sin - above + sfar / 2) / 2,
                                   1.8 * sin))
    helper = [name for name in ("gap", "late_inner", "middle") if len(lay.parts[name]) >= 2][0]
    blocks, step = tie(cfg, taps, "head", lay.parts["head"], None, lay.parts[helper])
    return blocks, step, floor


def full_tail_excess_blocks(rng, cfg):
    """Blocks at the tie of the tail condition of rule 5 and a step either side, with the tail
    places near full scale and Sin spread over the taps inside."""
    lay = Layout(cfg)
    places = tail_places(lay)
    floor = "middle" if places is lay.tail else "late"
    taps = tail_floor_block(rng, cfg, floor, POWER_CAP / 400)
    taps = fill(taps, places, int((len(places) - 1.2) * POWER_CAP), spread=0.01)[0]
    blocks, step = tie(cfg, taps, "excess_tail", lay.first + lay.lead, None,
                       lay.parts[floor_part(lay, floor)], spread=0.01)
    return blocks, step, floor


def holds_tail_excess(cfg, kind, blocks, edges):
    """Fails unless the tail condition of rule 5 holds in the named blocks."""
    for edge in edges:
        margin = pair_decision(cfg, blocks[edge])["margin"]["excess_tail"]
        if margin <= 0:
            fail("%s_%s at %s: the tail condition does not hold (margin %d)"
                 % (kind, edge, where(cfg), margin))


TAIL_EXCESS_HITS = (("none", 6), ("inside", 8), ("cp", 7))


def tail_excess_vectors(sender):
    """The tail condition of rule 5 at its tie at every size, prefix and precursor, under each
    floor, ahead of the scan with and without a hit, then against rules 1, 3 and 4, and near
    full scale."""
    rng = sender.rng
    for n_log, cp_eighth, precursor in each_config(rng):
        for floor in ("late", "middle"):
            cfg = sender.config(n_log, cp_eighth, precursor, 0)
            for hit, rule in TAIL_EXCESS_HITS:
                kind = "excess_tail_%s_%s" % ("no_hit" if hit == "none" else "hit_" + hit, floor)
                blocks, step = tail_excess_blocks(rng, cfg, floor, hit, 10 ** rng.uniform(2, 4))
                if blocks is None:
                    fail("%s construction at %s: %s" % (kind, where(cfg), step))
                sender.steps(cfg, kind, blocks, "excess_tail", step,
                             {"under": {rule}, "at": {rule}, "over": {5}}, ("flat",), floor)

            # rule 3 first, rule 5 one step over
            kind = "order_noise_a_excess_tail_" + floor
            blocks, step = tail_rule3_blocks(rng, cfg, floor, 10 ** rng.uniform(2, 4))
            if blocks is None:
                sender.tally.left_out.append("%s at %s: %s" % (kind, where(cfg), step))
            else:
                holds_tail_excess(cfg, kind, blocks, blocks)
                sender.steps(cfg, kind, blocks, "noise_a", step,
                             {"under": {3}, "at": {3}, "over": {5}},
                             ("flat", "noise_c", "noise_d"), floor)

        # rule 1 at its tie over rule 5. Both give L = CP with EXCESS, so only the
        # generator's own rule tells them apart.
        cfg = sender.config(n_log, cp_eighth, precursor, 0)
        blocks = tail_blocks(rng, cfg, "spread", share=(1.5, 2.5))
        holds_tail_excess(cfg, "order_tail_excess_tail", blocks, ("at",))
        sender.send(cfg, "order_tail_excess_tail_at", blocks["at"], {"tail": 0}, {5}, ("flat",))
        sender.send(cfg, "order_tail_excess_tail_over", blocks["over"], {"tail": 1}, {1})

        # rule 5 at the head test's tie, rule 4 one step over
        cfg = sender.config(n_log, cp_eighth, precursor, 0x18)
        blocks, step, floor = tail_head_blocks(rng, cfg, 10 ** rng.uniform(2, 4))
        kind = "order_head_excess_tail"
        if blocks is None:
            fail("%s construction at %s: %s" % (kind, where(cfg), step))
        del blocks["under"]
        holds_tail_excess(cfg, kind, blocks, blocks)
        if any(pair_decision(cfg, pair)["margin"]["flat"] > 0 for pair in blocks.values()):
            sender.tally.left_out.append("%s at %s: Omega' is not flat at the head test's tie"
                                         % (kind, where(cfg)))
        else:
            sender.steps(cfg, kind, blocks, "head", step, {"at": {5}, "over": {4}}, ("flat",),
                         floor)

        # near full scale
        cfg = sender.config(n_log, cp_eighth, precursor, 0)
        blocks, step, floor = full_tail_excess_blocks(rng, cfg)
        kind = "full_excess_tail"
        if blocks is None:
            sender.tally.left_out.append("%s at %s: %s" % (kind, where(cfg), step))
            continue
        sender.steps(cfg, kind, blocks, "excess_tail", step,
                     {"under": {6, 7, 8}, "at": {6, 7, 8}, "over": {5}}, ("flat",), floor)


# Full-scale blocks

FULL_SCALE = [-MANT_MAX - 1, MANT_MAX]


def full_vectors(sender):
    """Every combination of the parts of a block at zero or at full scale at N = 512, and 48
    combinations at each smaller N.

    P = 0 and P = CP take every mantissa at -32768. A third P takes 32767 or a
    mix of the two for each part, on 48 combinations. Blocks that the echo or
    head test decides are sent again with LONG_RATIO at 0.
    """
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in (0, precursors(rng, cp)[2], cp):
                cfg = dict(size=size, cp=cp, precursor=precursor)
                lay = Layout(cfg)
                parts, masks = part_masks(lay)
                corner = precursor in (0, cp)
                if n_log < 3 or not corner:
                    masks = sorted(int(mask) for mask in rng.choice(masks, 48, replace=False))
                blocks = []
                for mask in masks:
                    taps = Taps(rng, size)
                    for index, name in enumerate(parts):
                        if not mask >> index & 1:
                            continue
                        pattern = "min" if corner else rng.choice(["max", "mix"])
                        for tap in lay.parts[name]:
                            if pattern == "min":
                                taps.h_i[tap] = taps.h_q[tap] = -MANT_MAX - 1
                            elif pattern == "max":
                                taps.h_i[tap] = taps.h_q[tap] = MANT_MAX
                            else:
                                taps.h_i[tap], taps.h_q[tap] = rng.choice(FULL_SCALE, 2)
                    blocks.append(taps.pair())

                cfg = sender.config(n_log, cp_eighth, precursor, 0xFF)
                again = []
                for pair in blocks:
                    ours = sender.send(cfg, "full_scale" if corner else "full_mixed", pair)
                    if ours["rule"] in (2, 4):
                        again.append(pair)
                if again:
                    cfg = sender.config(n_log, cp_eighth, precursor, 0)
                    for pair in again:
                        sender.send(cfg, "full_ratio_off", pair)


# Whole-link runs of the channels behind the decision rules

LINK_RUNS = [
    # name, N_LOG, CP at N/8, P, channel, SNR in dB (noise rms for noise alone)
    ("n64_equal24_10db", 0, 0, 0, "equal24", 10.0),
    ("n64_equal24_30db", 0, 0, 0, "equal24", 30.0),
    ("n512_profile5_30db", 3, 0, 0, "profile5", 30.0),
    ("n64_fixed3_30db", 0, 0, 0, "fixed3", 30.0),
    ("n64_equal40_10db", 0, 0, 0, "equal40", 10.0),
    ("n64_noise_cp8", 0, 1, 0, "noise", 200.0),
    ("n512_noise_p128", 3, 0, 128, "noise", 200.0),
]


def link_response(rng, kind, size):
    """Impulse responses of every link: (4, 4, N)."""
    response = np.zeros((4, 4, size), dtype=complex)
    if kind == "equal24":
        gains = rng.standard_normal((4, 4, 24)) + 1j * rng.standard_normal((4, 4, 24))
        response[:, :, :24] = gains * math.sqrt(1.0 / 24 / 2)
    elif kind == "equal40":
        response = stim.channel_taps(rng, 4, 4, 0, size, delays=np.arange(40))
    elif kind == "profile5":
        response = stim.channel_taps(rng, 4, 4, 5, size)
    else:
        # fixed powers 1.0, 0.2 and 0.25 at taps 0, 10 and 20, which must stay clamped
        for tap, power in ((0, 1.0), (10, 0.2), (20, 0.25)):
            response[:, :, tap] = math.sqrt(power)
    return response


def link_run_vectors(out, rng, tally, link_start):
    """Every inverse block of a 4 x 4 packet run through the model's link runner."""
    blocks = link_start
    summary = []
    for name, n_log, cp_eighth, precursor, kind, level in LINK_RUNS:
        model_cfg = algo.Config(n_log=n_log, cp_eighth=bool(cp_eighth), precursor=precursor,
                                niter=3, tone_map=stim.map_words(stim.standard_used(n_log)),
                                training=stim.random_training(rng))
        if kind == "noise":
            yi, yq, erase = stim.noise_only(rng, model_cfg, rms=level)
        else:
            response = link_response(rng, kind, model_cfg.size)
            yi, yq, erase, _ = stim.receive(rng, model_cfg, response, snr_db=level)

        # the link runner's own inverse blocks, taken as it hands them to the detector
        captured = []
        detector = fixed.tapdet

        def capture(*args):
            captured.append(args)
            return detector(*args)

        fixed.tapdet = capture
        try:
            packet = algo.estimate_packet(model_cfg, yi, yq, erase)
        finally:
            fixed.tapdet = detector

        cfg = tapdet_config(rng, n_log, cp_eighth)
        cfg.update(precursor=model_cfg.precursor, lmin=model_cfg.lmin,
                   long_ratio=model_cfg.long_ratio, nrx=4, nss=4, nsym=4, niter=3)
        write_config(out, cfg)
        steps = [(index, step) for index, link in enumerate(packet["links"])
                 for step in link["trace"]]
        if len(steps) != len(captured):
            fail("%s: %d trace steps for %d inverse blocks" % (name, len(steps), len(captured)))
        flags = {}
        tail_max = 0
        for args, (link, step) in zip(captured, steps):
            h_i, h_q, e_h, known = args[0], args[1], args[2], args[8]
            label = "%s_link%d_iter%d" % (name, link, step["iteration"])
            result = write_taps(out, rng, cfg, np.asarray(h_i), np.asarray(h_q), label,
                                int(rng.integers(0, 3)), blocks % LINKS, e_h=e_h, known=known,
                                tally=tally)
            if (result["taps"], result["flags"]) != (step["taps"], step["flags"]):
                fail("%s: link runner and detector differ" % label)
            flags[result["flags"]] = flags.get(result["flags"], 0) + 1
            power = np.asarray(h_i, dtype=np.int64) ** 2 + np.asarray(h_q, dtype=np.int64) ** 2
            _, inner_end, omega_end = regions(cfg)
            tail_max += int(power[inner_end:omega_end].max() == result["emax"])
            blocks += 1
        summary.append("%s %s, Emax in the last N/16 taps %d of %d" % (name, " ".join(
            "%s %d" % (FLAG_NAMES.get(k, str(k)), v) for k, v in sorted(flags.items())),
            tail_max, len(steps)))
    print("tapdet: link runs, decisions by flag: " + "; ".join(summary))
    return blocks


def tapdet_vectors(seed, path):
    blocks = 0
    tally = DecisionTally()
    (rng, rule_rng, tail_rng, rule3_rng, excess_rng, order_rng, full_rng, floor_rng,
     tail_excess_rng) = [np.random.default_rng(seed + k) for k in range(9)]
    with open(path, "w") as out:
        out.write("# tce_tapdet vectors from gen_unit_vectors.py\n")

        # directed kinds at every size and prefix
        for n_log in range(4):
            for cp_eighth in (0, 1):
                for kind in TAP_KINDS + ["large_lmin"]:
                    cfg = tapdet_config(rng, n_log, cp_eighth, kind)
                    if kind == "echo":
                        cfg["long_ratio"] = int(rng.choice([0x18, 0x40]))
                    write_config(out, cfg)
                    for repeat in range(2):
                        block_kind = "channel" if kind == "large_lmin" else kind
                        write_tap_block(out, rng, cfg, block_kind, int(rng.integers(0, 4)),
                                        blocks % LINKS, tally=tally)
                        blocks += 1
                    write_antenna(out, rng, cfg)

        # sigma2 exponent clamps at both ends
        tally.section = "sigma2 clamps"
        cfg = tapdet_config(rng, 0, 0)
        write_config(out, cfg)
        for e_h in (60, 127, -90, -128):
            write_tap_block(out, rng, cfg, "channel", 2, blocks % LINKS, e_h=e_h, tally=tally)
            blocks += 1

        # back to back at N = 64 with eight links in flight, forward blocks between bursts
        tally.section = "back to back"
        for burst in range(12):
            cfg = tapdet_config(rng, 0, int(rng.integers(2)))
            write_config(out, cfg)
            for link in range(8):
                kind = str(rng.choice(TAP_KINDS[:8]))
                write_tap_block(out, rng, cfg, kind, 0, (burst + link) % LINKS, tally=tally)
                blocks += 1
            for _ in range(int(rng.integers(0, 3))):
                write_forward_block(out, rng, cfg, 0)
            write_antenna(out, rng, cfg)

        # random configurations and links, every Nsym and Nss for the antenna step
        tally.section = "random"
        for nsym in range(1, 5):
            for nss in range(1, nsym + 1):
                for repeat in range(3):
                    cfg = tapdet_config(rng, int(rng.integers(4)), int(rng.integers(2)))
                    cfg["nsym"], cfg["nss"] = nsym, nss
                    write_config(out, cfg)
                    for link in range(int(rng.integers(1, 5))):
                        if rng.random() < 0.2:
                            write_forward_block(out, rng, cfg, int(rng.integers(0, 3)))
                        kind = str(rng.choice(TAP_KINDS))
                        write_tap_block(out, rng, cfg, kind, int(rng.integers(0, 6)),
                                        int(rng.integers(LINKS)), tally=tally)
                        blocks += 1
                    for _ in range(4):
                        write_antenna(out, rng, cfg)

        # head and echo tests at their ties, then packets of the channels behind the rules
        tally.section = "head and echo"
        sender = Sender(out, rule_rng, tally, blocks)
        beyond_prefix_vectors(sender)
        tally.section = "link runs"
        blocks = link_run_vectors(out, rule_rng, tally, sender.blocks)

        # one generator for each later group, so that a change to one leaves the others alone
        for section, group_rng, group in (("tail", tail_rng, tail_vectors),
                                          ("floor", floor_rng, floor_vectors),
                                          ("rule 3", rule3_rng, rule3_vectors),
                                          ("rule 5", excess_rng, excess_vectors),
                                          ("head and rule 5", order_rng, head_excess_vectors),
                                          ("rule 5 tail", tail_excess_rng, tail_excess_vectors),
                                          ("full scale", full_rng, full_vectors)):
            tally.section = section
            sender = Sender(out, group_rng, tally, blocks)
            group(sender)
            blocks = sender.blocks
        out.write("END\n")
    print(tally.text())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    xform_vectors(np.random.default_rng(args.seed), os.path.join(args.out, "xform.txt"))
    tapdet_vectors(args.seed + 1, os.path.join(args.out, "tapdet.txt"))


if __name__ == "__main__":
    main()

