#!/usr/bin/env python3
"""Sector failure rate of the floating-point read model against SNR, through its own timing loop or
sampled at the bit centres."""

import argparse
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_model as codec  # noqa: E402
import kr_plant_model as plant  # noqa: E402
import kr_read_model as read_model  # noqa: E402
import kr_signal_model as signal_model  # noqa: E402
import timing_study  # noqa: E402

KEY = 0x0123_4567_89AB_CDEF
TARGET_RATES = (0.30, 0.10, 0.01)
# The plant drives its first sample after the gate edge, so the front end's word 0 is idle
IDLE_WORDS = 1
# The testbench's plant takes the SNR in hundredths of a dB
SNR_STEP = 0.01
# Sectors per timing-loop batch; the loop runs a batch side by side
LOOP_CHUNK = 10
CENTRE_CHUNK = 4

_worker = {}


def _setup(check_scale=read_model.CHECK_SCALE):
    tables = codec.load_tables()
    equalized, _ = signal_model.profile_with_equalizer()
    _worker["tables"] = tables
    _worker["reader"] = read_model.ReadModel(tables, check_scale)
    _worker["profile"] = read_model.ReadProfile(signal=equalized)


def written_sector(tables, seed, number):
    """User data, LBA, NRZ bits, precompensation codes and plant seed of sector `number`."""
    rng = np.random.default_rng([seed, number])
    user = rng.integers(0, 256, codec.USER_BYTES, dtype=np.uint8).tobytes()
    lba = int(rng.integers(0, 1 << 48))
    bits, codes = codec.write_sector(user, lba, KEY, [0] * 16, tables)
    return user, lba, bits, codes, int(rng.integers(1, 1 << 31))


def sector_words(tables, snr_db, seed, number):
    """ADC words of sector `number`, written by the codec model and played at the bit centres."""
    user, lba, bits, codes, plant_seed = written_sector(tables, seed, number)
    config = plant.PlantConfig(awgn_on=1, snr_db=snr_db, seed=plant_seed)
    source = plant.Plant(config)
    source.load(bits, codes)
    words = source.play(read_model.RECORD_WORDS + 16).words
    return np.concatenate([np.zeros((IDLE_WORDS, read_model.LANES)), words]), user, lba


def loop_words(tables, snr_db, seed, numbers):
    """ADC words of a batch of sectors sampled through the model's timing loop, and the loop's
    lock-loss flags.

    The plant is the one of the use case 1 run (AWGN only, starting phase 0, no
    frequency offset), and the loop starts from a zone frequency written back
    by an earlier read, as every read after the first of a zone does.
    """
    sectors = [written_sector(tables, seed, number) for number in numbers]
    count = len(sectors)
    sampler = signal_model.Sampler(np.array([entry[2] for entry in sectors]),
                                   np.array([entry[3] for entry in sectors]),
                                   config=plant.PlantConfig(awgn_on=1, snr_db=snr_db),
                                   start_phase=np.zeros(count), freq_ppm=np.zeros(count),
                                   cycles=read_model.RECORD_WORDS + 16,
                                   seeds=np.array([entry[4] for entry in sectors]))
    zone = timing_study.zone_frequency(0.0, np.random.default_rng([seed, numbers[0], 7]), count)
    result = signal_model.run_loop(sampler, _worker["profile"].signal, zone_frequency=zone)
    lost, _, _ = result.lock_lost()
    idle = np.zeros((IDLE_WORDS, read_model.LANES))
    return [(np.concatenate([idle, result.words[index]]), entry[0], entry[1])
            for index, entry in enumerate(sectors)], lost


def captured(snr_db, seed, numbers, cache, loop):
    """Equalized samples, erasures, user data, LBA and lock-loss flag of each sector of a chunk,
    kept in the cache folder if one is given.

    Through the timing loop a chunk is sampled as one batch, so a chunk that is
    read back must start and end where it did when it was written.
    """
    sampling = "loop" if loop else "centres"
    paths = [os.path.join(cache, f"{sampling}_{snr_db:.2f}_{seed}_{number}.npz") for number in numbers] \
        if cache else []
    if paths and all(os.path.exists(path) for path in paths):
        sectors = []
        for path in paths:
            data = np.load(path)
            sectors.append((data["samples"], data["erasures"], bytes(data["user"]), int(data["lba"]),
                            bool(data["lost"])))
        return sectors
    if loop:
        reads, lost = loop_words(_worker["tables"], snr_db, seed, numbers)
    else:
        reads = [sector_words(_worker["tables"], snr_db, seed, number) for number in numbers]
        lost = np.zeros(len(numbers), dtype=bool)
    sectors = []
    for index, ((words, user, lba), lock_lost) in enumerate(zip(reads, lost)):
        samples, erasures = read_model.front_end(words, _worker["profile"])
        if paths:
            np.savez(paths[index], samples=samples, erasures=erasures, user=np.frombuffer(user, np.uint8),
                     lba=lba, lost=bool(lock_lost))
        sectors.append((samples, erasures, user, lba, bool(lock_lost)))
    return sectors


def read_chunk(job):
    """Outcome of each sector of a chunk: failed, status and lock lost (False at the bit centres)."""
    snr_db, seed, numbers, loop, cache = job
    if not _worker:
        _setup()
    outcomes = []
    for number, (samples, erasures, user, lba, lock_lost) in zip(numbers, captured(snr_db, seed, numbers,
                                                                                     cache, loop)):
        result = _worker["reader"].read_equalized(samples, erasures, _worker["profile"], lba, KEY)
        if result.status == read_model.OK and result.data != user:
            raise RuntimeError(f"sector {number} at {snr_db} dB: the model delivered wrong data")
        outcomes.append((result.status != read_model.OK, result.status, bool(lock_lost)))
    return outcomes


def failures(pool, snr_db, sectors, seed, loop, tally=None, cache=None):
    """Failed sectors of `sectors` at snr_db; per-status counts and lock losses go into tally."""
    size = LOOP_CHUNK if loop else CENTRE_CHUNK
    jobs = [(snr_db, seed, list(range(first, min(first + size, sectors))), loop, cache)
            for first in range(0, sectors, size)]
    failed = 0
    tally = {} if tally is None else tally
    for outcomes in pool.map(read_chunk, jobs):
        for fail, status, lock_lost in outcomes:
            failed += fail
            if fail:
                name = read_model.STATUS_NAMES.get(status, str(status))
                tally[name] = tally.get(name, 0) + 1
            tally["lock lost"] = tally.get("lock lost", 0) + lock_lost
    return failed


def probit(rate):
    """Inverse normal tail, used to interpolate the waterfall."""
    rate = min(max(rate, 1e-4), 1 - 1e-4)
    low, high = -10.0, 10.0
    for _ in range(80):
        middle = 0.5 * (low + high)
        if 0.5 * math.erfc(middle / math.sqrt(2.0)) > rate:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def interpolate(points, rate):
    """SNR at which the failure rate crosses `rate`, on a probit scale between grid points."""
    ordered = sorted(points.items())
    for (snr_low, fail_low), (snr_high, fail_high) in zip(ordered, ordered[1:]):
        if fail_low >= rate >= fail_high and fail_low != fail_high:
            low, high, want = probit(fail_low), probit(fail_high), probit(rate)
            return snr_low + (snr_high - snr_low) * (want - low) / (high - low)
    if rate > ordered[0][1]:
        return ordered[0][0]
    return ordered[-1][0]


def write_points(path, rows, loop):
    sampling = "through the model's timing loop" if loop else "at the bit centres"
    with open(path, "w") as out:
        out.write(f"# failure rate | SNR dB (plant, AWGN, sampled {sampling}) | sectors | failures\n")
        for rate, snr_db, sectors, failed in rows:
            out.write(f"{rate:.2f} {snr_db:.2f} {sectors} {failed}\n")


def tally_text(tally):
    return ", ".join(f"{name} {count}" for name, count in sorted(tally.items()) if count)


def measure(pool, args, loop, start):
    """Failures at given SNRs; each target rate takes the SNR whose count comes closest to it."""
    measured = {}
    for snr_db in args.snr:
        tally = {}
        measured[snr_db] = (failures(pool, snr_db, args.sectors, args.seed, loop, tally, args.cache), tally)
        print(f"{snr_db:5.2f} dB: {measured[snr_db][0]} of {args.sectors} fail ({tally_text(tally) or 'none'}) "
              f"({time.monotonic() - start:.0f} s)", flush=True)
    rows = []
    for rate in TARGET_RATES:
        snr_db = min(measured, key=lambda value: abs(math.log((measured[value][0] + 0.5) / (rate * args.sectors))))
        rows.append((rate, snr_db, args.sectors, measured[snr_db][0]))
    write_points(args.out, rows, loop)
    print(f"\n{'SNR dB':>6} {'sectors':>7} {'failures':>8} {'rate':>6}  failures by status, lock losses")
    for snr_db, (failed, tally) in sorted(measured.items()):
        print(f"{snr_db:6.2f} {args.sectors:7d} {failed:8d} {100 * failed / args.sectors:5.1f}%  "
              f"{tally_text(tally) or '-'}")
    print(f"nearest to 30%, 10% and 1%: {', '.join(f'{row[1]:.2f} dB' for row in rows)}, written to {args.out}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--grid", type=float, nargs="+", help="SNR points of the first pass, in dB")
    parser.add_argument("--grid-sectors", type=int, default=40)
    parser.add_argument("--sectors", type=int, default=200, help="sectors at each operating point")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--refine", type=int, default=2, help="0.1 dB steps tried around each target")
    parser.add_argument("--centres", action="store_true",
                        help="sample at the bit centres instead of through the model's timing loop")
    parser.add_argument("--snr", type=float, nargs="+",
                        help="measure these SNRs with --sectors each instead of searching the points")
    parser.add_argument("--check-scale", type=float, default=read_model.CHECK_SCALE,
                        help="check-message scale of the read model's decoder, for comparison only")
    parser.add_argument("--out", default="build/operating_points.txt")
    parser.add_argument("--cache", help="folder that keeps the equalized samples of every sector read")
    args = parser.parse_args()
    loop = not args.centres
    if args.grid is None:
        args.grid = [17.5, 17.8, 18.2, 18.7, 19.2] if loop else [16.5, 17.0, 17.5, 18.0, 18.5, 19.0]

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    if args.cache:
        os.makedirs(args.cache, exist_ok=True)
    print(f"read model sampled {'through its timing loop' if loop else 'at the bit centres'}, "
          f"check messages scaled by {args.check_scale:g}", flush=True)
    start = time.monotonic()
    tallies = {}
    with ProcessPoolExecutor(args.jobs, initializer=_setup, initargs=(args.check_scale,)) as pool:
        if args.snr:
            return measure(pool, args, loop, start)

        # Coarse waterfall
        grid = {}
        for snr_db in args.grid:
            tally = {}
            failed = failures(pool, snr_db, args.grid_sectors, args.seed + 1000, loop, tally)
            grid[snr_db] = failed / args.grid_sectors
            print(f"grid {snr_db:5.2f} dB: {failed} of {args.grid_sectors} fail ({tally_text(tally) or 'none'}) "
                  f"({time.monotonic() - start:.0f} s)", flush=True)

        # Each target at the interpolated SNR on the testbench's 0.1 dB grid, then one step
        # to the side that the count points to while that step comes closer to the target
        full = {}
        rows = []
        for rate in TARGET_RATES:
            snr_db = round(round(interpolate({**grid, **full}, rate) / SNR_STEP) * SNR_STEP, 2)
            best = None
            for _ in range(1 + args.refine):
                if snr_db not in full:
                    tallies[snr_db] = {}
                    full[snr_db] = failures(pool, snr_db, args.sectors, args.seed, loop, tallies[snr_db],
                                            args.cache)
                    print(f"target {100 * rate:4.0f}%: {snr_db:.2f} dB, {full[snr_db]} of {args.sectors} fail "
                          f"({tally_text(tallies[snr_db]) or 'none'}) ({time.monotonic() - start:.0f} s)",
                          flush=True)
                miss = abs(math.log((full[snr_db] + 0.5) / (rate * args.sectors)))
                if best is not None and miss >= best[0]:
                    break
                best = (miss, snr_db)
                step = SNR_STEP if full[snr_db] > rate * args.sectors else -SNR_STEP
                snr_db = round(snr_db + step, 2)
            rows.append((rate, best[1], args.sectors, full[best[1]]))
            write_points(args.out, rows, loop)

    print(f"\n{'target':>6} {'SNR dB':>6} {'sectors':>7} {'failures':>8} {'rate':>6}  failures by status, lock losses")
    for rate, snr_db, sectors, failed in rows:
        print(f"{100 * rate:5.0f}% {snr_db:6.2f} {sectors:7d} {failed:8d} {100 * failed / sectors:5.1f}%  "
              f"{tally_text(tallies[snr_db]) or '-'}")
    print(f"written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
