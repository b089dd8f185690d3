"""Self-check of the bit-exact primitives against NumPy and exact arithmetic."""

import itertools
import math
import sys
from fractions import Fraction

import numpy as np

from . import algo
from . import fixed
from . import gen
from . import stim

# Transform error bounds, in output LSB (mantissa units after renormalization).
# The halves-up rounding of the halving stages leaves a small coherent bias,
# which is what sets the peak figure.
MAX_ERROR_LSB = 16.0
RMS_ERROR_LSB = 2.0


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, label):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL", label)


def check_helpers(tally):
    tally.check(fixed.rnd(5, 1) == 3 and fixed.rnd(-5, 1) == -2 and fixed.rnd(7, 0) == 7, "rnd")
    tally.check(fixed.shift(3, -2) == 12 and fixed.shift(6, 2) == 2, "shift")
    tally.check(fixed.norm(-1) == 0 and fixed.norm(-32768) == 32767, "norm")
    values = np.array([0, 1, 2, 3, (1 << 53) - 1, 1 << 53, (1 << 60) - 1, 1 << 60])
    tally.check(list(fixed.bitlen(values)) == [int(v).bit_length() for v in values], "bitlen array")
    arr = np.arange(-40, 41)
    tally.check(np.array_equal(fixed.rnd(arr, 3), [fixed.rnd(int(v), 3) for v in arr]), "rnd array")
    tally.check(fixed.sat16(40000) == 32767 and fixed.sat16(-40000) == -32768, "sat16")
    tally.check(all(fixed.RECIP[d] == math.floor(Fraction(65536, d) + Fraction(1, 2))
                    for d in range(1, 34)), "RECIP table")


def check_transform(tally, rng):
    for n_log in range(4):
        size = 64 << n_log
        n = size.bit_length() - 1
        for inverse in (False, True):
            for halve in sorted({0, 3, n - 3, n - 1, n}):
                # keep the worst-case growth inside the 22-bit datapath
                amplitude = min(32767, int(2 ** 17 / (1.5 * 2 ** (n - halve))))
                xi = rng.integers(-amplitude, amplitude + 1, (16, size))
                xq = rng.integers(-amplitude, amplitude + 1, (16, size))
                e_in = int(rng.integers(-20, 5))
                yi, yq, e_out = fixed.xform(xi, xq, n_log, inverse, halve, e_in)
                x = (xi + 1j * xq) * 2.0 ** e_in
                ref = np.fft.ifft(x, axis=-1) if inverse else np.fft.fft(x, axis=-1)
                err = ((yi + 1j * yq) * 2.0 ** e_out[:, None] - ref) / 2.0 ** e_out[:, None]
                peak = np.abs(err).max()
                rms = np.sqrt(np.mean(np.abs(err) ** 2))
                label = "xform N=%d %s h=%d peak %.2f rms %.2f LSB" % (
                    size, "inverse" if inverse else "forward", halve, peak, rms)
                tally.check(peak <= MAX_ERROR_LSB and rms <= RMS_ERROR_LSB, label)

                # one row alone must give the same result as inside the batch
                si, sq, se = fixed.xform(xi[3], xq[3], n_log, inverse, halve, e_in)
                tally.check(np.array_equal(si, yi[3]) and np.array_equal(sq, yq[3]) and se == e_out[3],
                            label + " batch")


def check_transform_special(tally):
    # zero input, impulse and full-scale corners
    for n_log in range(4):
        size = 64 << n_log
        n = size.bit_length() - 1
        zero = np.zeros(size, dtype=np.int64)
        yi, yq, _ = fixed.xform(zero, zero, n_log, True, n, 0)
        tally.check(not yi.any() and not yq.any(), "zero input N=%d" % size)

        impulse = zero.copy()
        impulse[0] = 16384
        yi, yq, e = fixed.xform(impulse, zero, n_log, False, 1, 0)
        tally.check(np.all(yi * 2.0 ** e == 16384) and not yq.any(), "impulse N=%d" % size)

        rail = np.full(size, -32768, dtype=np.int64)
        yi, yq, e = fixed.xform(rail, rail, n_log, True, n, 0)
        expected = np.zeros(size)
        expected[0] = -32768
        tally.check(np.allclose(yi * 2.0 ** e, expected, atol=2.0 ** e * 2)
                    and np.allclose(yq * 2.0 ** e, expected, atol=2.0 ** e * 2),
                    "rail input N=%d" % size)


def check_despread(tally):
    counts = {}
    for nsym in range(1, 5):
        for nss in range(1, nsym + 1):
            ok_count = 0
            for bits in itertools.product((0, 1), repeat=nss * nsym):
                word = 0
                for s in range(nss):
                    for n in range(nsym):
                        word |= bits[s * nsym + n] << (4 * s + n)
                result = fixed.despread(word, nsym, nss)
                c = fixed.cover_matrix(word)[:nss, :nsym]
                rank = np.linalg.matrix_rank(c.astype(float))
                if nsym == 3:
                    expect_ok = rank == nss
                else:
                    expect_ok = bool(np.all((c @ c.T)[~np.eye(nss, dtype=bool)] == 0))
                if (result is not None) != expect_ok:
                    tally.check(False, "cover check nsym=%d nss=%d word=%04x" % (nsym, nss, word))
                    continue
                if result is None:
                    continue
                ok_count += 1
                d, scale = result
                product = [[sum(Fraction(int(d[s, n])) * scale * int(c[t, n]) for n in range(nsym))
                            for t in range(nss)] for s in range(nss)]
                identity = all(product[s][t] == (1 if s == t else 0)
                               for s in range(nss) for t in range(nss))
                gain = [sum((Fraction(int(d[s, n])) * scale) ** 2 for n in range(nsym))
                        for s in range(nss)]
                gain_ok = all(g == fixed.despread_gain(nsym, nss) for g in gain)
                small = bool(np.all(np.abs(d) <= 2))
                if not (identity and gain_ok and small):
                    tally.check(False, "despread nsym=%d nss=%d word=%04x" % (nsym, nss, word))
            counts[(nsym, nss)] = ok_count
            tally.check(ok_count > 0, "despread nsym=%d nss=%d (%d covers)" % (nsym, nss, ok_count))
    tally.check(fixed.despread(0x6CA0, 4, 4) is not None, "reset cover 4x4")
    factors = {(3, 1): 49152, (3, 2): 21845, (3, 3): 10923, (4, 4): 16384, (4, 1): 65536,
               (2, 2): 16384, (4, 3): 21845, (1, 1): 16384}
    tally.check(all(fixed.noise_factor(*key) == value for key, value in factors.items()),
                "FACT table")


def check_interpolation(tally):
    size = 64
    known = np.zeros(size, dtype=bool)
    known[[10, 20]] = True
    mi = np.zeros(size, dtype=np.int64)
    mq = np.zeros(size, dtype=np.int64)
    mi[10], mi[20] = 100, 200
    mq[10], mq[20] = -50, 50
    oi, oq = fixed.interpolate(mi, mq, known)
    tally.check(oi[15] == 150 and oq[15] == 0 and oi[10] == 100 and oi[20] == 200, "linear ramp")

    # wrap through DC: run 21..73, 53 tones, holds over its first 20 and ramps over 32
    tally.check(oi[21] == 200 and oi[41] == 200 and oi[9] < 200 and oi[9] > 100, "long run hold")
    tally.check(np.all(np.diff(oi[41:64]) <= 0), "long run ramp")

    one = np.zeros(size, dtype=bool)
    one[7] = True
    mi[7] = -123
    oi, _ = fixed.interpolate(mi, mq, one)
    tally.check(np.all(oi == -123), "single known tone")


def check_noise(tally, rng):
    for _ in range(200):
        snoise = int(rng.integers(1, 1 << 40))
        omega = int(rng.integers(200, 449))
        known = int(rng.integers(1, 513))
        n = int(rng.integers(6, 10))
        e_h = int(rng.integers(-20, 5))
        mant, exp = fixed.link_sigma2(snoise, omega, known, n, e_h)
        exact = snoise / omega * 2.0 ** (2 * n) / known * 2.0 ** (2 * e_h)
        ok = (1 << 15) <= mant < (1 << 16) and abs(mant * 2.0 ** exp / exact - 1) < 2 ** -14
        if not ok:
            tally.check(False, "link sigma2 %d %d %d" % (snoise, omega, known))
            return
    tally.check(True, "link sigma2 normalized and within 2^-14")

    for nsym, nss in ((4, 4), (3, 2), (3, 3), (2, 1)):
        sigmas = [(int(rng.integers(1 << 15, 1 << 16)), int(rng.integers(-30, -10))) for _ in range(nss)]
        mant, exp = fixed.antenna_noise(sigmas, [False] * nss, nsym, nss, 1)
        exact = sum(m * 2.0 ** e for m, e in sigmas) / nss / float(fixed.despread_gain(nsym, nss)) * 4
        tally.check(abs(mant * 2.0 ** exp / exact - 1) < 2 ** -10, "antenna noise %d/%d" % (nsym, nss))
    tally.check(fixed.antenna_noise([(0x8000, 0), (0, 0)], [False, True], 2, 2, 0) == fixed.FLOAT_MAX,
                "antenna noise NO_TONES")


def check_tapdet(tally):
    size = 64
    hi = np.zeros(size, dtype=np.int64)
    hq = np.zeros(size, dtype=np.int64)
    hi[:5] = [1000, 800, 600, 400, 300]
    hi[16:60] = 3
    res = fixed.tapdet(hi, hq, -10, 0, False, 0, 2, 0, 52)
    tally.check(res["taps"] == 7 and res["flags"] == 0 and res["hit"] == 7, "tapdet short channel")
    res = fixed.tapdet(np.full(size, 5), hq, -10, 0, False, 0, 3, 0, 52)
    tally.check(res["taps"] == 3 and res["flags"] == fixed.FLAG_NOISE_ONLY, "tapdet noise only")


def check_detector(tally, rng):
    size = 64
    used = np.zeros(size, dtype=bool)
    used[1:53] = True
    yi = np.full((4, 1, size), 100, dtype=np.int64)
    yq = np.zeros((4, 1, size), dtype=np.int64)
    clear = np.zeros((4, 1, size), dtype=bool)
    yi[:, 0, [5, 20, 40]] = 1000
    flags, figures = fixed.detect(yi, yq, clear, used, 4, 12)
    tally.check(list(np.flatnonzero(flags[0])) == [5, 20, 40], "detector flags the strong tones")
    tally.check(figures[0]["kept_count"] == 49 and figures[0]["kept_sum"] == 49 * 40000
                and figures[0]["samples"] == 208, "detector censored sum")
    flags, _ = fixed.detect(yi, yq, clear, used, 4, 0)
    tally.check(not flags.any(), "detector off at GAMMA = 0")

    # An erased sample leaves its tone unflagged and out of every sum.
    erase = clear.copy()
    erase[2, 0, 20] = True
    flags, figures = fixed.detect(yi, yq, erase, used, 4, 12)
    tally.check(list(np.flatnonzero(flags[0])) == [5, 40] and figures[0]["samples"] == 207
                and figures[0]["sample_sum"] == 4 * (49 * 10000 + 3 * 1000000) - 1000000,
                "detector with an erased sample")

    # Weak tones erased in one symbol each can censor every known tone, which flags nothing.
    yi = np.zeros((4, 1, size), dtype=np.int64)
    yi[:, 0, 1] = 500
    erase = clear.copy()
    erase[0, 0, 2:53] = True
    flags, figures = fixed.detect(yi, yq, erase, used, 4, 12)
    tally.check(figures[0]["kept_count"] == 0 and not flags.any(), "detector with no kept tone")

    # Kept tones of zero power flag nothing.
    yi = np.zeros((1, 1, size), dtype=np.int64)
    yi[0, 0, 7] = 50
    flags, figures = fixed.detect(yi, yq[:1], clear[:1], used, 1, 1)
    tally.check(not flags.any() and figures[0]["kept_sum"] == 0, "detector with a zero kept sum")

    # A nearly silent antenna: one sample of (1, 0) on each of 12 tones.
    yi = np.zeros((4, 1, size), dtype=np.int64)
    yi[0, 0, 1:13] = 1
    flags, figures = fixed.detect(yi, yq, clear, used, 4, 12)
    tally.check(not flags.any() and figures[0]["kept_count"] == 40, "detector on a silent antenna")

    # Eight equal taps of 100 fit the prefix. Their main lobe at tones 1 to 3
    # and 61 to 63 passes the test against the mean but not the local one.
    standard = stim.standard_used(0)
    lobe = np.fft.fft(np.r_[np.full(8, 100.0), np.zeros(size - 8)]) * standard
    cover = fixed.cover_matrix(0x6CA0)[0, :4]
    yi = np.rint(np.outer(cover, lobe.real)).astype(np.int64)[:, None, :]
    yq = np.rint(np.outer(cover, lobe.imag)).astype(np.int64)[:, None, :]
    flags, figures = fixed.detect(yi, yq, clear, standard, 4, 12)
    power = fixed.tone_power(yi, yq, 4)[0]
    above = power * figures[0]["kept_count"] > 12 * figures[0]["kept_sum"]
    tally.check(list(np.flatnonzero(above)) == [1, 2, 3, 61, 62, 63] and not flags.any(),
                "detector on eight equal taps")
    yq = np.zeros((4, 1, size), dtype=np.int64)

    # A tone flagged on one antenna is flagged on every antenna that knows it.
    yi = np.full((4, 4, size), 100, dtype=np.int64)
    yi[:, 2, 30] = 1000
    erase = np.zeros((4, 4, size), dtype=bool)
    erase[3, 1, 30] = True
    flags, figures = fixed.detect(yi, np.zeros_like(yi), erase, used, 4, 12)
    tally.check([list(np.flatnonzero(row)) for row in flags] == [[30], [], [30], [30]]
                and [int(f["own"].sum()) for f in figures] == [0, 0, 1, 0],
                "detector shares a flag between antennas")

    # Rails on every sample fit the sums, and random input never flags every known tone.
    rails = np.full((4, 4, 512), -2048, dtype=np.int64)
    flags, figures = fixed.detect(rails, rails, np.zeros((4, 4, 512), dtype=bool),
                                  np.ones(512, dtype=bool), 4, 255)
    tally.check(not flags.any() and figures[0]["kept_count"] == 512, "detector at the rails")
    emptied = 0
    for _ in range(200):
        nsym = int(rng.integers(1, 5))
        gamma = int(rng.integers(1, 256))
        scale = rng.choice([1, 10, 300, 2047], size=(nsym, 4, 64))
        yi = np.rint(rng.standard_normal((nsym, 4, 64)) * scale).clip(-2048, 2047).astype(np.int64)
        yq = np.rint(rng.standard_normal((nsym, 4, 64)) * scale).clip(-2048, 2047).astype(np.int64)
        erase = rng.random((nsym, 4, 64)) < 0.3 * rng.random()
        used = rng.random(64) < rng.random()
        flags, figures = fixed.detect(yi, yq, erase, used, nsym, gamma)
        known = used[None, :] & ~erase.any(axis=0)
        own = np.array([figure["own"] for figure in figures])
        emptied += int(np.sum(known.any(axis=1) & ~(known & ~own).any(axis=1)))
        emptied += int(np.sum(flags & ~known))
    tally.check(emptied == 0, "the own flags leave a known tone on every antenna")

    # A jammed packet: flags on every antenna below Nrx, fewer known tones
    # from iteration 1, and the same flags in both modes.
    cfg = algo.Config(nrx=2, nss=2, nsym=2, niter=2)
    cfg.tone_map = stim.map_words(stim.standard_used(0))
    cfg.training = stim.random_training(rng)
    response = stim.channel_taps(rng, 2, 2, 8, cfg.size)
    yi, yq, erase, _ = stim.receive(rng, cfg, response, 20.0, 8.0, [([3, 20, 45], 20.0)])
    erase[1, 0, 20] = True
    bit = algo.estimate_packet(cfg, yi, yq, erase)
    dbl = algo.estimate_packet(cfg, yi, yq, erase, double=True)
    tally.check(bit["flagged"] == [2, 3, 0, 0] and np.array_equal(bit["jammed"], dbl["jammed"])
                and list(np.flatnonzero(bit["jammed"][0])) == [3, 45]
                and list(np.flatnonzero(bit["jammed"][1])) == [3, 20, 45],
                "detector flags a jammed packet in both modes")
    tally.check([link["trace"][0]["known"] for link in bit["links"]] == [49, 49, 49, 49],
                "flagged and erased tones leave K")


def rule_detect(yi, yq, erase, used, nsym, gamma):
    """The detector rule of the interface specification, one integer at a time.

    Written apart from fixed.detect, without arrays, so that each can check
    the other. Returns the shared flags and per antenna the own flags and
    the figures, as lists.
    """
    antennas = len(yi[0])
    size = len(used)
    own, figures = [], []
    for r in range(antennas):
        usable = [bool(used[k]) and not any(erase[n][r][k] for n in range(nsym)) for k in range(size)]
        ptone = [sum(int(yi[n][r][k]) ** 2 + int(yq[n][r][k]) ** 2 for n in range(nsym))
                 for k in range(size)]
        nsamp = 0
        psum = 0
        for n in range(nsym):
            for k in range(size):
                if used[k] and not erase[n][r][k]:
                    nsamp += 1
                    psum += int(yi[n][r][k]) ** 2 + int(yq[n][r][k]) ** 2
        kept = [usable[k] and ptone[k] * nsamp <= 4 * nsym * psum for k in range(size)]
        nkept = sum(kept)
        pkept = sum(ptone[k] for k in range(size) if kept[k])
        raised = [False] * size
        nnear = [0] * size
        pnear = [0] * size
        for k in range(size):
            for d in range(4, 8):
                for j in ((k + d) % size, (k - d) % size):
                    if kept[j]:
                        nnear[k] += 1
                        pnear[k] += ptone[j]
            raised[k] = (gamma != 0 and usable[k] and pkept > 0
                         and ptone[k] * nkept > gamma * pkept
                         and ptone[k] * nnear[k] > gamma * pnear[k])
        own.append(raised)
        figures.append(dict(samples=nsamp, sample_sum=psum, kept_count=nkept, kept_sum=pkept,
                            near_count=nnear, near_sum=pnear, usable=usable))
    flags = [[figures[r]["usable"][k] and any(own[a][k] for a in range(antennas))
              for k in range(size)] for r in range(antennas)]
    return flags, own, figures


def check_detector_examples(tally):
    # First example of "Jammed-tone detector": N = 64, tones 1 to 52, every
    # sample (100, 0) but tones 5, 20 and 40 of antenna 2 at (1000, 0)
    size = 64
    used = np.zeros(size, dtype=bool)
    used[1:53] = True
    yi = np.full((4, 4, size), 100, dtype=np.int64)
    yq = np.zeros((4, 4, size), dtype=np.int64)
    yi[:, 2, [5, 20, 40]] = 1000
    clear = np.zeros((4, 4, size), dtype=bool)
    flags, figures = fixed.detect(yi, yq, clear, used, 4, 12)
    jam = figures[2]
    tally.check(jam["samples"] == 208 and jam["sample_sum"] == 13960000, "first example Nsamp, Psum")
    tally.check(jam["kept_count"] == 49 and jam["kept_sum"] == 1960000, "first example Nkept, Pkept")
    tally.check(int(jam["near_count"][5]) == 5 and int(jam["near_sum"][5]) == 200000,
                "first example Nnear, Pnear of tone 5")
    tally.check([list(np.flatnonzero(f["own"])) for f in figures] == [[], [], [5, 20, 40], []],
                "first example raised on antenna 2 alone")
    tally.check(all(list(np.flatnonzero(row)) == [5, 20, 40] for row in flags),
                "first example flags on all four antennas")
    tally.check(all(f["kept_count"] == 52 and f["kept_sum"] == 52 * 40000
                    for r, f in enumerate(figures) if r != 2), "first example clean antennas")

    cfg = algo.Config(nrx=4, nss=4, nsym=4, niter=3)
    cfg.tone_map = stim.map_words(used)
    result = algo.estimate_packet(cfg, yi, yq, clear)
    tally.check(result["flagged"] == [3, 3, 3, 3], "first example header counts")
    tally.check(all(link["trace"][0]["known"] == 49 for link in result["links"]),
                "first example K = 49 on every link")
    tally.check(result["erased"] == 0 and all(link["excised"] == 0 for link in result["links"]),
                "first example flags are neither erased nor excised")

    # Second example: eight equal taps of (100, 0), one stream, four
    # symbols, no noise, standard map
    standard = stim.standard_used(0)
    lobe = np.fft.fft(np.r_[np.full(8, 100.0), np.zeros(size - 8)]) * standard
    yi = np.rint(np.outer(np.ones(4), lobe.real)).astype(np.int64)[:, None, :]
    yq = np.rint(np.outer(np.ones(4), lobe.imag)).astype(np.int64)[:, None, :]
    clear = np.zeros((4, 1, size), dtype=bool)
    flags, figures = fixed.detect(yi, yq, clear, standard, 4, 12)
    lobe_figures = figures[0]
    power = fixed.tone_power(yi, yq, 4)[0]
    tally.check(lobe_figures["samples"] == 208 and lobe_figures["sample_sum"] == 17649872,
                "second example Nsamp, Psum")
    tally.check(lobe_figures["kept_count"] == 46 and lobe_figures["kept_sum"] == 5444840,
                "second example Nkept, Pkept")
    above = power * lobe_figures["kept_count"] > 12 * lobe_figures["kept_sum"]
    tally.check(list(np.flatnonzero(above)) == [1, 2, 3, 61, 62, 63] and int(power[1]) == 2431700,
                "second example main lobe passes the first comparison")
    tally.check(int(lobe_figures["near_count"][1]) == 7 and int(lobe_figures["near_sum"][1]) == 2735060
                and int(power[3] * lobe_figures["near_count"][3]) == 7931520
                and 12 * int(lobe_figures["near_sum"][3]) == 14709600,
                "second example neighbours of tones 1 and 3")
    tally.check(not flags.any(), "second example flags no tone")
    cfg = algo.Config(nrx=1, nss=1, nsym=4, niter=3)
    cfg.tone_map = stim.map_words(standard)
    padded = np.zeros((4, 4, size), dtype=np.int64)
    padded_q = np.zeros((4, 4, size), dtype=np.int64)
    padded[:, :1] = yi
    padded_q[:, :1] = yq
    result = algo.estimate_packet(cfg, padded, padded_q, np.zeros((4, 4, size), dtype=bool))
    tally.check(result["flagged"] == [0, 0, 0, 0], "second example header counts")


def check_detector_rule(tally, rng):
    """fixed.detect against the rule written out tone by tone."""
    mismatches = []
    for trial in range(120):
        n_log = int(rng.choice([0, 0, 0, 1, 3]))
        size = 64 << n_log
        nsym = int(rng.integers(1, 5))
        antennas = int(rng.integers(1, 5))
        gamma = int(rng.choice([0, 1, 2, 4, 12, 12, 30, 255]))
        scale = rng.choice([1, 30, 300, 1000], size=(1, antennas, 1))
        yi = np.rint(rng.standard_normal((nsym, antennas, size)) * scale).clip(-2048, 2047)
        yq = np.rint(rng.standard_normal((nsym, antennas, size)) * scale).clip(-2048, 2047)
        jammers = rng.integers(0, size, int(rng.integers(0, 6)))
        reach = rng.random(antennas) < 0.7
        yi[:, :, jammers] += (rng.choice([-1, 1], (nsym, antennas, len(jammers)))
                              * 1500 * reach[None, :, None])
        yi = yi.clip(-2048, 2047).astype(np.int64)
        yq = yq.astype(np.int64)
        erase = rng.random((nsym, antennas, size)) < 0.2 * rng.random()
        erase[:, :, jammers[:1]] |= rng.random((nsym, antennas, 1)) < 0.3
        used = rng.random(size) < rng.uniform(0.2, 1.0)
        flags, figures = fixed.detect(yi, yq, erase, used, nsym, gamma)
        want_flags, want_own, want_figures = rule_detect(yi.tolist(), yq.tolist(), erase.tolist(),
                                                         used.tolist(), nsym, gamma)
        same = flags.tolist() == want_flags
        if gamma != 0:
            for r in range(antennas):
                got, want = figures[r], want_figures[r]
                same = same and got["own"].tolist() == want_own[r]
                same = same and all(int(got[key]) == want[key]
                                    for key in ("samples", "sample_sum", "kept_count", "kept_sum"))
                same = same and got["near_count"].tolist() == want["near_count"]
                same = same and got["near_sum"].tolist() == want["near_sum"]
        if not same:
            mismatches.append(trial)
    tally.check(not mismatches, "detector against the rule tone by tone (trials %s)" % mismatches[:5])


def refusal(steps):
    """The generator's refusal of a small case, or None when it generates."""
    case = dict(builds=["default"], seed=5, steps=[dict(op="reset"), dict(op="config", **SMALL)] + steps)
    try:
        gen.generate(case)
    except gen.CaseError as error:
        return str(error)
    return None


SMALL = dict(nrx=1, nss=1, nsym=1, niter=1, tone_map="standard", training="random")


def check_case_refusals(tally):
    """Steps whose outcome hangs on when a packet leaves are refused, their safe forms are not.

    The packet has 58 output beats, so 100 idle cycles with the sink on may
    have let it leave and a step right after its last beat cannot. A release
    of the only packet out is accepted, because the testbench fails the case
    if that packet has left before SYNCLAST.
    """
    packet = dict(op="packet", snr_db=20)
    late = [packet, dict(op="idle", cycles=100)]
    refused = [
        ("sink stop", late + [dict(op="sink", percent=0)], "sink step to 0 percent"),
        ("CLEAR_COUNTERS", late + [dict(op="clear_counters")], "CLEAR_COUNTERS"),
        ("DONE clear", late + [dict(op="write", addr="IRQ_STATUS", data=1)], "DONE or LOW_CONF"),
        ("synchronized clear", late + [dict(op="stray", write_with=dict(addr="CTRL", data=2, offset=1))],
         "synchronized write"),
        ("reset cutting the output", late + [dict(op="reset", cuts_output=True)], "reset:"),
        ("release behind a packet that may have left",
         [packet, packet, dict(op="idle", cycles=100), dict(packet, at_release=True)], "at_release"),
        ("STATUS after a claim", late + [dict(packet, read_with_sop=dict(addr="STATUS", offset=-1, mask=0x38))],
         "bank numbers"),
    ]
    for label, steps, words in refused:
        error = refusal(steps)
        tally.check(error is not None and words in error, "case refusal, %s: %s" % (label, error))

    accepted = [
        ("sink stopped before the packet",
         [dict(op="sink", percent=0), packet, dict(op="idle", cycles=100), dict(op="clear_counters"),
          dict(op="write", addr="IRQ_STATUS", data=1), dict(op="reset")]),
        ("sink stopped on the last beat", [packet, dict(op="sink", percent=0), dict(op="reset")]),
        ("everything waited out",
         late + [dict(op="waitout"), dict(op="sink", percent=0), dict(op="clear_counters")]),
        ("ABORT clear", late + [dict(op="write", addr="IRQ_STATUS", data=0x16)]),
        ("reset after the header", [dict(packet, latency=dict(limit=2000, label="x")),
                                    dict(op="reset", cuts_output=True)]),
        ("release", [packet, dict(packet, at_release=True), dict(op="waitout")]),
        ("release of the only packet out", late + [dict(packet, at_release=True), dict(op="waitout")]),
    ]
    for label, steps in accepted:
        error = refusal(steps)
        tally.check(error is None, "case accepted, %s: %s" % (label, error))


def main():
    tally = Tally()
    rng = np.random.default_rng(20261220)
    check_helpers(tally)
    check_transform(tally, rng)
    check_transform_special(tally)
    check_despread(tally)
    check_interpolation(tally)
    check_noise(tally, rng)
    check_tapdet(tally)
    check_detector(tally, rng)
    check_detector_examples(tally)
    check_detector_rule(tally, rng)
    check_case_refusals(tally)
    print("%d passed, %d failed" % (tally.passed, tally.failed))
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
