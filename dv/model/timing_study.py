#!/usr/bin/env python3
"""Timing-recovery figures on the floating-point model: use case 3, lock loss per decision device,
and the clean stretch that a data pull-in needs, and the first lock window after acquisition."""

import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_plant_model as plant  # noqa: E402
import kr_signal_model as signal_model  # noqa: E402

OFFSETS_PPM = (2000, -2000)
JITTER_PCT = 2.0
CHUNK = 50
# RMS error of a zone word written back by an earlier read, in codes per word
ZONE_NOISE = 0.02

# Use case 3: 24 phases across the bit and 8 next to half a bit, at each offset
UC3_PHASES = np.concatenate([np.arange(24) / 24.0 - 0.5,
                             [0.49, 0.495, 0.499, 0.4999, -0.49, -0.495, -0.499, -0.4999]])
UC3_LIMIT = 0.03
UC3_FIRST, UC3_LAST = 128, 191

# Asperity pull-in: an asperity over record bits PULLIN_FIRST onward, ending this many bits
# before SM2
SM2_BIT = signal_model.PREAMBLE_BITS + 24 + 1152
PULLIN_FIRST = -32
PULLIN_STRETCHES = (128, 256, 512, 768, 1024, 1152)

_profile = {}


def default_profile():
    if "profile" not in _profile:
        _profile["profile"] = signal_model.profile_with_equalizer()[0]
    return _profile["profile"]


def read_points(path):
    """SNRs of the three operating points from the operating-point run's output."""
    points = []
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                words = line.split()
                points.append((float(words[0]), float(words[1])))
    return points


def uc3(args):
    """Use case 3 sweep, noise-free and with 2% jitter. Every jittered run has a plant seed of
    its own, so each one sees its own jitter; --draws repeats the jittered sweep with new seeds."""
    profile = default_profile()
    failed = 0
    print(f"use case 3: RMS over preamble bits {UC3_FIRST} to {UC3_LAST}, limit {100 * UC3_LIMIT:.0f}% T")
    phases = np.tile(UC3_PHASES, len(OFFSETS_PPM))
    offsets = np.repeat(np.asarray(OFFSETS_PPM, dtype=np.float64), len(UC3_PHASES))
    for jitter, draws in ((0.0, 1), (JITTER_PCT, args.draws)):
        config = plant.PlantConfig(jitter_pct=jitter)
        values = []
        for draw in range(draws):
            seeds = None if jitter == 0.0 else args.seed * 100003 + draw * len(phases) + np.arange(len(phases))
            sampler = signal_model.Sampler(signal_model.sector_record(), config=config, start_phase=phases,
                                           freq_ppm=offsets, cycles=40, seeds=seeds)
            rms = signal_model.run_loop(sampler, profile, device=args.device).rms(UC3_FIRST, UC3_LAST)
            for phase, offset, value in zip(phases, offsets, rms):
                if value >= UC3_LIMIT and args.verbose:
                    print(f"  jitter {jitter:.0f}%  draw {draw}  phase {phase:+.4f} T  {offset:+.0f} ppm  "
                          f"{100 * value:.2f}% T")
            print(f"jitter {jitter:.0f}%, draw {draw}: {len(rms)} runs, {np.count_nonzero(rms >= UC3_LIMIT)} at "
                  f"or above the limit, median {100 * np.median(rms):.2f}% T, worst {100 * rms.max():.2f}% T")
            values.append(rms)
        rms = np.concatenate(values)
        if draws > 1:
            print(f"jitter {jitter:.0f}%, all draws: {len(rms)} runs, {np.count_nonzero(rms >= UC3_LIMIT)} at or "
                  f"above the limit, median {100 * np.median(rms):.2f}% T, 90th percentile "
                  f"{100 * np.percentile(rms, 90):.2f}% T, worst {100 * rms.max():.2f}% T")
        failed += np.count_nonzero(rms >= UC3_LIMIT)
    return 1 if failed else 0


def zone_frequency(ppm, rng, count):
    """The zone word of an earlier read: the true drift in codes per word, off by the tracking
    noise of that read."""
    drift = ppm * 1e-6 * signal_model.LANES * signal_model.CODES_PER_BIT
    return drift + rng.normal(0.0, ZONE_NOISE, count)


def lock_chunk(job):
    """Lock losses of one chunk of sectors from random phases with 2% jitter, cold or with the
    zone frequency known."""
    device, snr_db, ppm, first, count, seed, warm = job
    profile = default_profile()
    rng = np.random.default_rng([seed, first, int(ppm) + 100000])
    records = np.array([signal_model.sector_record(seed=seed * 100003 + first + index)
                        for index in range(count)])
    config = plant.PlantConfig(jitter_pct=JITTER_PCT, awgn_on=1, snr_db=snr_db)
    cycles = signal_model.SECTOR_BITS // signal_model.LANES + 2
    sampler = signal_model.Sampler(records, config=config, start_phase=rng.uniform(-0.5, 0.5, count),
                                   freq_ppm=np.full(count, float(ppm)), cycles=cycles,
                                   seeds=rng.integers(1, 1 << 31, count))
    zone = zone_frequency(ppm, rng, count) if warm else None
    result = signal_model.run_loop(sampler, profile, device=device, zone_frequency=zone)
    lost, worst, slip = result.lock_lost()
    tracked = result.rms(signal_model.PREAMBLE_BITS, signal_model.SECTOR_BITS - 1)
    drift = ppm * 1e-6 * signal_model.LANES * signal_model.CODES_PER_BIT
    frequency_error = result.integrator[:, -1] + drift
    return job, lost, worst, slip, tracked, frequency_error, result.stayed


def lock(args):
    points = read_points(args.points) if args.snr is None else [(0.0, value) for value in args.snr]
    jobs = []
    for device in args.devices:
        for rate, snr_db in points:
            for ppm in OFFSETS_PPM:
                for first in range(0, args.sectors, CHUNK):
                    jobs.append((device, snr_db, ppm, first, min(CHUNK, args.sectors - first), args.seed,
                                 args.warm))
    start = time.monotonic()
    totals = {}
    with ProcessPoolExecutor(args.jobs) as pool:
        for job, lost, worst, slip, tracked, frequency_error, stayed in pool.map(lock_chunk, jobs):
            key = (job[0] + (" warm" if job[6] else " cold"),) + job[1:3]
            entry = totals.setdefault(key, {"sectors": 0, "lost": 0, "slips": 0, "worst": [],
                                            "tracked": []})
            entry["sectors"] += len(lost)
            entry["lost"] += int(np.count_nonzero(lost))
            entry["slips"] += int(np.count_nonzero(slip > signal_model.SLIP_LIMIT))
            entry.setdefault("stayed", []).extend(stayed.tolist())
            entry.setdefault("lost_flags", []).extend(lost.tolist())
            entry.setdefault("frequency", []).extend(frequency_error[~lost].tolist())
            entry["worst"].extend(worst.tolist())
            entry["tracked"].extend(tracked.tolist())
            print(f"{key[0]:<19} {job[1]:5.1f} dB {job[2]:+6.0f} ppm sectors {job[3]}-{job[3] + job[4] - 1}: "
                  f"{int(np.count_nonzero(lost))} lost ({time.monotonic() - start:.0f} s)", flush=True)
    print(f"\n{'device':<19} {'SNR dB':>6} {'ppm':>6} {'sectors':>7} {'lost':>5} {'slips':>5} "
          f"{'median RMS':>10} {'worst window':>12} {'monitor missed':>14} {'false':>5} {'end freq RMS':>12}")
    for (device, snr_db, ppm), entry in sorted(totals.items()):
        stayed = np.array(entry["stayed"])
        lost = np.array(entry["lost_flags"])
        frequency = np.array(entry["frequency"]) if entry["frequency"] else np.zeros(1)
        print(f"{device:<19} {snr_db:6.1f} {ppm:+6.0f} {entry['sectors']:7d} {entry['lost']:5d} "
              f"{entry['slips']:5d} {100 * np.median(entry['tracked']):9.2f}% "
              f"{100 * max(entry['worst']):11.1f}% {np.count_nonzero(stayed & lost):14d} "
              f"{np.count_nonzero(~stayed & ~lost):5d} {np.sqrt(np.mean(frequency ** 2)):12.3f}")
    print("monitor missed: lost by the rule but judged in lock by the unit's monitor; false: the "
          "reverse; end freq RMS: integrator error at the end of the reads in lock, codes per word")
    return 0


def pullin_chunk(job):
    """Asperity over the preamble and SM1 up to `stretch` bits before SM2, zone frequency known."""
    device, snr_db, ppm, stretch, count, seed = job
    profile = default_profile()
    rng = np.random.default_rng([seed, stretch, int(ppm) + 100000])
    records = np.array([signal_model.sector_record(seed=seed * 7919 + index) for index in range(count)])
    length = SM2_BIT - stretch - PULLIN_FIRST
    config = plant.PlantConfig(jitter_pct=JITTER_PCT, awgn_on=1, snr_db=snr_db, asperity_on=1,
                               asperity_start=PULLIN_FIRST, asperity_length=length, asperity_amp=1.0)
    cycles = (SM2_BIT + 2048) // signal_model.LANES
    sampler = signal_model.Sampler(records, config=config, start_phase=rng.uniform(-0.5, 0.5, count),
                                   freq_ppm=np.full(count, float(ppm)), cycles=cycles,
                                   seeds=rng.integers(1, 1 << 31, count))
    zone = zone_frequency(ppm, rng, count)
    result = signal_model.run_loop(sampler, profile, device=device, zone_frequency=zone)
    lost, worst, _ = result.lock_lost(first_bit=SM2_BIT, last_bit=SM2_BIT + 2048)
    return job, lost, worst


def pullin(args):
    snr_db = args.snr[0] if args.snr else read_points(args.points)[2][1] + 1.0
    jobs = [(args.devices[0], snr_db, ppm, stretch, args.sectors, args.seed)
            for stretch in args.stretches for ppm in OFFSETS_PPM]
    print(f"pull-in on data at {snr_db:.1f} dB, asperity from bit {PULLIN_FIRST} to the stretch before SM2 "
          f"(bit {SM2_BIT}), lock judged over bits {SM2_BIT} to {SM2_BIT + 2000}")
    with ProcessPoolExecutor(args.jobs) as pool:
        for job, lost, worst in pool.map(pullin_chunk, jobs):
            print(f"stretch {job[3]:5d} bits {job[2]:+6.0f} ppm: {int(np.count_nonzero(lost))} of {len(lost)} "
                  f"not in lock at SM2, worst window {100 * worst.max():.1f}%", flush=True)
    return 0


# First lock window after acquisition: record bits 192 to 1,023 on cold reads, from the worst
# starting phase and from random ones, at each offset limit
WINDOW_FIRST, WINDOW_LAST = signal_model.PREAMBLE_BITS, signal_model.LOCK_WINDOW - 1
WINDOW_SNRS = (17.6, 18.5, 18.7)
WINDOW_WORST = {2000: -0.495, -2000: 0.495}


def window_chunk(job):
    snr_db, ppm, runs, seed, warm, shifts = job
    profile = default_profile()
    if shifts:
        profile = replace(profile, acq_kp_shift=shifts[0], acq_ki_shift=shifts[1], acq_bits=shifts[2])
    rng = np.random.default_rng([seed, int(ppm) + 100000])
    phases = np.concatenate([np.full(runs // 2, WINDOW_WORST[ppm]), rng.uniform(-0.5, 0.5, runs - runs // 2)])
    cycles = (2 * signal_model.LOCK_WINDOW + 16) // signal_model.LANES + 2
    records = np.array([signal_model.sector_record(seed=seed * 1009 + index, bits=cycles * signal_model.LANES)
                        for index in range(runs)])
    config = plant.PlantConfig(jitter_pct=JITTER_PCT, awgn_on=1, snr_db=snr_db)
    sampler = signal_model.Sampler(records, config=config, start_phase=phases, freq_ppm=np.full(runs, float(ppm)),
                                   cycles=cycles, seeds=rng.integers(1, 1 << 31, runs))
    zone = zone_frequency(ppm, rng, runs) if warm else None
    result = signal_model.run_loop(sampler, profile, zone_frequency=zone)
    drift = ppm * 1e-6 * signal_model.LANES * signal_model.CODES_PER_BIT
    fit_end = signal_model.MM_FIRST_WORD + 4
    return job, result.rms(WINDOW_FIRST, WINDOW_LAST), result.integrator[:, fit_end] + drift


def window(args):
    snrs = args.snr if args.snr else WINDOW_SNRS
    jobs = [(snr_db, ppm, args.sectors, args.seed, args.warm, tuple(args.acq) if args.acq else None)
            for snr_db in snrs for ppm in OFFSETS_PPM]
    mode = "zone frequency known" if args.warm else "cold"
    print(f"first lock window, record bits {WINDOW_FIRST} to {WINDOW_LAST}, {mode}, 2% jitter, limit "
          f"{100 * signal_model.LOCK_RMS:.0f}% T; half the runs from the worst phase")
    print(f"{'SNR dB':>6} {'ppm':>6} {'runs':>5} {'over':>5} {'worst phase':>11} {'median':>7} {'worst':>6} "
          f"{'drift error':>11}")
    failed = 0
    with ProcessPoolExecutor(args.jobs) as pool:
        for job, rms, drift_error in pool.map(window_chunk, jobs):
            over = rms > signal_model.LOCK_RMS
            failed += int(np.count_nonzero(over))
            print(f"{job[0]:6.1f} {job[1]:+6.0f} {len(rms):5d} {np.count_nonzero(over):5d} "
                  f"{np.count_nonzero(over[:len(rms) // 2]):11d} {100 * np.median(rms):6.1f}% "
                  f"{100 * rms.max():5.1f}% {np.sqrt(np.mean(drift_error ** 2)):11.3f}", flush=True)
    print("over: runs above the limit; worst phase: of them, runs from the worst phase; drift error: RMS "
          "integrator error after the fit, codes per word")
    return 1 if failed else 0


def decode_chunk(job):
    """Sectors from the codec model read through the closed loop and at the bit centres (a genie
    code schedule), with the same noise and jitter; returns the read model's two outcomes."""
    import kr_model as codec
    import kr_read_model as read_model
    import operating_points

    snr_db, ppm, first, count, seed, warm = job
    tables = codec.load_tables()
    reader = read_model.ReadModel(tables)
    profile = default_profile()
    read_profile = read_model.ReadProfile(signal=profile)
    rng = np.random.default_rng([seed, first, int(ppm) + 100000])
    sectors = []
    for number in range(first, first + count):
        sector_rng = np.random.default_rng([seed, number, 7])
        user = sector_rng.integers(0, 256, codec.USER_BYTES, dtype=np.uint8).tobytes()
        lba = int(sector_rng.integers(0, 1 << 48))
        bits, codes = codec.write_sector(user, lba, operating_points.KEY, [0] * 16, tables)
        sectors.append((user, lba, bits, codes))
    config = plant.PlantConfig(jitter_pct=JITTER_PCT, awgn_on=1, snr_db=snr_db)
    cycles = read_model.RECORD_WORDS + 16
    seeds = rng.integers(1, 1 << 31, count)
    sampler = signal_model.Sampler(np.array([entry[2] for entry in sectors]),
                                   np.array([entry[3] for entry in sectors]), config=config,
                                   start_phase=rng.uniform(-0.5, 0.5, count),
                                   freq_ppm=np.full(count, float(ppm)), cycles=cycles, seeds=seeds)
    zone = zone_frequency(ppm, rng, count) if warm else None
    result = signal_model.run_loop(sampler, profile, zone_frequency=zone)
    lost, _, slip = result.lock_lost()
    idle = np.zeros((1, signal_model.LANES))

    # Genie: every word centred on its bits, at the same offset, noise and jitter
    rate = 1.0 + ppm * 1e-6
    middle = np.arange(cycles) * signal_model.LANES + 3.5
    steps = np.round(128.0 * (middle / rate - middle)).astype(np.int64)
    genie_codes = steps % 128
    outcomes = []
    for index, (user, lba, bits, codes) in enumerate(sectors):
        looped = reader.read(np.concatenate([idle, result.words[index]]), read_profile, lba,
                             operating_points.KEY)
        source = plant.Plant(replace(config, seed=int(seeds[index]), freq_ppm=float(ppm),
                                     start_phase=0.0))
        source.load(bits, codes)
        ideal = reader.read(np.concatenate([idle, source.play(cycles, genie_codes).words]),
                            read_profile, lba, operating_points.KEY)
        for outcome in (looped, ideal):
            if outcome.status == read_model.OK and outcome.data != user:
                raise RuntimeError("the read model delivered wrong data")
        outcomes.append((looped.status != read_model.OK, ideal.status != read_model.OK,
                         bool(lost[index]), bool(slip[index] > signal_model.SLIP_LIMIT)))
    return job, outcomes


def decode(args):
    points = read_points(args.points) if args.snr is None else [(0.0, value) for value in args.snr]
    jobs = [(snr_db, ppm, first, min(args.chunk, args.sectors - first), args.seed, args.warm)
            for _, snr_db in points for ppm in OFFSETS_PPM for first in range(0, args.sectors, args.chunk)]
    totals = {}
    with ProcessPoolExecutor(args.jobs) as pool:
        for job, outcomes in pool.map(decode_chunk, jobs):
            entry = totals.setdefault(job[:2], np.zeros(6, dtype=np.int64))
            for looped, ideal, lost, slipped in outcomes:
                entry += [1, looped, ideal, looped and not ideal, lost, lost and looped and not ideal]
            print(f"{job[0]:5.1f} dB {job[1]:+6.0f} ppm sectors {job[2]}-{job[2] + job[3] - 1} done", flush=True)
    mode = "zone frequency known" if args.warm else "cold"
    print(f"\nreads through the loop ({mode}) and at the bit centres, same noise and 2% jitter")
    print(f"{'SNR dB':>6} {'ppm':>6} {'sectors':>7} {'loop fails':>10} {'centre fails':>12} "
          f"{'loop only':>9} {'lost lock':>9} {'lost, loop only':>15}")
    for (snr_db, ppm), entry in sorted(totals.items()):
        print(f"{snr_db:6.1f} {ppm:+6.0f} {entry[0]:7d} {entry[1]:10d} {entry[2]:12d} {entry[3]:9d} "
              f"{entry[4]:9d} {entry[5]:15d}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("study", choices=("uc3", "lock", "pullin", "decode", "window"))
    parser.add_argument("--devices", nargs="+", default=[signal_model.DEFAULT_DEVICE])
    parser.add_argument("--points", default="build/operating_points.txt",
                        help="output of the operating-point run")
    parser.add_argument("--snr", type=float, nargs="+", help="SNRs in dB instead of the points file")
    parser.add_argument("--sectors", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--warm", action="store_true", help="reads with the zone frequency known")
    parser.add_argument("--stretches", type=int, nargs="+", default=list(PULLIN_STRETCHES),
                        help="clean bits before SM2 in the pull-in study")
    parser.add_argument("--chunk", type=int, default=CHUNK, help="sectors per process in a run")
    parser.add_argument("--acq", type=int, nargs=3, metavar=("KP", "KI", "BITS"),
                        help="pull-in Kp and Ki shifts and length in bits instead of the defaults")
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("--draws", type=int, default=4, help="jittered sweeps of use case 3, each with new seeds")
    args = parser.parse_args()
    args.device = args.devices[0]
    studies = {"uc3": uc3, "lock": lock, "pullin": pullin, "decode": decode, "window": window}
    return studies[args.study](args)


if __name__ == "__main__":
    sys.exit(main())
