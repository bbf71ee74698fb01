#!/usr/bin/env python3
"""Sector failures and iterations of the bit-exact detector and decoder chain against the floating-point
read model, for each LLR width and check normalization."""

import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_det_model as det  # noqa: E402
import kr_ldpc_model as ldpc  # noqa: E402
import kr_model as codec  # noqa: E402
import kr_read_model as read_model  # noqa: E402
import operating_points  # noqa: E402

SAMPLE_MIN, SAMPLE_MAX = det.SAMPLE_MIN, det.SAMPLE_MAX
POINTS = (17.75, 17.81, 17.92)


@dataclass(frozen=True)
class Normalization:
    """Check-message magnitude max(((numerator |Q| + bias) >> shift) - offset, 0), 0 for |Q| up to dead,
    saturated to LLR_W + extra_bits bits.

    With first set, iteration 1 of every round uses that normalization instead.
    """

    numerator: int
    shift: int
    bias: int = 0
    offset: int = 0
    dead: int = 0
    extra_bits: int = 1
    first: "Normalization" = None

    def __call__(self, magnitude, width, iteration=1):
        if iteration == 1 and self.first is not None:
            return self.first(magnitude, width)
        magnitude = np.asarray(magnitude, dtype=np.int64)
        scaled = np.maximum(((self.numerator * magnitude + self.bias) >> self.shift) - self.offset, 0)
        scaled = np.minimum(scaled, (1 << (width + self.extra_bits)) - 1)
        return np.where(magnitude > self.dead, scaled, 0)


# Candidate normalizations by name; "model" is the decoder model's own, the names ending in "-w"
# saturate the magnitude to LLR_W bits, and "float" runs the read model's floating-point decoder on
# the bit-exact detector's LLRs, its extrinsic rounded to integers
RULES = {
    "model": None,
    "float": None,
    "down": Normalization(3, 2),
    "quarter": Normalization(3, 2, bias=1),
    "nearest": Normalization(3, 2, bias=2),
    "up": Normalization(3, 2, bias=3),
    "nearest-1": Normalization(3, 2, bias=2, offset=1),
    "13/16-down": Normalization(13, 4),
    "13/16-nearest": Normalization(13, 4, bias=8),
    "5/8-nearest": Normalization(5, 3, bias=4),
    "7/8-down": Normalization(7, 3),
    "nearest-dead1": Normalization(3, 2, bias=2, dead=1),
    "offset1": Normalization(1, 0, offset=1),
    "7/8-nearest-1": Normalization(7, 3, bias=4, offset=1),
    "half-first": Normalization(3, 2, bias=2, first=Normalization(1, 1, bias=1)),
    "down-first": Normalization(3, 2, bias=2, first=Normalization(3, 2)),
    "7/8-first": Normalization(3, 2, first=Normalization(7, 3)),
    "down-w": Normalization(3, 2, extra_bits=0),
    "13/16-down-w": Normalization(13, 4, extra_bits=0),
    "7/8-down-w": Normalization(7, 3, extra_bits=0),
    "15/16-down-w": Normalization(15, 4, extra_bits=0),
    "offset1-w": Normalization(1, 0, offset=1, extra_bits=0),
}


def decode(channel, width, local_iters, schedule, rule):
    if rule != "float":
        return ldpc.decode_round(channel, width, local_iters, schedule, RULES[rule])
    result = read_model.decode_round(channel, local_iters, schedule)
    lmax = det.llr_max(width)
    result.extrinsic = np.clip(np.round(result.extrinsic), -lmax, lmax).astype(np.int64)
    return result


def read_fixed(samples, erasures, profile, lba, width, rules, tables, schedule):
    """Status, global iterations and final-round iterations per rule of the bit-exact chain."""
    samples = np.clip(np.round(samples), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    lmax = det.llr_max(width)
    zero = np.zeros(len(samples), dtype=np.int64)
    inline = det.detect(samples, erasures, zero, profile.target, profile.llr_scale, width)
    mark, data_start = read_model.frame(inline.hard, tables)
    if mark == read_model.MARK_NONE:
        return {rule: (read_model.SYNC_LOST, 0, 0) for rule in rules}
    llr = np.where(erasures, 0, inline.llr)
    first = codec.deinterleave(read_model.media_values(llr, data_start).astype(np.int64), tables.ilv_skew)
    status = {}
    for rule in rules:
        status[rule] = (read_model.DECODE_FAIL, profile.global_iters, profile.local_iters)
        channel = first
        for number in range(profile.global_iters):
            if number > 0:
                apriori = read_model.global_apriori(result.extrinsic, data_start, tables, lmax)
                apriori = np.round(apriori).astype(np.int64)
                passed = det.detect(samples, erasures, apriori, profile.target, profile.llr_scale, width)
                media = read_model.media_values(passed.llr, data_start).astype(np.int64)
                channel = codec.deinterleave(media, tables.ilv_skew)
            result = decode(channel, width, profile.local_iters, schedule, rule)
            if result.converged:
                checked, _ = read_model.check_payload(result.hard, lba, operating_points.KEY)
                status[rule] = (checked, number + 1, result.iterations)
                break
    return status


_worker = {}


def _setup():
    if not operating_points._worker:
        operating_points._setup()
    _worker.update(operating_points._worker)
    _worker["schedule"] = ldpc.Schedule(_worker["tables"].base_shift)
    _worker["scaled"] = {}


def scaled_reader(scale):
    if scale not in _worker["scaled"]:
        _worker["scaled"][scale] = read_model.ReadModel(_worker["tables"], scale)
    return _worker["scaled"][scale]


def read_chunk(job):
    """Per sector of a chunk: {"float", ("scale", scale) or (width, rule): (failed, global iterations,
    final-round iterations)}."""
    snr_db, seed, numbers, widths, rules, cache, centres, scales = job
    if not _worker:
        _setup()
    profile = _worker["profile"]
    outcomes = []
    sectors = operating_points.captured(snr_db, seed, numbers, cache, not centres)
    for number, (samples, erasures, user, lba, _) in zip(numbers, sectors):
        reference = _worker["reader"].read_equalized(samples, erasures, profile, lba, operating_points.KEY)
        if reference.status == read_model.OK and reference.data != user:
            raise RuntimeError(f"sector {number} at {snr_db} dB: the model delivered wrong data")
        last = reference.rounds[-1] if reference.rounds else 0
        outcome = {"float": (reference.status != read_model.OK, reference.global_iters, last)}
        for scale in scales:
            other = scaled_reader(scale).read_equalized(samples, erasures, profile, lba, operating_points.KEY)
            last = other.rounds[-1] if other.rounds else 0
            outcome[("scale", scale)] = (other.status != read_model.OK, other.global_iters, last)
        for width in widths:
            status = read_fixed(samples, erasures, profile, lba, width, rules, _worker["tables"],
                                _worker["schedule"])
            for rule in rules:
                checked, rounds, iterations = status[rule]
                outcome[(width, rule)] = (checked != read_model.OK, rounds, iterations)
        outcomes.append((number, outcome))
    return outcomes


def sector_outcomes(pool, snr_db, sectors, seed, widths, rules, cache, centres=False, scales=()):
    """Outcome of sectors 0 to sectors - 1 at snr_db, in sector order."""
    os.makedirs(cache, exist_ok=True)
    size = operating_points.CENTRE_CHUNK if centres else operating_points.LOOP_CHUNK
    jobs = [(snr_db, seed, list(range(first, min(first + size, sectors))), widths, rules, cache, centres,
             tuple(scales))
            for first in range(0, sectors, size)]
    return [outcome for chunk in pool.map(read_chunk, jobs) for _, outcome in chunk]


def histogram(values, bins):
    return " ".join(f"{sum(value == entry for value in values):3d}" for entry in bins)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, nargs="+", default=list(POINTS))
    parser.add_argument("--sectors", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--widths", type=int, nargs="+", default=[5, 6, 7])
    parser.add_argument("--rules", nargs="+", default=["down", "model"], choices=list(RULES))
    parser.add_argument("--centres", action="store_true",
                        help="sample at the bit centres instead of through the model's timing loop")
    parser.add_argument("--model-scales", type=float, nargs="*", default=[],
                        help="also run the read model with these check-message scales, for comparison")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cache", default="build/codec_study")
    args = parser.parse_args()

    start = time.monotonic()
    columns = (["float"] + [("scale", scale) for scale in args.model_scales]
               + [(width, rule) for width in args.widths for rule in args.rules])
    sampling = "at the bit centres" if args.centres else "through the model's timing loop"
    with ProcessPoolExecutor(args.jobs) as pool:
        for snr_db in args.snr:
            outcomes = sector_outcomes(pool, snr_db, args.sectors, args.seed, args.widths, args.rules,
                                       args.cache, args.centres, args.model_scales)
            failed = {column: [number for number, outcome in enumerate(outcomes) if outcome[column][0]]
                      for column in columns}
            print(f"\n{snr_db:.2f} dB, {args.sectors} sectors sampled {sampling} "
                  f"({time.monotonic() - start:.0f} s)")
            print(f"{'LLR_W':>5} {'rule':>13} {'fails':>5} {'more':>4} {'global':>6}  "
                  f"{'by global 1 2 3':>15}  {'final round 1 2 3 4':>19}  sectors failing only here")
            for column in columns:
                if column == "float":
                    width, rule = "-", "read model"
                elif column[0] == "scale":
                    width, rule = "-", f"model {column[1]:g}"
                else:
                    width, rule = column
                used = [outcome[column][1] for outcome in outcomes]
                final = [outcome[column][2] for outcome in outcomes]
                only = sorted(set(failed[column]) - set(failed["float"]))
                print(f"{width:>5} {rule:>13} {len(failed[column]):5d} "
                      f"{len(failed[column]) - len(failed['float']):+4d} {sum(used):6d}  "
                      f"{histogram(used, (1, 2, 3)):>15}  {histogram(final, (1, 2, 3, 4)):>19}  "
                      f"{' '.join(map(str, only))}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
