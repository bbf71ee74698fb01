#!/usr/bin/env python3
"""Write the constant tables of timing-recovery acquisition as a SystemVerilog package."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_signal_model as signal_model  # noqa: E402

OUTPUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "tr",
                      "kr_tr_table_pkg.sv")
PER_LINE = 12


WIDTHS = {"OCTANT_W": 14, "TRIG_W": 10, "RECIP_W": 14, "BIAS_W": 8, "GAIN_W": 15}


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
    # The octant angle less the bias at the sampling error it gives when it is added to a
    # multiple of a bit, and the angle plus the bias when it is subtracted
    octant = signal_model.OCTANT.reshape(-1)
    bias = signal_model.BIAS
    half = signal_model.CODES_PER_BIT // 2
    plus = [int(v - bias[((v >> 6) - half) % 128]) for v in octant]
    minus = [-int(v + bias[(-((v + 63) >> 6) - half) % 128]) for v in octant]
    cosine = [int(v) for v in signal_model.COSINE]
    sine = [int(v) for v in signal_model.SINE]
    recip = [int(v) for v in signal_model.RECIP]
    bias = [int(v) for v in signal_model.BIAS]
    count = signal_model.ACQ_FIT_WORDS + 1
    cold = [list(map(int, gains[:count])) for gains in signal_model.gain_codes(False)]
    known = [list(map(int, gains[:count])) for gains in signal_model.gain_codes(True)]
    assert not any(known[1])
    parts = [
        "// Acquisition tables, written by dv/model/tr_tables.py from the signal model",
        "// verilog_format: off",
        "package kr_tr_table_pkg;",
        "",
        f"  localparam int unsigned OCTANT_X_W = {signal_model.ANGLE_X_BITS};",
        f"  localparam int unsigned OCTANT_Y_W = {signal_model.ANGLE_Y_BITS};",
        *[f"  localparam int unsigned {name} = {bits};" for name, bits in WIDTHS.items()],
        f"  localparam int unsigned GAIN_COUNT = {count};",
        "",
        "  // First-octant angle in 1/64 codes by normalized larger and smaller component, less",
        "  // the bias, for a fold that adds the angle to a multiple of a bit, and the negated angle",
        "  // less the bias for a fold that subtracts it",
        table("OCTANT_PLUS", "OCTANT_W", plus, signed=True),
        table("OCTANT_MINUS", "OCTANT_W", minus, signed=True),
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
        "  // Fit gains in 1/1024 by the count of fitted words, the start word first",
        table("ALPHA_COLD", "GAIN_W", cold[0]),
        table("BETA_COLD", "GAIN_W", cold[1]),
        table("GAMMA_COLD", "GAIN_W", cold[2]),
        table("ALPHA_KNOWN", "GAIN_W", known[0]),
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
