#!/usr/bin/env python3
"""Sector failures of the fixed-point detector and decoder against the floating-point read model."""

import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_det_model as det  # noqa: E402
import kr_ldpc_model as ldpc  # noqa: E402
import kr_model as codec  # noqa: E402
import kr_read_model as read_model  # noqa: E402
import kr_signal_model as signal_model  # noqa: E402
import operating_points  # noqa: E402

SAMPLE_MIN, SAMPLE_MAX = det.SAMPLE_MIN, det.SAMPLE_MAX


# Candidate check-message normalizations, 0.75 |Q| in integers
def round_up(magnitude):
    return magnitude - (magnitude >> 2)


def round_down(magnitude):
    return (3 * magnitude) >> 2


def round_nearest(magnitude):
    return (3 * magnitude + 2) >> 2


def round_down_keep_one(magnitude):
    return np.maximum((3 * magnitude) >> 2, np.minimum(magnitude, 1))


# Rule name: normalization and fraction bits carried by posteriors and messages
RULES = {
    "up": (round_up, 0),
    "down": (round_down, 0),
    "nearest": (round_nearest, 0),
    "down-keep1": (round_down_keep_one, 0),
    "down+frac": (round_down, 1),
    "nearest+frac": (round_nearest, 1),
}


def decode(llr, width, max_iters, schedule, rule):
    """Decoder round of the decoder specification with the rule's normalization.

    With fraction bits the posteriors and messages are 2^f times finer: the
    channel LLRs are shifted up on load, the posterior range grows by f bits,
    and the extrinsic is shifted back, rounded half away from zero.
    """
    normalize, fraction = RULES[rule]
    _, pmax = ldpc.limits(width + fraction)
    channel = ldpc.channel_llrs(llr, width) << fraction
    posterior = channel.reshape(-1).copy()
    messages = [np.zeros(layer.bits.shape, dtype=np.int64) for layer in schedule.layers]
    converged = False
    iterations = 0
    for iteration in range(1, max_iters + 1):
        iterations = iteration
        failed = False
        changed = False
        for number, layer in enumerate(schedule.layers):
            before = posterior[layer.bits]
            failed |= bool(np.any(np.bitwise_xor.reduce(before < 0, axis=0)))
            q = np.clip(before - messages[number], -pmax, pmax)
            sign = q < 0
            magnitude = normalize(np.abs(q))
            index = np.argmin(magnitude, axis=0)
            min1 = np.take_along_axis(magnitude, index[None, :], axis=0)[0]
            others = magnitude.copy()
            np.put_along_axis(others, index[None, :], np.iinfo(np.int64).max, axis=0)
            min2 = others.min(axis=0)
            parity = np.bitwise_xor.reduce(sign, axis=0)
            edges = np.arange(magnitude.shape[0])[:, None]
            new_magnitude = np.where(edges == index[None, :], min2[None, :], min1[None, :])
            messages[number] = np.where(parity[None, :] ^ sign, -new_magnitude, new_magnitude)
            after = np.clip(q + messages[number], -pmax, pmax)
            changed |= bool(np.any((after < 0) != (before < 0)))
            posterior[layer.bits] = after
        if not failed and not changed:
            converged = True
            break
    posterior = posterior.reshape(ldpc.CODE_COLS, ldpc.CIRC)
    hard = (posterior[:ldpc.PAYLOAD_CIRCS] < 0).astype(np.uint8)
    difference = posterior - channel
    if fraction:
        half = 1 << (fraction - 1)
        difference = np.sign(difference) * ((np.abs(difference) + half) >> fraction)
    lmax, _ = ldpc.limits(width)
    extrinsic = np.clip(difference, -lmax, lmax)
    extrinsic[ldpc.SHORT_CIRC] = 0
    return converged, iterations, hard, extrinsic


def read_fixed(samples, erasures, profile, lba, width, rules, tables, schedule):
    """Status and global iterations per rule of the bit-exact chain on equalized samples."""
    samples = np.clip(np.round(samples), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    lmax = det.llr_max(width)
    zero = np.zeros(len(samples), dtype=np.int64)
    inline = det.detect(samples, erasures, zero, profile.target, profile.llr_scale, width)
    mark, data_start = read_model.frame(inline.hard, tables)
    if mark == read_model.MARK_NONE:
        return {rule: (read_model.SYNC_LOST, 0) for rule in rules}
    llr = np.where(erasures, 0, inline.llr)
    first = codec.deinterleave(read_model.media_values(llr, data_start).astype(np.int64), tables.ilv_skew)
    status = {}
    for rule in rules:
        status[rule] = (read_model.DECODE_FAIL, profile.global_iters)
        channel = first
        for number in range(profile.global_iters):
            if number > 0:
                apriori = read_model.global_apriori(extrinsic, data_start, tables, lmax)
                apriori = np.round(apriori).astype(np.int64)
                passed = det.detect(samples, erasures, apriori, profile.target, profile.llr_scale, width)
                media = read_model.media_values(passed.llr, data_start).astype(np.int64)
                channel = codec.deinterleave(media, tables.ilv_skew)
            converged, _, hard, extrinsic = decode(channel, width, profile.local_iters, schedule, rule)
            if converged:
                checked, _ = read_model.check_payload(hard, lba, operating_points.KEY)
                status[rule] = (checked, number + 1)
                break
    return status


_worker = {}


def _setup():
    tables = codec.load_tables()
    equalized, _ = signal_model.profile_with_equalizer()
    _worker["tables"] = tables
    _worker["reader"] = read_model.ReadModel(tables)
    _worker["schedule"] = ldpc.Schedule(tables.base_shift)
    _worker["profile"] = read_model.ReadProfile(signal=equalized)


def captured(snr_db, seed, number, cache):
    """Equalized samples of one sector from the floating-point front end, cached on disk."""
    path = os.path.join(cache, f"{snr_db:.1f}_{seed}_{number}.npz")
    if os.path.exists(path):
        data = np.load(path)
        return data["samples"], data["erasures"], bytes(data["user"]), int(data["lba"])
    words, user, lba = operating_points.sector_words(_worker["tables"], snr_db, seed, number)
    samples, erasures = read_model.front_end(words, _worker["profile"])
    np.savez(path, samples=samples, erasures=erasures, user=np.frombuffer(user, np.uint8), lba=lba)
    return samples, erasures, user, lba


def read_one(job):
    snr_db, seed, number, widths, rules, cache = job
    if not _worker:
        _setup()
    samples, erasures, user, lba = captured(snr_db, seed, number, cache)
    profile = _worker["profile"]
    reference = _worker["reader"].read_equalized(samples, erasures, profile, lba, operating_points.KEY)
    if reference.status == read_model.OK and reference.data != user:
        raise RuntimeError(f"sector {number} at {snr_db} dB: the model delivered wrong data")
    outcome = {"float": (reference.status != read_model.OK, reference.global_iters)}
    for width in widths:
        status = read_fixed(samples, erasures, profile, lba, width, rules, _worker["tables"],
                            _worker["schedule"])
        for rule in rules:
            checked, rounds = status[rule]
            outcome[(width, rule)] = (checked != read_model.OK, rounds)
    return number, outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, nargs="+", default=[17.6, 17.7, 18.7])
    parser.add_argument("--sectors", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--widths", type=int, nargs="+", default=[5, 6, 7])
    parser.add_argument("--rules", nargs="+", default=list(RULES), choices=list(RULES))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--cache", default="build/codec_study")
    args = parser.parse_args()

    os.makedirs(args.cache, exist_ok=True)
    start = time.monotonic()
    columns = [(width, rule) for width in args.widths for rule in args.rules]
    with ProcessPoolExecutor(args.jobs) as pool:
        for snr_db in args.snr:
            jobs = [(snr_db, args.seed, number, args.widths, args.rules, args.cache)
                    for number in range(args.sectors)]
            totals = {"float": 0, **{column: 0 for column in columns}}
            rounds = dict.fromkeys(totals, 0)
            extra = {column: [] for column in columns}
            for number, outcome in pool.map(read_one, jobs, chunksize=2):
                for key, (failed, used) in outcome.items():
                    totals[key] += failed
                    rounds[key] += used
                for column in columns:
                    if outcome[column][0] and not outcome["float"][0]:
                        extra[column].append(number)
            print(f"\n{snr_db:.1f} dB, {args.sectors} sectors, floating-point model fails "
                  f"{totals['float']}, {rounds['float']} global iterations "
                  f"({time.monotonic() - start:.0f} s)")
            print(f"{'LLR_W':>5} {'rule':>13} {'fails':>5} {'more':>4} {'global':>6}  "
                  "sectors failing only here")
            for width, rule in columns:
                more = totals[(width, rule)] - totals["float"]
                print(f"{width:5d} {rule:>13} {totals[(width, rule)]:5d} {more:+4d} "
                      f"{rounds[(width, rule)]:6d}  {' '.join(map(str, extra[(width, rule)]))}",
                      flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
