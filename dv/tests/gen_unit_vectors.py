#!/usr/bin/env python3
"""Vectors for the tce_xform and tce_tapdet unit testbenches, from the bit-exact model."""

import argparse
import math
import os
import sys

import numpy as np

from tcemodel import fixed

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


def write_tap_block(out, rng, cfg, kind, gap, link, e_h=None, known=None):
    size = cfg["size"]
    cp = cfg["cp"]
    h_i, h_q = tap_block(rng, size, cp, cfg["precursor"], kind)
    if e_h is None:
        e_h = int(rng.integers(-24, 8))
    if known is None:
        known = int(rng.choice([1, size, int(rng.integers(1, size + 1))]))
    result = fixed.tapdet(h_i, h_q, e_h, cfg["n_log"], cfg["cp_eighth"], cfg["precursor"],
                          cfg["lmin"], cfg["long_ratio"], known)
    out.write("BLOCK 1 %d %d %d %d %d %d %d %s\n" % (
        e_h, gap, link, known, int(rng.integers(8)), int(rng.integers(4)), cp // LANES, kind))
    for word in block_words(h_i, h_q):
        out.write("IN %s\n" % word)
    out.write("EXPECT %d %d %s %s\n" % (result["taps"], result["flags"],
                                         float_hex(result["sigma2"]), float_hex(result["level"])))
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


def tapdet_vectors(rng, path):
    blocks = 0
    flags_seen = {}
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
                        result = write_tap_block(out, rng, cfg, block_kind,
                                                 int(rng.integers(0, 4)), blocks % LINKS)
                        flags_seen[result["flags"]] = flags_seen.get(result["flags"], 0) + 1
                        blocks += 1
                    write_antenna(out, rng, cfg)

        # sigma2 exponent clamps at both ends
        cfg = tapdet_config(rng, 0, 0)
        write_config(out, cfg)
        for e_h in (60, 127, -90, -128):
            write_tap_block(out, rng, cfg, "channel", 2, blocks % LINKS, e_h=e_h)
            blocks += 1

        # back to back at N = 64 with eight links in flight, forward blocks between bursts
        for burst in range(12):
            cfg = tapdet_config(rng, 0, int(rng.integers(2)))
            write_config(out, cfg)
            for link in range(8):
                kind = str(rng.choice(TAP_KINDS[:8]))
                write_tap_block(out, rng, cfg, kind, 0, (burst + link) % LINKS)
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
                                        int(rng.integers(LINKS)))
                        blocks += 1
                    for _ in range(4):
                        write_antenna(out, rng, cfg)
        out.write("END\n")
    names = {0: "none", 1: "NOISE_ONLY", 2: "LONG", 4: "EXCESS"}
    print("tapdet: %d blocks, decisions by flag: %s" % (
        blocks, ", ".join("%s %d" % (names.get(k, str(k)), v)
                          for k, v in sorted(flags_seen.items()))))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    xform_vectors(np.random.default_rng(args.seed), os.path.join(args.out, "xform.txt"))
    tapdet_vectors(np.random.default_rng(args.seed + 1), os.path.join(args.out, "tapdet.txt"))


if __name__ == "__main__":
    main()
