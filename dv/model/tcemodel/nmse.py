"""Accuracy tables: NMSE against SNR, tap-count agreement and interference."""

import argparse
import math
import sys

import numpy as np

from . import algo
from . import fixed
from . import stim

PROFILE_TAPS = (5, 8, 12)
METHODS = ("ls", "conventional", "double", "fixed")
WEAK_LEVELS = (0.125, 0.2, 0.22, 0.23, 0.24, 0.25, 0.26, 0.28, 0.3, 0.5, 1.0)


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


def detector_packets(n_log, snr, packets, seed, interferers, taps=8):
    """Seeded 4x4 packets; yields the samples with and without the interferer."""
    cfg = algo.Config(n_log=n_log)
    cfg.tone_map = stim.map_words(stim.standard_used(n_log))
    used = np.flatnonzero(cfg.used())
    for index in range(packets):
        # the clean packet does not depend on the interferer
        rng = np.random.default_rng([seed, 77, n_log, int(snr * 10), index, taps])
        cfg.training = stim.random_training(rng)
        response = stim.channel_taps(rng, 4, 4, taps, cfg.size)
        count, level = interferers
        tone_rng = np.random.default_rng([seed, 78, n_log, int(snr * 10), index, count])
        tones = sorted(int(t) for t in tone_rng.choice(used, count, replace=False))
        state = rng.bit_generator.state
        clean = stim.receive(rng, cfg, response, snr, 8.0)
        rng.bit_generator.state = state
        jammed = stim.receive(rng, cfg, response, snr, 8.0, [(tones, level)])
        yield cfg, tones, clean, jammed


def detector_level_table(packets, seed):
    """Flagged share and degradation against the interferer level, double precision."""
    print("Detector against the interferer level: 4x4, four symbols, 8-tap profile, four tones,")
    print("%d channels per point, double precision; degradation in dB against the clean channel"
          % (packets * 16))
    print("%5s %5s %6s %8s %9s %9s" % ("N", "SNR", "level", "flagged", "GAMMA 0", "GAMMA 12"))
    for n_log in (0, 3):
        for snr in (0.0, 10.0, 20.0, 30.0):
            for level in (8.0, 10.0, 12.0, 14.0, 16.0, 20.0):
                errors = dict(clean=0.0, off=0.0, on=0.0)
                power = 0.0
                hit = total = 0
                for cfg, tones, clean, jammed in detector_packets(n_log, snr, packets, seed, (4, level)):
                    used = cfg.used()
                    truth = clean[3].reshape(16, cfg.size)[:, used]
                    power += float(np.sum(np.abs(truth) ** 2))
                    for name, samples, gamma in (("clean", clean, 0), ("off", jammed, 0),
                                                 ("on", jammed, 12)):
                        cfg.gamma = gamma
                        result = algo.estimate_packet(cfg, *samples[:3], double=True)
                        estimate = np.array([link["response"] for link in result["links"]])[:, used]
                        errors[name] += float(np.sum(np.abs(estimate - truth) ** 2))
                        if name == "on":
                            hit += int(result["jammed"][:, tones].sum())
                            total += 4 * len(tones)
                print("%5d %5g %6g %8.3f %+9.2f %+9.2f" % (
                    64 << n_log, snr, level, hit / total,
                    db(errors["off"] / power) - db(errors["clean"] / power),
                    db(errors["on"] / power) - db(errors["clean"] / power)))
    print()


def detector_margin_table(packets, seed):
    """Largest clean-tone and smallest interferer-tone ratios to the censored and neighbour means."""
    print("Detector margin: Ptone over the censored mean (mean), and the smaller of that and Ptone")
    print("over the neighbour mean (both), for clean tones and 20 dB interferer tones (four tones),")
    print("4x4, four symbols, %d packets per profile (5, 8 and 12 taps) and point; a tone is raised"
          % packets)
    print("when both exceeds GAMMA")
    print("%5s %5s %12s %12s %12s" % ("N", "SNR", "clean mean", "clean both", "jammed both"))
    for n_log in (0, 3):
        for snr in (0.0, 10.0, 20.0, 30.0):
            clean_max = clean_both = 0.0
            jammed_min = math.inf
            for taps in PROFILE_TAPS:
                for cfg, tones, clean, jammed in detector_packets(n_log, snr, packets, seed,
                                                                  (4, 20.0), taps):
                    known = np.array([cfg.used()] * 4)
                    for samples, is_jammed in ((clean, False), (jammed, True)):
                        _, figures = fixed.detect(samples[0], samples[1], samples[2], cfg.used(), 4, 12)
                        power = fixed.tone_power(samples[0], samples[1], 4)
                        for r in range(4):
                            figure = figures[r]
                            ratio = power[r] * figure["kept_count"] / figure["kept_sum"]
                            near = np.where(figure["near_sum"] > 0,
                                            power[r] * figure["near_count"]
                                            / np.maximum(figure["near_sum"], 1), 0.0)
                            near[(figure["near_sum"] == 0) & (figure["near_count"] > 0)] = math.inf
                            both = np.minimum(ratio, near)
                            if is_jammed:
                                jammed_min = min(jammed_min, float(both[tones].min()))
                            else:
                                clean_max = max(clean_max, float(ratio[known[r]].max()))
                                clean_both = max(clean_both, float(both[known[r]].max()))
            print("%5d %5g %12.2f %12.2f %12.2f" % (64 << n_log, snr, clean_max, clean_both,
                                                     jammed_min))
    print()


def detector_width_table(packets, seed):
    """Flagged share against the number of 20 dB interferer tones, at 10 dB SNR."""
    print("Detector against the number of 20 dB interferer tones, 10 dB SNR, %d packets per point"
          % packets)
    print("%5s %6s %8s" % ("N", "tones", "flagged"))
    for n_log, counts in ((0, (4, 8, 10, 12, 16)), (3, (4, 16, 32, 64))):
        for count in counts:
            hit = total = 0
            for cfg, tones, _, jammed in detector_packets(n_log, 10.0, packets, seed, (count, 20.0)):
                flags, _ = fixed.detect(jammed[0], jammed[1], jammed[2], cfg.used(), 4, 12)
                hit += int(flags[:, tones].sum())
                total += 4 * count
            print("%5d %6d %8.3f" % (64 << n_log, count, hit / total))
    print()


def detector_clean_table(packets, seed):
    """Clean tones flagged per antenna, per stream and symbol count, profile, size and SNR."""
    print("Detector on clean channels: 4 antennas, %d packets per point (%d antennas), GAMMA 12,"
          % (packets, 4 * packets))
    print("shared flags; flagged: clean antenna tones flagged, of all known antenna tones;")
    print("antennas: antennas with at least one flagged tone")
    print("%5s %4s %4s %7s %5s %10s %8s %9s" % ("N", "Nsym", "Nss", "profile", "SNR", "tones",
                                              "flagged", "antennas"))
    totals = {}
    for n_log in (0, 3):
        for nsym, nss in ((4, 1), (4, 2), (4, 4), (1, 1), (2, 2)):
            cfg = algo.Config(n_log=n_log, nss=nss, nsym=nsym)
            cfg.tone_map = stim.map_words(stim.standard_used(n_log))
            for taps in PROFILE_TAPS:
                for snr in (0.0, 5.0, 10.0, 15.0, 20.0, 25.0, 30.0):
                    flagged = antennas = tones = 0
                    for index in range(packets):
                        rng = np.random.default_rng([seed, 81, n_log, nsym, nss, taps, int(snr), index])
                        cfg.training = stim.random_training(rng)
                        response = stim.channel_taps(rng, 4, nss, taps, cfg.size)
                        yi, yq, erase, _ = stim.receive(rng, cfg, response, snr, 8.0)
                        flags, _ = fixed.detect(yi, yq, erase, cfg.used(), nsym, 12)
                        flagged += int(flags.sum())
                        antennas += int(flags.any(axis=1).sum())
                        tones += 4 * int(cfg.used().sum())
                    key = (64 << n_log, nsym, nss)
                    total = totals.setdefault(key, [0, 0, 0])
                    total[0] += tones
                    total[1] += flagged
                    total[2] += antennas
                    print("%5d %4d %4d %7d %5g %10d %8d %9d" % (64 << n_log, nsym, nss, taps, snr,
                                                              tones, flagged, antennas))
    print("Totals over the three profiles and seven SNR points:")
    for (size, nsym, nss), (tones, flagged, antennas) in totals.items():
        print("%5d %4d %4d %10d antenna tones, %d flagged, %d of %d antennas with a flag"
              % (size, nsym, nss, tones, flagged, antennas, 4 * 21 * packets))
    print()


def detector_equal_tap_table(seed):
    """Clean tones flagged on channels of equal in-phase taps, one stream, four symbols."""
    print("Detector on equal-tap channels: one stream, four symbols, taps of equal amplitude and phase,")
    print("tone rms at full scale / 8, one antenna; flagged tones without noise and at 30 dB, and the")
    print("bit-accurate NMSE in dB at 30 dB with GAMMA 0 and 12")
    print("%5s %5s %8s %8s %8s %8s" % ("N", "taps", "no noise", "30 dB", "GAMMA 0", "GAMMA 12"))
    for n_log in (0, 3):
        cfg = algo.Config(n_log=n_log, nss=1, nsym=4, nrx=1)
        cfg.tone_map = stim.map_words(stim.standard_used(n_log))
        cfg.training = stim.random_training(np.random.default_rng([seed, 82]))
        size = cfg.size
        used = cfg.used()
        for taps in sorted({1, 2, 4, 8, 12, 16, size // 16, size // 8, size // 4}):
            response = np.zeros((1, 1, size), dtype=complex)
            response[0, 0, :taps] = 1.0 / np.sqrt(taps)
            cells = []
            for snr in (300.0, 30.0):
                rng = np.random.default_rng([seed, 83, n_log, taps])
                yi, yq, erase, truth = stim.receive(rng, cfg, response, snr, 8.0)
                flags, _ = fixed.detect(yi[:, :1], yq[:, :1], erase[:, :1], cfg.used(), 4, 12)
                cells.append(int(flags.sum()))
            truth = truth[0, 0, used]
            for gamma in (0, 12):
                cfg.gamma = gamma
                link = algo.estimate_packet(cfg, yi, yq, erase)["links"][0]
                estimate = (link["out_i"] + 1j * link["out_q"]) * 2.0 ** -cfg.out_scale
                cells.append(db(np.sum(np.abs(estimate[used] - truth) ** 2) / np.sum(np.abs(truth) ** 2)))
            print("%5d %5d %8d %8d %8.2f %8.2f" % (size, taps, *cells))
    print()


def detector_interferer_table(packets, seed):
    """Interferer tones flagged, same level or Rayleigh-faded per antenna, own and shared flags."""
    print("Detector on four 20 dB interferer tones, 4x4, four symbols, 8-tap profile, %d packets"
          % packets)
    print("per point (%d interferer antenna tones); own: each antenna's own flags, shared: after"
          % (16 * packets))
    print("sharing; false: other antenna tones flagged after sharing")
    print("%5s %5s %7s %9s %8s %8s %8s" % ("N", "SNR", "fading", "tones", "own", "shared", "false"))
    for n_log in (0, 3):
        cfg = algo.Config(n_log=n_log)
        cfg.tone_map = stim.map_words(stim.standard_used(n_log))
        used = np.flatnonzero(cfg.used())
        for snr in (0.0, 10.0, 30.0):
            for faded in (False, True):
                for adjacent in (False, True):
                    own = shared = false = 0
                    for index in range(packets):
                        rng = np.random.default_rng([seed, 84, n_log, int(snr), faded, adjacent, index])
                        cfg.training = stim.random_training(rng)
                        response = stim.channel_taps(rng, 4, 4, 8, cfg.size)
                        if adjacent:
                            first = int(rng.integers(0, len(used) - 3))
                            tones = [int(k) for k in used[first:first + 4]]
                        else:
                            tones = sorted(int(k) for k in rng.choice(used, 4, replace=False))
                        yi, yq, erase, _ = stim.receive(rng, cfg, response, snr, 8.0, [(tones, 20.0)],
                                                        faded=faded)
                        flags, figures = fixed.detect(yi, yq, erase, cfg.used(), 4, 12)
                        own += sum(int(figure["own"][tones].sum()) for figure in figures)
                        shared += int(flags[:, tones].sum())
                        false += int(flags.sum()) - int(flags[:, tones].sum())
                    print("%5d %5g %7s %9s %8d %8d %8d" % (
                        64 << n_log, snr, "Rayleigh" if faded else "none",
                        "adjacent" if adjacent else "random", own, shared, false))
    print()


def detector_erasure_table(packets, seed):
    """Flags with erased samples, at every size, four 20 dB interferer tones."""
    print("Detector with erase flags: each sample erased with the given probability, four 20 dB")
    print("interferer tones, 8-tap profile, SNR drawn from 0, 10, 20 and 30 dB, %d packets per point"
          % packets)
    print("%5s %7s %10s %10s %8s" % ("N", "erased", "jammed", "flagged", "others"))
    for n_log in range(4):
        for share in (0.0, 0.025, 0.075):
            cfg = algo.Config(n_log=n_log)
            cfg.tone_map = stim.map_words(stim.standard_used(n_log))
            used = np.flatnonzero(cfg.used())
            jammed_known = hit = others = 0
            for index in range(packets):
                rng = np.random.default_rng([seed, 80, n_log, int(share * 1000), index])
                cfg.training = stim.random_training(rng)
                response = stim.channel_taps(rng, 4, 4, 8, cfg.size)
                tones = sorted(int(t) for t in rng.choice(used, 4, replace=False))
                snr = float(rng.choice([0.0, 10.0, 20.0, 30.0]))
                erase = rng.random((4, 4, cfg.size)) < share
                yi, yq, erase, _ = stim.receive(rng, cfg, response, snr, 8.0, [(tones, 20.0)],
                                                erase=erase)
                flags, _ = fixed.detect(yi, yq, erase, cfg.used(), 4, 12)
                known = cfg.used()[None, :] & ~erase.any(axis=0)
                interferer = np.zeros(cfg.size, dtype=bool)
                interferer[tones] = True
                jammed_known += int((known & interferer).sum())
                hit += int((flags & interferer).sum())
                others += int((flags & ~interferer).sum())
            print("%5d %6.1f%% %10d %10d %8d" % (64 << n_log, 100 * share, jammed_known, hit, others))
    print("  jammed: interferer tones known after ingest; flagged: those flagged; others: other tones flagged")
    print()


def weak_antenna_table(packets, seed):
    """Tones raised by a nearly silent antenna, and what the shared flags take from the others."""
    print("Detector with a nearly silent antenna: 4x4, four symbols, 8-tap profile at 30 dB on")
    print("antennas 0 to 2, antenna 3 replaced by Gaussian noise of the given rms in I and in Q,")
    print("rounded to integers, GAMMA 12, %d packets per point" % packets)
    print("%5s %6s %8s %8s %7s %7s %8s %9s" % ("N", "rms", "packets", "raised", "share", "tones",
                                              "taken", "cost dB"))
    for n_log in (0, 3):
        cfg = algo.Config(n_log=n_log)
        cfg.tone_map = stim.map_words(stim.standard_used(n_log))
        used = cfg.used()
        figures = {level: dict(antennas=0, tones=0, taken=0, weak=0.0, plain=0.0, power=0.0)
                   for level in WEAK_LEVELS}
        for index in range(packets):
            # every level scales the same draws, on the same channels
            rng = np.random.default_rng([seed, 85, n_log, index])
            cfg.training = stim.random_training(rng)
            response = stim.channel_taps(rng, 4, 4, 8, cfg.size)
            yi, yq, erase, truth = stim.receive(rng, cfg, response, 30.0, 8.0)
            draws = rng.standard_normal((2, cfg.nsym, cfg.size))
            plain_flags, _ = fixed.detect(yi, yq, erase, used, cfg.nsym, cfg.gamma)
            plain_error = None
            truth = truth.reshape(16, cfg.size)[:12, used]
            for level in WEAK_LEVELS:
                weak_i, weak_q = yi.copy(), yq.copy()
                weak_i[:, 3] = np.rint(level * draws[0])
                weak_q[:, 3] = np.rint(level * draws[1])
                flags, detail = fixed.detect(weak_i, weak_q, erase, used, cfg.nsym, cfg.gamma)
                figure = figures[level]
                figure["antennas"] += int(detail[3]["own"].any())
                figure["tones"] += int(detail[3]["own"].sum())
                figure["taken"] += int(flags[:3].sum()) - int(plain_flags[:3].sum())
                if np.array_equal(flags[:3], plain_flags[:3]):
                    continue

                # links of antennas 0 to 2 differ only by the shared flags
                if plain_error is None:
                    result = algo.estimate_packet(cfg, yi, yq, erase, double=True)
                    estimate = np.array([link["response"] for link in result["links"][:12]])
                    plain_error = float(np.sum(np.abs(estimate[:, used] - truth) ** 2))
                result = algo.estimate_packet(cfg, weak_i, weak_q, erase, double=True)
                estimate = np.array([link["response"] for link in result["links"][:12]])
                figure["weak"] += float(np.sum(np.abs(estimate[:, used] - truth) ** 2))
                figure["plain"] += plain_error
                figure["power"] += float(np.sum(np.abs(truth) ** 2))
        for level in WEAK_LEVELS:
            figure = figures[level]
            cost = "%+9.2f" % (db(figure["weak"]) - db(figure["plain"])) if figure["power"] else "%9s" % "-"
            print("%5d %6.3f %8d %8d %6.1f%% %7d %8d %s" % (
                cfg.size, level, packets, figure["antennas"], 100.0 * figure["antennas"] / packets,
                figure["tones"], figure["taken"], cost))
    print("  raised: packets whose antenna 3 raises a tone; tones: tones it raises; taken: tones")
    print("  flagged on antennas 0 to 2 that they do not flag with antenna 3 at full signal")
    print("  cost: NMSE of the links of antennas 0 to 2 less the same at full signal, over the packets")
    print("  that lose a tone, double precision ('-' where no packet loses one)")
    print()


def noise_alone_table(packets, seed):
    """False flags per tone on antennas that carry noise alone, per symbol count."""
    print("Detector on noise alone: four antennas of Gaussian noise at 64 LSB rms in I and in Q,")
    print("GAMMA 12, %d packets per point; raised: antenna tones raised by their own antenna;"
          % packets)
    print("flagged: antenna tones flagged after sharing; rates per antenna tone")
    print("%5s %4s %10s %7s %10s %7s %10s" % ("N", "Nsym", "tones", "raised", "rate", "flagged",
                                            "rate"))
    for n_log in (0, 3):
        for nsym in (1, 2, 4):
            cfg = algo.Config(n_log=n_log, nsym=nsym)
            cfg.tone_map = stim.map_words(stim.standard_used(n_log))
            tones = raised = flagged = 0
            for index in range(packets):
                rng = np.random.default_rng([seed, 87, n_log, nsym, index])
                yi, yq, erase = stim.noise_only(rng, cfg)
                flags, detail = fixed.detect(yi, yq, erase, cfg.used(), nsym, cfg.gamma)
                raised += sum(int(figure["own"].sum()) for figure in detail)
                flagged += int(flags.sum())
                tones += 4 * int(cfg.used().sum())
            print("%5d %4d %10d %7d %10.2e %7d %10.2e" % (cfg.size, nsym, tones, raised,
                                                          raised / tones, flagged, flagged / tones))
    print()


SHARES = ("flagged", "NOISE_ONLY", "LONG", "EXCESS", "clamped")


def decision_point(cfg, packets, key, channel, snr, rms=64.0):
    """Flag shares, mean tap count and NMSE over the links of seeded 4x4 packets, per mode.

    Without a channel every sample is Gaussian noise of `rms` in I and in Q.
    """
    used = cfg.used()
    figures = {mode: dict(links=0, taps=0, error=0.0, power=0.0, **dict.fromkeys(SHARES, 0))
               for mode in ("double", "fixed")}
    for index in range(packets):
        rng = np.random.default_rng([*key, index])
        cfg.training = stim.random_training(rng)
        if channel is None:
            yi, yq, erase = stim.noise_only(rng, cfg, rms)
        else:
            yi, yq, erase, truth = stim.receive(rng, cfg, channel(rng, cfg.size), snr, 8.0)
            truth = truth.reshape(16, cfg.size)[:, used]
        for mode, figure in figures.items():
            result = algo.estimate_packet(cfg, yi, yq, erase, double=mode == "double")
            for link in result["links"]:
                flags = link["flags"]
                figure["links"] += 1
                figure["taps"] += link["taps"]
                figure["flagged"] += int(flags != 0)
                figure["NOISE_ONLY"] += int(bool(flags & fixed.FLAG_NOISE_ONLY)
                                            and link["taps"] == cfg.lmin)
                figure["LONG"] += int(bool(flags & fixed.FLAG_LONG) and link["taps"] == cfg.cp)
                figure["EXCESS"] += int(bool(flags & fixed.FLAG_EXCESS))
                figure["clamped"] += int(bool(flags & (fixed.FLAG_LONG | fixed.FLAG_EXCESS))
                                         and link["taps"] == cfg.cp)
            if channel is None:
                continue
            if mode == "double":
                estimate = np.array([link["response"] for link in result["links"]])
            else:
                estimate = np.array([link["out_i"] + 1j * link["out_q"] for link in result["links"]])
                estimate = estimate * 2.0 ** -cfg.out_scale
            figure["error"] += float(np.sum(np.abs(estimate[:, used] - truth) ** 2))
            figure["power"] += float(np.sum(np.abs(truth) ** 2))
    for figure in figures.values():
        links = figure["links"]
        figure.update({name: 100.0 * figure[name] / links for name in SHARES}, taps=figure["taps"] / links,
                      nmse="%.2f" % db(figure["error"] / figure["power"]) if figure["power"] else "-")
    return figures


def cells(figures, names):
    return [figures[mode][name] for mode in ("double", "fixed") for name in names]


def decision_config(n_log, cp_eighth, precursor=0, used=None):
    cfg = algo.Config(n_log=n_log, cp_eighth=cp_eighth, precursor=precursor)
    cfg.tone_map = stim.map_words(stim.standard_used(n_log) if used is None else used)
    return cfg


def rayleigh(delays, powers=None):
    return lambda rng, size: stim.channel_taps(rng, 4, 4, 0, size, delays=delays, powers=powers)


def long_channel_table(packets, seed):
    """Links flagged on channels longer than the prefix, both arithmetic modes."""
    print("Channels longer than the prefix: 4x4, four symbols, registers at reset, %d packets"
          % packets)
    print("(%d links) per point; LONG: links flagged LONG with L = CP, clamped: links flagged LONG"
          % (16 * packets))
    print("or EXCESS with L = CP, flagged: links with any flag, all in percent; L: mean tap count")
    print("%5s %4s %4s %-8s %-24s %4s | %6s %7s %7s %6s | %6s %7s %7s %6s" % (
        "N", "CP", "P", "map", "channel", "SNR", "LONG", "clamped", "flagged", "L",
        "LONG", "clamped", "flagged", "L"))
    print("%54s | %-29s | %s" % ("", "double", "bit-accurate"))
    fixed_power = ("1, 0.2, 0.25 @ 0, 10, 20",
                   lambda rng, size: stim.channel_taps(rng, 4, 4, 1, size, equal=True,
                                                       extra=[(10, 0.2 ** 0.5), (20, 0.5)]))
    both = (10.0, 30.0)
    points = []
    for n_log, cp in ((0, 16), (0, 8), (3, 128)):
        equal = 3 * cp // 2
        late = [0, 1, 2, 3] + list(range(cp + 4, cp + 8))
        for precursor in (0, cp) if n_log == 0 else (0,):
            points.append((n_log, cp, precursor, None, "%d equal @ 0-%d" % (equal, equal - 1),
                           rayleigh(range(equal)), both))
            points.append((n_log, cp, precursor, None, "4 + 4 @ 0-3, %d-%d" % (cp + 4, cp + 7),
                           rayleigh(late, [2] * 4 + [1] * 4), both))
    points.append((0, 16, 0, None, *fixed_power, both))

    # channels that fill much of the symbol
    for n_log, cp, used, taps, snrs in ((0, 16, None, 40, both), (0, 8, None, 32, both),
                                        (3, 64, "band", 256, both), (3, 128, "band", 320, (10.0,))):
        points.append((n_log, cp, 0, used, "%d equal @ 0-%d" % (taps, taps - 1),
                       rayleigh(range(taps)), snrs))

    # the same, with the precursor window open
    for n_log, cp, used in ((0, 16, None), (3, 128, "band")):
        for taps in (2 * cp, 5 * cp // 2):
            for precursor in (cp // 2, cp):
                points.append((n_log, cp, precursor, used, "%d equal @ 0-%d" % (taps, taps - 1),
                               rayleigh(range(taps)), both))

    # channels that reach into both floor regions
    for n_log, cp, used in ((0, 16, None), (3, 128, "band")):
        for taps in (3 * cp, 7 * cp // 2):
            points.append((n_log, cp, 0, used, "%d equal @ 0-%d" % (taps, taps - 1),
                           rayleigh(range(taps)), both))

    # a wrapped tap as strong as the main tap, and a channel wholly in the precursor window
    for n_log, cp, precursor in ((0, 16, 0), (0, 16, 16), (3, 128, 0)):
        points.append((n_log, cp, precursor, None, "2 equal @ -1, 0", rayleigh([-1, 0]), both))
    points.append((0, 16, 16, None, "3 equal @ -8 to -6", rayleigh(range(-8, -5)), both))

    # a late cluster as strong as the main tap
    for n_log, start, count in ((0, 46, 5), (1, 96, 16)):
        delays = [0] + list(range(start, start + count))
        points.append((n_log, 16 << n_log, 0, None,
                       "1 + %d @ 0, %d-%d" % (count, start, start + count - 1),
                       rayleigh(delays, [count] + [1] * count), (0.0, 30.0)))

    row = "%5d %4d %4d %-8s %-24s %4g | %6.1f %7.1f %7.1f %6.2f | %6.1f %7.1f %7.1f %6.2f"
    for number, (n_log, cp, precursor, used, label, channel, snrs) in enumerate(points):
        tones = band_map(64 << n_log, 6, 250) if used == "band" else None
        cfg = decision_config(n_log, cp == 8 << n_log, precursor, tones)
        for snr in snrs:
            figures = decision_point(cfg, packets, [seed, 90, number, int(snr)], channel, snr)
            print(row % (cfg.size, cp, precursor, used or "standard", label, snr,
                         *cells(figures, ("LONG", "clamped", "flagged", "taps"))))
    print("  band: tones 6 to 250 and 262 to 506 used; equal: Rayleigh taps of equal mean power;")
    print("  taps before 0 sit at the end of the response")
    print()


def short_channel_table(packets, seed):
    """Flags, tap count and NMSE on clean short channels and on noise alone."""
    print("Clean short channels: 4x4, four symbols, standard map, registers at reset, %d packets"
          % packets)
    print("(%d links) per point; links flagged NOISE_ONLY with L = Lmin, LONG with L = CP and EXCESS"
          % (16 * packets))
    print("in percent, mean L and NMSE in dB")
    print("%5s %4s %4s %4s | %5s %5s %5s %6s %7s | %5s %5s %5s %6s %7s" % (
        "N", "CP", "taps", "SNR", "NOISE", "LONG", "EXC", "L", "NMSE",
        "NOISE", "LONG", "EXC", "L", "NMSE"))
    print("%20s | %-32s | %s" % ("", "double", "bit-accurate"))
    row = "%5s %4s %4s %4s | %5.1f %5.1f %5.1f %6.2f %7s | %5.1f %5.1f %5.1f %6.2f %7s"
    names = ("NOISE_ONLY", "LONG", "EXCESS", "taps", "nmse")
    for n_log in range(4):
        for cp_eighth in (False, True):
            cfg = decision_config(n_log, cp_eighth)
            for taps in PROFILE_TAPS:
                for snr in (0.0, 5.0, 10.0, 20.0, 30.0):
                    key = [seed, 91, n_log, cp_eighth, taps, int(snr)]
                    channel = lambda rng, size, taps=taps: stim.channel_taps(rng, 4, 4, taps, size)
                    figures = decision_point(cfg, packets, key, channel, snr)
                    print(row % (cfg.size, cfg.cp, taps, int(snr), *cells(figures, names)))
    for n_log in (0, 3):
        for cp_eighth in (False, True):
            cfg = decision_config(n_log, cp_eighth)
            figures = decision_point(cfg, packets, [seed, 92, n_log, cp_eighth], None, None)
            print(row % (cfg.size, cfg.cp, "-", "-", *cells(figures, names)))
    print("P = CP, on the same draws as the rows with P = 0 above")
    for n_log in range(4):
        for cp_eighth in (False, True):
            cfg = decision_config(n_log, cp_eighth, (8 if cp_eighth else 16) << n_log)
            for taps in PROFILE_TAPS:
                for snr in (0.0, 5.0, 10.0, 20.0, 30.0):
                    key = [seed, 91, n_log, cp_eighth, taps, int(snr)]
                    channel = lambda rng, size, taps=taps: stim.channel_taps(rng, 4, 4, taps, size)
                    figures = decision_point(cfg, packets, key, channel, snr)
                    print(row % (cfg.size, cfg.cp, taps, int(snr), *cells(figures, names)))
    print("  rows without taps or SNR: Gaussian noise alone at 64 LSB rms in I and in Q")
    print("  a link carries one flag at most, so the rest of the links carry none")
    print()


def mean_power_table(packets, seed):
    """Tap decision on the exponential profiles with every tap at its mean power, at low SNR."""
    print("Profiles at mean tap power: every tap of the 5-, 8- and 12-tap profiles at its mean")
    print("power with a random phase, 4x4, four symbols, standard map, CP = N/4, registers at reset")
    print("but P, %d packets (%d links) per point; NOISE: links flagged NOISE_ONLY with L = Lmin,"
          % (packets, 16 * packets))
    print("clamped: LONG or EXCESS with L = CP, none: no flag, all in percent; mean L and NMSE in dB")
    print("%5s %4s %4s %4s %4s | %5s %7s %5s %6s %7s | %5s %7s %5s %6s %7s" % (
        "N", "CP", "P", "taps", "SNR", "NOISE", "clamped", "none", "L", "NMSE",
        "NOISE", "clamped", "none", "L", "NMSE"))
    print("%25s | %-34s | %s" % ("", "double", "bit-accurate"))
    row_format = "%5d %4d %4d %4d %4d | %5.1f %7.1f %5.1f %6.2f %7s | %5.1f %7.1f %5.1f %6.2f %7s"
    for n_log in (0, 3):
        cp = 16 << n_log
        for precursor in (0, cp):
            cfg = decision_config(n_log, False, precursor)
            for taps in PROFILE_TAPS:
                for snr in (0.0, 5.0):
                    # P = 0 and P = CP see the same draws
                    key = [seed, 96, n_log, taps, int(snr)]
                    channel = lambda rng, size, taps=taps: stim.channel_taps(rng, 4, 4, taps, size,
                                                                             mean_power=True)
                    figures = decision_point(cfg, packets, key, channel, snr)
                    row = []
                    for mode in ("double", "fixed"):
                        figure = figures[mode]
                        row += [figure["NOISE_ONLY"], figure["clamped"], 100.0 - figure["flagged"],
                                figure["taps"], figure["nmse"]]
                    print(row_format % (cfg.size, cp, precursor, taps, int(snr), *row))
    print()


def noise_decision_table(packets, seed):
    """Tap decision on noise alone at 200 LSB rms, both prefixes and precursor windows."""
    print("Noise alone: Gaussian noise at 200 LSB rms in I and in Q on every sample, 4x4, four")
    print("symbols, standard map, registers at reset but P, %d packets (%d links) per point;"
          % (packets, 16 * packets))
    print("NOISE: links flagged NOISE_ONLY with L = Lmin, other: every other outcome, of which LONG")
    print("or EXCESS with L = CP (clamped) and no flag (none), all in percent")
    print("%5s %4s %4s | %6s %6s %7s %6s | %6s %6s %7s %6s" % (
        "N", "CP", "P", "NOISE", "other", "clamped", "none", "NOISE", "other", "clamped", "none"))
    print("%15s | %-28s | %s" % ("", "double", "bit-accurate"))
    for n_log in (0, 3):
        for cp_eighth in (False, True):
            cp = (8 if cp_eighth else 16) << n_log
            for precursor in (0, cp):
                cfg = decision_config(n_log, cp_eighth, precursor)
                key = [seed, 95, n_log, cp_eighth, precursor]
                figures = decision_point(cfg, packets, key, None, None, 200.0)
                row = []
                for mode in ("double", "fixed"):
                    figure = figures[mode]
                    row += [figure["NOISE_ONLY"], 100.0 - figure["NOISE_ONLY"], figure["clamped"],
                            100.0 - figure["flagged"]]
                print("%5d %4d %4d | %6.1f %6.1f %7.1f %6.1f | %6.1f %6.1f %7.1f %6.1f" % (
                    cfg.size, cp, precursor, *row))
    print()


def band_map(size, first, last):
    """Tones first to last and their mirror images used, the rest null."""
    used = np.zeros(size, dtype=bool)
    used[first:last + 1] = True
    used[size - last:size - first + 1] = True
    return used


def noise_table(packets, seed):
    """Header noise variance against the noise added by the stimulus, bit-accurate."""
    print("Antenna noise variance: 4x4, four symbols, registers at reset, bit-accurate, %d packets"
          % packets)
    print("(%d antennas) per point; the header variance over the noise power added per sample,"
          % (4 * packets))
    print("as the ratio of the means and for the smallest and largest antenna, in dB")
    print("%5s %-15s %4s %4s %7s %7s %7s" % ("N", "used tones", "taps", "SNR", "mean", "min", "max"))
    points = [(0, stim.standard_used(0), "1-26, 38-63", taps, snr)
              for taps, snr in ((12, 20.0), (12, 30.0), (8, 30.0))]
    points += [(3, band_map(512, 6, 250), "6-250, 262-506", taps, 30.0) for taps in PROFILE_TAPS]
    for n_log, used, label, taps, snr in points:
        cfg = algo.Config(n_log=n_log)
        cfg.tone_map = stim.map_words(used)
        added = (stim.FULL_SCALE / 8.0) ** 2 / 10 ** (snr / 10)
        ratios = []
        for index in range(packets):
            rng = np.random.default_rng([seed, 93, n_log, taps, int(snr), index])
            cfg.training = stim.random_training(rng)
            response = stim.channel_taps(rng, 4, 4, taps, cfg.size)
            yi, yq, erase, _ = stim.receive(rng, cfg, response, snr, 8.0)
            result = algo.estimate_packet(cfg, yi, yq, erase)
            ratios += [fixed.float_value(value) / added for value in result["noise"]]
        print("%5d %-15s %4d %4g %7.2f %7.2f %7.2f" % (
            cfg.size, label, taps, snr, db(np.mean(ratios)), db(min(ratios)), db(max(ratios))))
    print("  the added noise is 256^2 / 10^(SNR/10) per complex sample, before rounding to integers")
    print()


def offset_table(packets, seed):
    """NMSE, tap count and flags against the timing of the first path, bit-accurate."""
    print("Timing offset: N = 64, 4x4, four symbols, registers at reset but P, 30 dB, %d packets"
          % packets)
    print("(%d links) per point; Rayleigh taps at d, d + 1 and d + 2 with mean powers 1, e^-2.5"
          % (16 * packets))
    print("and e^-5, taps before 0 at the end of the response; bit-accurate NMSE in dB on the used")
    print("tones, mean L and links with any flag in percent; both maps see the same draws")
    print("%4s %4s | %7s %6s %7s | %7s %6s %7s" % (
        "d", "P", "NMSE", "L", "flagged", "NMSE", "L", "flagged"))
    print("%9s | %-22s | %s" % ("", "standard map", "every tone used"))
    powers = np.exp(-2.5 * np.arange(3))
    for number, delay in enumerate((0, -2, -3, 2, 3, 5)):
        precursor = 4 if delay < 0 else 0
        channel = rayleigh(range(delay, delay + 3), powers)
        row = []
        for used in (stim.standard_used(0), np.ones(64, dtype=bool)):
            cfg = algo.Config(precursor=precursor)
            cfg.tone_map = stim.map_words(used)
            figure = decision_point(cfg, packets, [seed, 94, number], channel, 30.0)["fixed"]
            row += [figure["nmse"], figure["taps"], figure["flagged"]]
        print("%+4d %4d | %7s %6.2f %7.1f | %7s %6.2f %7.1f" % (delay, precursor, *row))
    print()


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=20)
    parser.add_argument("--n512", action="store_true", help="also run at 512 tones")
    parser.add_argument("--iterations", type=int, default=3)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--no-interference", action="store_true")
    parser.add_argument("--detector", action="store_true",
                        help="only the jammed-tone detector tables, with --channels packets per point")
    parser.add_argument("--weak-antenna", action="store_true",
                        help="only the tables of antennas without signal (nearly silent, and noise "
                             "alone), with --channels packets per point")
    parser.add_argument("--long", action="store_true",
                        help="only the tap-decision tables (channels longer than the prefix, clean "
                             "short channels, profiles at mean tap power and noise alone), with "
                             "--channels links per point")
    parser.add_argument("--offset", action="store_true",
                        help="only the tables of the antenna noise variance and of timing offsets, "
                             "with --channels links per point")
    args = parser.parse_args(argv)
    if args.long:
        packets = max(1, -(-args.channels // 16))
        long_channel_table(packets, args.seed)
        short_channel_table(packets, args.seed)
        mean_power_table(packets, args.seed)
        noise_decision_table(packets, args.seed)
        return 0
    if args.offset:
        packets = max(1, -(-args.channels // 16))
        noise_table(packets, args.seed)
        offset_table(packets, args.seed)
        return 0
    if args.weak_antenna:
        weak_antenna_table(args.channels, args.seed)
        noise_alone_table(args.channels, args.seed)
        return 0
    if args.detector:
        packets = max(1, -(-args.channels // 16))
        detector_level_table(packets, args.seed)
        detector_margin_table(packets, args.seed)
        detector_width_table(packets, args.seed)
        detector_clean_table(4 * packets, args.seed)
        detector_equal_tap_table(args.seed)
        detector_interferer_table(4 * packets, args.seed)
        detector_erasure_table(4 * packets, args.seed)
        return 0
    snrs = [0.0, 5.0, 10.0, 15.0, 20.0, 25.0, 30.0]
    sizes = [0, 3] if args.n512 else [0]
    for n_log in sizes:
        accuracy_table(n_log, args.channels, snrs, args.iterations, args.seed)
        if not args.no_interference:
            interference_table(n_log, args.channels, [10.0, 20.0, 30.0], args.iterations, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
