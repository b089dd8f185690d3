"""Bit-exact arithmetic of the estimator, as the specification defines it."""

from fractions import Fraction
import math

import numpy as np

FLAG_NOISE_ONLY = 1
FLAG_LONG = 2
FLAG_EXCESS = 4
FLAG_NO_TONES = 8

FLOAT_MAX = (0xFFFF, 127)
FLOAT_ZERO = (0, 0)

RAMP = 32
RECIP = [0] + [(131072 + d) // (2 * d) for d in range(1, RAMP + 2)]

TWIDDLE_BITS = 14
INNER_BITS = 22
INNER_FRACTION = 4


# Integer helpers

def bitlen(x):
    """Bit length of a non-negative Python int or int64 array."""
    if isinstance(x, (int, np.integer)):
        return int(x).bit_length()
    x = np.asarray(x, dtype=np.int64)
    _, e = np.frexp(x.astype(np.float64))
    e = e.astype(np.int64)
    # float conversion can round up to the next power of two above 2^53
    over = (e > 0) & ((x >> np.maximum(e - 1, 0)) == 0)
    return np.where(x == 0, 0, e - over)


def rnd(x, s):
    if isinstance(x, (int, np.integer)) and isinstance(s, (int, np.integer)):
        x, s = int(x), int(s)
        return x if s <= 0 else (x + (1 << (s - 1))) >> s
    x = np.asarray(x, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    right = np.clip(s, 1, 62)
    rounded = (x + (np.int64(1) << (right - 1))) >> right
    return np.where(s > 0, rounded, x)


def shift(x, s):
    """rnd(x, s) for s > 0 and x * 2^-s otherwise."""
    if isinstance(x, (int, np.integer)) and isinstance(s, (int, np.integer)):
        x, s = int(x), int(s)
        return rnd(x, s) if s > 0 else x << (-s)
    x = np.asarray(x, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    # a left shift this far already saturates every later clamp
    left = np.clip(-s, 0, 40)
    return np.where(s > 0, rnd(x, s), x << left)


def sat(x, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if isinstance(x, (int, np.integer)):
        return min(max(int(x), low), high)
    return np.clip(np.asarray(x, dtype=np.int64), low, high)


def sat16(x):
    return sat(x, 16)


def norm(x):
    if isinstance(x, (int, np.integer)):
        return int(x) if x >= 0 else -int(x) - 1
    x = np.asarray(x, dtype=np.int64)
    return np.where(x >= 0, x, -x - 1)


def carry(m, e_from, e_to):
    """Carry a mantissa from exponent e_from up to e_to >= e_from."""
    return sat16(rnd(m, e_to - e_from))


def float_value(value):
    mant, exp = value
    return math.ldexp(mant, exp)


def float_clamp(mant, exp):
    if mant == 0:
        return FLOAT_ZERO
    if exp > 127:
        return FLOAT_MAX
    if exp < -128:
        return FLOAT_ZERO
    return (int(mant), int(exp))


def float_greater(a, b):
    return float_value(a) > float_value(b)


def float_to_bits(value):
    mant, exp = value
    return (mant & 0xFFFF) | ((exp & 0xFF) << 16)


def float_from_bits(word):
    mant = word & 0xFFFF
    exp = (word >> 16) & 0xFF
    if exp >= 128:
        exp -= 256
    return (mant, exp)


# Despreading

def cover_matrix(cover_word):
    """4 x 4 matrix of +1/-1 from the COVER register."""
    cover = np.ones((4, 4), dtype=np.int64)
    for s in range(4):
        for n in range(4):
            if (cover_word >> (4 * s + n)) & 1:
                cover[s, n] = -1
    return cover


def _det3(c):
    return int(round(np.linalg.det(c.astype(np.float64))))


def cover_ok(cover_word, nsym, nss):
    """Cover part of the configuration check at a start of packet."""
    c = cover_matrix(cover_word)[:nss, :nsym]
    if nss > nsym:
        return False
    if nsym != 3:
        gram = c @ c.T
        return bool(np.all(gram[~np.eye(nss, dtype=bool)] == 0))
    if nss == 1:
        return True
    if nss == 2:
        return abs(int(c[0] @ c[1])) == 1
    return _det3(c) != 0


def despread(cover_word, nsym, nss):
    """Coefficients d[s][n] and the scale as a Fraction, or None on a conflict."""
    if not cover_ok(cover_word, nsym, nss):
        return None
    c = cover_matrix(cover_word)[:nss, :nsym]
    if nsym != 3:
        return c.copy(), Fraction(1, nsym)
    if nss == 1:
        return c.copy(), Fraction(1, 3)
    if nss == 2:
        a = int(c[0] @ c[1])
        d = np.empty_like(c)
        for s in range(2):
            d[s] = (3 * c[s] - a * c[1 - s]) // 2
        return d, Fraction(1, 4)

    # 2 C^-1 = adj(C) / (det / 2), and the adjugate of a +-1 matrix is even
    det = _det3(c)
    adj = np.empty((3, 3), dtype=np.int64)
    for i in range(3):
        for j in range(3):
            minor = np.delete(np.delete(c, i, axis=0), j, axis=1)
            adj[j, i] = (-1) ** (i + j) * (minor[0, 0] * minor[1, 1] - minor[0, 1] * minor[1, 0])
    inv2 = adj // (det // 2)
    return inv2.T.copy(), Fraction(1, 2)


def despread_gain(nsym, nss):
    if nsym != 3:
        return Fraction(1, nsym)
    return {1: Fraction(1, 3), 2: Fraction(3, 8), 3: Fraction(1, 2)}[nss]


def noise_factor(nsym, nss):
    ratio = Fraction(1 << 14) / (despread_gain(nsym, nss) * nss)
    return math.floor(ratio + Fraction(1, 2))


def rotate(yi, yq, quadrant):
    """Multiply by the conjugate of j^q, giving 13-bit values."""
    yi = np.asarray(yi, dtype=np.int64)
    yq = np.asarray(yq, dtype=np.int64)
    quadrant = np.asarray(quadrant) & 3
    ri = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [yi, yq, -yi], -yq)
    rq = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [yq, -yi, -yq], yi)
    return ri, rq


def ls_value(raw_sum, scale):
    """V with 16 fraction bits from the despread sum S."""
    raw_sum = np.asarray(raw_sum, dtype=np.int64)
    if scale == Fraction(1, 3):
        return raw_sum * 21845
    return raw_sum * int(Fraction(1 << 16) * scale)


def ls_exponent(amax):
    return bitlen(int(amax)) - 14


def ls_mantissa(value, e_ls):
    return sat16(rnd(value, 16 + e_ls))


# Interpolation

def interpolate(mi, mq, known):
    """Fill the unknown tones from the known ones, cyclically, with R = 32."""
    mi = np.asarray(mi, dtype=np.int64)
    mq = np.asarray(mq, dtype=np.int64)
    known = np.asarray(known, dtype=bool)
    size = len(known)
    anchors = np.flatnonzero(known)
    if len(anchors) == 0:
        raise ValueError("interpolation needs a known tone")
    tones = np.arange(size)

    # previous and next known tone in unwrapped coordinates
    slot = np.searchsorted(anchors, tones, side="right") - 1
    prev = np.where(slot >= 0, anchors[slot % len(anchors)], anchors[-1] - size)
    nslot = np.searchsorted(anchors, tones, side="left")
    nxt = np.where(nslot < len(anchors), anchors[np.minimum(nslot, len(anchors) - 1)], anchors[0] + size)

    start = np.maximum(prev, nxt - RAMP - 1)
    dist = nxt - start
    step = tones - start
    recip = np.asarray(RECIP, dtype=np.int64)[np.clip(dist, 0, RAMP + 1)]

    out = []
    for m in (mi, mq):
        va = m[prev % size]
        vb = m[nxt % size]
        ramp = va + rnd((vb - va) * step * recip, 16)
        value = np.where(step <= 0, va, ramp)
        out.append(np.where(known, m, value))
    return out[0], out[1]


# Transform

def _twiddle_consts(ratio_num, length):
    angle = 2.0 * np.pi * ratio_num / length
    c = np.floor(np.cos(angle) * (1 << TWIDDLE_BITS) + 0.5).astype(np.int64)
    s = np.floor(-np.sin(angle) * (1 << TWIDDLE_BITS) + 0.5).astype(np.int64)
    return c, s


def twid(vi, vq, length, p):
    """Multiply by exp(-2 pi i p / length) with the engine's rounding."""
    p = np.asarray(p, dtype=np.int64) % length
    c, s = _twiddle_consts(p, length)
    gi = rnd(vi * c - vq * s, TWIDDLE_BITS)
    gq = rnd(vi * s + vq * c, TWIDDLE_BITS)
    quarter = 4 * p
    oi = np.select([p == 0, quarter == length, 2 * p == length, quarter == 3 * length],
                   [vi, vq, -vi, -vq], gi)
    oq = np.select([p == 0, quarter == length, 2 * p == length, quarter == 3 * length],
                   [vq, -vi, -vq, vi], gq)
    return sat(oi, INNER_BITS), sat(oq, INNER_BITS)


def _bit_reverse(bits):
    return np.array([int(format(k, "0%db" % bits)[::-1], 2) if bits else 0
                     for k in range(1 << bits)])


def _small(yi, yq, stage, halve):
    """Radix-2 DIF DFT along the last axis (2, 4 or 8 points), natural order out."""
    points = yi.shape[-1]
    lead = yi.shape[:-1]
    span = points
    while span >= 2:
        half = span // 2
        shape = lead + (points // span, 2, half)
        ri = yi.reshape(shape)
        rq = yq.reshape(shape)
        ai, bi = ri[..., 0, :], ri[..., 1, :]
        aq, bq = rq[..., 0, :], rq[..., 1, :]
        si, sq, di, dq = ai + bi, aq + bq, ai - bi, aq - bq
        if stage < halve:
            si, sq, di, dq = rnd(si, 1), rnd(sq, 1), rnd(di, 1), rnd(dq, 1)
        si, sq, di, dq = (sat(v, INNER_BITS) for v in (si, sq, di, dq))
        di, dq = twid(di, dq, span, np.arange(half))
        yi = np.stack([si, di], axis=-2).reshape(lead + (points,))
        yq = np.stack([sq, dq], axis=-2).reshape(lead + (points,))
        span = half
        stage += 1
    order = _bit_reverse(points.bit_length() - 1)
    return yi[..., order], yq[..., order], stage


def _lead_size(m):
    return {8: 8, 64: 8, 32: 4, 16: 2}[m]


def _lane(yi, yq, stage, halve):
    """lane() of the specification along the last axis."""
    m = yi.shape[-1]
    if m == 1:
        return yi, yq, stage
    lead = yi.shape[:-1]
    p = _lead_size(m)
    q = m // p

    # G_q = small over y[q + Q p]
    gi = np.swapaxes(yi.reshape(lead + (p, q)), -1, -2)
    gq = np.swapaxes(yq.reshape(lead + (p, q)), -1, -2)
    gi, gq, next_stage = _small(gi, gq, stage, halve)
    gi, gq = twid(gi, gq, m, np.outer(np.arange(q), np.arange(p)))

    # inner lane over q for every k1, out[k1 + P k2] = Z[k1][k2]
    zi = np.swapaxes(gi, -1, -2)
    zq = np.swapaxes(gq, -1, -2)
    zi, zq, next_stage = _lane(zi, zq, next_stage, halve)
    zi = np.swapaxes(zi, -1, -2).reshape(lead + (m,))
    zq = np.swapaxes(zq, -1, -2).reshape(lead + (m,))
    return zi, zq, next_stage


def xform(xi, xq, n_log, inverse, halve, e_in):
    """The engine's transform; accepts a leading batch axis.

    Returns output mantissas and the output exponent (an array for a batch).
    """
    xi = np.asarray(xi, dtype=np.int64)
    xq = np.asarray(xq, dtype=np.int64)
    size = 64 << n_log
    n = size.bit_length() - 1
    lanes = size // 8
    if xi.shape[-1] != size:
        raise ValueError("transform length does not match N_LOG")
    lead = xi.shape[:-1]

    if inverse:
        xq = -xq
    vi = xi * 16
    vq = xq * 16

    # lanes j < 8 over v[8 m + j]
    ai = np.swapaxes(vi.reshape(lead + (lanes, 8)), -1, -2)
    aq = np.swapaxes(vq.reshape(lead + (lanes, 8)), -1, -2)
    ai, aq, stage = _lane(ai, aq, 0, halve)
    ai, aq = twid(ai, aq, size, np.outer(np.arange(8), np.arange(lanes)))

    # last three stages across the lanes
    ai = np.swapaxes(ai, -1, -2)
    aq = np.swapaxes(aq, -1, -2)
    zi, zq, stage = _small(ai, aq, stage, halve)
    yi = np.swapaxes(zi, -1, -2).reshape(lead + (size,))
    yq = np.swapaxes(zq, -1, -2).reshape(lead + (size,))
    assert stage == n

    if inverse:
        yq = sat(-yq, INNER_BITS)

    # renormalize to 16 bits
    combined = np.bitwise_or.reduce(norm(yi), axis=-1) | np.bitwise_or.reduce(norm(yq), axis=-1)
    sh = np.asarray(bitlen(np.atleast_1d(combined)), dtype=np.int64).reshape(np.shape(combined)) - 15
    sh_b = sh[..., None]
    oi = sat16(shift(yi, sh_b))
    oq = sat16(shift(yq, sh_b))
    e_out = e_in + halve + sh - 4 - (n if inverse else 0)
    if np.ndim(e_out) == 0:
        e_out = int(e_out)
    return oi, oq, e_out


def forward_halving(taps, precursor, n):
    return min(n, (taps + precursor - 1).bit_length() + 1)


# Tap statistics, decision and link noise

def link_sigma2(snoise, omega, known_count, n, e_h):
    if snoise == 0:
        return FLOAT_ZERO
    ls = bitlen(snoise)
    dn = omega * known_count
    ld = bitlen(dn)
    sn = snoise << (32 - ls) if ls <= 32 else snoise >> (ls - 32)
    dn_norm = dn << (18 - ld) if ld <= 18 else dn >> (ld - 18)
    q = (sn * 4) // dn_norm
    if q >= 1 << 16:
        mant, x = q >> 1, 1
    else:
        mant, x = q, 0
    return float_clamp(mant, ls - ld - 16 + x + 2 * n + 2 * e_h)


def signal_level(sin, e_h):
    """Sin / 16 as an unsigned floating value, the excision threshold's signal floor."""
    if sin == 0:
        return FLOAT_ZERO
    ls = bitlen(sin)
    mant = sin << (16 - ls) if ls <= 16 else sin >> (ls - 16)
    return float_clamp(mant, ls - 20 + 2 * e_h)


def regions(size, cp, precursor):
    """End of the head and end of the inner region."""
    return 2 * cp, size - precursor - size // 16


def floor_regions(size):
    """Start of the middle region, start and end of the late region (fixed taps)."""
    return 7 * size // 16, 11 * size // 16, 15 * size // 16


def decide(stats, size, cp, precursor, lmin, long_ratio):
    """Tap count and flags from the block figures, in the order of the decision rules.

    The figures are exact integers in the bit-accurate model and floats in the
    double model: snoise, sin, inner (Sinner), head (Shead), inner_max (Xmax),
    late (S1), middle (S2), first (Sfirst), last (Slast) and hit (None when
    the scan has none). The floor Sfar is S1 unless S1 exceeds 4 S2.
    """
    quarter = size // 4
    inside = cp + precursor
    inner = size - precursor - size // 16 - cp
    snoise, sin, sinner = stats["snoise"], stats["sin"], stats["inner"]
    xmax, hit = stats["inner_max"], stats["hit"]
    sfar = stats["late"] if stats["late"] <= 4 * stats["middle"] else stats["middle"]
    flat = 2 * sinner * quarter <= 5 * inner * sfar
    inside_above = sin * quarter - inside * sfar
    if snoise - sinner > 2 * sin:
        return cp, FLAG_EXCESS
    if long_ratio and xmax * (inner - 1) > long_ratio * (sinner - xmax):
        return cp, FLAG_LONG
    if (flat and sin * quarter <= 8 * inside * sfar and sfar * inner <= 3 * sinner * quarter
            and stats["first"] <= stats["last"] + 2 * sfar):
        return lmin, FLAG_NOISE_ONLY
    if long_ratio and stats["head"] * (inner + 2 * cp) > 3 * cp * sinner:
        return cp, FLAG_LONG
    if not flat and 4 * (sinner * quarter - inner * sfar) > inside_above:
        return cp, FLAG_EXCESS
    if 2 * ((snoise - sinner) * quarter - size // 16 * sfar) > inside_above:
        return cp, FLAG_EXCESS
    if hit is None:
        return lmin, FLAG_NOISE_ONLY
    if hit == cp:
        return cp, FLAG_LONG
    return max(hit, lmin), 0


def block_stats(power, size, cp, precursor):
    """Sums, maxima and the scan hit of one block of tap powers."""
    noise = power[cp:size - precursor]
    head_end, inner_end = regions(size, cp, precursor)
    middle, late, late_end = floor_regions(size)
    edge = size // 16
    emax = noise.max()
    e3 = power[0:cp - 2] + power[1:cp - 1] + power[2:cp]
    hits = np.flatnonzero(e3 > 3 * emax)
    snoise = noise.sum()
    return dict(emax=emax, snoise=snoise, sin=power.sum() - snoise,
                head=power[cp:head_end].sum(), inner=power[cp:inner_end].sum(),
                inner_max=power[cp:inner_end].max(), late=power[late:late_end].sum(),
                middle=power[middle:late].sum(), first=power[:edge].sum(),
                last=power[size - edge:].sum(),
                hit=int(hits[-1]) + 3 if len(hits) else None)


def tapdet(hi, hq, e_h, n_log, cp_eighth, precursor, lmin, long_ratio, known_count):
    size = 64 << n_log
    n = size.bit_length() - 1
    cp = size // 8 if cp_eighth else size // 4
    hi = np.asarray(hi, dtype=np.int64)
    hq = np.asarray(hq, dtype=np.int64)
    power = hi * hi + hq * hq

    stats = {name: value if value is None else int(value)
             for name, value in block_stats(power, size, cp, precursor).items()}
    taps, flags = decide(stats, size, cp, precursor, lmin, long_ratio)
    omega = size - precursor - cp
    return dict(taps=taps, flags=flags,
                sigma2=link_sigma2(stats["snoise"], omega, known_count, n, e_h),
                level=signal_level(stats["sin"], e_h), **stats)


def window(hi, hq, taps, precursor):
    size = len(hi)
    keep = np.zeros(size, dtype=bool)
    keep[:taps] = True
    if precursor:
        keep[size - precursor:] = True
    return np.where(keep, hi, 0), np.where(keep, hq, 0)


# Excision

def excision_threshold(beta, level, e_x):
    mant, exp = level
    return min(shift(beta * mant, 2 * e_x + 8 - exp), (1 << 40) - 1)


def excise(ls_vi, ls_vq, e_ls, w_i, w_q, e_w, known, beta, level):
    """Tones that the excision pass removes, for a non-zero level F.

    ls_vi and ls_vq are the LS values V with 16 fraction bits, taken to e_X in
    one rounding.
    """
    e_x = max(e_ls, e_w)
    di = ls_mantissa(ls_vi, e_x) - carry(w_i, e_w, e_x)
    dq = ls_mantissa(ls_vq, e_x) - carry(w_q, e_w, e_x)
    distance = di * di + dq * dq
    return np.asarray(known, dtype=bool) & (distance > excision_threshold(beta, level, e_x))


# Jammed-tone detector

CENSOR_RATIO = 4
GAMMA_RESET = 12
LOCAL_NEAR = 4
LOCAL_FAR = 7
TONE_POWER_W = 26
SAMPLE_SUM_W = 35
SAMPLE_COUNT_W = 12
KEPT_SUM_W = 35
LOCAL_SUM_W = 29
PRODUCT_W = 42


def tone_power(yi, yq, nsym):
    """Ptone per antenna and tone, summed over the training symbols, shape (antennas, N)."""
    yi = np.asarray(yi, dtype=np.int64)[:nsym]
    yq = np.asarray(yq, dtype=np.int64)[:nsym]
    return (yi * yi + yq * yq).sum(axis=0)


def local_offsets():
    return [d for d in range(LOCAL_NEAR, LOCAL_FAR + 1)] + [-d for d in range(LOCAL_NEAR, LOCAL_FAR + 1)]


def detect(yi, yq, erase, used, nsym, gamma, shared=True):
    """Tones whose received power marks them as jammed, per antenna.

    yi, yq and erase hold the antennas to test, shape (Nsym, antennas, N).
    Returns the flags (antennas, N), each antenna's flags being the shared
    flags masked with its known tones, and per antenna the figures the
    hardware forms: Psum, Nsamp, Nkept, Pkept and the antenna's own flags.
    """
    yi = np.asarray(yi, dtype=np.int64)[:nsym]
    yq = np.asarray(yq, dtype=np.int64)[:nsym]
    erase = np.asarray(erase, dtype=bool)[:nsym]
    used = np.asarray(used, dtype=bool)
    antennas = yi.shape[1]
    size = len(used)
    flags = np.zeros((antennas, size), dtype=bool)
    figures = []
    if gamma == 0:
        return flags, figures
    sample = yi * yi + yq * yq
    counted = used[None, None, :] & ~erase
    power = sample.sum(axis=0)
    known = used[None, :] & ~erase.any(axis=0)
    own = np.zeros((antennas, size), dtype=bool)
    for r in range(antennas):
        samples = int(counted[:, r].sum())
        sample_sum = int(sample[:, r][counted[:, r]].sum())
        assert int(power[r].max()) < 1 << TONE_POWER_W and sample_sum < 1 << SAMPLE_SUM_W
        assert samples < 1 << SAMPLE_COUNT_W

        # censored mean, without the tones above four times the mean
        kept = known[r] & (power[r] * samples <= CENSOR_RATIO * nsym * sample_sum)
        kept_count = int(kept.sum())
        kept_sum = int(power[r][kept].sum())
        assert kept_sum < 1 << KEPT_SUM_W and gamma * kept_sum < 1 << PRODUCT_W

        # kept tones at 4 to 7 tones either side, wrapping at N
        local_sum = np.zeros(size, dtype=np.int64)
        local_count = np.zeros(size, dtype=np.int64)
        kept_power = np.where(kept, power[r], 0)
        for offset in local_offsets():
            local_sum += np.roll(kept_power, -offset)
            local_count += np.roll(kept, -offset)
        assert int(local_sum.max()) < 1 << LOCAL_SUM_W and gamma * int(local_sum.max()) < 1 << PRODUCT_W

        above_mean = power[r] * kept_count > gamma * kept_sum
        above_local = power[r] * local_count > gamma * local_sum
        if kept_sum > 0:
            own[r] = known[r] & above_mean & above_local
        figures.append(dict(samples=samples, sample_sum=sample_sum, kept_count=kept_count,
                            kept_sum=kept_sum, near_sum=local_sum, near_count=local_count,
                            own=own[r].copy()))

    # a tone flagged on one antenna is flagged on every antenna that knows it
    if shared:
        flags[:] = own.any(axis=0)[None, :] & known
    else:
        flags[:] = own
    return flags, figures


# Antenna noise and output

def antenna_noise(sigma2_list, no_tones_list, nsym, nss, out_scale):
    sigma2_list = list(sigma2_list)[:nss]
    if any(list(no_tones_list)[:nss]):
        return FLOAT_MAX
    live = [(m, e) for m, e in sigma2_list if m != 0]
    if not live:
        return FLOAT_ZERO
    emax = max(e for _, e in live)
    acc = sum(m >> (emax - e) for m, e in live)
    prod = acc * noise_factor(nsym, nss)
    if prod == 0:
        return FLOAT_ZERO
    lp = bitlen(prod)
    return float_clamp(prod >> (lp - 16), emax + lp - 30 + 2 * out_scale)


def output_samples(mi, mq, e_w, out_scale):
    """16-bit output and the per-sample saturation mask."""
    s = -(e_w + out_scale)
    wi = shift(mi, s)
    wq = shift(mq, s)
    oi = sat16(wi)
    oq = sat16(wq)
    saturated = (oi != wi) | (oq != wq)
    return oi, oq, saturated
