#!/usr/bin/env python3
"""Timing-recovery figures on the floating-point model: use case 3, lock loss per decision device,
and the clean stretch that a data pull-in needs."""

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

# Use case 3: 24 phases across the bit and 8 next to half a bit, at each offset
UC3_PHASES = np.concatenate([np.arange(24) / 24.0 - 0.5,
                             [0.49, 0.495, 0.499, 0.4999, -0.49, -0.495, -0.499, -0.4999]])
UC3_LIMIT = 0.03
UC3_FIRST, UC3_LAST = 128, 191

# Asperity pull-in: an asperity over record bits PULLIN_FIRST onward, ending this many bits
# before SM2
SM2_BIT = signal_model.PREAMBLE_BITS + 24 + 1152
PULLIN_FIRST = -32
PULLIN_STRETCHES = (64, 128, 192, 256, 384, 512, 768)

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
    profile = default_profile()
    worst = 0.0
    failed = 0
    print(f"use case 3: RMS over preamble bits {UC3_FIRST} to {UC3_LAST}, limit {100 * UC3_LIMIT:.0f}% T")
    for jitter in (0.0, JITTER_PCT):
        config = plant.PlantConfig(jitter_pct=jitter)
        result, phases, offsets = signal_model.sweep(profile, UC3_PHASES, OFFSETS_PPM, config=config,
                                                     cycles=40, device=args.device)
        rms = result.rms(UC3_FIRST, UC3_LAST)
        for phase, offset, value in zip(phases, offsets, rms):
            if value >= UC3_LIMIT or args.verbose:
                print(f"  jitter {jitter:.0f}%  phase {phase:+.4f} T  {offset:+.0f} ppm  {100 * value:.2f}% T")
        print(f"jitter {jitter:.0f}%: {len(rms)} runs, {np.count_nonzero(rms >= UC3_LIMIT)} at or above the "
              f"limit, median {100 * np.median(rms):.2f}% T, worst {100 * rms.max():.2f}% T")
        worst = max(worst, rms.max())
        failed += np.count_nonzero(rms >= UC3_LIMIT)
    return 1 if failed else 0


def lock_chunk(job):
    """Lock losses of one chunk of sectors: cold reads from random phases, 2% jitter."""
    device, snr_db, ppm, first, count, seed, shifts = job
    profile = default_profile()
    if shifts:
        profile = replace(profile, **shifts)
    rng = np.random.default_rng([seed, first, int(ppm)])
    records = np.array([signal_model.sector_record(seed=seed * 100003 + first + index)
                        for index in range(count)])
    config = plant.PlantConfig(jitter_pct=JITTER_PCT, awgn_on=1, snr_db=snr_db)
    cycles = signal_model.SECTOR_BITS // signal_model.LANES + 2
    sampler = signal_model.Sampler(records, config=config, start_phase=rng.uniform(-0.5, 0.5, count),
                                   freq_ppm=np.full(count, float(ppm)), cycles=cycles,
                                   seeds=rng.integers(1, 1 << 31, count))
    result = signal_model.run_loop(sampler, profile, device=device)
    lost, worst, slip = result.lock_lost()
    tracked = result.rms(signal_model.PREAMBLE_BITS, signal_model.SECTOR_BITS - 1)
    return job, lost, worst, slip, tracked


def lock(args):
    points = read_points(args.points) if args.snr is None else [(0.0, value) for value in args.snr]
    jobs = []
    for device in args.devices:
        for rate, snr_db in points:
            for ppm in OFFSETS_PPM:
                for first in range(0, args.sectors, CHUNK):
                    jobs.append((device, snr_db, ppm, first, min(CHUNK, args.sectors - first), args.seed,
                                 None))
    start = time.monotonic()
    totals = {}
    with ProcessPoolExecutor(args.jobs) as pool:
        for job, lost, worst, slip, tracked in pool.map(lock_chunk, jobs):
            key = job[:3]
            entry = totals.setdefault(key, {"sectors": 0, "lost": 0, "slips": 0, "worst": [],
                                            "tracked": []})
            entry["sectors"] += len(lost)
            entry["lost"] += int(np.count_nonzero(lost))
            entry["slips"] += int(np.count_nonzero(slip > signal_model.SLIP_LIMIT))
            entry["worst"].extend(worst.tolist())
            entry["tracked"].extend(tracked.tolist())
            print(f"{job[0]:<14} {job[1]:5.1f} dB {job[2]:+6.0f} ppm sectors {job[3]}-{job[3] + job[4] - 1}: "
                  f"{int(np.count_nonzero(lost))} lost ({time.monotonic() - start:.0f} s)", flush=True)
    print(f"\n{'device':<14} {'SNR dB':>6} {'ppm':>6} {'sectors':>7} {'lost':>5} {'slips':>5} "
          f"{'median RMS':>10} {'worst window':>12}")
    for (device, snr_db, ppm), entry in sorted(totals.items()):
        print(f"{device:<14} {snr_db:6.1f} {ppm:+6.0f} {entry['sectors']:7d} {entry['lost']:5d} "
              f"{entry['slips']:5d} {100 * np.median(entry['tracked']):9.2f}% "
              f"{100 * max(entry['worst']):11.1f}%")
    return 0


def pullin_chunk(job):
    """Asperity over the preamble and SM1 up to `stretch` bits before SM2, zone frequency known."""
    device, snr_db, ppm, stretch, count, seed = job
    profile = default_profile()
    rng = np.random.default_rng([seed, stretch, int(ppm)])
    records = np.array([signal_model.sector_record(seed=seed * 7919 + index) for index in range(count)])
    length = SM2_BIT - stretch - PULLIN_FIRST
    config = plant.PlantConfig(jitter_pct=JITTER_PCT, awgn_on=1, snr_db=snr_db, asperity_on=1,
                               asperity_start=PULLIN_FIRST, asperity_length=length, asperity_amp=1.0)
    cycles = (SM2_BIT + 2048) // signal_model.LANES
    sampler = signal_model.Sampler(records, config=config, start_phase=rng.uniform(-0.5, 0.5, count),
                                   freq_ppm=np.full(count, float(ppm)), cycles=cycles,
                                   seeds=rng.integers(1, 1 << 31, count))
    # The zone register holds the frequency of an earlier read, off by its tracking noise
    zone = ppm * 1e-6 * signal_model.LANES * signal_model.CODES_PER_BIT + rng.normal(0.0, 0.02, count)
    result = signal_model.run_loop(sampler, profile, device=device, zone_frequency=zone)
    lost, worst, _ = result.lock_lost(first_bit=SM2_BIT, last_bit=SM2_BIT + 2048)
    return job, lost, worst


def pullin(args):
    snr_db = args.snr[0] if args.snr else read_points(args.points)[2][1] + 1.0
    jobs = [(args.devices[0], snr_db, ppm, stretch, args.sectors, args.seed)
            for stretch in PULLIN_STRETCHES for ppm in OFFSETS_PPM]
    print(f"pull-in on data at {snr_db:.1f} dB, asperity from bit {PULLIN_FIRST} to the stretch before SM2 "
          f"(bit {SM2_BIT}), lock judged over bits {SM2_BIT} to {SM2_BIT + 2000}")
    with ProcessPoolExecutor(args.jobs) as pool:
        for job, lost, worst in pool.map(pullin_chunk, jobs):
            print(f"stretch {job[3]:5d} bits {job[2]:+6.0f} ppm: {int(np.count_nonzero(lost))} of {len(lost)} "
                  f"not in lock at SM2, worst window {100 * worst.max():.1f}%", flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("study", choices=("uc3", "lock", "pullin"))
    parser.add_argument("--devices", nargs="+", default=[signal_model.DEFAULT_DEVICE])
    parser.add_argument("--points", default="build/operating_points.txt",
                        help="output of the operating-point run")
    parser.add_argument("--snr", type=float, nargs="+", help="SNRs in dB instead of the points file")
    parser.add_argument("--sectors", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()
    args.device = args.devices[0]
    return {"uc3": uc3, "lock": lock, "pullin": pullin}[args.study](args)


if __name__ == "__main__":
    sys.exit(main())
