"""Seeded stimulus: channels, received training tones and input beats."""

import numpy as np

from . import fixed

SAMPLE_NS = 50.0
PROFILES = {5: 20.0, 8: 30.0, 12: 50.0}
FULL_SCALE = 2048
RAIL_LOW = -2048
RAIL_HIGH = 2047

CAUSES = dict(STREAMS=1, TONE_GAP=2, TONE_DUP=3, EARLY_LAST=4, MISSING_LAST=5, TRUNCATED=6,
              NO_BANK=7)


# Tone maps and tables

def standard_used(n_log):
    size = 64 << n_log
    edge = size * 26 // 64
    used = np.zeros(size, dtype=bool)
    used[1:edge + 1] = True
    used[size - edge:] = True
    return used


def random_used(rng, n_log, fraction=0.8):
    size = 64 << n_log
    used = rng.random(size) < fraction
    if not used.any():
        used[int(rng.integers(size))] = True
    return used


def map_words(used):
    words = [0] * 16
    for k in np.flatnonzero(used):
        words[k // 32] |= 1 << (k % 32)
    return words


def random_training(rng):
    return [int(w) for w in rng.integers(0, 1 << 32, 32, dtype=np.uint64)]


def training_quadrants(words, size):
    tones = np.arange(size)
    return (np.asarray(words, dtype=np.int64)[tones // 16] >> (2 * (tones % 16))) & 3


# Channels

def profile_power(taps):
    tau = PROFILES[taps]
    power = np.exp(-np.arange(taps) * SAMPLE_NS / tau)
    return power / power.sum()


def channel_taps(rng, nrx, nss, taps, size, offset=0, extra=None, equal=False, delays=None,
                 powers=None, mean_power=False):
    """Rayleigh impulse responses (nrx, nss, size), advanced by `offset` samples.

    A positive offset moves the first taps to the end of the response, as a
    receiver that starts its FFT window early would see them. With `equal`
    every link has `taps` equal real taps of the same total power instead.
    With `delays` the Rayleigh taps sit at those delays, with mean powers in
    the ratio of `powers` (equal unless given) and a total of one, and
    `taps` is not used. With `mean_power` every tap keeps its mean power
    and takes a random phase, so that no link is in a fade.
    """
    if delays is not None:
        positions = np.asarray(delays, dtype=int)
        power = np.ones(len(positions)) if powers is None else np.asarray(powers, dtype=float)
        if power.shape != positions.shape:
            raise ValueError("delays and powers differ in length")
        power = power / power.sum()
    else:
        positions = np.arange(taps)
        power = None if equal else profile_power(taps)
    count = len(positions)
    if power is None:
        gains = np.full((nrx, nss, count), np.sqrt(1.0 / count), dtype=complex)
    elif mean_power:
        gains = np.sqrt(power) * np.exp(2j * np.pi * rng.random((nrx, nss, count)))
    else:
        shape = (nrx, nss, count)
        gains = rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
        gains *= np.sqrt(power / 2)
    response = np.zeros((nrx, nss, size), dtype=complex)
    np.add.at(response, (slice(None), slice(None), positions % size), gains)
    if extra:
        for delay, level in extra:
            phase = np.exp(2j * np.pi * rng.random((nrx, nss)))
            response[:, :, delay % size] += level * phase
    return np.roll(response, -offset, axis=-1)


def frequency_response(response):
    return np.fft.fft(response, axis=-1)


# Received training

def receive(rng, cfg, response, snr_db=30.0, backoff=8.0, interferers=(), erase=None,
            amplitude=None, clip=True, faded=False):
    """Quantized receive tones for one packet.

    Returns yi, yq, erase flags (Nsym, 4, N) and the true response of every
    link in input units (Nrx, Nss, N). The signal on a used tone has an rms
    of full scale / backoff summed over streams.
    """
    size = cfg.size
    used = cfg.used()
    quadrant = cfg.quadrants()
    cover = fixed.cover_matrix(cfg.cover)[:cfg.nss, :cfg.nsym]
    freq = frequency_response(response)
    if amplitude is None:
        amplitude = FULL_SCALE / backoff / np.sqrt(cfg.nss)
    truth = amplitude * freq

    symbol = (1j ** quadrant) * used
    rx = np.einsum("rsk,sn->nrk", truth, cover) * symbol[None, None, :]
    signal_power = amplitude ** 2 * cfg.nss
    noise_power = signal_power / 10 ** (snr_db / 10)
    full = np.zeros((cfg.nsym, 4, size), dtype=complex)
    full[:, :cfg.nrx] = rx
    full += np.sqrt(noise_power / 2) * (rng.standard_normal(full.shape)
                                        + 1j * rng.standard_normal(full.shape))

    # idle antennas get unrelated samples that the block must ignore
    if cfg.nrx < 4:
        spare = (cfg.nsym, 4 - cfg.nrx, size)
        full[:, cfg.nrx:] = signal_power ** 0.5 * (rng.standard_normal(spare)
                                                   + 1j * rng.standard_normal(spare))

    # An interferer without signs takes a random phase in every symbol. With
    # signs it keeps one random phase per antenna and scales it by the sign
    # of each symbol, so (1, 1, 1, -1) puts the same interferer power on every
    # link of the 4 x 4 Hadamard cover and a row of the cover reaches one
    # stream alone. Four lists of signs give each antenna its own.
    for interferer in interferers:
        tones, level_db = interferer[0], interferer[1]
        signs = interferer[2] if len(interferer) > 2 else None
        antennas = interferer[3] if len(interferer) > 3 and interferer[3] is not None else range(4)
        reached = np.isin(np.arange(4), list(antennas))
        level = np.sqrt(signal_power * 10 ** (level_db / 10))
        for k in tones:
            if signs is None:
                phase = np.exp(2j * np.pi * rng.random((cfg.nsym, 4)))
            else:
                pattern = np.asarray(signs, dtype=float)
                pattern = pattern[:cfg.nsym, None] if pattern.ndim == 1 else pattern.T[:cfg.nsym]
                phase = pattern * np.exp(2j * np.pi * rng.random(4))[None, :]
            if faded:
                # Rayleigh gain per antenna, fixed over the symbols, same mean power
                fade = np.abs(rng.standard_normal(4) + 1j * rng.standard_normal(4)) / np.sqrt(2)
                full[:, :, k] += level * phase * (reached * fade)[None, :]
            else:
                full[:, :, k] += level * phase * reached[None, :]

    yi = np.rint(full.real).astype(np.int64)
    yq = np.rint(full.imag).astype(np.int64)
    if clip:
        yi = np.clip(yi, RAIL_LOW, RAIL_HIGH)
        yq = np.clip(yq, RAIL_LOW, RAIL_HIGH)
    flags = np.zeros((cfg.nsym, 4, size), dtype=bool) if erase is None else np.asarray(erase, bool)
    return yi, yq, flags, truth


def railed(rng, cfg):
    """Every sample at a rail, with random signs."""
    shape = (cfg.nsym, 4, cfg.size)
    yi = np.where(rng.random(shape) < 0.5, RAIL_LOW, RAIL_HIGH).astype(np.int64)
    yq = np.where(rng.random(shape) < 0.5, RAIL_LOW, RAIL_HIGH).astype(np.int64)
    return yi, yq, np.zeros(shape, dtype=bool)


def rail_antenna(rng, yi, yq, antenna, low=RAIL_LOW, high=RAIL_HIGH):
    """Puts every sample of one antenna at `low` or `high`, with random signs."""
    shape = yi[:, antenna].shape
    yi[:, antenna] = np.where(rng.random(shape) < 0.5, low, high)
    yq[:, antenna] = np.where(rng.random(shape) < 0.5, low, high)


def weak_antenna(rng, yi, yq, antenna, rms):
    """Replaces one antenna's samples with Gaussian noise of `rms` in I and in Q, rounded."""
    shape = yi[:, antenna].shape
    yi[:, antenna] = np.rint(rms * rng.standard_normal(shape))
    yq[:, antenna] = np.rint(rms * rng.standard_normal(shape))


def noise_only(rng, cfg, rms=64.0):
    shape = (cfg.nsym, 4, cfg.size)
    yi = np.rint(rms * rng.standard_normal(shape)).astype(np.int64)
    yq = np.rint(rms * rng.standard_normal(shape)).astype(np.int64)
    return np.clip(yi, RAIL_LOW, RAIL_HIGH), np.clip(yq, RAIL_LOW, RAIL_HIGH), np.zeros(shape, bool)


# Input beats

def beats(yi, yq, erase):
    """Beats of one packet as (tuser, tlast, tdata) with integer fields."""
    nsym, _, size = yi.shape
    mask12 = (1 << 12) - 1
    out = []
    for n in range(nsym):
        for k in range(0, size, 2):
            tdata = 0
            tuser = k << 1
            for a in range(4):
                for t in range(2):
                    lane = 2 * a + t
                    word = (int(yi[n, a, k + t]) & mask12) | ((int(yq[n, a, k + t]) & mask12) << 12)
                    tdata |= word << (24 * lane)
                    if erase[n, a, k + t]:
                        tuser |= 1 << (10 + lane)
            out.append([tuser, 0, tdata])
    out[0][0] |= 1
    out[-1][1] = 1
    return out


def set_index(beat, index):
    beat[0] = (beat[0] & ~(0x1FF << 1)) | ((index & 0x1FF) << 1)


def beat_index(beat):
    return (beat[0] >> 1) & 0x1FF


def tamper(beat_list, cause, position, step=2):
    """Make one packet abort with `cause` at beat `position`.

    The tone index moves by `step` for TONE_GAP and TONE_DUP. Returns the
    new beat list and the index of the aborting beat.
    """
    out = [list(b) for b in beat_list]
    if cause == "TONE_GAP":
        set_index(out[position], beat_index(out[position]) + step)
    elif cause == "TONE_DUP":
        if position == 0:
            raise ValueError("the first beat cannot repeat an index")
        set_index(out[position], beat_index(out[position]) - step)
    elif cause == "EARLY_LAST":
        if position == len(out) - 1:
            raise ValueError("the last beat already carries TLAST")
        out[position][1] = 1
    elif cause == "MISSING_LAST":
        position = len(out) - 1
        out[position][1] = 0
    else:
        raise ValueError("cause %s is not made by tampering" % cause)
    return out, position
