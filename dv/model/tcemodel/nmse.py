"""Accuracy tables: NMSE against SNR, tap-count agreement and interference."""

import argparse
import math
import sys

import numpy as np

from . import algo
from . import stim

PROFILE_TAPS = (5, 8, 12)
METHODS = ("ls", "conventional", "double", "fixed")


def link_config(n_log, niter, beta):
    cfg = algo.Config(n_log=n_log, nrx=1, nss=1, nsym=1, niter=niter, beta=beta, lmin=1)
    cfg.tone_map = stim.map_words(stim.standard_used(n_log))
    return cfg


def trial(cfg, rng, taps, snr_db, interferers=(), excision=True):
    """One seeded channel; returns squared errors per method, truth power and tap counts."""
    cfg.training = stim.random_training(rng)
    response = stim.channel_taps(rng, 1, 1, taps, cfg.size)
    yi, yq, erase, truth = stim.receive(rng, cfg, response, snr_db, 8.0, interferers)
    used = cfg.used()
    truth = truth[0, 0]

    bit = algo.estimate_packet(cfg, yi, yq, erase, excision_en=excision)
    dbl = algo.estimate_packet(cfg, yi, yq, erase, excision_en=excision, double=True)
    bit_link, dbl_link = bit["links"][0], dbl["links"][0]
    estimates = dict(
        ls=algo.least_squares(dbl_link["h_ls"], used),
        conventional=algo.conventional(dbl_link["h_ls"], used, cfg.cp),
        double=dbl_link["response"],
        fixed=(bit_link["out_i"] + 1j * bit_link["out_q"]) * 2.0 ** -cfg.out_scale,
    )
    errors = {name: float(np.sum(np.abs(est[used] - truth[used]) ** 2)) for name, est in estimates.items()}
    return errors, float(np.sum(np.abs(truth[used]) ** 2)), bit_link["taps"], dbl_link["taps"]


def db(value):
    return 10 * math.log10(value) if value > 0 else -math.inf


def accuracy_table(n_log, channels, snrs, niter, seed):
    cfg = link_config(n_log, niter, 0x600)
    misses = []
    agree = total = 0
    print("NMSE in dB at N = %d, %d channels per point, %d iterations" % (cfg.size, channels, niter))
    print("%-6s %5s %8s %8s %8s %8s %8s" % ("taps", "SNR", "LS", "conv", "double", "fixed", "loss"))
    worst = 0.0
    for taps in PROFILE_TAPS:
        for snr in snrs:
            rng = np.random.default_rng([seed, taps, int(snr * 10), n_log])
            sums = dict.fromkeys(METHODS, 0.0)
            power = 0.0
            for index in range(channels):
                errors, truth_power, bit_taps, dbl_taps = trial(cfg, rng, taps, snr)
                for name in METHODS:
                    sums[name] += errors[name]
                power += truth_power
                if snr >= 10:
                    total += 1
                    if bit_taps == dbl_taps:
                        agree += 1
                    else:
                        misses.append((taps, snr, index, bit_taps, dbl_taps))
            values = {name: db(sums[name] / power) for name in METHODS}
            loss = values["fixed"] - values["double"]
            worst = max(worst, loss)
            print("%-6d %5.1f %8.2f %8.2f %8.2f %8.2f %8.2f" % (
                taps, snr, values["ls"], values["conventional"], values["double"], values["fixed"], loss))
    print("largest fixed-point loss %.2f dB (target 0.5 dB)" % worst)
    print()
    share = 100.0 * agree / total if total else 0.0
    print("tap count, bit-accurate against double, SNR >= 10 dB: %d of %d agree (%.1f%%, target 95%%)"
          % (agree, total, share))
    for taps, snr, index, bit_taps, dbl_taps in misses:
        print("  miss: profile %d taps, %.1f dB, channel %d: bit-accurate L = %d, double L = %d"
              % (taps, snr, index, bit_taps, dbl_taps))
    print()
    return worst, share


def interference_table(n_log, channels, snrs, niter, seed):
    cfg = link_config(n_log, niter, 0x600)
    used = np.flatnonzero(cfg.used())
    print("Interference at N = %d: 20 dB interferer, excision on, %d channels, 8-tap profile"
          % (cfg.size, channels))
    print("%5s %6s %10s %10s %10s %8s" % ("SNR", "tones", "clean", "jammed", "no excis.", "delta"))
    worst = -math.inf
    for snr in snrs:
        for count in range(1, 5):
            sums = [0.0, 0.0, 0.0]
            power = 0.0
            rng = np.random.default_rng([seed, 99, int(snr * 10), count, n_log])
            for _ in range(channels):
                tones = [int(t) for t in rng.choice(used, count, replace=False)]
                state = rng.bit_generator.state
                errors, truth_power, _, _ = trial(cfg, rng, 8, snr)
                rng.bit_generator.state = state
                jammed, _, _, _ = trial(cfg, rng, 8, snr, [(tones, 20.0)])
                rng.bit_generator.state = state
                plain, _, _, _ = trial(cfg, rng, 8, snr, [(tones, 20.0)], excision=False)
                sums[0] += errors["fixed"]
                sums[1] += jammed["fixed"]
                sums[2] += plain["fixed"]
                power += truth_power
            clean, hit, off = (db(s / power) for s in sums)
            worst = max(worst, hit - clean)
            print("%5.1f %6d %10.2f %10.2f %10.2f %8.2f" % (snr, count, clean, hit, off, hit - clean))
    print("largest degradation %.2f dB (target 1 dB)" % worst)
    print()
    return worst


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=20)
    parser.add_argument("--n512", action="store_true", help="also run at 512 tones")
    parser.add_argument("--iterations", type=int, default=3)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--no-interference", action="store_true")
    args = parser.parse_args(argv)
    snrs = [0.0, 5.0, 10.0, 15.0, 20.0, 25.0, 30.0]
    sizes = [0, 3] if args.n512 else [0]
    for n_log in sizes:
        accuracy_table(n_log, args.channels, snrs, args.iterations, args.seed)
        if not args.no_interference:
            interference_table(n_log, args.channels, [10.0, 20.0, 30.0], args.iterations, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
