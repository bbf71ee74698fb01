#!/usr/bin/env python3
"""Check of the adapt_lms unit test: every tap load, target output and LMS register read against the model."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import kr_adapt_model as adapt  # noqa: E402

DECISION_LATENCY = 5
LANES = 8

LMS_CTRL = 0x808
LMS_STATUS = 0x80C
LMS_TAP0 = 0xA00
LMS_TARGET = 0xA40
LMS_TARGET4 = 0xA44

# The port is driven at the edge at which a start, an update or a register
# write takes effect, and sampled at the next one
PORT_AFTER_STATE = 1
# A status read this close to a window end is not compared, because the
# specification gives the window count no exact edge
STATUS_MARGIN = 12

# A tap set is expected to be at most this far from the Wiener solution of
# its own sector after the first sector of the test
CONVERGED_DB = 1.0


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def lanes(word, count, bits):
    return [signed(word >> (bits * i), bits) for i in range(count)]


class Trace:
    def __init__(self, path):
        rows, self.profiles, self.accesses = [], {}, []
        for line in Path(path).read_text().splitlines():
            words = line.split()
            if words[0] == "e":
                rows.append(words[1:])
            elif words[0] == "p":
                self.profiles[int(words[1])] = (lanes(int(words[2], 16), adapt.FIR_TAPS_MAX, 10),
                                                lanes(int(words[3], 16), adapt.TARGET_TAPS, 8))
            elif words[0] == "r":
                edge, write, addr, wdata, strb, rdata, slverr = words[1:]
                self.accesses.append({"edge": int(edge), "write": write == "1", "addr": int(addr, 16),
                                      "wdata": int(wdata, 16), "strb": int(strb, 16), "rdata": int(rdata, 16),
                                      "slverr": slverr == "1"})
        first = int(rows[0][0])
        assert all(int(row[0]) == first + index for index, row in enumerate(rows)), "trace edges not consecutive"
        count = first + len(rows)

        def column(index, convert=int):
            values = [0] * first + [convert(row[index]) for row in rows]
            return values

        hex_value = lambda text: int(text, 16)  # noqa: E731
        self.edges = count
        self.rst_n = np.array(column(1), dtype=bool)
        self.start = np.array(column(2), dtype=bool) & self.rst_n
        self.tr_valid = np.array(column(6), dtype=bool)
        self.decision = np.array(column(7, hex_value), dtype=np.int64)
        self.eq_valid = np.array(column(8), dtype=bool)
        self.eq = np.array([lanes(v, LANES, 8) for v in column(9, hex_value)], dtype=np.int64)
        self.ta_flag = np.array(column(10), dtype=bool)
        self.adapt = np.array([lanes(v, LANES, 9) for v in column(11, hex_value)], dtype=np.int64)
        self.tap_valid = np.array(column(12), dtype=bool)
        self.tap = column(13, hex_value)
        self.target_apply = np.array(column(14), dtype=bool)
        self.target = column(15, hex_value)
        self.first = np.array(column(16), dtype=bool)


class Checker:
    """Replays the trace's starts, resets and register writes through the model in edge order."""

    def __init__(self, trace, fir_taps):
        self.trace = trace
        self.problems = []
        self.stream = adapt.stream_from_ports({"tr_valid": trace.tr_valid, "decision": trace.decision,
                                               "eq_valid": trace.eq_valid, "eq": trace.eq,
                                               "ta_flag": trace.ta_flag, "adapt": trace.adapt},
                                              DECISION_LATENCY)
        self.fir_taps = fir_taps
        self.lms = adapt.Lms(fir_taps, DECISION_LATENCY)
        self.control_writes = [(0, 0)]
        self.state = [(0, self.lms.taps(), self.lms.target())]
        self.expected_pulses = {}
        self.frozen_ends = set()
        self.window_ends = []
        self.run_starts = []
        self.writes = sorted((a["edge"] + 1, index, a) for index, a in enumerate(trace.accesses) if a["write"])
        self.write_next = 0
        self.saturations = 0

    # Control register as the logic sees it at an edge
    def control_at(self, edge):
        word = 0
        for effective, value in self.control_writes:
            if effective <= edge:
                word = value
        return adapt.LmsControl.from_word(word)

    def record(self, edge):
        self.state.append((edge, self.lms.taps(), self.lms.target()))

    def state_at(self, edge):
        """h and t after every event at or before edge."""
        taps, target = self.state[0][1], self.state[0][2]
        for at, h, t in self.state:
            if at <= edge:
                taps, target = h, t
        return taps, target

    def expect_pulse(self, state_edge, why):
        self.expected_pulses[state_edge + PORT_AFTER_STATE] = (why, state_edge)

    def apply_writes(self, up_to, inclusive=True):
        while self.write_next < len(self.writes):
            effective, _, access = self.writes[self.write_next]
            if effective > up_to or (effective == up_to and not inclusive):
                break
            self.write_next += 1
            addr, data, strb = access["addr"], access["wdata"], access["strb"]
            if strb != 0xF:
                self.problems.append(f"register write at edge {access['edge']} with strobes {strb:x} is not modelled")
            if addr == LMS_CTRL:
                self.control_writes.append((effective, data & 0x0F0F073F))
            elif LMS_TAP0 <= addr < LMS_TAP0 + 4 * adapt.FIR_TAPS_MAX:
                self.lms.write_tap((addr - LMS_TAP0) // 4, signed(data, 10))
                self.record(effective)
                if self.control_at(effective).tap_en:
                    self.expect_pulse(effective, f"write of 0x{addr:03x}")
            elif addr == LMS_TARGET:
                for j in range(4):
                    self.lms.write_target(j, signed(data >> (8 * j), 8))
                self.record(effective)
            elif addr == LMS_TARGET4:
                self.lms.write_target(4, signed(data, 8))
                self.record(effective)

    def on_window(self, last_edge):
        """Window end: writes before the update edge, the update, then writes at it (the write wins)."""
        edge = last_edge + adapt.UPDATE_EDGE
        self.apply_writes(edge, inclusive=False)
        control = self.control_at(edge)
        update = self.lms.update(last_edge, control)
        self.window_ends.append(last_edge)
        self.record(edge)
        if update.tap_moved:
            self.expect_pulse(edge, f"update of the window ending at edge {last_edge}")
        elif control.tap_en:
            self.frozen_ends.add(edge + PORT_AFTER_STATE)
        self.apply_writes(edge)

    def run(self):
        trace = self.trace
        resets = [e for e in range(1, trace.edges) if not trace.rst_n[e] and trace.rst_n[e - 1]]
        starts = [int(e) for e in np.flatnonzero(trace.start)]
        boundaries = sorted([(e, "start") for e in starts] + [(e, "reset") for e in resets])
        boundaries.append((trace.edges + adapt.UPDATE_EDGE, "end"))
        run_control = None
        run_first = None
        for edge, kind in boundaries:
            # Windows of the open run whose update lands before this boundary
            if run_control is not None:
                self.lms.run(self.stream, run_control, run_first, edge - adapt.UPDATE_EDGE, self.on_window)
            self.apply_writes(edge)
            if kind == "reset":
                self.saturations += self.lms.saturations
                self.lms = adapt.Lms(self.fir_taps, DECISION_LATENCY)
                self.control_writes.append((edge, 0))
                self.write_next = len([w for w in self.writes if w[0] <= edge])
                self.record(edge)
                run_control = None
            elif kind == "start":
                control = self.control_at(edge)
                profile_taps, profile_target = trace.profiles[edge]
                self.check_target_output(edge)
                self.lms.start(edge, control, profile_taps, profile_target, self.first_edge(edge))
                self.record(edge)
                self.run_starts.append(edge)
                if control.tap_en:
                    self.expect_pulse(edge, "start")
                run_control, run_first = control, edge
        self.saturations += self.lms.saturations
        print(f"{self.saturations} updates saturated a working tap or target value")
        self.check_pulses()
        self.check_reads()
        return self.problems

    def first_edge(self, start):
        """Stream edge of the first word of the record that the start began."""
        marks = np.flatnonzero(self.trace.first[start + 1:])
        if len(marks) == 0:
            return self.trace.edges + DECISION_LATENCY
        return start + 1 + int(marks[0]) + DECISION_LATENCY

    def check_target_output(self, start):
        """At a start the target port holds t and TARGET_EN as they stood after the edge before."""
        _, target = self.state_at(start - 1)
        apply = self.control_at(start - 1).target_en
        seen = tuple(lanes(self.trace.target[start], adapt.TARGET_TAPS, 8))
        if seen != tuple(target) or bool(self.trace.target_apply[start]) != apply:
            self.problems.append(f"start at edge {start}: target port {seen} apply "
                                 f"{int(self.trace.target_apply[start])}, expected {tuple(target)} apply {int(apply)}")

    def check_pulses(self):
        seen = [int(e) for e in np.flatnonzero(self.trace.tap_valid)]
        extra = [e for e in seen if e not in self.expected_pulses and e not in self.frozen_ends]
        missing = [e for e in self.expected_pulses if e not in seen]
        for edge in extra[:5]:
            self.problems.append(f"tap load sampled at edge {edge} that the model does not expect")
        for edge in missing[:5]:
            self.problems.append(f"no tap load sampled at edge {edge} ({self.expected_pulses[edge][0]})")
        wrong = 0
        for edge in seen:
            state_edge = self.expected_pulses[edge][1] if edge in self.expected_pulses else edge - PORT_AFTER_STATE
            taps, _ = self.state_at(state_edge)
            port = tuple(lanes(self.trace.tap[edge], adapt.FIR_TAPS_MAX, 10))
            if port != tuple(taps):
                wrong += 1
                if wrong <= 5:
                    self.problems.append(f"tap load at edge {edge}: {port}, model {tuple(taps)}")
        frozen = len([e for e in seen if e not in self.expected_pulses])
        print(f"{len(seen)} tap loads seen, {len(self.expected_pulses)} expected, {wrong} with other values, "
              f"{len(extra)} unexpected, {len(missing)} missing, {frozen} at frozen window ends (allowed), "
              f"{len(self.window_ends)} windows in {len(self.run_starts)} runs")

    def check_reads(self):
        compared = 0
        for access in self.trace.accesses:
            if access["write"]:
                continue
            edge, addr, value = access["edge"], access["addr"], access["rdata"]
            taps, target = self.state_at(edge)
            if LMS_TAP0 <= addr < LMS_TAP0 + 4 * adapt.FIR_TAPS_MAX:
                expected = taps[(addr - LMS_TAP0) // 4] & 0x3FF
            elif addr == LMS_TARGET:
                expected = sum((target[j] & 0xFF) << (8 * j) for j in range(4))
            elif addr == LMS_TARGET4:
                expected = target[4] & 0xFF
            elif addr == LMS_CTRL:
                expected = self.control_at(edge).word()
            elif addr == LMS_STATUS:
                if any(abs(end - edge) <= STATUS_MARGIN for end in self.window_ends):
                    continue
                run_start = max([s for s in self.run_starts if s <= edge], default=None)
                windows = sum(1 for end in self.window_ends if run_start is not None and run_start < end <= edge)
                expected = min(windows, 0xFFFF) << 16 | int(self.trace.target_apply[edge + 1])
                value &= 0xFFFF0001
            else:
                continue
            compared += 1
            if value != expected:
                self.problems.append(f"read of 0x{addr:03x} at edge {edge}: 0x{value:08x}, model 0x{expected:08x}")
        print(f"{compared} LMS register reads compared")


def convergence(trace, checker):
    """Equalizer error of the taps read after the first sector, against the Wiener solution of its stream.

    Both are measured over the second half of the sector, where the taps have settled.
    """
    first = checker.run_starts[0]
    end = checker.run_starts[1] if len(checker.run_starts) > 1 else trace.edges
    used = np.flatnonzero(checker.stream.used[first:end]) + first
    half = used[len(used) // 2:]
    samples = checker.stream.a.reshape(-1)
    symbols = checker.stream.symbols()
    target = trace.profiles[first][1]
    desired = np.zeros(len(samples))
    for j, tap in enumerate(target):
        desired[j:] += tap * symbols[:len(samples) - j]
    rows = (half[:, None] * LANES + np.arange(LANES)[None, :]).reshape(-1)
    fir_taps = checker.fir_taps
    solution = adapt.wiener(samples, desired, fir_taps, [0], int(rows[0]), int(rows[-1]) + 1)
    reads = [a for a in trace.accesses if not a["write"] and LMS_TAP0 <= a["addr"] < LMS_TAP0 + 4 * fir_taps
             and first < a["edge"] < end]
    taps = [signed(a["rdata"], 10) for a in sorted(reads, key=lambda a: a["addr"])][:fir_taps]
    mse = adapt.equalizer_mse(samples, desired, adapt.codes_to_taps(taps), 0, int(rows[0]), int(rows[-1]) + 1)
    gap = 10.0 * np.log10(mse / solution.mse)
    print(f"first sector: Wiener error {solution.error_db:.2f} dB, taps read back {gap:.2f} dB above it")
    return [] if gap <= CONVERGED_DB else [f"taps after the first sector are {gap:.2f} dB above the Wiener solution"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="the test's folder, with lms_trace.txt")
    parser.add_argument("--taps", type=int, default=12, help="FIR_TAPS of the testbench")
    args = parser.parse_args()
    trace = Trace(Path(args.out) / "lms_trace.txt")
    checker = Checker(trace, args.taps)
    problems = checker.run()
    problems += convergence(trace, checker)
    for problem in problems:
        print(f"FAIL: {problem}")
    print(f"adapt_lms check: {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
