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


class DecisionTally:
    """Counts decisions by flag and by the rule that made them.

    The rule is worked out here from the tap powers, and the model's statistics
    and decision must agree with it.
    """

    def __init__(self):
        self.flags = {}
        self.rules = {}
        self.boundary = {}

    def add(self, cfg, h_i, h_q, result, label):
        size, cp, precursor, ratio = cfg["size"], cfg["cp"], cfg["precursor"], cfg["long_ratio"]
        power = [int(i) * int(i) + int(q) * int(q) for i, q in zip(h_i, h_q)]
        inner_end = size - precursor - size // 16
        inner = inner_end - cp
        head = sum(power[cp:2 * cp])
        inner_sum = sum(power[cp:inner_end])
        inner_max = max(power[cp:inner_end])
        noise = power[cp:size - precursor]
        emax, snoise = max(noise), sum(noise)
        sin = sum(power) - snoise
        hits = [i for i in range(3, cp + 1) if sum(power[i - 3:i]) > 3 * emax]
        hit = hits[-1] if hits else None

        ours = dict(head=head, inner=inner_sum, inner_max=inner_max, emax=emax, snoise=snoise,
                    sin=sin, hit=hit)
        theirs = {key: result[key] for key in ours}
        if ours != theirs:
            fail("%s: model statistics %s, expected %s" % (label, theirs, ours))

        head_margin = head * (inner + 2 * cp) - 3 * cp * inner_sum
        echo_margin = inner_max * (inner - 1) - ratio * (inner_sum - inner_max)
        tail_margin = snoise - inner_sum - sin
        if tail_margin > 0:
            rule, taps, flags = 1, cp, fixed.FLAG_EXCESS
        elif ratio and head_margin > 0:
            rule, taps, flags = 2, cp, fixed.FLAG_LONG
        elif ratio and echo_margin > 0:
            rule, taps, flags = 3, cp, fixed.FLAG_LONG
        elif hit is None:
            rule, taps, flags = 4, cfg["lmin"], fixed.FLAG_NOISE_ONLY
        elif hit == cp:
            rule, taps, flags = 5, cp, fixed.FLAG_LONG
        elif snoise > sin:
            rule, taps, flags = 6, cp, fixed.FLAG_EXCESS
        else:
            rule, taps, flags = 7, max(hit, cfg["lmin"]), 0
        if (taps, flags) != (result["taps"], result["flags"]):
            fail("%s: model decided L %d flags %d, rule %d gives L %d flags %d"
                 % (label, result["taps"], result["flags"], rule, taps, flags))

        self.flags[flags] = self.flags.get(flags, 0) + 1
        self.rules[rule] = self.rules.get(rule, 0) + 1
        return head_margin, echo_margin, tail_margin, rule

    def mark(self, name):
        self.boundary[name] = self.boundary.get(name, 0) + 1

    def text(self):
        blocks = sum(self.flags.values())
        lines = ["tapdet: %d blocks, decisions by flag: %s" % (
            blocks, ", ".join("%s %d" % (FLAG_NAMES.get(k, str(k)), v)
                              for k, v in sorted(self.flags.items())))]
        lines.append("tapdet: decisions by rule: %s" % ", ".join(
            "%d: %d" % (k, self.rules.get(k, 0)) for k in range(1, 8)))
        lines.append("tapdet: boundary blocks: %s" % ", ".join(
            "%s %d" % (k, v) for k, v in sorted(self.boundary.items())))
        return "\n".join(lines)


def fail(text):
    print("ERROR " + text, file=sys.stderr)
    sys.exit(1)


# Blocks for the tests beyond the prefix

MANT_MAX = 32767


def two_squares(value):
    """Mantissas (i, q) with i * i + q * q == value, or None."""
    if value < 0 or value > 2 * MANT_MAX * MANT_MAX:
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


class Taps:
    """Impulse-response mantissas built tap by tap."""

    def __init__(self, rng, size):
        self.rng = rng
        self.h_i = np.zeros(size, dtype=np.int64)
        self.h_q = np.zeros(size, dtype=np.int64)

    def put(self, tap, pair):
        """Sets a tap to (i, q) with random signs and order, which keeps its power."""
        i, q = pair
        if self.rng.random() < 0.5:
            i, q = q, i
        self.h_i[tap] = -i if self.rng.random() < 0.5 else i
        self.h_q[tap] = -q if self.rng.random() < 0.5 else q

    def polar(self, tap, amplitude):
        angle = self.rng.uniform(0, 2 * np.pi)
        self.h_i[tap] = int(np.clip(np.floor(amplitude * np.cos(angle) + 0.5), -32768, 32767))
        self.h_q[tap] = int(np.clip(np.floor(amplitude * np.sin(angle) + 0.5), -32768, 32767))

    def noise(self, taps, level, spread=0.1):
        for tap in taps:
            self.polar(tap, level * self.rng.uniform(1 - spread, 1 + spread))

    def channel(self):
        for tap, amplitude in enumerate((20000, 14000, 9000, 5000)):
            self.polar(tap, amplitude)

    def power(self, taps):
        return sum(int(self.h_i[t]) ** 2 + int(self.h_q[t]) ** 2 for t in taps)

    def copy(self):
        other = Taps(self.rng, len(self.h_i))
        other.h_i[:] = self.h_i
        other.h_q[:] = self.h_q
        return other

    def pair(self):
        return self.h_i.copy(), self.h_q.copy()


def regions(cfg):
    size, cp, precursor = cfg["size"], cfg["cp"], cfg["precursor"]
    return 2 * cp, size - precursor - size // 16, size - precursor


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


def beyond_prefix_vectors(out, rng, tally, link_start):
    """Directed blocks for the head and echo tests at every size, prefix and precursor."""
    blocks = link_start

    def send(cfg, name, pair):
        nonlocal blocks
        write_taps(out, rng, cfg, pair[0], pair[1], name, int(rng.integers(0, 4)),
                   blocks % LINKS, tally=tally)
        blocks += 1

    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in (0, int(rng.integers(1, 5)), cp // 2, cp):
                def config(long_ratio):
                    cfg = tapdet_config(rng, n_log, cp_eighth)
                    cfg["precursor"], cfg["long_ratio"] = precursor, long_ratio
                    write_config(out, cfg)
                    return cfg

                # head test at its boundary and one above, at the reset LONG_RATIO
                cfg = config(0x18)
                for shape, with_channel in (("flat", False), ("decay", True)):
                    for edge, pair in zip(("at", "above"),
                                          head_pair(rng, cfg, shape, with_channel)):
                        check_margins(tally, cfg, pair, "head_" + edge)
                        send(cfg, "head_%s_%s" % (edge, shape), pair)

                # echo test at its boundary and one above
                for long_ratio in (1, 0x18, 0xFF):
                    cfg = config(long_ratio)
                    for with_channel in (False, True):
                        pairs = echo_pair(rng, cfg, with_channel)
                        for edge, pair in zip(("at", "above"), pairs):
                            check_margins(tally, cfg, pair, "echo_" + edge)
                            send(cfg, "echo_%s%s" % (edge, "_ch" if with_channel else ""), pair)

                # energy placed at the end of Omega, past the prefix and as one echo
                cfg = config(int(rng.choice([0x18, int(rng.integers(1, 256))])))
                for name, pair in placed_blocks(rng, cfg):
                    send(cfg, name, pair)

                # the same with both tests off
                cfg = config(0)
                for name, pair in trip_blocks(rng, cfg):
                    result = fixed.tapdet(pair[0], pair[1], 0, n_log, cp_eighth, precursor,
                                          cfg["lmin"], 0x18, size)
                    if result["flags"] != fixed.FLAG_LONG:
                        fail("%s does not trip the head or echo test at the reset LONG_RATIO"
                             % name)
                    send(cfg, name, pair)
    return blocks


def check_margins(tally, cfg, pair, kind, hit=None):
    """Checks that a boundary block sits where it was built to."""
    size, cp, precursor, ratio = cfg["size"], cfg["cp"], cfg["precursor"], cfg["long_ratio"]
    result = fixed.tapdet(pair[0], pair[1], 0, cfg["n_log"], cfg["cp_eighth"], precursor,
                          cfg["lmin"], ratio, size)
    inner = size - precursor - size // 16 - cp
    head_margin = result["head"] * (inner + 2 * cp) - 3 * cp * result["inner"]
    inner_max = result["inner_max"]
    echo_margin = inner_max * (inner - 1) - ratio * (result["inner"] - inner_max)
    tail_margin = result["snoise"] - result["inner"] - result["sin"]

    # the tail test comes first, so the head and echo blocks must keep it quiet
    wanted = {
        "head_at": head_margin == 0 and echo_margin <= 0 and tail_margin <= 0,
        "head_above": head_margin == inner - cp and echo_margin <= 0 and tail_margin <= 0,
        "echo_at": head_margin < 0 and echo_margin == 0 and tail_margin <= 0,
        "echo_above": head_margin < 0 and echo_margin == ratio and tail_margin <= 0,
        "tail_at": tail_margin == 0,
        "tail_above": tail_margin == 1,
        "tail_at_echo": tail_margin == 0 and head_margin <= 0 and echo_margin > 0,
        "tail_above_echo": tail_margin == 1 and head_margin <= 0 and echo_margin > 0,
        "tail_at_head": tail_margin == 0 and head_margin > 0,
        "tail_above_head": tail_margin == 1 and head_margin > 0,
    }[kind]
    found = "none" if result["hit"] is None else "cp" if result["hit"] == cp else "inside"
    if hit is not None and found != hit:
        wanted = False
    if not wanted:
        fail("%s block at N %d CP %d P %d LONG_RATIO %d: head margin %d, echo margin %d, "
             "tail margin %d, hit %s"
             % (kind, size, cp, precursor, ratio, head_margin, echo_margin, tail_margin,
                result["hit"]))
    tally.mark(kind)


def tail_pair(rng, cfg, spread, hit):
    """Blocks whose last N/16 taps of Omega sum to exactly Sin, and to one more.

    The hit is "none", "inside" (a short channel from tap 0) or "cp" (three
    strong taps just below CP). With a hit the rest of Omega stays at zero, so
    a tie also fails Snoise > Sin and ends with L at CP or at the hit. A hit
    needs the tail spread out, because no E3 can exceed 3 Emax when one tail
    tap alone carries Sin.
    """
    cp, size = cfg["cp"], cfg["size"]
    _, inner_end, omega_end = regions(cfg)
    inside = list(range(cp)) + list(range(omega_end, size))
    tail = list(range(inner_end, omega_end))
    taps = Taps(rng, size)
    if hit == "inside":
        taps.noise(inside, 30)
        taps.channel()
    elif hit == "cp":
        taps.noise(inside, 30)
        for tap, amplitude in zip(range(cp - 3, cp), (9000, 14000, 20000)):
            taps.polar(tap, amplitude)
    else:
        level = math.sqrt(rng.uniform(2e8, 1.2e9) / len(inside))
        taps.noise(inside, level, spread=0.05)
        taps.noise(range(cp, inner_end), level / 4)

    if not spread:
        # One tail tap takes Sin less the rest of the tail. An inside tap is stepped
        # on I and Q until that power and one more are both sums of two squares.
        # Stepping I alone would leave some residues mod 4 that no pair reaches.
        position = int(rng.choice(tail))
        quiet = [t for t in tail if t != position]
        taps.noise(quiet, 30)
        nudge = int(rng.choice(inside[:cp]))
        base_i, base_q = int(taps.h_i[nudge]), int(taps.h_q[nudge])
        for step in range(2000):
            taps.h_i[nudge] = base_i + step // 2
            taps.h_q[nudge] = base_q + step % 2
            target = taps.power(inside) - taps.power(quiet)
            at = two_squares(target)
            above = two_squares(target + 1)
            if at and above:
                break
        else:
            fail("tail test construction: no single tail tap near a power of %d" % target)
        blocks = []
        for found in (at, above):
            block = taps.copy()
            block.put(position, found)
            blocks.append(block.pair())
        return blocks

    sin = taps.power(inside)
    adjust = [int(t) for t in rng.choice(tail, 2, replace=False)]
    others = [t for t in tail if t not in adjust]
    mean = sin / len(tail)
    scale = 1.0
    for _ in range(200):
        taps.noise(others, math.sqrt(mean * scale), spread=0.02)
        left = sin - taps.power(others)
        at = two_taps(left, 1.5 * mean)
        above = two_taps(left + 1, 1.5 * mean)
        if at and above:
            break
        scale *= 0.99 if left < 2 * mean else 1.01
    else:
        fail("tail test construction: no tail taps for a sum of %d" % sin)

    blocks = []
    for found in (at, above):
        block = taps.copy()
        for tap, value in zip(adjust, found):
            block.put(tap, value)
        blocks.append(block.pair())
    return blocks


def tail_vectors(out, rng, tally, link_start):
    """Directed blocks for the tail test at every size, prefix and precursor."""
    blocks = link_start
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in (0, int(rng.integers(1, 5)), cp // 2, cp):
                cfg = tapdet_config(rng, n_log, cp_eighth)
                cfg["precursor"] = precursor
                cfg["long_ratio"] = int(rng.choice([0, 0x18]))
                write_config(out, cfg)
                for spread, hit in ((False, "none"), (True, "none"), (True, "inside"),
                                    (True, "cp")):
                    pairs = tail_pair(rng, cfg, spread, hit)
                    for edge, pair in zip(("at", "above"), pairs):
                        check_margins(tally, cfg, pair, "tail_" + edge, hit)
                        name = "tail_%s_%s%s" % (edge, "spread" if spread else "single",
                                                 "" if hit == "none" else "_hit_" + hit)
                        write_taps(out, rng, cfg, pair[0], pair[1], name,
                                   int(rng.integers(0, 4)), blocks % LINKS, tally=tally)
                        blocks += 1
    return blocks


def order_vectors(out, rng, tally, link_start):
    """Tail blocks at Sin and one above, with the head or echo test tripped too.

    Only these blocks tell the order of the tests. The tail test must decide
    the blocks one above as EXCESS, and the head or echo test the ties as LONG.
    The echo sits on the last tap of Omega', next to the tail, where leakage
    from the tail taps can stand out.
    """
    blocks = link_start
    for n_log in range(4):
        for cp_eighth in (0, 1):
            size = 64 << n_log
            cp = size // 8 if cp_eighth else size // 4
            for precursor in (0, int(rng.integers(1, cp + 1))):
                cfg = tapdet_config(rng, n_log, cp_eighth)
                cfg["precursor"], cfg["long_ratio"] = precursor, 0x18
                write_config(out, cfg)
                _, inner_end, _ = regions(cfg)
                for test in ("echo", "head"):
                    if test == "echo":
                        places, amplitude = [inner_end - 1], 30000
                    else:
                        places, amplitude = list(range(cp, cp + cp // 2)), 20000
                    stamp = Taps(rng, size)
                    stamp.noise(places, amplitude, spread=0.05)
                    pairs = tail_pair(rng, cfg, True, "none")
                    for edge, (h_i, h_q) in zip(("at", "above"), pairs):
                        h_i[places] = stamp.h_i[places]
                        h_q[places] = stamp.h_q[places]
                        kind = "tail_%s_%s" % (edge, test)
                        check_margins(tally, cfg, (h_i, h_q), kind)
                        write_taps(out, rng, cfg, h_i, h_q, kind, int(rng.integers(0, 4)),
                                   blocks % LINKS, tally=tally)
                        blocks += 1
    return blocks


# Whole-link runs of the channels that motivated the tests beyond the prefix

LINK_RUNS = [
    # name, N_LOG, channel, SNR in dB
    ("n64_equal24_10db", 0, "equal24", 10.0),
    ("n64_equal24_30db", 0, "equal24", 30.0),
    ("n512_profile5_30db", 3, "profile5", 30.0),
    ("n64_fixed3_30db", 0, "fixed3", 30.0),
]


def link_response(rng, kind, size):
    """Impulse responses of every link: (4, 4, N)."""
    response = np.zeros((4, 4, size), dtype=complex)
    if kind == "equal24":
        gains = rng.standard_normal((4, 4, 24)) + 1j * rng.standard_normal((4, 4, 24))
        response[:, :, :24] = gains * math.sqrt(1.0 / 24 / 2)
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
    for name, n_log, kind, snr_db in LINK_RUNS:
        model_cfg = algo.Config(n_log=n_log, niter=3,
                                tone_map=stim.map_words(stim.standard_used(n_log)),
                                training=stim.random_training(rng))
        response = link_response(rng, kind, model_cfg.size)
        yi, yq, erase, _ = stim.receive(rng, model_cfg, response, snr_db=snr_db)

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

        cfg = tapdet_config(rng, n_log, 0)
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


def tapdet_vectors(rng, rule_rng, tail_rng, path):
    blocks = 0
    tally = DecisionTally()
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
        cfg = tapdet_config(rng, 0, 0)
        write_config(out, cfg)
        for e_h in (60, 127, -90, -128):
            write_tap_block(out, rng, cfg, "channel", 2, blocks % LINKS, e_h=e_h, tally=tally)
            blocks += 1

        # back to back at N = 64 with eight links in flight, forward blocks between bursts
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

        # head and echo tests at their boundaries, then packets of the channels behind them
        blocks = beyond_prefix_vectors(out, rule_rng, tally, blocks)
        blocks = link_run_vectors(out, rule_rng, tally, blocks)

        # tail test at its boundary, on a generator of its own so that the blocks above keep theirs
        blocks = tail_vectors(out, tail_rng, tally, blocks)

        # the tail test against the head and echo tests, after the tail blocks on their generator
        blocks = order_vectors(out, tail_rng, tally, blocks)
        out.write("END\n")
    print(tally.text())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    xform_vectors(np.random.default_rng(args.seed), os.path.join(args.out, "xform.txt"))
    tapdet_vectors(np.random.default_rng(args.seed + 1), np.random.default_rng(args.seed + 2),
                   np.random.default_rng(args.seed + 3), os.path.join(args.out, "tapdet.txt"))


if __name__ == "__main__":
    main()
