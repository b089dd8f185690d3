"""Link estimation in bit-accurate and double-precision arithmetic, plus baselines."""

from dataclasses import dataclass, field
import math

import numpy as np

from . import fixed


@dataclass
class Config:
    n_log: int = 0
    cp_eighth: bool = False
    nrx: int = 4
    nss: int = 4
    nsym: int = 4
    niter: int = 3
    precursor: int = 0
    lmin: int = 1
    out_scale: int = 0
    beta: int = 0x600
    long_ratio: int = 0x18
    gamma: int = fixed.GAMMA_RESET
    sigma2_floor: tuple = (0, 0)
    idle_limit: int = 0
    cover: int = 0x6CA0
    tone_map: list = field(default_factory=lambda: [0] * 16)
    training: list = field(default_factory=lambda: [0] * 32)

    @property
    def size(self):
        return 64 << self.n_log

    @property
    def n(self):
        return 6 + self.n_log

    @property
    def cp(self):
        return self.size // 8 if self.cp_eighth else self.size // 4

    def used(self):
        tones = np.arange(self.size)
        words = np.asarray(self.tone_map, dtype=np.int64)
        return ((words[tones // 32] >> (tones % 32)) & 1).astype(bool)

    def quadrants(self):
        tones = np.arange(self.size)
        words = np.asarray(self.training, dtype=np.int64)
        return (words[tones // 16] >> (2 * (tones % 16))) & 3

    def conflict(self):
        """True when a start of packet with this configuration aborts with STREAMS."""
        if self.precursor > self.cp or self.lmin > self.cp:
            return True
        return not fixed.cover_ok(self.cover, self.nsym, self.nss)


# Bit-accurate link

def run_link_fixed(ls_vi, ls_vq, e_ls, known, cfg, excision_en=True):
    ls_i = fixed.ls_mantissa(ls_vi, e_ls)
    ls_q = fixed.ls_mantissa(ls_vq, e_ls)
    size, n, cp, precursor = cfg.size, cfg.n, cfg.cp, cfg.precursor
    known = np.asarray(known, dtype=bool).copy()
    count = int(known.sum())
    result = dict(taps=cfg.lmin, flags=fixed.FLAG_NO_TONES, sigma2=fixed.FLOAT_MAX,
                  excised=0, mi=np.zeros(size, dtype=np.int64), mq=np.zeros(size, dtype=np.int64),
                  e_w=0, trace=[])
    if count == 0:
        return result

    w_i = w_q = None
    e_w = 0
    sigma2 = fixed.FLOAT_ZERO
    signal = fixed.FLOAT_ZERO
    excised = 0
    trace = result["trace"]
    excision_on = excision_en and cfg.beta != 0

    iteration = 0
    remaining = cfg.niter
    while remaining > 0:
        iteration += 1
        remaining -= 1
        step = dict(iteration=iteration, removed=0)

        # excision pass
        removed = 0
        if iteration > 1 and excision_on:
            level = sigma2 if fixed.float_greater(sigma2, cfg.sigma2_floor) else cfg.sigma2_floor
            level = signal if fixed.float_greater(signal, level) else level
            if level[0] != 0:
                mask = fixed.excise(ls_vi, ls_vq, e_ls, w_i, w_q, e_w, known, cfg.beta, level)
                removed = int(mask.sum())
                known &= ~mask
                count -= removed
                excised += removed
                step["removed"] = removed
                if count == 0:
                    result.update(taps=cfg.lmin, flags=fixed.FLAG_NO_TONES, sigma2=fixed.FLOAT_MAX,
                                  excised=excised)
                    trace.append(step)
                    return result

        # feed for the inverse transform
        if iteration == 1 or removed:
            e_f = e_ls
            f_i, f_q = fixed.interpolate(ls_i, ls_q, known)
        else:
            e_f = max(e_ls, e_w)
            f_i = np.where(known, fixed.ls_mantissa(ls_vi, e_f), fixed.carry(w_i, e_w, e_f))
            f_q = np.where(known, fixed.ls_mantissa(ls_vq, e_f), fixed.carry(w_q, e_w, e_f))

        h_i, h_q, e_h = fixed.xform(f_i, f_q, cfg.n_log, True, n, e_f)
        decision = fixed.tapdet(h_i, h_q, e_h, cfg.n_log, cfg.cp_eighth, precursor, cfg.lmin,
                                cfg.long_ratio, count)
        taps = decision["taps"]
        win_i, win_q = fixed.window(h_i, h_q, taps, precursor)
        halve = fixed.forward_halving(taps, precursor, n)
        w_i, w_q, e_w = fixed.xform(win_i, win_q, cfg.n_log, False, halve, e_h)
        sigma2 = decision["sigma2"]
        signal = decision["level"]

        step.update(e_feed=e_f, e_taps=e_h, taps=taps, flags=decision["flags"], hit=decision["hit"],
                    emax=decision["emax"], snoise=decision["snoise"], sin=decision["sin"],
                    sigma2=sigma2, known=count, halve=halve, e_w=e_w)
        trace.append(step)
        result.update(taps=taps, flags=decision["flags"], sigma2=sigma2)

    assert cfg.lmin <= result["taps"] <= cp
    result.update(excised=excised, mi=w_i, mq=w_q, e_w=e_w)
    return result


# Double-precision link

def _interpolate_float(values, known):
    anchors = np.flatnonzero(known)
    size = len(known)
    tones = np.arange(size)
    slot = np.searchsorted(anchors, tones, side="right") - 1
    prev = np.where(slot >= 0, anchors[slot % len(anchors)], anchors[-1] - size)
    nslot = np.searchsorted(anchors, tones, side="left")
    nxt = np.where(nslot < len(anchors), anchors[np.minimum(nslot, len(anchors) - 1)], anchors[0] + size)
    start = np.maximum(prev, nxt - fixed.RAMP - 1)
    dist = np.maximum(nxt - start, 1)
    step = tones - start
    va = values[prev % size]
    vb = values[nxt % size]
    ramp = va + (vb - va) * step / dist
    filled = np.where(step <= 0, va, ramp)
    return np.where(known, values, filled)


def run_link_double(h_ls, known, cfg, excision_en=True):
    size, cp, precursor = cfg.size, cfg.cp, cfg.precursor
    known = np.asarray(known, dtype=bool).copy()
    count = int(known.sum())
    result = dict(taps=cfg.lmin, flags=fixed.FLAG_NO_TONES, sigma2=math.inf, excised=0,
                  response=np.zeros(size, dtype=complex), trace=[])
    if count == 0:
        return result

    omega = size - precursor - cp
    floor = fixed.float_value(cfg.sigma2_floor)
    excision_on = excision_en and cfg.beta != 0
    estimate = None
    sigma2 = 0.0
    signal = 0.0
    excised = 0

    iteration = 0
    remaining = cfg.niter
    while remaining > 0:
        iteration += 1
        remaining -= 1
        removed = 0
        if iteration > 1 and excision_on:
            level = max(sigma2, floor, signal)
            if level > 0:
                mask = known & (np.abs(h_ls - estimate) ** 2 > cfg.beta / 256.0 * level)
                removed = int(mask.sum())
                known &= ~mask
                count -= removed
                excised += removed
                if count == 0:
                    result.update(taps=cfg.lmin, flags=fixed.FLAG_NO_TONES, sigma2=math.inf,
                                  excised=excised, response=np.zeros(size, dtype=complex))
                    return result

        if iteration == 1 or removed:
            feed = _interpolate_float(h_ls, known)
        else:
            feed = np.where(known, h_ls, estimate)

        taps_t = np.fft.ifft(feed)
        stats = fixed.block_stats(np.abs(taps_t) ** 2, size, cp, precursor)
        snoise, sin, hit = stats["snoise"], stats["sin"], stats["hit"]
        taps, flags = fixed.decide(stats, size, cp, precursor, cfg.lmin, cfg.long_ratio)

        kept = np.zeros(size, dtype=bool)
        kept[:taps] = True
        if precursor:
            kept[size - precursor:] = True
        estimate = np.fft.fft(np.where(kept, taps_t, 0))
        sigma2 = snoise / omega * size * size / count
        signal = sin / 16.0
        result["trace"].append(dict(iteration=iteration, removed=removed, taps=taps, flags=flags,
                                    hit=hit, sigma2=sigma2, known=count))
        result.update(taps=taps, flags=flags, sigma2=sigma2)

    result.update(excised=excised, response=estimate)
    return result


# Baselines

def least_squares(h_ls, used):
    return np.where(used, h_ls, 0)


def conventional(h_ls, used, cp):
    taps_t = np.fft.ifft(np.where(used, h_ls, 0))
    taps_t[cp:] = 0
    return np.fft.fft(taps_t)


# Packet-level estimation

def _rotated(cfg, yi, yq):
    quadrants = cfg.quadrants()
    return fixed.rotate(yi, yq, quadrants[None, None, :])


def ingest_counts(cfg, yi, yq, erase):
    """Saturated and erased sample counts of antennas below Nrx."""
    rx = slice(0, cfg.nrx)
    raw_i, raw_q = yi[:, rx], yq[:, rx]
    saturated = (raw_i == -2048) | (raw_i == 2047) | (raw_q == -2048) | (raw_q == 2047)
    return int(saturated.sum()), int(np.asarray(erase)[:, rx].sum())


def known_tones(cfg, erase, antenna):
    return cfg.used() & ~np.asarray(erase)[:, antenna].any(axis=0)


def estimate_packet(cfg, yi, yq, erase, excision_en=True, double=False):
    """Estimate every link of one packet.

    yi, yq and erase have shape (Nsym, 4, N) with the raw 12-bit tones. In
    bit-accurate mode each link carries its 16-bit output samples, and in
    double mode its response in input units.
    """
    yi = np.asarray(yi, dtype=np.int64)
    yq = np.asarray(yq, dtype=np.int64)
    coefficients, scale = fixed.despread(cfg.cover, cfg.nsym, cfg.nss)
    rot_i, rot_q = _rotated(cfg, yi, yq)
    links = []

    # jammed tones join the erased ones before iteration 1
    known_all = np.array([known_tones(cfg, erase, r) for r in range(cfg.nrx)])
    gamma = cfg.gamma if excision_en else 0
    rx = slice(0, cfg.nrx)
    jammed, _ = fixed.detect(yi[:, rx], yq[:, rx], np.asarray(erase)[:, rx], cfg.used(), cfg.nsym,
                             gamma)
    flagged = [int(jammed[r].sum()) if r < cfg.nrx else 0 for r in range(4)]

    for r in range(cfg.nrx):
        known = known_all[r] & ~jammed[r]
        amax = int(max(np.abs(rot_i[:, r]).max(), np.abs(rot_q[:, r]).max()))
        e_ls = fixed.ls_exponent(amax)
        for s in range(cfg.nss):
            d = coefficients[s][:, None]
            sum_i = (d * rot_i[:, r]).sum(axis=0)
            sum_q = (d * rot_q[:, r]).sum(axis=0)
            if double:
                h_ls = (sum_i + 1j * sum_q) * float(scale)
                link = run_link_double(h_ls, known, cfg, excision_en)
                link["h_ls"] = h_ls
            else:
                ls_vi = fixed.ls_value(sum_i, scale)
                ls_vq = fixed.ls_value(sum_q, scale)
                link = run_link_fixed(ls_vi, ls_vq, e_ls, known, cfg, excision_en)
                out_i, out_q, saturated = fixed.output_samples(link["mi"], link["mq"], link["e_w"],
                                                                cfg.out_scale)
                link.update(out_i=out_i, out_q=out_q, out_saturated=saturated, e_ls=e_ls)
            link.update(antenna=r, stream=s)
            links.append(link)

    noise = []
    for r in range(4):
        if r >= cfg.nrx:
            noise.append(fixed.FLOAT_ZERO if not double else 0.0)
            continue
        group = links[r * cfg.nss:(r + 1) * cfg.nss]
        no_tones = [bool(link["flags"] & fixed.FLAG_NO_TONES) for link in group]
        if double:
            gain = float(fixed.despread_gain(cfg.nsym, cfg.nss))
            value = math.inf if any(no_tones) else \
                sum(link["sigma2"] for link in group) / cfg.nss / gain * 4.0 ** cfg.out_scale
            noise.append(value)
        else:
            noise.append(fixed.antenna_noise([link["sigma2"] for link in group], no_tones,
                                             cfg.nsym, cfg.nss, cfg.out_scale))

    saturated, erased = ingest_counts(cfg, yi, yq, erase)
    used = cfg.used()
    out_sat = 0
    if not double:
        out_sat = int(sum(int((link["out_saturated"] & used).sum()) for link in links))
    return dict(links=links, noise=noise, saturated=saturated, erased=erased,
                used=int(used.sum()), out_saturated=out_sat, flagged=flagged, jammed=jammed)
