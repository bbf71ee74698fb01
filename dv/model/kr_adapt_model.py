"""Reference model of the adaptation unit: equalizer input, Wiener solution and LMS."""

import math
import os
import re
import sys
from dataclasses import dataclass

import numpy as np
import scipy.linalg

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_signal_model as signal  # noqa: E402

LANES = 8
TAP_FRACTION = 256
TAP_MIN, TAP_MAX = -512, 511
ADC_MIN, ADC_MAX = -64, 63

# Words of a live read that reach the front end before its start
WORDS_BEFORE_START = 2


def sat(value, low, high):
    return np.minimum(np.maximum(value, low), high)


def asr(value, shift):
    """value * 2^-shift with an arithmetic shift, either direction."""
    value = np.asarray(value, dtype=np.int64)
    return value << -shift if shift < 0 else value >> shift


# Front end up to the FIR input, in the integer formulas of the front-end
# specification. The loop delays are those of its pipeline table.
@dataclass
class AgcSettings:
    gain_init: int = 0x100
    shift: int = 6
    amplitude: int = 64
    baseline_shift: int = 8
    ta_threshold: int = 100
    ta_guard_after: int = 8


PRESET_SKIP = 4
PRESET_WORDS = 4
BASELINE_DELAY = 4
GAIN_DELAY = 5
PRESET_DELAY = 6
GAIN_MAX = (1 << 24) - 1
BASELINE_MIN, BASELINE_MAX = -(1 << 23), (1 << 23) - 1
PRESET_TABLE = {i: int(math.floor(4096 / math.sqrt(i + 0.5) + 0.5)) for i in range(16, 64)}


def preset_gain(mean_square, amplitude):
    """Gain g (8 fraction bits) from the table, for a mean square M of 1 to 16383."""
    j = next(j for j in range(7) if mean_square * 4 ** j >= 1 << 12)
    i = (mean_square * 4 ** j) >> 8
    return min((amplitude * PRESET_TABLE[i] * 2 ** j) >> 8, 4095)


def equalizer_input(words, settings=None, start_word=WORDS_BEFORE_START):
    """AGC output a[n] (the FIR input) of every sample, words x 8 integers.

    Word start_word is taken at the start. Words before it see the loops at
    their reset values, which differs from the block, where they hold the
    previous sector's state; callers leave those words out.
    """
    settings = settings if settings is not None else AgcSettings()
    words = np.asarray(words, dtype=np.int64).reshape(-1, LANES)
    count = len(words)
    amplitude = settings.amplitude
    init = settings.gain_init << 12

    baseline_after = np.zeros(count, dtype=np.int64)
    gain_after = np.full(count, init, dtype=np.int64)
    out = np.zeros((count, LANES), dtype=np.int64)
    baseline = 0
    gain = init
    word_sum_last = 0
    detections = []
    ordinal = 0
    power = 0
    preset_pending = None
    tracking_from = None
    for w in range(count):
        since = w - start_word
        used_baseline = baseline_after[w - BASELINE_DELAY] if since >= BASELINE_DELAY else 0
        used_gain = gain_after[w - GAIN_DELAY] if since >= GAIN_DELAY else init
        d = (used_baseline + (1 << 15)) >> 16
        b = sat(words[w] - d, -128, 127)
        g = used_gain >> 12
        a = sat((b * g + 128) >> 8, -256, 255)
        out[w] = a

        word_sum = int(b.sum())
        sixteen = word_sum + word_sum_last
        word_sum_last = word_sum
        detections.append(settings.ta_threshold != 0 and abs(sixteen) > 4 * settings.ta_threshold)
        held = any(detections[max(0, w - settings.ta_guard_after):w + 1])
        update = since >= 0 and not held

        if update:
            baseline = int(sat(baseline + int(asr(word_sum, settings.baseline_shift - 13)), BASELINE_MIN,
                               BASELINE_MAX))

        # Preset, loaded one word after the measurement ends
        if preset_pending is not None:
            gain = preset_pending
            preset_pending = None
        if update and PRESET_SKIP <= ordinal < PRESET_SKIP + PRESET_WORDS:
            power += int(np.sum(b * b))
            if ordinal == PRESET_SKIP + PRESET_WORDS - 1:
                mean_square = min(power >> 5, 16383)
                if mean_square:
                    preset_pending = preset_gain(mean_square, amplitude) << 12
                    tracking_from = w + PRESET_DELAY
        if update and tracking_from is not None and w >= tracking_from:
            error = int(np.sum(amplitude ** 2 - np.minimum(a * a, 4 * amplitude ** 2)))
            gain = int(sat(gain + int(asr(error, settings.shift - 4)), 0, GAIN_MAX))
        if since >= 0 and held and PRESET_SKIP < ordinal < PRESET_SKIP + PRESET_WORDS:
            ordinal, power = PRESET_SKIP, 0
        elif update:
            ordinal += 1
        baseline_after[w] = baseline
        gain_after[w] = gain
    return out


def ideal_samples(bits, target=signal.DEFAULT_TARGET):
    """Target output of an NRZ record (1 as +1), zero history before it."""
    symbols = 2.0 * np.asarray(bits, dtype=np.float64) - 1.0
    return np.convolve(symbols, np.asarray(target, dtype=np.float64))[:len(symbols)]


# Wiener solution
@dataclass
class Solution:
    taps: np.ndarray
    delay: int
    mse: float
    power: float

    @property
    def error_db(self):
        """Equalizer error against the power of the ideal samples."""
        return 10.0 * math.log10(self.mse / self.power)


def regressors(samples, count):
    """Row n holds a[n], a[n-1], ..., a[n-count+1], for n from count-1 on."""
    samples = np.asarray(samples, dtype=np.float64)
    return scipy.linalg.toeplitz(samples[count - 1:], samples[count - 1::-1])


def aligned(samples, desired, count, delay, first, last):
    """Regressors and goals for outputs first to last-1, output n aiming at desired[n - delay]."""
    rows = regressors(samples, count)
    index = np.arange(first, last)
    keep = (index - delay >= 0) & (index - delay < len(desired)) & (index >= count - 1)
    index = index[keep]
    return rows[index - (count - 1)], np.asarray(desired, dtype=np.float64)[index - delay]


def wiener(samples, desired, count, delays, first, last):
    """Least-squares taps over the delays given; the normal equations are solved with SciPy."""
    best = None
    for delay in delays:
        matrix, goal = aligned(samples, desired, count, delay, first, last)
        gram = matrix.T @ matrix
        cross = matrix.T @ goal
        taps = scipy.linalg.solve(gram, cross, assume_a="pos")
        mse = float(np.mean((matrix @ taps - goal) ** 2))
        if best is None or mse < best.mse:
            best = Solution(taps, delay, mse, float(np.mean(goal ** 2)))
    return best


def equalizer_mse(samples, desired, taps, delay, first, last):
    """Mean square of FIR output less goal, taps as real numbers."""
    taps = np.asarray(taps, dtype=np.float64)
    matrix, goal = aligned(samples, desired, len(taps), delay, first, last)
    return float(np.mean((matrix @ taps - goal) ** 2))


def best_delay_mse(samples, desired, taps, delays, first, last):
    """The delay at which a tap set does best, and its error there."""
    results = [(equalizer_mse(samples, desired, taps, delay, first, last), delay) for delay in delays]
    mse, delay = min(results)
    return delay, mse


def codes_to_taps(codes):
    return np.asarray(codes, dtype=np.float64) / TAP_FRACTION


def tap_code(word):
    """Signed 10-bit tap of a register word."""
    value = int(word) & 0x3FF
    return value - 0x400 if value & 0x200 else value


# LMS of the taps and the target, update for update as the adaptation
# specification defines it. The model reads the unit's stream, so it needs no
# cycle timing beyond the edge numbers that it reports.
TARGET_TAPS = 5
FIR_TAPS_MAX = 16
H_FRACTION = 14
T_FRACTION = 10
H_MIN, H_MAX = -(1 << 23), (1 << 23) - 1
T_MIN, T_MAX = -(1 << 17), (1 << 17) - 1
A_BITS = 30
B_BITS = 22
# Edges from a start to the first word of a live read on the stream, less
# the decision latency. That word is taken two edges before the start and
# sampled by the unit 13 edges after it was taken.
RUN_DELAY = 11
UPDATE_EDGE = 7
TAP_PORT_EDGE = 8
ADAPT_SAMPLE_LEAD = 9


@dataclass
class LmsControl:
    """LMS_CTRL fields."""

    tap_en: bool = False
    tap_freeze: bool = False
    target_en: bool = False
    target_freeze: bool = False
    sign_error: bool = False
    carry: bool = False
    decimation: int = 0
    tap_mu: int = 0
    target_mu: int = 0

    @classmethod
    def from_word(cls, word):
        return cls(bool(word & 1), bool(word >> 1 & 1), bool(word >> 2 & 1), bool(word >> 3 & 1),
                   bool(word >> 4 & 1), bool(word >> 5 & 1), word >> 8 & 7, word >> 16 & 15, word >> 24 & 15)

    def word(self):
        return (int(self.tap_en) | int(self.tap_freeze) << 1 | int(self.target_en) << 2
                | int(self.target_freeze) << 3 | int(self.sign_error) << 4 | int(self.carry) << 5
                | self.decimation << 8 | self.tap_mu << 16 | self.target_mu << 24)

    @property
    def window(self):
        return 1 << (self.decimation + 3)


def rounded_shift(value, shift):
    """r(v, s): v for s = 0, else (v + 2^(s-1)) >>> s."""
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


PACKAGE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "pkg", "kr_pkg.sv")
FIR_TAPS_MIN = 8


def unit_taps(fir_taps):
    """A single tap of 1.0 at FIR_TAPS/2, which passes the signal through."""
    codes = [0] * FIR_TAPS_MAX
    codes[fir_taps // 2] = TAP_FRACTION
    return codes


def nominal_taps(fir_taps, package=PACKAGE):
    """Reset taps of the profile and of LMS_TAPk: the package constant FIR_NOMINAL_TAPS.

    The constant lists one row per FIR_TAPS from 16 down to 8, each with tap 15
    first, as the interface specification's section Zone profiles describes.
    """
    with open(package) as source:
        text = source.read()
    start = text.index("FIR_NOMINAL_TAPS")
    body = text[start:text.index("};", start)]
    rows = re.findall(r"\{((?:\s*10'h[0-9A-Fa-f]{3}\s*,?)+)\}", body)
    values = [[tap_code(int(code, 16)) for code in re.findall(r"10'h([0-9A-Fa-f]{3})", row)] for row in rows]
    assert len(values) == FIR_TAPS_MAX - FIR_TAPS_MIN + 1 and all(len(row) == FIR_TAPS_MAX for row in values), \
        "FIR_NOMINAL_TAPS does not have the expected shape"
    return values[FIR_TAPS_MAX - fir_taps][::-1]


@dataclass
class Update:
    """One window end: the edge of its last word, and h and t after it."""

    edge: int
    taps: tuple
    target: tuple
    tap_moved: bool
    target_moved: bool


class Lms:
    """Working taps H and target T, and the windows of the current run."""

    def __init__(self, fir_taps, latency=5):
        self.fir_taps = fir_taps
        self.latency = latency
        self.H = [code << H_FRACTION for code in nominal_taps(fir_taps)]
        self.T = [int(code) << T_FRACTION for code in signal.DEFAULT_TARGET]
        self.run_first_edge = None
        self.used = 0
        self.start_target = self.target()
        self.after_window = []
        self.saturations = 0
        self.clear_sums()

    def taps(self):
        return tuple(value >> H_FRACTION for value in self.H)

    def target(self):
        return tuple(value >> T_FRACTION for value in self.T)

    def write_tap(self, index, code):
        self.H[index] = int(code) << H_FRACTION

    def write_target(self, index, code):
        self.T[index] = int(code) << T_FRACTION

    def start(self, edge, control, profile_taps, profile_target, first_edge=None):
        """A start at edge S: reload what does not carry, open a new run.

        The run begins with the record's first word, at stream edge
        first_edge, which for a live read is S + RUN_DELAY + latency.
        """
        if not (control.tap_en and control.carry):
            self.H = [int(code) << H_FRACTION for code in profile_taps]
        if not (control.target_en and control.carry):
            self.T = [int(code) << T_FRACTION for code in profile_target]
        self.run_first_edge = edge + RUN_DELAY + self.latency if first_edge is None else first_edge
        self.used = 0
        self.start_target = self.target()
        self.after_window = []
        self.clear_sums()

    def clear_sums(self):
        self.sums_a = np.zeros(FIR_TAPS_MAX, dtype=np.int64)
        self.sums_b = np.zeros(TARGET_TAPS, dtype=np.int64)

    def error_target(self, window):
        return self.start_target if window < 2 else self.after_window[window - 2]

    def run(self, stream, control, first_edge, last_edge, on_window=None):
        """Windows that end on the used words of edges first_edge to last_edge-1 of the current run.

        stream holds per edge: decisions (8 bits), y (8), a (8), used. The
        words before first_edge supply the history. At each window end the
        update is made with control, or on_window(edge) is called to make it.
        Returns the updates made here.
        """
        updates = []
        window_words = control.window
        count = self.fir_taps
        edges = np.arange(max(first_edge, self.run_first_edge), last_edge)
        used_edges = edges[stream.used[edges]]
        decisions = stream.symbols()
        samples_a = stream.a.reshape(-1)
        samples_y = stream.y.reshape(-1)
        position = 0
        while position < len(used_edges):
            window = self.used // window_words
            take = min(window_words - self.used % window_words, len(used_edges) - position)
            chunk = used_edges[position:position + take]
            position += take
            self.used += take
            u = self.error_target(window)
            n = (chunk[:, None] * LANES + np.arange(LANES)[None, :]).reshape(-1)
            yhat = sum(u[j] * decisions[n - j] for j in range(TARGET_TAPS))
            e = np.clip(samples_y[n] - yhat, -128, 127)
            q = np.sign(e) if control.sign_error else e
            for k in range(count):
                self.sums_a[k] += int(np.sum(q * samples_a[n - k]))
            for j in range(1, TARGET_TAPS):
                self.sums_b[j] += int(np.sum(q * decisions[n - j]))
            if self.used % window_words == 0:
                if on_window is None:
                    updates.append(self.update(int(chunk[-1]), control))
                else:
                    on_window(int(chunk[-1]))
        return updates

    def update(self, edge, control):
        assert all(abs(int(v)) < 1 << (A_BITS - 1) for v in self.sums_a), "A_k outside its 30 bits"
        assert all(abs(int(v)) < 1 << (B_BITS - 1) for v in self.sums_b), "B_j outside its 22 bits"
        tap_moved = control.tap_en and not control.tap_freeze
        target_moved = control.target_en and not control.target_freeze
        if tap_moved:
            for k in range(self.fir_taps):
                value = self.H[k] - rounded_shift(int(self.sums_a[k]), control.tap_mu)
                self.saturations += not H_MIN <= value <= H_MAX
                self.H[k] = min(max(value, H_MIN), H_MAX)
        if target_moved:
            for j in range(1, TARGET_TAPS):
                value = self.T[j] + rounded_shift(int(self.sums_b[j]), control.target_mu)
                self.saturations += not T_MIN <= value <= T_MAX
                self.T[j] = min(max(value, T_MIN), T_MAX)
        self.after_window.append(self.target())
        self.clear_sums()
        return Update(edge, self.taps(), self.target(), tap_moved, target_moved)


@dataclass
class Stream:
    """The unit's stream, one entry per edge: decision bits, y and a per lane, and the used flag."""

    decision: np.ndarray
    y: np.ndarray
    a: np.ndarray
    used: np.ndarray

    def symbols(self):
        bits = (self.decision[:, None] >> np.arange(LANES)[None, :]) & 1
        return (2 * bits.astype(np.int64) - 1).reshape(-1)


def stream_from_ports(ports, latency=5):
    """Stream words from the port values sampled at each edge, aligned as the specification says.

    ports holds arrays indexed by edge: tr_valid, decision, eq_valid, eq (8 lanes),
    ta_flag, adapt (8 lanes). Edges before the first port sample read as zero.
    """
    edges = len(ports["tr_valid"])

    def shifted(values, delay):
        values = np.asarray(values)
        out = np.zeros_like(values)
        out[delay:] = values[:edges - delay]
        return out

    eq_valid = shifted(ports["eq_valid"], latency).astype(bool)
    ta_flag = shifted(ports["ta_flag"], latency).astype(bool)
    y = shifted(ports["eq"], latency).astype(np.int64)
    a = shifted(ports["adapt"], latency + ADAPT_SAMPLE_LEAD).astype(np.int64)
    used = np.asarray(ports["tr_valid"]).astype(bool) & eq_valid & ~ta_flag
    return Stream(np.asarray(ports["decision"], dtype=np.int64), y, a, used)


def fir_output(samples, codes, first, last):
    """Equalized samples first to last-1 by the front end's integer FIR."""
    codes = np.asarray(codes, dtype=np.int64)
    total = np.zeros(last - first, dtype=np.int64)
    for k, code in enumerate(codes):
        total += code * samples[first - k:last - k]
    return np.clip((total + 128) >> 8, -128, 127)


def closed_loop(samples, symbols, control, fir_taps, start_taps, target, first_word, passes=1):
    """LMS on a recorded equalizer input with its true decisions, the FIR closed around it.

    samples are the FIR inputs a[n] and symbols the decisions x[n] (+1 or -1)
    already aligned to the equalized samples. Each window's equalized samples
    come from the taps after the window before, which leaves out the few cycles
    that a tap load takes to reach the errors. Every pass is one replay of the
    same words with the taps carried over. Returns the taps after each pass.
    """
    samples = np.asarray(samples, dtype=np.int64).reshape(-1)
    words = len(samples) // LANES
    lms = Lms(fir_taps)
    taps = list(start_taps)
    results = []
    bits = ((np.asarray(symbols).reshape(words, LANES) > 0) << np.arange(LANES)).sum(axis=1)
    for _ in range(passes):
        stream = Stream(bits, np.zeros((words, LANES), dtype=np.int64), samples.reshape(words, LANES),
                        np.arange(words) >= first_word)
        carry = LmsControl(**{**control.__dict__, "carry": True})
        lms.start(first_word - RUN_DELAY - lms.latency, carry if results else control, taps, target)
        edge = first_word
        while edge < words:
            last = min(words, edge + control.window)
            stream.y[edge:last] = fir_output(samples, lms.taps()[:fir_taps], edge * LANES,
                                             last * LANES).reshape(-1, LANES)
            lms.run(stream, control, edge, last)
            edge = last
        taps = list(lms.taps())
        results.append(tuple(taps))
    return results


def slicer_decisions(y, target, history):
    """Decision-feedback slicer of the timing-recovery specification on equalized samples.

    history holds the last four decisions (+1 or -1), newest first, and is updated.
    """
    sign0 = 1 if target[0] >= 0 else -1
    decisions = np.empty(len(y), dtype=np.int64)
    for n, sample in enumerate(y):
        feedback = sum(int(target[j]) * history[j - 1] for j in range(1, TARGET_TAPS))
        decisions[n] = sign0 * (1 if sample - feedback >= 0 else -1)
        history[1:] = history[:-1]
        history[0] = decisions[n]
    return decisions


def window_decisions(y, target, before=8, after=8):
    """Decisions (+1 or -1) of the timing unit's windowed Viterbi detector.

    Each word of y is decided in its own window of `before` samples ahead of
    it, its 8 samples and `after` samples behind, started from equal state
    metrics, and the best end state is traced back. Samples outside y read as
    0. A tie keeps the predecessor whose dropped bit is 0.
    """
    y = np.asarray(y, dtype=np.float64)
    words = len(y) // LANES
    states = np.arange(16)
    previous = np.stack([states >> 1, (states >> 1) | 8], axis=1)
    history = (previous[:, :, None] >> np.arange(4)[None, None, :]) & 1
    symbols = np.concatenate([np.broadcast_to((states & 1)[:, None, None], (16, 2, 1)), history], axis=2)
    branch_ideal = (2.0 * symbols - 1.0) @ np.asarray(target, dtype=np.float64)
    length = before + LANES + after
    padded = np.concatenate([np.zeros(before), y, np.zeros(after + LANES)])
    window = padded[np.arange(words)[:, None] * LANES + np.arange(length)[None, :]]
    metric = np.zeros((words, 16))
    choices = np.zeros((length, words, 16), dtype=bool)
    for step in range(length):
        low = metric[:, previous[:, 0]] + (window[:, step, None] - branch_ideal[None, :, 0]) ** 2
        high = metric[:, previous[:, 1]] + (window[:, step, None] - branch_ideal[None, :, 1]) ** 2
        choices[step] = high < low
        metric = np.where(choices[step], high, low)
    state = np.argmin(metric, axis=1)
    bits = np.zeros((words, length), dtype=np.int64)
    rows = np.arange(words)
    for step in range(length - 1, -1, -1):
        bits[:, step] = state & 1
        state = previous[state, choices[step, rows, state].astype(np.int64)]
    return (2 * bits[:, before:before + LANES] - 1).reshape(-1)


def decision_loop(samples, control, fir_taps, start_taps, target, first_word, decide, passes=1,
                  lookahead_words=0, late_words=0):
    """LMS on a recorded equalizer input with decisions made on its own equalized samples.

    Each window's equalized samples come from the taps after the window before,
    which leaves out the few cycles that a tap load takes to reach the errors.
    decide(y, n) gives the decisions of the samples y, the first of which is
    sample n, and y runs lookahead_words past the window with the same taps. With late_words above 0 every word is
    paired with the decisions of the word that many words earlier, as a
    misaligned decision port would pair them. Every pass is one replay of the
    same words with the taps carried over. Returns the taps after each pass
    and the model, whose saturations count the clamped updates.
    """
    samples = np.asarray(samples, dtype=np.int64).reshape(-1)
    words = len(samples) // LANES
    lms = Lms(fir_taps)
    taps = list(start_taps)
    results = []
    for _ in range(passes):
        stream = Stream(np.zeros(words, dtype=np.int64), np.zeros((words, LANES), dtype=np.int64),
                        samples.reshape(words, LANES), np.arange(words) >= first_word)
        carry = LmsControl(**{**control.__dict__, "carry": True})
        lms.start(first_word - RUN_DELAY - lms.latency, carry if results else control, taps, target)
        edge = first_word
        while edge < words:
            last = min(words, edge + control.window)
            ahead = min(words, last + lookahead_words)
            y = fir_output(samples, lms.taps()[:fir_taps], (edge - late_words) * LANES, ahead * LANES)
            count = (last - edge) * LANES
            own = late_words * LANES
            stream.y[edge:last] = y[own:own + count].reshape(-1, LANES)
            bits = decide(y, (edge - late_words) * LANES)[:count] > 0
            stream.decision[edge:last] = (bits.reshape(-1, LANES) << np.arange(LANES)).sum(axis=1)
            lms.run(stream, control, edge, last)
            edge = last
        taps = list(lms.taps())
        results.append(tuple(taps))
    return results, lms


def slicer_loop(samples, control, fir_taps, start_taps, target, first_word, passes=1):
    """LMS with the decision-feedback slicer's decisions, the FIR closed around it."""
    history = [-1] * 4
    results, _ = decision_loop(samples, control, fir_taps, start_taps, target, first_word,
                               lambda y, _: slicer_decisions(y, target, history), passes)
    return results


def viterbi_loop(samples, control, fir_taps, start_taps, target, first_word, passes=1, late_words=0):
    """LMS with the windowed Viterbi's decisions, the FIR closed around it."""
    return decision_loop(samples, control, fir_taps, start_taps, target, first_word,
                         lambda y, _: window_decisions(y, target), passes, lookahead_words=2,
                         late_words=late_words)


def plant_capture(pw50, snr_db, bits=12000, seed=11):
    """FIR input, ideal samples and symbols of a random record played at the bit centres.

    Entry j of each array belongs to sample j, which sits on record bit
    j - gate_offset; the entries before the record are 0.
    """
    import kr_plant_model as plant

    config = plant.PlantConfig(pw50=pw50, awgn_on=1, snr_db=snr_db, seed=seed)
    data = np.random.default_rng(seed).integers(0, 2, bits, dtype=np.uint8)
    record = np.concatenate([signal.preamble_bits(), data])
    source = plant.Plant(config)
    source.load(record)
    words = source.play((len(record) + config.gate_offset) // LANES).words
    samples = equalizer_input(words, start_word=0).reshape(-1)
    count = len(samples) - config.gate_offset
    desired = np.zeros(len(samples))
    desired[config.gate_offset:] = ideal_samples(record)[:count]
    symbols = np.zeros(len(samples), dtype=np.int64)
    symbols[config.gate_offset:] = 2 * record[:count].astype(np.int64) - 1
    return samples, desired, symbols, config.gate_offset
