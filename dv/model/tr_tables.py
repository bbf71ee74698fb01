#!/usr/bin/env python3
"""Write the constant tables of timing-recovery acquisition as a SystemVerilog package."""

import argparse
import math
import os
import sys
from fractions import Fraction

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_signal_model as signal_model  # noqa: E402

OUTPUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "tr",
                      "kr_tr_table_pkg.sv")
PER_LINE = 12


WIDTHS = {"COARSE_W": 7, "TRIG_W": 10, "RECIP_W": 14, "BIAS_W": 8, "ALPHA_W": 10, "BETA_W": 9,
          "GAMMA_W": 12, "WEIGHT_W": 18, "START_WEIGHT_W": 20}

# The first word's table: the larger normalized size's bits below its leading one and the
# smaller size's top bits
COARSE_X_BITS = 4
COARSE_Y_BITS = 5
# Counts 0 to 4 enter the fit together, as constant weights on the rotated phases: the first
# four, rotated by the start word's reference, in one cycle and the fifth in the next
BATCH_WORDS = 5
ROTATED_WORDS = 4
WEIGHT_ONE = 4096
# A fit that ends at count 4 or 3 loads the state after count 3 or 2 this many cycles later
# than a fitted word's own load, so its target is extrapolated that much further
SHORT_LATE = 2
THREE_LATE = 3


def coarse_table():
    """First-octant angle in whole codes at the centre of each cell, and its worst error."""
    normal = 1 << signal_model.NORMAL_MSB
    x_shift = signal_model.NORMAL_MSB - COARSE_X_BITS
    y_shift = signal_model.NORMAL_MSB + 1 - COARSE_Y_BITS
    half_bit = signal_model.CODES_PER_BIT // 2
    values = []
    for x_index in range(1 << COARSE_X_BITS):
        for y_index in range(1 << COARSE_Y_BITS):
            x = normal + (x_index << x_shift) + (1 << (x_shift - 1))
            y = (y_index << y_shift) + (1 << (y_shift - 1))
            values.append(min(round(math.atan2(y, x) * signal_model.CODES_PER_RADIAN), half_bit))
    worst = 0.0
    for x in range(normal, 2 * normal):
        for y in range(x + 1):
            entry = values[((x - normal) >> x_shift << COARSE_Y_BITS) + (y >> y_shift)]
            worst = max(worst, abs(math.atan2(y, x) * signal_model.CODES_PER_RADIAN - entry))
    return values, worst


def batch_weights(alpha, beta):
    """Weights in 1/4096 of the fit state after count 4 on the five rotated phases and f0.

    The recursion p = p + f + alpha r, f = f + beta r, r = a - p - f from p = a0 and f = f0 is
    linear in the phases and f0. The phases enter relative to the reference, and the weights of
    the phase sum to one, so the reference passes through whole. The last row is the reference
    of the word four on from the fourth word, p + 4 f after count 3, and the rows after it the
    state after count 3 and after count 2, for a fit that ends at count 4 or 3, whose targets
    reach the later cycle of their loads.
    """
    one = Fraction(1)
    phase = [one] + [Fraction(0)] * (BATCH_WORDS - 1) + [Fraction(0)]
    freq = [Fraction(0)] * BATCH_WORDS + [one]
    for count in range(1, BATCH_WORDS):
        gain_phase = Fraction(int(alpha[count]), signal_model.GAIN_ONE)
        gain_freq = Fraction(int(beta[count]), signal_model.GAIN_ONE)
        residual = [-p - f for p, f in zip(phase, freq)]
        residual[count] += 1
        phase = [p + f + gain_phase * r for p, f, r in zip(phase, freq, residual)]
        freq = [f + gain_freq * r for f, r in zip(freq, residual)]
        if count == ROTATED_WORDS - 2:
            three = ([p + f for p, f in zip(phase, freq)], list(freq),
                     [-(p + (signal_model.FIT_AHEAD + THREE_LATE) * f) for p, f in zip(phase, freq)])
        if count == ROTATED_WORDS - 1:
            reference = [p + 4 * f for p, f in zip(phase, freq)]
            short = ([p + f for p, f in zip(phase, freq)], list(freq),
                     [-(p + (signal_model.FIT_AHEAD + SHORT_LATE) * f) for p, f in zip(phase, freq)])
    target = [-(p + signal_model.FIT_AHEAD * f) for p, f in zip(phase, freq)]
    predict = [p + f for p, f in zip(phase, freq)]
    return [[round(w * WEIGHT_ONE) for w in row] for row in (predict, freq, target, reference, *short, *three)]


def table(name, width, values, signed=False):
    kind = "logic signed" if signed else "logic"
    bits = WIDTHS[width]
    for value in values:
        assert (-(1 << (bits - 1)) <= value < (1 << (bits - 1))) if signed else (0 <= value < (1 << bits))
    lines = [f"  localparam {kind} [{width}-1:0] {name}[{len(values)}] = '{{"]
    for first in range(0, len(values), PER_LINE):
        chunk = values[first:first + PER_LINE]
        text = ", ".join(f"-{bits}'sd{-v}" if v < 0 else (f"{bits}'sd{v}" if signed else f"{bits}'d{v}")
                         for v in chunk)
        comma = "," if first + PER_LINE < len(values) else ""
        lines.append(f"    {text}{comma}")
    lines.append("  };")
    return "\n".join(lines)


def package():
    coarse, worst = coarse_table()
    cosine = [int(v) for v in signal_model.COSINE]
    sine = [int(v) for v in signal_model.SINE]
    recip = [int(v) for v in signal_model.RECIP]
    bias = [int(v) for v in signal_model.BIAS]
    count = signal_model.ACQ_FIT_WORDS + 1
    cold = [list(map(int, gains[:count])) for gains in signal_model.gain_codes(False)]
    known = [list(map(int, gains[:count])) for gains in signal_model.gain_codes(True)]
    assert not any(known[1])
    first = BATCH_WORDS
    weights = {"COLD": batch_weights(cold[0], cold[1]), "KNOWN": batch_weights(known[0], known[1])}
    start_weights = [], []
    for name, rows in weights.items():
        for row, kind in zip(rows, ("PREDICT", "FREQ", "TARGET", "REFERENCE", "SHORT_PREDICT",
                                    "SHORT_FREQ", "SHORT_TARGET", "THREE_PREDICT", "THREE_FREQ",
                                    "THREE_TARGET")):
            start_weights[0].append(table(f"{kind}_WEIGHT_{name}", "WEIGHT_W", row[:ROTATED_WORDS],
                                          signed=True))
            if kind in ("PREDICT", "FREQ", "TARGET"):
                start_weights[0].append(f"  localparam logic signed [WEIGHT_W-1:0] LAST_{kind}_WEIGHT_{name} = "
                                        + (f"-{WIDTHS['WEIGHT_W']}'sd{-row[ROTATED_WORDS]};"
                                           if row[ROTATED_WORDS] < 0 else
                                           f"{WIDTHS['WEIGHT_W']}'sd{row[ROTATED_WORDS]};"))
            # A cold read starts from a zero f0, so its f0 weights are never used
            if name == "KNOWN":
                start_weights[1].append(f"  localparam logic signed [START_WEIGHT_W-1:0] START_{kind}_{name} = "
                                        + (f"-{WIDTHS['START_WEIGHT_W']}'sd{-row[-1]};" if row[-1] < 0 else
                                           f"{WIDTHS['START_WEIGHT_W']}'sd{row[-1]};"))
    parts = [
        "// Acquisition tables, generated by dv/model/tr_tables.py from the signal model; do not edit",
        "// verilog_format: off",
        "package kr_tr_table_pkg;",
        "",
        f"  localparam int unsigned COARSE_X_W = {COARSE_X_BITS};",
        f"  localparam int unsigned COARSE_Y_W = {COARSE_Y_BITS};",
        *[f"  localparam int unsigned {name} = {bits};" for name, bits in WIDTHS.items()],
        f"  localparam int unsigned GAIN_COUNT = {count};",
        f"  localparam int unsigned BATCH_WORDS = {first};",
        f"  localparam int unsigned ROTATED_WORDS = {ROTATED_WORDS};",
        "",
        "  // First-octant angle in whole codes by normalized larger and smaller component, at the",
        f"  // centre of each cell, within {worst:.2f} codes of the angle of the pair",
        table("COARSE", "COARSE_W", coarse),
        "",
        "  // Cosine and sine of each code of the preamble's turn, in 1/256",
        table("COSINE", "TRIG_W", cosine, signed=True),
        table("SINE", "TRIG_W", sine, signed=True),
        "",
        "  // Codes per radian over the amplitude, in 1/4096",
        table("RECIP", "RECIP_W", recip),
        "",
        "  // Angle bias of a preamble word by its sampling error, in 1/64 codes",
        table("BIAS", "BIAS_W", bias, signed=True),
        "",
        "  // Weights in 1/4096 of the rotated phases of counts 0 to 4, and of f0, in the",
        "  // prediction, drift and target after count 4",
        *start_weights[0],
        *start_weights[1],
        "",
        f"  // Fit gains in 1/1024 by the count of fitted words, from count {first},",
        "  // of the prediction (alpha + beta), the drift and the target",
        table("PREDICT_COLD", "ALPHA_W", [a + b for a, b in zip(cold[0][first:], cold[1][first:])]),
        table("BETA_COLD", "BETA_W", cold[1][first:]),
        table("GAMMA_COLD", "GAMMA_W", cold[2][first:]),
        table("PREDICT_KNOWN", "ALPHA_W", known[0][first:]),
        "",
        "endpackage",
        "// verilog_format: on",
        "",
    ]
    return "\n".join(parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=OUTPUT)
    parser.add_argument("--check", action="store_true", help="fail if the file differs")
    args = parser.parse_args()
    text = package()
    if args.check:
        with open(args.out) as handle:
            if handle.read() != text:
                print(f"{args.out} differs from the signal model's tables")
                return 1
        return 0
    with open(args.out, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
