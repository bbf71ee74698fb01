#!/usr/bin/env python3
"""Sector failure rate of the floating-point read model against SNR, sampled at the bit centres."""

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

KEY = 0x0123_4567_89AB_CDEF
TARGET_RATES = (0.30, 0.10, 0.01)
# The plant drives its first sample after the gate edge, so the front end's word 0 is idle
IDLE_WORDS = 1
# The testbench's plant takes the SNR in tenths of a dB
SNR_STEP = 0.1

_worker = {}


def _setup():
    tables = codec.load_tables()
    equalized, _ = signal_model.profile_with_equalizer()
    _worker["tables"] = tables
    _worker["reader"] = read_model.ReadModel(tables)
    _worker["profile"] = read_model.ReadProfile(signal=equalized)


def sector_words(tables, snr_db, seed, number):
    """ADC words of sector `number`, written by the codec model and played at the bit centres."""
    rng = np.random.default_rng([seed, number])
    user = rng.integers(0, 256, codec.USER_BYTES, dtype=np.uint8).tobytes()
    lba = int(rng.integers(0, 1 << 48))
    bits, codes = codec.write_sector(user, lba, KEY, [0] * 16, tables)
    config = plant.PlantConfig(awgn_on=1, snr_db=snr_db, seed=int(rng.integers(1, 1 << 31)))
    source = plant.Plant(config)
    source.load(bits, codes)
    words = source.play(read_model.RECORD_WORDS + 16).words
    return np.concatenate([np.zeros((IDLE_WORDS, read_model.LANES)), words]), user, lba


def read_one(job):
    snr_db, seed, number = job
    if not _worker:
        _setup()
    words, user, lba = sector_words(_worker["tables"], snr_db, seed, number)
    result = _worker["reader"].read(words, _worker["profile"], lba, KEY)
    if result.status == read_model.OK and result.data != user:
        raise RuntimeError(f"sector {number} at {snr_db} dB: the model delivered wrong data")
    return result.status != read_model.OK


def failures(pool, snr_db, sectors, seed):
    jobs = [(snr_db, seed, number) for number in range(sectors)]
    return sum(pool.map(read_one, jobs, chunksize=4))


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


def write_points(path, rows):
    with open(path, "w") as out:
        out.write("# failure rate | SNR dB (plant, AWGN at the bit centres) | sectors | failures\n")
        for rate, snr_db, sectors, failed in rows:
            out.write(f"{rate:.2f} {snr_db:.1f} {sectors} {failed}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--grid", type=float, nargs="+", default=[16.5, 17.0, 17.5, 18.0, 18.5, 19.0],
                        help="SNR points of the first pass, in dB")
    parser.add_argument("--grid-sectors", type=int, default=40)
    parser.add_argument("--sectors", type=int, default=200, help="sectors at each operating point")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--refine", type=int, default=2, help="0.1 dB steps tried around each target")
    parser.add_argument("--out", default="build/operating_points.txt")
    args = parser.parse_args()

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    start = time.monotonic()
    with ProcessPoolExecutor(args.jobs) as pool:
        # Coarse waterfall
        grid = {}
        for snr_db in args.grid:
            failed = failures(pool, snr_db, args.grid_sectors, args.seed + 1000)
            grid[snr_db] = failed / args.grid_sectors
            print(f"grid {snr_db:5.1f} dB: {failed} of {args.grid_sectors} fail "
                  f"({time.monotonic() - start:.0f} s)", flush=True)

        # Each target at the interpolated SNR on the testbench's 0.1 dB grid, then one step
        # to the side that the count points to while that step comes closer to the target
        full = {}
        rows = []
        for rate in TARGET_RATES:
            snr_db = round(round(interpolate({**grid, **full}, rate) / SNR_STEP) * SNR_STEP, 1)
            best = None
            for _ in range(1 + args.refine):
                if snr_db not in full:
                    full[snr_db] = failures(pool, snr_db, args.sectors, args.seed)
                    print(f"target {100 * rate:4.0f}%: {snr_db:.1f} dB, {full[snr_db]} of "
                          f"{args.sectors} fail ({time.monotonic() - start:.0f} s)", flush=True)
                miss = abs(math.log((full[snr_db] + 0.5) / (rate * args.sectors)))
                if best is not None and miss >= best[0]:
                    break
                best = (miss, snr_db)
                step = SNR_STEP if full[snr_db] > rate * args.sectors else -SNR_STEP
                snr_db = round(snr_db + step, 1)
            rows.append((rate, best[1], args.sectors, full[best[1]]))
            write_points(args.out, rows)

    print(f"\n{'target':>6} {'SNR dB':>6} {'sectors':>7} {'failures':>8} {'rate':>6}")
    for rate, snr_db, sectors, failed in rows:
        print(f"{100 * rate:5.0f}% {snr_db:6.1f} {sectors:7d} {failed:8d} {100 * failed / sectors:5.1f}%")
    print(f"written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
