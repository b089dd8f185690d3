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
    args = parser.parse_args(argv)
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
