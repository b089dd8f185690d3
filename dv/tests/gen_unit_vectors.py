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
    "noise_a": ("Sin N/4", "8 (CP + P) Sfar"),
    "noise_b": ("2 Sinner N/4", "5 |Omega'| Sfar"),
    "noise_c": ("Sfar |Omega'|", "2 Sinner N/4"),
    "head": ("Shead (|Omega'| + 2 CP)", "3 CP Sinner"),
    "excess": ("2 (Snoise N/4 - |Omega| Sfar)", "Sin N/4 - (CP + P) Sfar"),
    "plain": ("Snoise", "Sin"),
}


def fail(text):
    print("ERROR " + text, file=sys.stderr)
    sys.exit(1)


class Layout:
    """Tap regions of one configuration."""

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
        self.far_start = self.inner_end - size // 4

        # disjoint parts that cover the block, and the head taps outside the far region
        self.inside = list(range(cp)) + list(range(self.omega_end, size))
        self.tail = list(range(self.inner_end, self.omega_end))
        self.far = list(range(self.far_start, self.inner_end))
        self.rest = list(range(cp, self.far_start))
        self.head_only = list(range(cp, min(self.head_end, self.far_start)))
        self.middle = list(range(self.head_end, self.far_start))

    @property
    def far_weight(self):
        """Weight of Sfar in the excess margin with Snoise split into its parts:
        2 |Omega| - N/2 - (CP + P)."""
        return 2 * self.omega - 2 * self.quarter - self.inside_count


def decision(cfg, power):
    """Statistics, comparison sides and rule of one block, from the tap powers."""
    lay = Layout(cfg)
    cp, ratio = cfg["cp"], cfg["long_ratio"]
    power = [int(p) for p in power]
    noise = power[cp:lay.omega_end]
    stats = dict(emax=max(noise), snoise=sum(noise), head=sum(power[cp:lay.head_end]),
                 inner=sum(power[cp:lay.inner_end]), inner_max=max(power[cp:lay.inner_end]),
                 far=sum(power[lay.far_start:lay.inner_end]))
    stats["sin"] = sum(power) - stats["snoise"]
    hits = [i for i in range(3, cp + 1) if sum(power[i - 3:i]) > 3 * stats["emax"]]
    stats["hit"] = hits[-1] if hits else None

    snoise, sin, sinner, sfar = stats["snoise"], stats["sin"], stats["inner"], stats["far"]
    xmax, hit = stats["inner_max"], stats["hit"]
    quarter, inside, inner, omega = lay.quarter, lay.inside_count, lay.inner, lay.omega
    sides = {
        "tail": (snoise - sinner, 2 * sin),
        "echo": (xmax * (inner - 1), ratio * (sinner - xmax)),
        "noise_a": (sin * quarter, 8 * inside * sfar),
        "noise_b": (2 * sinner * quarter, 5 * inner * sfar),
        "noise_c": (sfar * inner, 2 * sinner * quarter),
        "head": (stats["head"] * (inner + 2 * cp), 3 * cp * sinner),
        "excess": (2 * (snoise * quarter - omega * sfar), sin * quarter - inside * sfar),
        "plain": (snoise, sin),
    }
    terms = {"Snoise N/4": snoise * quarter, "|Omega| Sfar": omega * sfar,
             "(CP + P) Sfar": inside * sfar}
    margin = {name: left - right for name, (left, right) in sides.items()}

    # the three conditions of the noise test hold at a margin of zero or less
    if margin["tail"] > 0:
        rule = 1
    elif ratio and margin["echo"] > 0:
        rule = 2
    elif margin["noise_a"] <= 0 and margin["noise_b"] <= 0 and margin["noise_c"] <= 0:
        rule = 3
    elif ratio and margin["head"] > 0:
        rule = 4
    elif margin["excess"] > 0 or margin["plain"] > 0:
        rule = 5
    elif hit is None:
        rule = 6
    elif hit == cp:
        rule = 7
    else:
        rule = 8
    taps = cfg["lmin"] if rule in (3, 6) else max(hit, cfg["lmin"]) if rule == 8 else cp
    return dict(stats=stats, sides=sides, terms=terms, margin=margin, rule=rule, taps=taps,
                flags=RULE_FLAGS[rule])


def signed_bits(value):
    return (value if value >= 0 else -value - 1).bit_length() + 1


def side_values(ours):
    for name, (left, right) in ours["sides"].items():
        yield SIDE_NAMES[name][0], left
        yield SIDE_NAMES[name][1], right
    yield from ours["terms"].items()


def widest_possible():
    """Widest value of every side with each part of the block at zero or at a power of 2^31.

    Every side is linear in the part sums, with counts that only grow or only
    shrink with P, so the corners at P = 0 and P = CP hold the widest values.
    """
    widest = {}
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in (0, cp):
                cfg = dict(size=size, cp=cp, precursor=precursor, long_ratio=0xFF, lmin=1)
                lay = Layout(cfg)
                head_far = [t for t in lay.far if t < lay.head_end]
                parts = [lay.inside, lay.tail, lay.head_only, lay.middle, head_far,
                         [t for t in lay.far if t not in head_far]]
                parts = [part for part in parts if part]
                for mask in range(1 << len(parts)):
                    power = [0] * size
                    for index, part in enumerate(parts):
                        if mask >> index & 1:
                            for tap in part:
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
            lines.append("  %-32s %2d of %2d" % (name, self.widest.get(name, 0), possible[name]))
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


def inside_weights(lay, shape):
    """Shares of Sin over the taps inside: a short channel from tap 0, three taps just
    below CP, or flat."""
    weights = np.full(lay.inside_count, 0.001)
    if shape == "channel":
        weights[:4] = (1.0, 0.6, 0.35, 0.2)
    elif shape == "cp":
        weights[lay.cp - 3:lay.cp] = (0.5, 0.7, 1.0)
    else:
        weights[:] = 1.0
    return weights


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

    def send(self, cfg, kind, pair, margins=None, rules=None, holds=()):
        """Sends a block whose margins (left less right side) and rule must be as given, and
        whose tests named in holds must not be over their tie."""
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
        if rules is not None and ours["rule"] not in rules:
            fail("%s block at N %d CP %d P %d LONG_RATIO %d: rule %d, built for %s, margins %s, "
                 "hit %s" % (kind, cfg["size"], cfg["cp"], cfg["precursor"], cfg["long_ratio"],
                             ours["rule"], sorted(rules), ours["margin"], ours["stats"]["hit"]))
        self.tally.mark(kind, ours["rule"])
        write_taps(self.out, self.rng, cfg, pair[0], pair[1], kind, int(self.rng.integers(0, 4)),
                   self.blocks % LINKS, tally=self.tally)
        self.blocks += 1
        return ours

    def steps(self, cfg, kind, blocks, test, step, rules, holds=()):
        """Sends blocks one step under the tie of a test, at it and one step over.

        blocks and rules are keyed by under, at and over. The block at the tie and
        the one over must differ in L or flags.
        """
        margins = {"under": -step, "at": 0, "over": step}
        seen = {}
        for edge, pair in blocks.items():
            ours = self.send(cfg, "%s_%s" % (kind, edge), pair, {test: margins[edge]}, rules[edge],
                             holds)
            seen[edge] = outcome(ours)
        if "over" in seen and seen["at"] == seen["over"]:
            fail("%s at N %d CP %d P %d: the tie and one step over both give L %d flags %d"
                 % (kind, cfg["size"], cfg["cp"], cfg["precursor"], *seen["at"]))


def edges(blocks, names=("under", "at", "over")):
    return {name: block.pair() for name, block in zip(names, blocks)}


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

                # echo test. Without a channel inside, the tie passes the noise test unless a
                # strong echo fails it.
                for long_ratio in (1, 0x18, 0xFF):
                    cfg = sender.config(n_log, cp_eighth, precursor, long_ratio)
                    for with_channel in (False, True):
                        at, over = echo_pair(rng, cfg, with_channel)
                        kind = "echo_channel" if with_channel else "echo_noise"
                        noise_alone = not with_channel and long_ratio < 0xFF
                        sender.steps(cfg, kind, {"at": at, "over": over}, "echo", long_ratio,
                                     {"at": {3} if noise_alone else {3} | AFTER_HEAD,
                                      "over": {2}})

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


# Tail test

def tail_blocks(rng, cfg, variant, stamp=None):
    """Blocks with the tail one under 2 Sin, at it and one over.

    Omega' keeps the noise test true, so the tie ends in rule 3 unless a stamp
    trips the echo or head test. At a tie of the tail test the excess test
    holds whenever rules 2 to 4 fail, so no other rule can end it.
    """
    lay = Layout(cfg)
    taps = Taps(rng, cfg["size"])
    count = len(lay.tail)
    if variant == "full":
        sin = int((count - 1.1) * POWER_CAP / 2)
        shape = "flat"
    else:
        sin = int(rng.uniform(1e7, 9e8))
        shape = str(rng.choice(["channel", "flat"]))
    taps = fill(taps, lay.inside, sin, inside_weights(lay, shape))[0]
    mean = sin / lay.inside_count * rng.uniform(0.15, 1.0)
    taps.noise_power(lay.rest + lay.far, mean)
    if stamp:
        stamp(taps, lay, sin)
    weights = one_strong(rng, lay.tail) if variant == "single" else None
    return edges(fill(taps, lay.tail, 2 * sin, weights, (-1, 0, 1),
                      spread=0.01 if variant == "full" else 0.05))


def echo_stamp(taps, lay, sin):
    """Omega' at a low mean and one echo 60 times above it."""
    mean = min(sin / lay.inside_count, POWER_CAP / 80) * taps.rng.uniform(0.2, 1.0)
    taps.noise_power(lay.rest + lay.far, mean)
    taps.set_power(int(taps.rng.choice(lay.rest + lay.far)), 60 * mean)


def head_stamp(taps, lay, sin):
    """A hot head over a weak far region, which fails the noise test on its first condition."""
    mean = sin / lay.inside_count / 40
    taps.noise_power(lay.middle, mean)
    taps.noise_power(lay.far, mean / 4)
    taps.noise_power(range(lay.cp, lay.head_end), 14 * mean)


def tail_vectors(sender):
    """Tail test at its tie at every size, prefix and precursor, then against the echo and
    head tests."""
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in precursors(rng, cp):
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


# Noise test

def noise_parts(rng, cfg, level, shape, head=False, tail=None):
    """Far region, tail and the variants of Sin and of the rest of Omega' for the noise test.

    Sfar is a multiple that makes both ties integer. Sin varies around 8 (CP + P)
    Sfar / (N/4) and the rest of Omega' around (5 |Omega'| - N/2) Sfar / (N/2). With
    head set, the rest of Omega' keeps the middle at the far mean and puts what is
    left into the head, which then passes the head test.
    """
    lay = Layout(cfg)
    quarter, inside, inner = lay.quarter, lay.inside_count, lay.inner
    unit = math.lcm(quarter // math.gcd(quarter, 8 * inside),
                    2 * quarter // math.gcd(2 * quarter, 5 * inner))
    sfar = max(1, round(quarter * level / unit)) * unit
    taps = fill(Taps(rng, cfg["size"]), lay.far, sfar)[0]
    mean = sfar / quarter
    sin_tie = 8 * inside * sfar // quarter
    rest_tie = (5 * inner - 2 * quarter) * sfar // (2 * quarter)
    if tail is None:
        taps.noise_power(lay.tail, mean)
    else:
        taps = fill(taps, lay.tail, int(tail * sin_tie))[0]

    weights = inside_weights(lay, shape)
    inside_parts = dict(zip(("under", "at", "over"), fill(taps, lay.inside, sin_tie, weights,
                                                          (-1, 0, 1))))
    inside_parts["low"] = fill(taps, lay.inside, int(0.7 * sin_tie), weights)[0]
    inside_parts["high"] = fill(taps, lay.inside, 2 * sin_tie, weights)[0]

    def rest_weights(total):
        if not head:
            return None
        weights = np.ones(len(lay.rest))
        share = (total / mean - len(lay.middle)) / len(lay.head_only)
        weights[:len(lay.head_only)] = share
        return weights

    # a head mean between the least that passes the head test and the most that keeps the
    # second condition true, with the middle and far region at the far mean
    low = 0.7 * rest_tie
    if head:
        cp, count, middle = cfg["cp"], len(lay.head_only), len(lay.middle)
        overlap = max(0, lay.head_end - lay.far_start)
        floor = (3 * cp * (middle + quarter) - overlap * (inner + 2 * cp)) / (count * (inner - cp))
        ceiling = (2.5 * inner - quarter - middle) / count
        if floor >= ceiling:
            fail("noise test construction: no hot head passes at N %d CP %d P %d"
                 % (cfg["size"], cp, cfg["precursor"]))
        low = ((floor + ceiling) / 2 * count + middle) * mean
    rest_parts = dict(zip(("under", "at", "over"), fill(taps, lay.rest, rest_tie,
                                                        rest_weights(rest_tie), (-1, 0, 1))))
    rest_parts["low"] = fill(taps, lay.rest, int(low), rest_weights(low))[0]
    rest_parts["high"] = fill(taps, lay.rest, int(1.5 * rest_tie), rest_weights(1.5 * rest_tie))[0]

    def block(inside_part, rest_part):
        taps = inside_parts[inside_part].copy()
        taps.take(rest_parts[rest_part], lay.rest)
        return taps.pair()
    return block


NOISE_FAILS = {4, 5, 7, 8}


def noise_vectors(sender):
    """Noise test at the tie of each condition at every size, prefix and precursor, then
    against the head and excess tests."""
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in precursors(rng, cp):
                quarter = size // 4
                a_step, b_step = quarter, 2 * quarter

                # each condition at its tie with the other true, both at once, and one alone
                cfg = sender.config(n_log, cp_eighth, precursor, int(rng.choice([0, 0x18])))
                block = noise_parts(rng, cfg, 10 ** rng.uniform(3, 5.5), "channel")
                for edge, margin in (("under", -1), ("at", 0), ("over", 1)):
                    rules = NOISE_FAILS if margin > 0 else {3}
                    sender.send(cfg, "noise_a_" + edge, block(edge, "low"),
                                {"noise_a": margin * a_step}, rules, ("noise_b", "noise_c"))
                    sender.send(cfg, "noise_b_" + edge, block("low", edge),
                                {"noise_b": margin * b_step}, rules, ("noise_a", "noise_c"))
                sender.send(cfg, "noise_ab_at", block("at", "at"), {"noise_a": 0, "noise_b": 0},
                            {3})
                sender.send(cfg, "noise_ab_over", block("over", "over"),
                            {"noise_a": a_step, "noise_b": b_step}, NOISE_FAILS, ("noise_c",))
                sender.send(cfg, "noise_a_true_b_false", block("low", "high"), None, NOISE_FAILS,
                            ("noise_a", "noise_c"))
                sender.send(cfg, "noise_a_false_b_true", block("high", "low"), None, NOISE_FAILS,
                            ("noise_b", "noise_c"))

                # near full scale, with a flat channel inside
                block = noise_parts(rng, cfg, POWER_CAP / 20, "flat")
                sender.send(cfg, "full_noise_a_at", block("at", "low"), {"noise_a": 0}, {3})
                sender.send(cfg, "full_noise_a_over", block("over", "low"), {"noise_a": a_step},
                            NOISE_FAILS, ("noise_b", "noise_c"))
                sender.send(cfg, "full_noise_b_at", block("low", "at"), {"noise_b": 0}, {3})
                sender.send(cfg, "full_noise_b_over", block("low", "over"), {"noise_b": b_step},
                            NOISE_FAILS, ("noise_a", "noise_c"))
                sender.send(cfg, "full_noise_ab_at", block("at", "at"),
                            {"noise_a": 0, "noise_b": 0}, {3})

                # noise test against the head test, then against the excess test
                for name, ratio, rule, options in (("head", 0x18, 4, dict(head=True)),
                                                   ("excess", 0, 5, dict(tail=1.2))):
                    cfg = sender.config(n_log, cp_eighth, precursor, ratio)
                    block = noise_parts(rng, cfg, 10 ** rng.uniform(3, 5), "channel", **options)
                    for edge, margin in (("at", 0), ("over", 1)):
                        rules = {rule} if margin else {3}
                        sender.send(cfg, "order_noise_a_%s_%s" % (name, edge), block(edge, "low"),
                                    {"noise_a": margin * a_step}, rules, ("noise_b", "noise_c"))
                        sender.send(cfg, "order_noise_b_%s_%s" % (name, edge), block("low", edge),
                                    {"noise_b": margin * b_step}, rules, ("noise_a", "noise_c"))


# Excess test

def excess_parts(rng, cfg, hit, location, level):
    """Blocks one step under the tie of the excess test, at it and one step over.

    Sin is the tuned sum, and the tie is at Sin = 2 (S_tail + S_rest) - K Sfar / (N/4)
    with K = 2 |Omega| - N/2 - (CP + P). Sfar is a multiple that makes it an
    integer. The power beyond the prefix sits in the tail or in the rest of
    Omega', as one strong tap when the scan must find no hit.
    """
    lay = Layout(cfg)
    quarter, weight = lay.quarter, lay.far_weight
    unit = quarter // math.gcd(quarter, weight) if weight else 1
    sfar = max(1, round(quarter * level / unit)) * unit
    taps = fill(Taps(rng, cfg["size"]), lay.far, sfar)[0]
    target = rng.uniform(1e8, 8e8)
    places = lay.tail if location == "tail" else lay.rest
    quiet = lay.rest if location == "tail" else lay.tail
    taps.noise_power(quiet, sfar / quarter)
    weights = one_strong(rng, places, 3000.0) if hit == "none" else None
    taps = fill(taps, places, int(target / 2), weights)[0]
    sin_tie = 2 * taps.power(lay.tail + lay.rest) - weight * sfar // quarter
    shape = {"none": "flat", "inside": "channel", "cp": "cp"}[hit]
    return edges(fill(taps, lay.inside, sin_tie, inside_weights(lay, shape), (1, 0, -1)))


def negative_parts(rng, cfg):
    """Excess-test blocks at the tie and a step either side, with both sides negative.

    Both sides are negative at the tie once Omega less the far region holds a
    lower mean than the far region. Both conditions of the noise test then
    hold, so rule 3 decides these blocks.
    """
    lay = Layout(cfg)
    quarter, weight, inside = lay.quarter, lay.far_weight, lay.inside_count
    unit = quarter // math.gcd(quarter, weight) if weight else 1
    sfar = max(1, round(quarter * 10 ** rng.uniform(4, 7) / unit)) * unit
    taps = fill(Taps(rng, cfg["size"]), lay.far, sfar)[0]
    beyond = lay.tail + lay.rest
    target = (3 * lay.size / 4 - 5 * inside / 4) * sfar / quarter
    taps.noise_power(beyond, target / len(beyond), spread=0.02)
    sin_tie = 2 * taps.power(beyond) - weight * sfar // quarter
    return edges(fill(taps, lay.inside, sin_tie, inside_weights(lay, "flat"), (1, 0, -1)))


def one_side_negative(rng, cfg, side):
    """One side of the excess test negative: the right side under a hot rest of Omega', which
    fails the noise test and passes the excess test, or the left side under a strong channel,
    which fails both."""
    lay = Layout(cfg)
    taps = Taps(rng, cfg["size"])
    mean = 10 ** rng.uniform(3, 6)
    taps.noise_power(lay.far, mean, spread=0.02)
    if side == "right":
        taps.noise_power(lay.tail, mean)
        taps.noise_power(lay.rest, 1.3 * (2.5 * lay.inner - lay.quarter) / len(lay.rest) * mean)
        taps.noise_power(lay.inside, mean / 2)
    else:
        taps.noise_power(lay.tail + lay.rest, mean / 2)
        taps = fill(taps, lay.inside, int(12 * lay.inside_count * mean),
                    inside_weights(lay, "channel"))[0]
    return taps.pair()


def excess_vectors(sender):
    """Excess test at its tie at every size, prefix and precursor, with and without a hit."""
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in precursors(rng, cp):
                quarter = size // 4

                # the power beyond the prefix in the tail, or in the rest of Omega' with the
                # echo and head tests off
                for hit, rule in (("none", 6), ("inside", 8), ("cp", 7)):
                    location = str(rng.choice(["tail", "rest"]))
                    ratio = int(rng.choice([0x18, 0xFF, int(rng.integers(2, 256))]))
                    cfg = sender.config(n_log, cp_eighth, precursor,
                                        ratio if location == "tail" else 0)
                    blocks = excess_parts(rng, cfg, hit, location, 10 ** rng.uniform(2, 4))
                    name = "excess_no_hit" if hit == "none" else "excess_hit_" + hit
                    sender.steps(cfg, name, blocks, "excess", quarter,
                                 {"under": {rule}, "at": {rule}, "over": {5}}, ("plain",))

                # both sides negative, then one side alone
                cfg = sender.config(n_log, cp_eighth, precursor, int(rng.choice([0, 0x18])))
                margins = {"under": -quarter, "at": 0, "over": quarter}
                for edge, pair in negative_parts(rng, cfg).items():
                    ours = sender.send(cfg, "excess_negative_" + edge, pair,
                                       {"excess": margins[edge]}, {3})
                    if not all(side < 0 for side in ours["sides"]["excess"]):
                        fail("excess_negative_%s: sides %s" % (edge, ours["sides"]["excess"]))
                for side, ratio, rules in (("right", 0, {5}), ("left", 0x18, {6, 7, 8})):
                    cfg = sender.config(n_log, cp_eighth, precursor, ratio)
                    name = "excess_%s_negative" % side
                    ours = sender.send(cfg, name, one_side_negative(rng, cfg, side), None, rules)
                    left, right = ours["sides"]["excess"]
                    negative = right if side == "right" else left
                    if not negative < 0 < left + right - negative:
                        fail("%s: sides %d and %d" % (name, left, right))


def head_excess_vectors(sender):
    """Head test at its tie with the excess test true: a channel inside that fails the noise
    test, and a tail that carries more than half of Sin."""
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in precursors(rng, cp):
                cfg = sender.config(n_log, cp_eighth, precursor, 0x18)
                lay = Layout(cfg)
                at, over = [Taps.of(rng, pair) for pair in head_pair(rng, cfg, "flat", False)]
                sin = 10 * lay.inside_count * at.power(lay.far) // lay.quarter
                outer = fill(at, lay.inside, sin, inside_weights(lay, "channel"))[0]
                outer = fill(outer, lay.tail, int(1.5 * sin))[0]
                for block in (at, over):
                    block.take(outer, lay.inside + lay.tail)
                sender.steps(cfg, "order_head_excess", {"at": at.pair(), "over": over.pair()},
                             "head", lay.inner - cp, {"at": {5}, "over": {4}})


# Third condition of the noise test

def noise_c_parts(rng, cfg, level, shape="channel", head=False, plain=False):
    """Blocks one step under the tie of the third condition of the noise test, at it and one
    step over, with the first two conditions true.

    With Srest the sum over Omega' less the far region, the tie is at
    Srest = (|Omega'| - N/2) Sfar / (N/2), and Sfar is a multiple that makes it an
    integer. Srest steps by one, so the margin steps by N/2. At the tie the second
    condition holds with room to spare, and Sin sits below the tie of the first. With
    head set, the head carries most of Srest and passes the head test. With plain
    set, Sin is below Snoise, which fails the first condition of the excess test.
    """
    lay = Layout(cfg)
    quarter, inner, inside = lay.quarter, lay.inner, lay.inside_count
    spare = inner - 2 * quarter
    unit = 2 * quarter // math.gcd(2 * quarter, spare)
    sfar = max(1, round(quarter * level / unit)) * unit
    taps = fill(Taps(rng, cfg["size"]), lay.far, sfar)[0]
    rest_tie = spare * sfar // (2 * quarter)
    taps.noise_power(lay.tail, sfar / (2 * quarter) * rng.uniform(0.5, 1.0))

    if plain:
        snoise = sfar + rest_tie + taps.power(lay.tail)
        sin = int(rng.uniform(0.4, 0.8) * snoise)
    else:
        sin = int(rng.uniform(0.3, 0.9) * 8 * inside * sfar / quarter)
        sin = min(sin, int(0.8 * POWER_CAP * inside))
    taps = fill(taps, lay.inside, sin, inside_weights(lay, shape))[0]

    weights = None
    if head:
        # a head sum three quarters of the way from the head test's tie to all of Srest,
        # whose gap is a fraction of a per cent near the end of the range
        cp = cfg["cp"]
        least = 3 * cp * (sfar + rest_tie) / (inner + 2 * cp)
        share = rest_tie - (rest_tie - least) / 4
        weights = np.full(len(lay.rest), (rest_tie - share) / len(lay.middle))
        weights[:len(lay.head_only)] = share / len(lay.head_only)
    return edges(fill(taps, lay.rest, rest_tie, weights, (1, 0, -1)))


def head_beats_noise_c(cfg):
    """Whether the head test can pass at the tie of the third condition: all of Srest in
    the head must beat the head test's tie, (|Omega'| - N/2) (|Omega'| - CP) > 6 CP N/4."""
    lay = Layout(cfg)
    return (lay.inner - 2 * lay.quarter) * (lay.inner - lay.cp) > 6 * lay.cp * lay.quarter


def noise_c_limit_blocks(rng, cfg):
    """The tie of the third condition and the nearest block under it where |Omega'| <= N/2.

    Sfar |Omega'| then never exceeds 2 Sinner N/4, because Sinner >= Sfar. At
    |Omega'| = N/2 the tie holds whenever Srest is zero, and one step under is a
    single tap of power 1 in Srest. Below N/2 the tie needs Sinner = 0, and the
    first condition and the tail test then need every tap at zero. The nearest
    block under it is a single tap of power 1 in the far region.
    """
    lay = Layout(cfg)
    taps = Taps(rng, cfg["size"])
    if lay.inner == 2 * lay.quarter:
        taps = fill(taps, lay.far, int(lay.quarter * 10 ** rng.uniform(3, 5)))[0]
        taps.noise_power(lay.tail, taps.power(lay.far) / lay.quarter)
        sin = int(rng.uniform(0.3, 0.9) * 8 * lay.inside_count * taps.power(lay.far)
                  / lay.quarter)
        taps = fill(taps, lay.inside, sin, inside_weights(lay, "channel"))[0]
        under = taps.copy()
        under.put(int(rng.choice(lay.rest)), (1, 0))
        return {"under": under.pair(), "at": taps.pair()}, -2 * lay.quarter
    under = taps.copy()
    under.put(int(rng.choice(lay.far)), (1, 0))
    return {"under": under.pair(), "at": taps.pair()}, lay.inner - 2 * lay.quarter


def noise_c_vectors(sender):
    """Third condition of the noise test at its tie at every size, prefix and precursor, then
    against the head test and against the excess test on Snoise > Sin."""
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in precursors(rng, cp):
                quarter = size // 4
                step = 2 * quarter
                where = "N %d CP %d P %d" % (size, cp, precursor)

                if size - precursor - size // 16 - cp <= 2 * quarter:
                    # a lone tap of power 1 trips the echo test, so both tests beyond are off
                    cfg = sender.config(n_log, cp_eighth, precursor, 0)
                    blocks, margin = noise_c_limit_blocks(rng, cfg)
                    for edge, value in (("under", margin), ("at", 0)):
                        sender.send(cfg, "noise_c_" + edge, blocks[edge], {"noise_c": value}, {3},
                                    ("noise_a", "noise_b"))
                    sender.tally.left_out.append(
                        "noise_c_over, full_noise_c, order_noise_c_head and order_noise_c_plain "
                        "at %s: |Omega'| <= N/2" % where)
                    continue

                cfg = sender.config(n_log, cp_eighth, precursor, int(rng.choice([0, 0x18])))
                blocks = noise_c_parts(rng, cfg, 10 ** rng.uniform(3, 5.5))
                sender.steps(cfg, "noise_c", blocks, "noise_c", step,
                             {"under": {3}, "at": {3}, "over": NOISE_FAILS},
                             ("noise_a", "noise_b"))

                # near full scale, with a flat channel inside
                blocks = noise_c_parts(rng, cfg, POWER_CAP / 3, "flat")
                del blocks["under"]
                sender.steps(cfg, "full_noise_c", blocks, "noise_c", step,
                             {"at": {3}, "over": NOISE_FAILS}, ("noise_a", "noise_b"))

                # against the head test, which can only pass here with a long Omega'
                if head_beats_noise_c(cfg):
                    cfg = sender.config(n_log, cp_eighth, precursor, 0x18)
                    blocks = noise_c_parts(rng, cfg, 10 ** rng.uniform(3, 5), head=True)
                    del blocks["under"]
                    sender.steps(cfg, "order_noise_c_head", blocks, "noise_c", step,
                                 {"at": {3}, "over": {4}}, ("noise_a", "noise_b"))
                else:
                    sender.tally.left_out.append(
                        "order_noise_c_head at %s: (|Omega'| - N/2) (|Omega'| - CP) "
                        "<= 6 CP N/4" % where)

                # against the excess test on Snoise > Sin alone
                cfg = sender.config(n_log, cp_eighth, precursor, 0)
                blocks = noise_c_parts(rng, cfg, 10 ** rng.uniform(3, 5), plain=True)
                del blocks["under"]
                sender.steps(cfg, "order_noise_c_plain", blocks, "noise_c", step,
                             {"at": {3}, "over": {5}}, ("noise_a", "noise_b", "excess"))


# Excess test on Snoise > Sin

def plain_parts(rng, cfg, hit, level):
    """Blocks with Sin one over Snoise, equal to it and one under, where the noise test
    fails on its third condition and the first condition of the excess test is false.

    Omega' less the far region stays under the third condition's tie, so the far
    region holds most of Snoise. When the scan must find no hit, one strong tap of
    the far region raises Emax.
    """
    lay = Layout(cfg)
    quarter = lay.quarter
    weights = one_strong(rng, lay.far) if hit == "none" else None
    taps = fill(Taps(rng, cfg["size"]), lay.far, int(quarter * level), weights)[0]
    sfar = taps.power(lay.far)
    rest = rng.uniform(0.1, 0.8) * (lay.inner - 2 * quarter) * sfar / (2 * quarter)
    taps.noise_power(lay.rest, rest / len(lay.rest), spread=0.02)
    taps.noise_power(lay.tail, sfar / quarter * rng.uniform(0.2, 1.0))
    snoise = taps.power(lay.rest + lay.far + lay.tail)
    shape = {"none": "flat", "inside": "channel", "cp": "cp"}[hit]
    return edges(fill(taps, lay.inside, snoise, inside_weights(lay, shape), (1, 0, -1)))


def plain_vectors(sender):
    """Excess test on Snoise > Sin at its tie at every size, prefix and precursor, with and
    without a hit, where its first condition is false.

    With the first condition false, Snoise > Sin gives Snoise N/4 < (2 |Omega| - CP - P)
    Sfar, so the second condition of the noise test holds, and the first holds unless
    9 (CP + P) < 2 |Omega|. Where |Omega'| <= N/2 the third holds as well, rule 3 takes
    every such block, and the group is left out.
    """
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in precursors(rng, cp):
                if size - precursor - size // 16 - cp <= size // 2:
                    sender.tally.left_out.append(
                        "excess_plain at N %d CP %d P %d: |Omega'| <= N/2 and "
                        "9 (CP + P) >= 2 |Omega|" % (size, cp, precursor))
                    continue
                for hit, rule in (("none", 6), ("inside", 8), ("cp", 7)):
                    ratio = 0 if hit == "none" else int(rng.choice([0, 0x18]))
                    cfg = sender.config(n_log, cp_eighth, precursor, ratio)
                    level = 10 ** rng.uniform(3, 6.5)
                    blocks = plain_parts(rng, cfg, hit, level)
                    name = "excess_plain_no_hit" if hit == "none" else "excess_plain_hit_" + hit
                    sender.steps(cfg, name, blocks, "plain", 1,
                                 {"under": {rule}, "at": {rule}, "over": {5}}, ("excess",))


# Full-scale blocks

FULL_SCALE = [-MANT_MAX - 1, MANT_MAX]


def full_vectors(sender):
    """Every combination of the parts of a block (inside, tail, far region, head outside the
    far region and middle) at zero or at full scale.

    P = 0 and P = CP take every mantissa at -32768. A third P takes 32767 or a mix
    of the two for each part. Blocks that the echo or head test decides are sent
    again with LONG_RATIO at 0.
    """
    rng = sender.rng
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in (0, precursors(rng, cp)[2], cp):
                cfg = dict(size=size, cp=cp, precursor=precursor)
                lay = Layout(cfg)
                parts = [lay.inside, lay.tail, lay.far, lay.head_only, lay.middle]
                blocks = []
                for mask in range(1 << len(parts)):
                    if any(mask >> index & 1 and not part for index, part in enumerate(parts)):
                        continue
                    taps = Taps(rng, size)
                    for index, part in enumerate(parts):
                        if not mask >> index & 1:
                            continue
                        pattern = "min" if precursor in (0, cp) else rng.choice(["max", "mix"])
                        for tap in part:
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
                    ours = sender.send(cfg, "full_scale" if precursor in (0, cp) else "full_mixed",
                                       pair)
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
    rng, rule_rng, tail_rng, noise_rng, excess_rng, order_rng, full_rng, noise_c_rng, \
        plain_rng = [np.random.default_rng(seed + k) for k in range(9)]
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
                                          ("noise", noise_rng, noise_vectors),
                                          ("excess", excess_rng, excess_vectors),
                                          ("head and excess", order_rng, head_excess_vectors),
                                          ("full scale", full_rng, full_vectors),
                                          ("noise third condition", noise_c_rng, noise_c_vectors),
                                          ("excess on Snoise > Sin", plain_rng, plain_vectors)):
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
