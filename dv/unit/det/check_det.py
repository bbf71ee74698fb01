#!/usr/bin/env python3
"""Compare every output beat of a tb_kr_det run with the detector model."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import kr_det_model as det  # noqa: E402

TAPS = 5
TAP_BITS = 8
SAMPLE_BITS = 8
SHOWN = 10


def fields(text, width, count):
    value = int(text, 16)
    mask = (1 << width) - 1
    return [(value >> (width * lane)) & mask for lane in range(count)]


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def read_beats(path):
    """Streams of (input beats, output beats), split at each reset."""
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("W "):
        raise ValueError(f"{path}: no width line")
    _, width, lanes = lines[0].split()
    streams = [([], [])]
    for number, line in enumerate(lines[1:], 2):
        words = line.split()
        if words == ["R"]:
            streams.append(([], []))
        elif len(words) == 7 and words[0] == "I":
            streams[-1][0].append(words[1:])
        elif len(words) == 3 and words[0] == "O":
            streams[-1][1].append(words[1:])
        else:
            raise ValueError(f"{path}:{number}: cannot read {line!r}")
    return int(width), int(lanes), streams


def expected_record(beats, width, lanes):
    """Model output of one record. A record cut short by a reset is padded
    with erased samples, which no LLR that the bank gave out can depend on."""
    start, target_text, scale_text = beats[0][:3]
    if start != "1":
        raise ValueError("a record does not begin with a start beat")
    target = tuple(signed(tap, TAP_BITS) for tap in fields(target_text, TAP_BITS, TAPS))
    scale = int(scale_text, 16)
    samples, erasures, apriori = [], [], []
    for words in beats:
        samples += [signed(v, SAMPLE_BITS) for v in fields(words[3], SAMPLE_BITS, lanes)]
        erasures += fields(words[4], 1, lanes)
        apriori += [signed(v, width) for v in fields(words[5], width, lanes)]
    count = det.RECORD_BITS
    missing = max(0, count - len(samples))
    samples = np.array(samples[:count] + [0] * missing)
    erasures = np.array(erasures[:count] + [1] * missing, bool)
    apriori = np.array(apriori[:count] + [0] * missing)
    result = det.detect(samples, erasures, apriori, target, scale, width, modular=True)
    return result.llr, result.hard, target, scale


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dir", type=Path, help="run folder with det_beats.txt")
    args = parser.parse_args()

    width, lanes, streams = read_beats(args.dir / "det_beats.txt")
    record_beats = -(-det.RECORD_BITS // lanes)
    compared = 0
    wrong = 0
    for number, (inputs, outputs) in enumerate(streams):
        if len(outputs) > len(inputs):
            print(f"stream {number}: {len(outputs)} output beats for {len(inputs)} input beats")
            wrong += 1
        for record in range(-(-len(outputs) // record_beats)):
            first = record * record_beats
            llr, hard, target, scale = expected_record(inputs[first : first + record_beats],
                                                       width, lanes)
            record_wrong = 0
            for beat, (llr_text, hard_text) in enumerate(outputs[first : first + record_beats]):
                seen_llr = [signed(v, width) for v in fields(llr_text, width, lanes)]
                seen_hard = fields(hard_text, 1, lanes)
                for lane in range(lanes):
                    position = beat * lanes + lane
                    if position < det.RECORD_BITS:
                        want = (int(llr[position]), int(hard[position]))
                    else:
                        want = (0, 0)
                    seen = (seen_llr[lane], seen_hard[lane])
                    compared += 1
                    if seen != want:
                        if wrong < SHOWN:
                            print(f"stream {number}, record {record}, bit {position}: LLR "
                                  f"{seen[0]}, hard {seen[1]}, model LLR {want[0]}, hard {want[1]}")
                        wrong += 1
                        record_wrong += 1
            print(f"stream {number}, record {record}: target {target}, scale {scale:#04x}, "
                  f"{min(len(outputs) - first, record_beats)} output beats, {record_wrong} "
                  f"differ from the model")

    print(f"{compared} output lanes compared with the model at LLR_W {width}, {wrong} differ")
    if compared == 0 or wrong != 0:
        print("FAIL check_det")
        return 1
    print("PASS check_det")
    return 0


if __name__ == "__main__":
    sys.exit(main())
