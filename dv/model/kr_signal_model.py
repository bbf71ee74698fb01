"""Floating-point model of the front end and timing recovery, closed around the plant."""

import math
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np
import scipy.linalg

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_det_model as det  # noqa: E402
import kr_plant_model as plant  # noqa: E402

LANES = 8
PI_CODES = 128
CODES_PER_BIT = 128
FE_LATENCY = 12
PI_LATENCY = 6
CODE_TO_WORD = PI_LATENCY + 1
# Read record from the gate's first word
RECORD_WORDS = det.RECORD_BITS // LANES
SLEW_LIMIT = 16
FREQ_LIMIT = 10240 / 4096
MM_LIMIT = 512
EQ_MIN, EQ_MAX = -128, 127
AGC_MIN, AGC_MAX = -256, 255
TAP_FRACTION = 256
TAP_MIN, TAP_MAX = -512, 511
FIR_TAPS = 12
DEFAULT_TARGET = (16, 32, 0, -32, -16)

# Acquisition: cycles from a raw word on the port to the first code that reflects it, words
# fitted from the start word, and the first word whose Mueller-Muller error the loop takes
ACQ_LATENCY = 4
ACQ_FIT_WORDS = 22
MM_FIRST_WORD = 24
HOT_FACTOR = 2
ANGLE_VARIANCE = 2.0
FREQUENCY_PRIOR = 256.0
ZONE_PRIOR = 0.0
HOT_GUARD_WORDS = 1
START_LIMIT = 10
FIT_MIN_WORDS = 8

# Decision device pipelines, cycles from the equalized word to its Mueller-Muller error
SLICER_CYCLES = 3
VITERBI_STEPS_PER_CYCLE = 2
VITERBI_EXTRA_CYCLES = 3
DEFAULT_DEVICE = "viterbi:8,8"

# Mueller-Muller error in codes per code of timing error, on random data at the bit centre
MM_SLOPE = 1.3

# Weights of the ki term of the errors formed one and two cycles ago
PENDING_WEIGHTS = ((1, 1.0), (2, 2.0))

# Lock loss: RMS timing error over a window of samples against the bit grid
LOCK_WINDOW = 1024
LOCK_RMS = 0.10
SLIP_WINDOW = 64
SLIP_LIMIT = 0.5

# Lock monitor of the unit: samples with a large decision error per block of used words
MONITOR_ERROR = 32
MONITOR_WORDS = 64
MONITOR_LIMIT = 32
KICK_LIMIT = 24
KICK_ERROR = 8.0

# Sector layout
PREAMBLE_BITS = 192
POSTAMBLE_BITS = 32
SECTOR_BITS = 37712
PREAMBLE_CELL = (1, 1, 0, 0)


@dataclass
class Profile:
    """Zone profile fields that the front end and timing recovery read, in register units."""

    fir_tap: tuple = ()
    target: tuple = DEFAULT_TARGET
    agc_gain_init: int = 0x100
    agc_shift: int = 6
    agc_amplitude: int = 64
    baseline_shift: int = 8
    acq_kp_shift: int = 5
    acq_ki_shift: int = 9
    acq_bits: int = 128
    acq_detect: int = 100
    trk_kp_shift: int = 8
    trk_ki_shift: int = 14
    fallback_bits: int = 1024
    ta_threshold: int = 100
    ta_guard_before: int = 8
    ta_guard_after: int = 8

    def taps(self, count=FIR_TAPS):
        if self.fir_tap:
            codes = np.zeros(count)
            codes[:min(count, len(self.fir_tap))] = self.fir_tap[:count]
        else:
            codes = np.zeros(count)
            codes[count // 2] = TAP_FRACTION
        return codes / TAP_FRACTION


def wrap(value, period=CODES_PER_BIT):
    """Into [-period/2, period/2)."""
    return (np.asarray(value, dtype=np.float64) + period / 2) % period - period / 2


# Records
def preamble_bits(count=PREAMBLE_BITS):
    return np.resize(np.array(PREAMBLE_CELL, dtype=np.uint8), count)


def sector_record(seed=1, bits=SECTOR_BITS):
    """Preamble, random bits in place of marks and data, postamble."""
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 2, bits - PREAMBLE_BITS - POSTAMBLE_BITS, dtype=np.uint8)
    return np.concatenate([preamble_bits(), data, preamble_bits(POSTAMBLE_BITS)])


def target_output(bits, target=DEFAULT_TARGET):
    """Ideal sample of each record bit, NRZ 1 as +1, zeros before the record."""
    symbols = 2.0 * np.asarray(bits, dtype=np.float64) - 1.0
    return np.convolve(symbols, np.asarray(target, dtype=np.float64))[:len(symbols)]


# FIR and Wiener solution
def fir(samples, taps, history=None):
    """y[n] = sum over k of taps[k] * x[n-k]; history holds the samples before x[0]."""
    samples = np.asarray(samples, dtype=np.float64)
    taps = np.asarray(taps, dtype=np.float64)
    count = len(taps)
    if history is None:
        history = np.zeros(samples.shape[:-1] + (count - 1,))
    padded = np.concatenate([history, samples], axis=-1)
    out = np.zeros(samples.shape)
    length = samples.shape[-1]
    for k in range(count):
        start = count - 1 - k
        out += taps[k] * padded[..., start:start + length]
    return out


@dataclass
class Wiener:
    taps: np.ndarray
    delay: int
    mse: float
    signal_power: float
    gram: np.ndarray = field(repr=False)
    cross: np.ndarray = field(repr=False)

    @property
    def error_db(self):
        """Equalizer error relative to the target's output power."""
        return 10.0 * math.log10(self.mse / self.signal_power)


def regressors(samples, count):
    """Rows [x[n], x[n-1], ..., x[n-count+1]] for n >= count-1."""
    samples = np.asarray(samples, dtype=np.float64)
    index = np.arange(count - 1, len(samples))[:, None] - np.arange(count)[None, :]
    return samples[index]


def wiener_taps(samples, desired, count=FIR_TAPS, delays=None):
    """Least-squares taps from samples to desired[n - delay], over the delays given.

    Solves the normal equations (X'X) h = X'd for each delay and keeps the delay
    with the smallest error.
    """
    samples = np.asarray(samples, dtype=np.float64)
    desired = np.asarray(desired, dtype=np.float64)
    rows = regressors(samples, count)
    length = len(rows)
    if delays is None:
        delays = range(count)
    best = None
    for delay in delays:
        wanted = desired[count - 1 - delay:count - 1 - delay + length]
        usable = min(len(wanted), length)
        matrix, goal = rows[:usable], wanted[:usable]
        gram = matrix.T @ matrix / usable
        cross = matrix.T @ goal / usable
        taps = scipy.linalg.solve(gram, cross, assume_a="pos")
        mse = float(np.mean((matrix @ taps - goal) ** 2))
        if best is None or mse < best.mse:
            best = Wiener(taps, delay, mse, float(np.mean(goal ** 2)), gram, cross)
    return best


def equalizer_error(samples, desired, taps, delay):
    samples = np.asarray(samples, dtype=np.float64)
    count = len(taps)
    rows = regressors(samples, count)
    wanted = np.asarray(desired, dtype=np.float64)[count - 1 - delay:count - 1 - delay + len(rows)]
    usable = min(len(rows), len(wanted))
    return float(np.mean((rows[:usable] @ np.asarray(taps) - wanted[:usable]) ** 2))


def quantize_taps(taps):
    """Profile format: signed 10 bits, 8 fraction bits."""
    codes = np.clip(np.round(np.asarray(taps) * TAP_FRACTION), TAP_MIN, TAP_MAX)
    return tuple(int(value) for value in codes)


# Plant sampling one word at a time
class Sampler:
    """Plays records for a batch of runs, each with its own phase, offset and, optionally, record
    and plant seed. Runs given one record and no seeds share the record and the noise."""

    def __init__(self, bits, codes=None, config=None, start_phase=(0.0,), freq_ppm=(0.0,),
                 cycles=0, seeds=None):
        self.config = config if config is not None else plant.PlantConfig()
        self.runs = len(start_phase)
        records = np.asarray(bits, dtype=np.uint8)
        if records.ndim == 1:
            records = np.broadcast_to(records, (self.runs, len(records)))
        if codes is None:
            codes = np.zeros(records.shape, dtype=np.uint8)
        codes = np.broadcast_to(np.asarray(codes, dtype=np.uint8), records.shape)
        if seeds is None:
            seeds = np.full(self.runs, self.config.seed, dtype=np.int64)
        self.seeds = np.asarray(seeds, dtype=np.int64)
        shared = np.all(self.seeds == self.seeds[0]) and np.all(records == records[0])
        transitions = []
        for run in range(1 if shared else self.runs):
            source = plant.Plant(replace(self.config, seed=int(self.seeds[run])))
            source.load(records[run], codes[run])
            transitions.append(source.transitions())
        self.plant = source
        if shared:
            transitions = transitions * self.runs
        self.time = np.stack([entry[0] for entry in transitions])
        self.amp = np.stack([entry[1] for entry in transitions])
        self.width = np.stack([entry[2] for entry in transitions])
        self.count = self.time.shape[1]
        phase = np.asarray(start_phase, dtype=np.float64)
        self.origin = 0.5 + phase - float(self.config.gate_offset)
        self.rate = 1.0 + np.asarray(freq_ppm, dtype=np.float64) * 1e-6
        self.cycles = cycles
        self.extra = np.zeros(cycles * LANES)
        cfg = self.config
        sample = np.arange(cycles * LANES, dtype=np.float64)
        if cfg.baseline_mode == plant.BASELINE_SINE:
            self.extra += cfg.baseline_amp * np.sin(2.0 * math.pi * sample / cfg.baseline_period)
        elif cfg.baseline_mode == plant.BASELINE_WALK:
            self.extra += self.plant._walk(len(sample), 0)
        self.noise_keys = np.array([plant.stream_key(int(seed), 0, plant.STREAM_NOISE)
                                    for seed in self.seeds], dtype=np.uint64)[:, None]
        self.position = np.zeros((self.runs, cycles * LANES))

    def _noise(self, lanes):
        first = plant.uniforms(self.noise_keys, lanes, 0)
        second = plant.uniforms(self.noise_keys, lanes, 1)
        return np.sqrt(-2.0 * np.log(first)) * np.cos(plant.TWO_PI * second)

    def word(self, index, steps):
        """ADC word `index` for each run, sampled with `steps` PI codes counted from word 0."""
        cfg = self.config
        lanes = index * LANES + np.arange(LANES)
        sample = lanes.astype(np.float64)[None, :]
        position = self.origin[:, None] + self.rate[:, None] * (
            sample + np.asarray(steps, dtype=np.float64)[:, None] / 128.0)
        signal = np.zeros(position.shape)
        centre = np.floor(position).astype(np.int64)
        for offset in range(-cfg.window, cfg.window + 1):
            bit = centre + offset
            valid = (bit >= 0) & (bit < self.count)
            safe = np.where(valid, bit, 0)
            amp = np.take_along_axis(self.amp, safe, axis=1)
            time = np.take_along_axis(self.time, safe, axis=1)
            width = np.take_along_axis(self.width, safe, axis=1)
            valid &= amp != 0.0
            distance = 2.0 * (position - time) / width
            term = amp / (1.0 + distance * distance)
            signal = np.where(valid, signal + term, signal)
        if cfg.baseline_mode != plant.BASELINE_OFF:
            signal = signal + self.extra[lanes][None, :]
        if cfg.asperity_on:
            start = float(cfg.asperity_start)
            inside = (position >= start) & (position < start + float(cfg.asperity_length))
            if cfg.asperity_decay > 0.0:
                bump = cfg.asperity_amp * np.exp(-(position - start) / cfg.asperity_decay)
            else:
                bump = np.full(position.shape, cfg.asperity_amp)
            signal = np.where(inside, signal + bump, signal)
        if cfg.awgn_on:
            signal = signal + cfg.noise_sigma() * self._noise(lanes.astype(np.uint64)[None, :])
        self.position[:, lanes] = position
        return plant.quantize(signal, cfg.full_scale).astype(np.float64)


# Front end
class FrontEnd:
    """Baseline restoration, AGC, asperity detector and FIR, a word per call, batched over runs."""

    BASELINE_DELAY = 4
    GAIN_DELAY = 5
    PRESET_SKIP = 4
    PRESET_WORDS = 4
    PRESET_DELAY = 6
    GUARD_BEFORE_MAX = 8

    def __init__(self, profile, runs=1, taps=FIR_TAPS):
        self.profile = profile
        self.runs = runs
        self.taps = profile.taps(taps)
        self.history = np.zeros((runs, len(self.taps) - 1))
        self.baseline = np.zeros(runs)
        self.gain = np.full(runs, profile.agc_gain_init / 256.0)
        self.baseline_after = []
        self.gain_after = []
        self.preset_pending = np.zeros(runs, dtype=bool)
        self.preset_gain = np.zeros(runs)
        self.word_sums = [np.zeros(runs)]
        self.detections = []
        self.updates = np.zeros(runs, dtype=np.int64)
        self.power = np.zeros(runs)
        self.tracking_from = np.full(runs, -1, dtype=np.int64)
        self.index = 0
        self.outputs = []
        self.scaled = []

    def _in_use(self, states, delay, initial):
        """A loop value updated after word w is first used for word w + delay."""
        index = self.index - delay
        return states[index] if index >= 0 else initial

    def step(self, raw, valid=True):
        """Take one raw word (runs x 8); returns nothing, outputs appear FE_LATENCY words later."""
        profile = self.profile
        word = self.index
        valid = np.broadcast_to(np.asarray(valid), (self.runs,))
        initial_gain = np.full(self.runs, profile.agc_gain_init / 256.0)

        # Baseline subtract and AGC
        baseline = self._in_use(self.baseline_after, self.BASELINE_DELAY, np.zeros(self.runs))
        gain = self._in_use(self.gain_after, self.GAIN_DELAY, initial_gain)
        restored = raw - baseline[:, None]
        scaled = np.clip(restored * gain[:, None], AGC_MIN, AGC_MAX)
        self.scaled.append(scaled)

        # Asperity detector
        word_sum = restored.sum(axis=1)
        sixteen = word_sum + self.word_sums[-1]
        self.word_sums.append(word_sum)
        threshold = profile.ta_threshold
        detect = (threshold != 0) & (np.abs(sixteen) > 4 * threshold)
        self.detections.append(detect)
        after = profile.ta_guard_after
        recent = self.detections[max(0, word - after):word + 1]
        held = np.any(recent, axis=0)
        update = valid & ~held

        # Baseline loop
        step = word_sum / 8.0 * 2.0 ** -profile.baseline_shift
        self.baseline = self.baseline + np.where(update, step, 0.0)
        self.baseline_after.append(self.baseline.copy())

        # AGC preset and tracking
        target = float(profile.agc_amplitude)
        ordinal = self.updates
        last = self.PRESET_SKIP + self.PRESET_WORDS - 1
        measuring = update & (ordinal >= self.PRESET_SKIP) & (ordinal <= last)
        self.power = np.where(measuring, self.power + np.sum(restored ** 2, axis=1), self.power)
        finished = measuring & (ordinal == last)
        mean_square = self.power / (self.PRESET_WORDS * LANES)
        preset = finished & (mean_square > 0)

        # The preset is loaded one word after the measurement, so that it is in use
        # PRESET_DELAY words after the last measured word
        self.gain = np.where(self.preset_pending, self.preset_gain, self.gain)
        self.preset_pending = preset
        self.preset_gain = target / np.sqrt(np.where(preset, mean_square, 1.0))
        self.tracking_from = np.where(preset, word + self.PRESET_DELAY, self.tracking_from)
        tracking = update & (self.tracking_from >= 0) & (word >= self.tracking_from)
        error = np.sum(target ** 2 - np.minimum(scaled ** 2, 4 * target ** 2), axis=1)
        gain_step = error * 2.0 ** (-16 - profile.agc_shift)
        self.gain = np.maximum(self.gain + np.where(tracking, gain_step, 0.0), 0.0)
        self.gain_after.append(self.gain.copy())
        self.updates = self.updates + update

        # A held word inside the measurement restarts it
        restart = valid & held & (ordinal > self.PRESET_SKIP) & (ordinal <= last)
        self.updates = np.where(restart, self.PRESET_SKIP, self.updates)
        self.power = np.where(restart, 0.0, self.power)

        # FIR
        equalized = fir(scaled, self.taps, self.history)
        self.history = np.concatenate([self.history, scaled], axis=1)[:, -(len(self.taps) - 1):]
        self.outputs.append((np.clip(equalized, EQ_MIN, EQ_MAX), valid))
        self.index += 1

    def scaled_samples(self):
        """AGC output of every word so far, runs x samples."""
        return np.concatenate(self.scaled, axis=1)

    def flagged(self, word):
        before = min(self.profile.ta_guard_before, self.GUARD_BEFORE_MAX)
        after = self.profile.ta_guard_after
        window = self.detections[max(0, word - after):min(len(self.detections), word + before + 1)]
        return np.any(window, axis=0)

    def output(self, word):
        """Equalized word `word` and its erasure flag, due FE_LATENCY cycles after its raw word."""
        samples, valid = self.outputs[word]
        return samples, valid & self.flagged(word)


# Timing recovery
def preamble_iq(raw):
    """In-phase and quadrature sums of raw words against the period-4 preamble."""
    raw = np.asarray(raw, dtype=np.float64)
    in_phase = raw[..., 0] - raw[..., 2] + raw[..., 4] - raw[..., 6]
    quadrature = raw[..., 1] - raw[..., 3] + raw[..., 5] - raw[..., 7]
    return in_phase, quadrature


def preamble_angle(raw):
    """Angle of each raw word against the period-4 preamble, in codes (512 a turn)."""
    in_phase, quadrature = preamble_iq(raw)
    return np.arctan2(-quadrature, in_phase) * (4 * CODES_PER_BIT) / (2.0 * math.pi)


def preamble_error(raw):
    """Sampling error of a preamble word in codes, positive when late."""
    return wrap(preamble_angle(raw) - CODES_PER_BIT / 2)


def preamble_magnitude(raw):
    in_phase, quadrature = preamble_iq(raw)
    return np.abs(in_phase) + np.abs(quadrature)


def hot_word(raw, threshold):
    """Raw-word asperity check of acquisition: the preamble sums to about zero over a word."""
    if threshold == 0:
        return np.zeros(np.shape(raw)[:-1], dtype=bool)
    return np.abs(np.sum(raw, axis=-1)) > HOT_FACTOR * threshold


def fit_gain_table(known_frequency, count=ACQ_FIT_WORDS):
    """Phase and frequency gains of the fit for angles 1 to `count`.

    These are the gains of a Kalman filter of phase and frequency with angle
    noise ANGLE_VARIANCE and a frequency prior of FREQUENCY_PRIOR (or
    ZONE_PRIOR when the zone's frequency is known), started on the first
    angle. They depend on the count alone, so the unit keeps them as a
    constant table. With a wide prior they tend to the gains of a
    least-squares line through every angle so far.
    """
    prior = ZONE_PRIOR if known_frequency else FREQUENCY_PRIOR
    covariance = np.array([[ANGLE_VARIANCE, 0.0], [0.0, prior]])
    transition = np.array([[1.0, 1.0], [0.0, 1.0]])
    gains = [(1.0, 0.0)]
    for _ in range(count - 1):
        covariance = transition @ covariance @ transition.T
        alpha = covariance[0, 0] / (covariance[0, 0] + ANGLE_VARIANCE)
        beta = covariance[1, 0] / (covariance[0, 0] + ANGLE_VARIANCE)
        gain = np.array([[alpha], [beta]])
        covariance = covariance - gain @ covariance[:1, :]
        gains.append((float(alpha), float(beta)))
    return gains


def target_levels(target):
    """Every ideal sample that the target can produce, ascending."""
    bits = (np.arange(32)[:, None] >> np.arange(5)[None, :]) & 1
    return np.unique((2.0 * bits - 1.0) @ np.asarray(target, dtype=np.float64))


class LevelSlicer:
    """Memoryless slicer of each equalized sample to the nearest ideal sample of the target."""

    name = "slicer"
    lag_words = 0

    def __init__(self, target, runs):
        self.levels = target_levels(target)
        self.middles = 0.5 * (self.levels[1:] + self.levels[:-1])
        self.runs = runs

    def step(self, word):
        """Ideal samples of this word, decisions (none), and the word they belong to (lag 0)."""
        ideal = self.levels[np.searchsorted(self.middles, word)]
        return word, ideal, np.full(word.shape, np.nan)


class WindowViterbi:
    """16-state Viterbi on the target over a short window around each word.

    Every word gets its own window: `before` samples in front of it, its own 8
    and `after` behind, started from equal metrics. The best end state is traced
    back and the decisions of the word's 8 samples are kept. Words are given out
    ceil(after / 8) words late.
    """

    name = "viterbi"
    # Cycles between a window's first word and its first add-compare-select
    branch_cycles = 1

    def __init__(self, target, runs, before=16, after=16):
        self.target = np.asarray(target, dtype=np.float64)
        self.runs = runs
        self.before = before
        self.after = after
        self.lag_words = -(-after // LANES)
        self.samples = np.zeros((runs, before + LANES * (self.lag_words + 1)))
        self.count = 0
        states = np.arange(16)
        self.next_bit = states & 1
        self.previous = np.stack([states >> 1, (states >> 1) | 8], axis=1)
        history = (self.previous[:, :, None] >> np.arange(4)[None, None, :]) & 1
        symbols = np.concatenate([np.broadcast_to(self.next_bit[:, None, None], (16, 2, 1)),
                                  history], axis=2)
        self.branch_ideal = (2.0 * symbols - 1.0) @ self.target

    def step(self, word):
        """Equalized samples, ideal samples and decisions of the word `lag_words` before this one."""
        self.samples = np.concatenate([self.samples[:, LANES:], word], axis=1)
        self.count += 1
        window = self.samples[:, -(self.before + LANES + LANES * self.lag_words):]
        window = window[:, :self.before + LANES + self.after]
        length = window.shape[1]
        branch = (window[:, :, None, None] - self.branch_ideal[None, None, :, :]) ** 2
        metric = np.zeros((self.runs, 16))
        choices = np.zeros((length, self.runs, 16), dtype=np.int64)
        for step in range(length):
            # A tie keeps the predecessor whose dropped bit is 0
            low = metric[:, self.previous[:, 0]] + branch[:, step, :, 0]
            high = metric[:, self.previous[:, 1]] + branch[:, step, :, 1]
            choice = high < low
            choices[step] = choice
            metric = np.where(choice, high, low)
        state = np.argmin(metric, axis=1)
        bits = np.zeros((self.runs, length))
        rows = np.arange(self.runs)
        for step in range(length - 1, -1, -1):
            bits[:, step] = state & 1
            state = self.previous[state, choices[step, rows, state]]
        symbols = 2.0 * bits - 1.0
        first = self.before
        ideal = np.zeros((self.runs, LANES))
        for tap, weight in enumerate(self.target):
            ideal += weight * symbols[:, first - tap:first - tap + LANES]
        return window[:, first:first + LANES], ideal, symbols[:, first:first + LANES]


def decision_device(kind, target, runs):
    if kind == "slicer":
        return LevelSlicer(target, runs)
    if kind.startswith("viterbi"):
        _, _, sizes = kind.partition(":")
        before, after = (int(value) for value in sizes.split(",")) if sizes else (16, 16)
        return WindowViterbi(target, runs, before, after)
    raise ValueError(f"no decision device {kind}")


def device_latency(device):
    """Cycles from an equalized word on the unit's input to its Mueller-Muller error."""
    if isinstance(device, WindowViterbi):
        steps = device.before + LANES + device.after
        return (device.lag_words + device.branch_cycles + -(-steps // VITERBI_STEPS_PER_CYCLE)
                + VITERBI_EXTRA_CYCLES)
    return SLICER_CYCLES


def mueller_muller(word, ideal, last_sample, last_ideal):
    """Mueller-Muller error of a word in codes, saturated as the unit does."""
    previous = np.concatenate([last_sample[:, None], word[:, :-1]], axis=1)
    previous_ideal = np.concatenate([last_ideal[:, None], ideal[:, :-1]], axis=1)
    total = np.sum(previous * ideal - word * previous_ideal, axis=1)
    return np.clip(total / 64.0, -MM_LIMIT, MM_LIMIT - 1) / 4.0


@dataclass
class LoopResult:
    codes: np.ndarray
    position: np.ndarray
    angle_error: np.ndarray
    mm_error: np.ndarray
    words: np.ndarray
    decisions: np.ndarray
    equalized: np.ndarray
    ideal: np.ndarray
    accumulator: np.ndarray
    integrator: np.ndarray
    mm_used: np.ndarray
    start_word: np.ndarray
    fitted: np.ndarray
    gate_offset: int = 16
    stayed: np.ndarray = None
    fallback: np.ndarray = None
    loop_used: np.ndarray = None
    at_limit: np.ndarray = None

    def rms(self, first_bit, last_bit):
        return np.array([plant.rms_phase_error(row, first_bit, last_bit) for row in self.position])

    def grid_error(self, reference_bit=PREAMBLE_BITS):
        """Timing error against the bit grid held at `reference_bit`, in T, per sample.

        Sample j of the stream is meant for record bit j - gate_offset + shift,
        with the whole-bit shift that the loop chose, read off at the reference.
        """
        sample = np.arange(self.position.shape[1])
        offset = self.position - (sample - self.gate_offset + 0.5)
        near = (self.position >= reference_bit - 16) & (self.position < reference_bit)
        shift = np.array([np.round(np.median(row[mask])) if mask.any() else 0.0
                          for row, mask in zip(offset, near)])
        return offset - shift[:, None]

    def lock_lost(self, first_bit=PREAMBLE_BITS, last_bit=SECTOR_BITS - 1):
        """Lock loss by the rule of the specification, with the two measures it is made of.

        Returns the loss flags, the worst RMS over LOCK_WINDOW samples and the
        largest mean over SLIP_WINDOW samples, both in T, of the timing error
        against the bit grid held at `first_bit`.
        """
        error = self.grid_error(first_bit)
        worst = np.zeros(len(error))
        slip = np.zeros(len(error))
        for run, row in enumerate(error):
            chosen = (self.position[run] >= first_bit) & (self.position[run] < last_bit + 1)
            values = row[chosen]
            square = np.concatenate([[0.0], np.cumsum(values ** 2)])
            total = np.concatenate([[0.0], np.cumsum(values)])
            window = min(LOCK_WINDOW, len(values))
            worst[run] = math.sqrt(np.max(square[window:] - square[:-window]) / window)
            window = min(SLIP_WINDOW, len(values))
            slip[run] = np.max(np.abs(total[window:] - total[:-window])) / window
        return (worst > LOCK_RMS) | (slip > SLIP_LIMIT), worst, slip

    def pi_schedule(self, run, initial=0):
        """Codes in the order the plant samples them, for Plant.play."""
        before = np.full(CODE_TO_WORD, initial, dtype=np.int64)
        return np.concatenate([before, self.codes[run]]) % PI_CODES


class TimingLoop:
    """Accumulator, integrator and code of the second-order loop, batched over runs."""

    def __init__(self, profile, runs, initial_code=0):
        self.profile = profile
        self.runs = runs
        self.code = np.full(runs, float(initial_code))
        self.initial = self.code.copy()
        self.accumulator = self.code.copy()
        self.integrator = np.zeros(runs)
        self.code_history = []
        self.formed = {}

    def code_in_force(self, word):
        index = word - CODE_TO_WORD
        return self.code_history[index] if index >= 0 else self.initial

    def set_integrator(self, value):
        self.integrator = np.clip(value, -FREQ_LIMIT, FREQ_LIMIT)

    def form(self, cycle, error, word, delay, shifts, use=True):
        """Error that the present accumulator would see, less the two errors still pending."""
        kp = 4.0 * 2.0 ** -np.asarray(shifts[0], dtype=np.float64)
        ki = 4.0 * 2.0 ** -np.asarray(shifts[1], dtype=np.float64)
        now = error + (self.accumulator - self.code_in_force(word)) - delay * self.integrator
        for age, weight in PENDING_WEIGHTS:
            if cycle - age in self.formed:
                earlier, kp_earlier, ki_earlier, _ = self.formed[cycle - age]
                now = now - (kp_earlier + weight * ki_earlier) * earlier
        now = np.where(use, now, 0.0)
        self.formed[cycle] = (now, kp, ki, delay)

    def advance(self, cycle):
        """End of cycle: move the accumulator by the integrator and apply the terms formed two
        cycles ago."""
        accumulator = self.accumulator + self.integrator
        integrator = self.integrator
        due = self.formed.pop(cycle - 2, None)
        if due is not None:
            now, kp, ki, delay = due
            accumulator = accumulator - (kp + (delay + 3) * ki) * now
            integrator = integrator - ki * now
        self.set_integrator(integrator)
        self.accumulator = accumulator

    def slew(self):
        # Rounded half up, as the unit does
        move = np.clip(np.floor(self.accumulator + 0.5) - self.code, -SLEW_LIMIT, SLEW_LIMIT)
        self.code = self.code + move


# Acquisition fixed point. The fit state is in 1/4096 codes modulo four bit periods (the
# preamble's period), measured phases in 1/64 codes, and the gains in 1/1024.
PHASE_ONE = 4096
PHASE_MODULO = 4 * CODES_PER_BIT * PHASE_ONE
MEASURE_ONE = 64
MEASURE_MODULO = 4 * CODES_PER_BIT * MEASURE_ONE
GAIN_ONE = 1024
CODES_PER_RADIAN = 4 * CODES_PER_BIT / (2.0 * math.pi)
# Octant table of the first angle, indexed by the normalized larger and smaller component
ANGLE_X_BITS = 6
ANGLE_Y_BITS = 7
NORMAL_MSB = 8
# Rotation: sine and cosine in 1/256, reciprocal amplitude in 1/4096 codes per LSB
TRIG_ONE = 256
RECIP_ONE = 4096
AMPLITUDE_MIN = 32
AMPLITUDE_MAX = 511
# Words past the start word before the fit state of the start word reaches the rotation
ROTATION_FIRST = 4
# Sine and cosine parts of the angle bias of a preamble word over its sampling error, in codes,
# from preamble_bias_fit on the default plant, and the share of it that the table removes. The
# fitted sine also holds some of the ADC rounding, which differs between words: removing all of
# it left 2.91% T at a 24-bit gate lead without noise, 0.6 of it 2.55% T.
PREAMBLE_BIAS = (1.28, -0.10)
BIAS_SHARE = 0.6
# The fit's drift is kept modulo 64 codes a word, in the 18 bits of the zone frequency register
FREQ_MODULO = 1 << 18
# Words from a fitted word to the word that its code moves
FIT_AHEAD = ACQ_LATENCY + CODE_TO_WORD
# The first two fitted words place the target at the bit centre nearest to the code
CHOOSE_COUNTS = 2


def octant_table():
    """First-octant angle in 1/64 codes at the centre of each normalized cell."""
    table = np.zeros((1 << ANGLE_X_BITS, 1 << ANGLE_Y_BITS), dtype=np.int64)
    shift = NORMAL_MSB - ANGLE_X_BITS
    for x_index in range(1 << ANGLE_X_BITS):
        x = (1 << NORMAL_MSB) + (x_index << shift) + (1 << (shift - 1))
        for y_index in range(1 << ANGLE_Y_BITS):
            y = (y_index << shift) + (1 << (shift - 1))
            angle = round(math.atan2(y, x) * CODES_PER_RADIAN * MEASURE_ONE)
            table[x_index, y_index] = min(angle, CODES_PER_BIT // 2 * MEASURE_ONE)
    return table


def trig_table():
    """Cosine and sine of every whole code of the preamble's turn, in 1/256."""
    turn = np.arange(4 * CODES_PER_BIT) * 2.0 * math.pi / (4 * CODES_PER_BIT)
    return (np.round(np.cos(turn) * TRIG_ONE).astype(np.int64),
            np.round(np.sin(turn) * TRIG_ONE).astype(np.int64))


def recip_table():
    """Codes per radian over the amplitude, in 1/4096, for amplitudes 0 to AMPLITUDE_MAX."""
    amplitude = np.maximum(np.arange(AMPLITUDE_MAX + 1), AMPLITUDE_MIN)
    return np.round(RECIP_ONE * CODES_PER_RADIAN / amplitude).astype(np.int64)


def gain_codes(known_frequency):
    """Fit gains in 1/1024 for counts 0 to ACQ_FIT_WORDS, the target gain alpha + 11 beta last."""
    gains = [(1.0, 0.0)] + fit_gain_table(known_frequency, ACQ_FIT_WORDS + 1)
    alpha = np.array([round(a * GAIN_ONE) for a, _ in gains], dtype=np.int64)
    beta = np.array([round(b * GAIN_ONE) for _, b in gains], dtype=np.int64)
    return alpha, beta, alpha + FIT_AHEAD * beta


def preamble_bias_fit(config=None):
    """Sine and cosine parts of the angle error of preamble words over the sampling error.

    Words of a static preamble are sampled at 128 phases across the bit, and the mean angle error
    at each phase is fitted with one period of a sine. The part that stays is the aliased third
    harmonic of the preamble and the ADC rounding of its samples.
    """
    phases = np.arange(CODES_PER_BIT) / CODES_PER_BIT - 0.5
    sampler = Sampler(preamble_bits(400), config=config, start_phase=phases,
                      freq_ppm=np.zeros(len(phases)), cycles=26)
    words = np.array([sampler.word(index, np.zeros(len(phases))) for index in range(3, 26)])
    error = wrap(preamble_error(words) - CODES_PER_BIT * phases[None, :]).mean(axis=0)
    turn = 2.0 * math.pi * phases
    basis = np.stack([np.ones_like(turn), np.sin(turn), np.cos(turn)], axis=1)
    weights = np.linalg.lstsq(basis, error, rcond=None)[0]
    return float(weights[1]), float(weights[2])


def bias_table():
    """Angle bias of a preamble word by its sampling error, in 1/64 codes."""
    phase = np.arange(CODES_PER_BIT) * 2.0 * math.pi / CODES_PER_BIT
    bias = PREAMBLE_BIAS[0] * np.sin(phase) + PREAMBLE_BIAS[1] * np.cos(phase)
    return np.round(BIAS_SHARE * bias * MEASURE_ONE).astype(np.int64)


OCTANT = octant_table()
COSINE, SINE = trig_table()
RECIP = recip_table()
BIAS = bias_table()


def preamble_iq_int(raw):
    """Integer in-phase and quadrature sums, the quadrature signed so that the angle is
    atan2(quadrature, in-phase)."""
    raw = np.asarray(raw).astype(np.int64)
    in_phase = raw[..., 0] - raw[..., 2] + raw[..., 4] - raw[..., 6]
    quadrature = raw[..., 3] - raw[..., 1] + raw[..., 7] - raw[..., 5]
    return in_phase, quadrature


def lead_bit(value):
    """Highest bit of a signed word that differs from its sign, 0 if none."""
    word = np.where(value < 0, ~value, value)
    top = np.zeros(np.shape(value), dtype=np.int64)
    for bit in range(NORMAL_MSB + 1):
        top = np.where(word >= (1 << bit), bit, top)
    return top


def ones_size(value):
    """Size of a signed word in ones' complement: one less than its magnitude when negative."""
    return np.where(value < 0, ~value, value)


def table_angle(in_phase, quadrature):
    """Angle of the pair in 1/64 codes, 512 codes a turn, from the octant table.

    Both components are shifted up together until one of them has its first bit below the sign
    at NORMAL_MSB, and the octant fold then works on their sizes in ones' complement.
    """
    shift = NORMAL_MSB - np.maximum(lead_bit(in_phase), lead_bit(quadrature))
    x = ones_size(in_phase << shift)
    y = ones_size(quadrature << shift)
    swap = y > x
    major = np.where(swap, y, x)
    minor = np.where(swap, x, y)
    cut = NORMAL_MSB - ANGLE_X_BITS
    x_index = (major >> cut) & ((1 << ANGLE_X_BITS) - 1)
    y_index = np.minimum(minor >> cut, (1 << ANGLE_Y_BITS) - 1)
    octant = OCTANT[x_index, y_index]
    quarter = CODES_PER_BIT * MEASURE_ONE
    first = np.where(swap, quarter - octant, octant)
    angle = np.where(in_phase >= 0, np.where(quadrature >= 0, first, 4 * quarter - first),
                     np.where(quadrature >= 0, 2 * quarter - first, 2 * quarter + first))
    return angle % MEASURE_MODULO


def amplitude_of(in_phase, quadrature):
    """Larger component plus 3/8 of the smaller, within 7% of the magnitude."""
    x = np.abs(in_phase)
    y = np.abs(quadrature)
    large = np.maximum(x, y)
    small = np.minimum(x, y)
    return np.clip(large + ((3 * small) >> 3), 0, AMPLITUDE_MAX)


def rotated_phase(in_phase, quadrature, reference, recip):
    """Media-relative phase of a word from its pair turned back by the reference code.

    The pair is rotated by the reference angle, and the rotated quadrature times the
    reciprocal amplitude is the small angle left, which is added to the reference. The result
    is in 1/64 codes modulo the turn.
    """
    index = reference % (4 * CODES_PER_BIT)
    cosine = (COSINE[index] * recip + TRIG_ONE // 2) >> 8
    sine = (SINE[index] * recip + TRIG_ONE // 2) >> 8
    turned = quadrature * cosine - in_phase * sine
    return ((index << 12) + turned + 32 >> 6) % MEASURE_MODULO


def table_offset(code_in_force):
    """Angle of a word sampled at the bit centre by the code in force, in 1/64 codes."""
    return (CODES_PER_BIT // 2 + np.asarray(code_in_force).astype(np.int64)) * MEASURE_ONE


def table_phase(in_phase, quadrature, code_in_force):
    """Media phase of a word from its table angle, less the bias at its sampling error."""
    angle = table_angle(in_phase, quadrature)
    sampled = (angle >> 6) - CODES_PER_BIT // 2
    return (angle - table_offset(code_in_force) - BIAS[sampled % CODES_PER_BIT]) % MEASURE_MODULO


def wrap_int(value, modulo):
    return (value + modulo // 2) % modulo - modulo // 2


class Acquisition:
    """Preamble detection and the phase and frequency fit in fixed point, batched over runs.

    The start word's angle comes from the octant table and gives the first step at once. Each
    later word is measured against the phase that the fit predicted for it four words earlier:
    its pair is rotated by that phase and the rotated quadrature, scaled by the reciprocal of
    the start word's amplitude, is the small angle left. The first words
    after the start word come before that prediction and take their table angle. The fit is an
    alpha-beta filter with the gains of fit_gain_table, and the target of the accumulator is
    carried in the recursion so that the unit needs no multiply after the gains.
    """

    def __init__(self, profile, runs, zone_frequency=None, latency=ACQ_LATENCY):
        self.profile = profile
        self.runs = runs
        self.latency = latency
        self.known = zone_frequency is not None
        zone = 0.0 if zone_frequency is None else zone_frequency
        self.zone = np.broadcast_to(np.asarray(zone, dtype=np.float64), (runs,)).copy()
        self.zone_code = wrap_int(np.round(self.zone * PHASE_ONE).astype(np.int64), FREQ_MODULO)
        self.start = np.full(runs, -1, dtype=np.int64)
        self.hot_from = np.full(runs, np.iinfo(np.int64).max, dtype=np.int64)
        self.count = np.zeros(runs, dtype=np.int64)
        self.phase = np.zeros(runs, dtype=np.int64)
        self.frequency = self.zone_code.copy()
        self.target = (-FIT_AHEAD * self.zone_code) % PHASE_MODULO
        self.centre = np.zeros(runs, dtype=np.int64)
        self.recip = np.zeros(runs, dtype=np.int64)
        self.done = np.zeros(runs, dtype=bool)
        self.alpha, self.beta, self.gamma = gain_codes(self.known)
        self.fallback = np.zeros(runs, dtype=bool)
        self.pairs = {}
        self.predicted = {}

    @property
    def frequency_codes(self):
        return self.frequency / PHASE_ONE

    @property
    def fitted(self):
        """Words fitted after the start word."""
        return np.maximum(self.count - 1, 0)

    def take(self, cycle, raw):
        """Raw word `cycle`: correlation, detection and hot check."""
        profile = self.profile
        self.pairs[cycle] = preamble_iq_int(raw)
        hot = hot_word(raw, profile.ta_threshold)
        self.hot_from = np.where(hot & (self.hot_from > cycle), cycle, self.hot_from)
        seen = (preamble_magnitude(raw) >= profile.acq_detect) & ~hot
        begin = (self.start < 0) & seen & (cycle < START_LIMIT)
        self.start = np.where(begin, cycle, self.start)

        # No preamble by the limit: no fit, the loop keeps the zone's frequency and pulls in on data
        missed = (self.start < 0) & (cycle >= START_LIMIT)
        self.start = np.where(missed, cycle, self.start)
        self.done |= missed
        self.fallback |= missed
        return missed

    def predict(self, word, code_in_force=None):
        """Reference code of `word` from the fit state as it stands one cycle before the word:
        the state after word - 4, four words on. `code_in_force` is that of word - 3."""
        started = self.count >= 1
        ahead = (self.phase + ROTATION_FIRST * self.frequency + PHASE_ONE // 2) >> 12

        # The start word is fitted in this cycle, so its own table phase gives the reference
        start = word - ROTATION_FIRST + 1
        if code_in_force is not None and start in self.pairs:
            early = (self.count == 0) & (self.start == start) & (self.hot_from > start + HOT_GUARD_WORDS)
            table = (table_phase(*self.pairs[start], code_in_force) << 6) + (
                ROTATION_FIRST - 1) * self.zone_code
            ahead = np.where(early, (table + PHASE_ONE // 2) >> 12, ahead)
            started = started | early
        self.predicted[word] = (started, ahead % (4 * CODES_PER_BIT))

    def measure(self, word, code_in_force):
        """Media phase of `word` in 1/64 codes modulo the turn."""
        in_phase, quadrature = self.pairs[word]
        force = np.asarray(code_in_force).astype(np.int64)
        rotate, reference = self.predicted.pop(word, (np.zeros(self.runs, dtype=bool), 0))
        turned = rotated_phase(in_phase, quadrature, reference + force + CODES_PER_BIT // 2,
                               self.recip)
        table = table_phase(in_phase, quadrature, force)

        # The bias is looked up by the sampling error, the reference's for a rotated word
        turned = turned - table_offset(force) - BIAS[(reference + force) % CODES_PER_BIT]
        return np.where(rotate, turned % MEASURE_MODULO, table), in_phase, quadrature

    def fit(self, word, code_in_force, code):
        """Fit `word` where it is clean; returns the runs updated, their target in codes and their
        integrator.

        Counts 0 and 1 (the start word and the next) have gains 1 and 0, so they take the word's
        phase as it is with the zone frequency. The targets of the first CHOOSE_COUNTS words are
        moved to the bit centre nearest to `code`, the code in the cycle of the load, and the
        move is kept for the rest of the read.
        """
        clean = self.hot_from > word + HOT_GUARD_WORDS
        inside = (self.start >= 0) & (word >= self.start) & (word <= self.start + ACQ_FIT_WORDS)
        open_fit = ~self.done
        ended = inside & ~clean & open_fit
        short = ended & (self.count <= FIT_MIN_WORDS)
        self.fallback |= short
        if self.known:
            self.frequency = np.where(short, self.zone_code, self.frequency)
        self.done |= ended | ((self.start >= 0) & (word >= self.start + ACQ_FIT_WORDS))
        update = inside & clean & open_fit

        measured, in_phase, quadrature = self.measure(word, code_in_force)
        measured = measured << 6
        self.recip = np.where(update & (self.count == 0), RECIP[amplitude_of(in_phase, quadrature)],
                              self.recip)

        count = np.minimum(self.count, ACQ_FIT_WORDS)
        residual = wrap_int(measured - self.phase - self.frequency, PHASE_MODULO) >> 6
        phase = (self.phase + self.frequency + ((self.alpha[count] * residual + 8) >> 4)) % PHASE_MODULO
        frequency = wrap_int(self.frequency + ((self.beta[count] * residual + 8) >> 4), FREQ_MODULO)
        target = (self.target - self.frequency - ((self.gamma[count] * residual + 8) >> 4)) % PHASE_MODULO

        # Bit centre, a multiple of a bit kept from the first two words on
        placed = (target + self.centre) % PHASE_MODULO
        code_fixed = (np.asarray(code).astype(np.int64) % (4 * CODES_PER_BIT)) * PHASE_ONE
        chosen = (code_fixed + wrap_int(placed - code_fixed, CODES_PER_BIT * PHASE_ONE)) % PHASE_MODULO
        choose = update & (count < CHOOSE_COUNTS)
        self.centre = np.where(choose, (self.centre + chosen - placed) % PHASE_MODULO, self.centre)
        placed = np.where(choose, chosen, placed)

        self.phase = np.where(update, phase, self.phase)
        self.frequency = np.where(update, frequency, self.frequency)
        self.target = np.where(update, target, self.target)
        self.count = self.count + update
        self.pairs.pop(word - 1, None)
        return update, placed / PHASE_ONE, -self.frequency / PHASE_ONE


def tracking_gear(words, fallback, pull_shifts, tracking_shifts, step_words, fallback_words):
    """Loop shifts of the word `words` into tracking.

    The pull-in shifts hold for `step_words`, then the Kp shift rises by one and
    the Ki shift by two each time the count of used words doubles, as the gains
    of a least-squares line fit fall, until they reach the tracking shifts.
    After a fallback the pull-in Kp shift with the tracking Ki shift holds for
    `fallback_words`, and the tracking shifts follow.
    """
    words = np.where(fallback, words - fallback_words, words)
    steps = np.zeros(np.shape(words), dtype=np.int64)
    for step in range(1, 16):
        steps = np.where(words >= step_words * ((1 << step) - 1), step, steps)
    kp = np.minimum(pull_shifts[0] + steps, tracking_shifts[0])
    ki = np.minimum(pull_shifts[1] + 2 * steps, tracking_shifts[1])

    # The fallback pull-in moves the phase alone, because the integrator already holds the
    # zone's frequency and a frequency pull on a phase far from the bit centre runs away
    ki = np.where(fallback & (words < 0), tracking_shifts[1], ki)
    kp = np.where(fallback & (words >= 0), tracking_shifts[0], kp)
    ki = np.where(fallback & (words >= 0), tracking_shifts[1], ki)
    return kp, ki


def continuation_gains(words, angle_variance, error_variance, fitted=ACQ_FIT_WORDS + 1,
                       coast=MM_FIRST_WORD - ACQ_FIT_WORDS, slope=MM_SLOPE):
    """Loop shifts of the first `words` used errors of a cold read that continue the preamble's
    line fit through the data.

    They are the gains of a Kalman filter of phase and frequency started with the covariance of
    a least-squares line through `fitted` preamble angles of `angle_variance`, carried over the
    `coast` words to the first tracked word, and fed errors of `error_variance` (codes squared
    of phase) a word. The loop's gain is 4 * 2^-shift on the Mueller-Muller error, which has
    `slope` codes per code, so the shifts come out fractional.
    """
    length = np.arange(fitted, dtype=np.float64)
    design = np.stack([np.ones(fitted), length - (fitted - 1)], axis=1)
    covariance = angle_variance * np.linalg.inv(design.T @ design)
    transition = np.array([[1.0, 1.0], [0.0, 1.0]])
    for _ in range(coast):
        covariance = transition @ covariance @ transition.T
    shifts = []
    for _ in range(words):
        alpha = covariance[0, 0] / (covariance[0, 0] + error_variance)
        beta = covariance[1, 0] / (covariance[0, 0] + error_variance)
        gain = np.array([[alpha], [beta]])
        covariance = covariance - gain @ covariance[:1, :]
        covariance = transition @ covariance @ transition.T
        shifts.append((-math.log2(alpha / (4.0 * slope)), -math.log2(beta / (4.0 * slope))))
    return np.array(shifts)


def run_loop(sampler, profile, cycles=None, closed=True, device=None, zone_frequency=None,
             acq_latency=ACQ_LATENCY, tracking_shifts=None, acq_span=0, fast_device=None, fast_span=0,
             fast_kp_shift=None, fast_ki_shift=None, cold_shifts=None):
    """Closed loop from the read gate, word 0 on the port in cycle 0.

    The code in the flop during cycle c moves word c + 7. Actions of cycle c
    (fit updates, due loop terms) set the accumulator of cycle c + 1, and the
    code of cycle c + 1 slews toward it. The angle of word n is used in cycle
    n + acq_latency - 1, so the code of cycle n + acq_latency is the first to
    reflect it.

    Cold-read options, all off by default: `acq_span` bits of pull-in shifts before the gain
    schedule starts to step; `fast_device` giving the errors of the first `fast_span` bits of
    tracking with its own shifts, before the decision device takes over; `cold_shifts`, a table
    of (Kp, Ki) shifts for the first used errors in place of the schedule.
    """
    runs = sampler.runs
    cycles = sampler.cycles if cycles is None else cycles
    front = FrontEnd(profile, runs)
    loop = TimingLoop(profile, runs)
    acquisition = Acquisition(profile, runs, zone_frequency, acq_latency)
    device = DEFAULT_DEVICE if device is None else device
    decider = decision_device(device, profile.target, runs) if isinstance(device, str) else device
    mm_latency = device_latency(decider)
    mm_delay = FE_LATENCY + mm_latency + CODE_TO_WORD
    if tracking_shifts is None:
        tracking_shifts = (profile.trk_kp_shift, profile.trk_ki_shift)
    pull_shifts = (profile.acq_kp_shift, profile.acq_ki_shift)
    pull_words = profile.acq_bits // LANES
    fallback_words = profile.fallback_bits // LANES
    span_words = acq_span // LANES

    # Short-delay detector for the first words of tracking
    fast_words = fast_span // LANES if fast_device is not None else 0
    if fast_words:
        fast = decision_device(fast_device, profile.target, runs)
        fast_latency = device_latency(fast)
        fast_shifts = (pull_shifts[0] if fast_kp_shift is None else fast_kp_shift,
                       pull_shifts[1] if fast_ki_shift is None else fast_ki_shift)
        fast_last_sample = np.zeros(runs)
        fast_last_ideal = np.zeros(runs)
        ready_fast = {}

    codes = np.zeros((runs, cycles), dtype=np.int64)
    angle_error = np.full((runs, cycles), np.nan)
    mm_error = np.full((runs, cycles), np.nan)
    mm_used = np.zeros((runs, cycles), dtype=bool)
    loop_used = np.zeros((runs, cycles), dtype=bool)
    words = np.zeros((runs, cycles, LANES), dtype=np.int64)
    decisions = np.full((runs, cycles * LANES), np.nan)
    equalized = np.zeros((runs, cycles * LANES))
    ideals = np.zeros((runs, cycles * LANES))
    accumulators = np.zeros((runs, cycles))
    integrators = np.zeros((runs, cycles))
    used = np.zeros(runs, dtype=np.int64)
    monitored = np.zeros(runs, dtype=np.int64)
    block_count = np.zeros(runs, dtype=np.int64)
    block_error = np.zeros(runs)
    monitor_lost = np.zeros(runs, dtype=bool)
    at_limit = np.zeros(runs, dtype=bool)
    kicked_until = np.full(runs, -1, dtype=np.int64)
    # The write-back is judged in the cycle in which the record's last word is on the port, or in
    # the run's last cycle when the run is shorter, so the words past the record change nothing
    record_end = min(cycles, RECORD_WORDS) - 1
    lost_by_end = np.zeros(runs, dtype=bool)
    last_sample = np.zeros(runs)
    last_ideal = np.zeros(runs)
    ready_mm = {}

    for cycle in range(cycles):
        loop.code_history.append(loop.code.copy())
        codes[:, cycle] = loop.code.astype(np.int64)
        accumulators[:, cycle] = loop.accumulator
        integrators[:, cycle] = loop.integrator

        # Word on the port this cycle
        if cycle >= CODE_TO_WORD:
            steps = loop.code_history[cycle - CODE_TO_WORD] - loop.initial
        else:
            steps = np.zeros(runs)
        raw = sampler.word(cycle, steps)
        words[:, cycle] = raw
        front.step(raw)
        angle_error[:, cycle] = preamble_error(raw)
        missed = acquisition.take(cycle, raw)
        loop.integrator = np.where(missed, -acquisition.zone, loop.integrator)

        # Equalized word, decision device and Mueller-Muller error
        eq_word = cycle - FE_LATENCY
        if eq_word >= 0:
            samples, flag = front.output(eq_word)
            decided_word = eq_word - decider.lag_words
            samples, ideal, symbols = decider.step(samples)
            if decided_word >= 0:
                lanes = slice(decided_word * LANES, (decided_word + 1) * LANES)
                decisions[:, lanes] = symbols
                equalized[:, lanes] = samples
                ideals[:, lanes] = ideal
                mm = mueller_muller(samples, ideal, last_sample, last_ideal)
                last_sample, last_ideal = samples[:, -1], ideal[:, -1]
                mm_error[:, decided_word] = mm
                _, word_flag = front.output(decided_word)
                ready_mm[decided_word + FE_LATENCY + mm_latency] = (decided_word, mm, ~word_flag)
            if fast_words:
                fast_samples, fast_ideal, _ = fast.step(front.output(eq_word)[0])
                fast_word = eq_word - fast.lag_words
                if fast_word >= 0:
                    fast_mm = mueller_muller(fast_samples, fast_ideal, fast_last_sample, fast_last_ideal)
                    fast_last_sample, fast_last_ideal = fast_samples[:, -1], fast_ideal[:, -1]
                    _, fast_flag = front.output(fast_word)
                    ready_fast[fast_word + FE_LATENCY + fast_latency] = (fast_word, fast_mm, ~fast_flag)

        if not closed:
            loop.slew()
            continue

        # Acquisition fit of the angle whose turn it is, then tracking
        fit_word = cycle - acq_latency + 1
        first_tracked = acquisition.start + MM_FIRST_WORD
        warm = acquisition.known & ~acquisition.fallback
        fast_ready = ready_fast.pop(cycle, None) if fast_words else None
        fast_use = np.zeros(runs, dtype=bool)
        if fast_ready is not None:
            fast_word, fast_mm, fast_use = fast_ready
            fast_use = (fast_use & acquisition.done & (acquisition.start >= 0) & (fast_word >= first_tracked)
                        & (fast_word < first_tracked + fast_words) & ~warm & ~acquisition.fallback)
        mm_ready = ready_mm.pop(cycle, None)
        if mm_ready is None and fast_ready is not None:
            # A fast error alone in its cycle
            loop.form(cycle, fast_mm, fast_word, FE_LATENCY + fast_latency + CODE_TO_WORD, fast_shifts,
                      use=fast_use)
            used = used + fast_use
        if mm_ready is not None:
            word, mm, use = mm_ready
            tracking = acquisition.done & (acquisition.start >= 0) & (word >= first_tracked)
            # Words sampled before a kick took effect would see the kick as an error
            use = use & tracking & (word > kicked_until)
            # A read that knows its zone frequency starts tracking at the tracking shifts, except
            # for the phase pull-in of a fallback
            start_shifts = tuple(np.where(warm, track, pull)
                                 for pull, track in zip(pull_shifts, tracking_shifts))
            cold = ~warm & ~acquisition.fallback
            geared = np.where(cold, np.maximum(used - span_words, 0), used)
            shifts = tracking_gear(geared, acquisition.fallback, start_shifts, tracking_shifts,
                                   pull_words, fallback_words)
            if cold_shifts is not None:
                table = np.minimum(used, len(cold_shifts) - 1)
                inside = cold & (used < len(cold_shifts))
                shifts = tuple(np.where(inside, cold_shifts[table, index], shifts[index])
                               for index in range(2))

            # The fast detector's words are not taken twice, and a run takes at most one of the
            # two errors of a cycle because the fast one is of a later word
            loop_use = use & ~(~warm & ~acquisition.fallback & (word < first_tracked + fast_words))
            if fast_ready is None:
                loop.form(cycle, mm, word, mm_delay, shifts, use=loop_use)
            else:
                fast_delay = FE_LATENCY + fast_latency + CODE_TO_WORD
                delay = np.where(fast_use, fast_delay, mm_delay)
                combined = np.where(fast_use, fast_mm, mm)
                shifts = tuple(np.where(fast_use, fast_shift, shift)
                               for fast_shift, shift in zip(fast_shifts, shifts))
                # Each run's error against its own word's code in force
                error = combined + loop.code_in_force(word) - np.where(
                    fast_use, loop.code_in_force(fast_word), loop.code_in_force(word))
                loop.form(cycle, error, word, delay, shifts, use=loop_use | fast_use)
            mm_used[:, word] = use
            loop_used[:, word] = loop_use
            used = used + loop_use + fast_use
            monitored = monitored + use

            # Lock monitor: large decision errors per block of used words
            lanes = slice(word * LANES, (word + 1) * LANES)
            large = np.count_nonzero(np.abs(equalized[:, lanes] - ideals[:, lanes]) >= MONITOR_ERROR,
                                     axis=1)
            block_count = np.where(use, block_count + large, block_count)
            block_error = np.where(use, block_error + mm, block_error)
            closing = use & (monitored % MONITOR_WORDS == 0)
            tripped = closing & (block_count > MONITOR_LIMIT)
            block_count_closed = block_count.copy()
            monitor_lost |= tripped
            block_count = np.where(closing, 0, block_count)
            block_mean = block_error / MONITOR_WORDS
            block_error = np.where(closing, 0.0, block_error)

            # A fallback pull-in that trips the monitor sits on a false lock point near half a
            # bit, where the decisions agree with the shifted samples, so it is moved by half a bit
            kick = (closing & (block_count_closed > KICK_LIMIT) & (np.abs(block_mean) < KICK_ERROR)
                    & acquisition.fallback & (used <= fallback_words) & (kicked_until < 0))
            loop.accumulator = np.where(kick, loop.accumulator + CODES_PER_BIT / 2, loop.accumulator)
            kicked_until = np.where(kick, cycle + 1 + CODE_TO_WORD, kicked_until)
            at_limit |= use & (np.abs(loop.integrator) >= FREQ_LIMIT)
        loop.advance(cycle)
        if fit_word >= 0:
            short = acquisition.fallback.copy()
            update, target, integrator = acquisition.fit(fit_word, loop.code_in_force(fit_word),
                                                         loop.code)
            # The phase register of the unit holds the target modulo four bit periods
            target = loop.code + wrap(target - loop.code, 4 * CODES_PER_BIT)
            loop.accumulator = np.where(update, target, loop.accumulator)

            # The fit's own drift is not limited, only the integrator loaded from it
            loop.set_integrator(np.where(update, integrator, loop.integrator))
            short = acquisition.fallback & ~short
            loop.integrator = np.where(short, -acquisition.frequency_codes, loop.integrator)
        acquisition.predict(cycle + 1, loop.code_in_force(cycle + 1 - ROTATION_FIRST + 1))
        loop.slew()
        if cycle == record_end:
            lost_by_end = monitor_lost.copy()

    # Write-back guard at the record's end: no fallback, no block over the monitor's limit, and the
    # integrator off its limit there, whatever it did before
    stayed = ~acquisition.fallback & ~lost_by_end & (np.abs(integrators[:, record_end]) < FREQ_LIMIT)
    return LoopResult(codes, sampler.position, angle_error, mm_error, words, decisions, equalized,
                      ideals, accumulators, integrators, mm_used, acquisition.start.copy(),
                      acquisition.fitted.copy(), sampler.config.gate_offset, stayed,
                      acquisition.fallback.copy(), loop_used, at_limit)


# Equalizer design for a plant setting
def equalizer_training(config=None, bits=20000, seed=7, profile=None):
    """AGC output and ideal target samples of a random record played at the bit centres."""
    config = replace(config if config is not None else plant.PlantConfig(), start_phase=0.0,
                     freq_ppm=0.0)
    profile = profile if profile is not None else Profile()
    data = np.random.default_rng(seed).integers(0, 2, bits, dtype=np.uint8)
    record = np.concatenate([preamble_bits(), data])
    cycles = (len(record) + config.gate_offset) // LANES
    source = plant.Plant(config)
    source.load(record)
    words = source.play(cycles).words.astype(np.float64)
    front = FrontEnd(profile, 1)
    for word in words:
        front.step(word[None, :])
    scaled = front.scaled_samples()[0]
    ideal = target_output(record, profile.target)

    # Sample j sits on record bit j - gate_offset; the preamble and the AGC settling are left out
    first = config.gate_offset + PREAMBLE_BITS + 1024
    samples = scaled[first:]
    desired = ideal[first - config.gate_offset:first - config.gate_offset + len(samples)]
    return samples, desired


def design_equalizer(config=None, profile=None, taps=FIR_TAPS):
    samples, desired = equalizer_training(config, profile=profile)
    return wiener_taps(samples, desired, taps)


def profile_with_equalizer(config=None, profile=None, taps=FIR_TAPS):
    """Profile whose FIR taps are the quantized Wiener taps, with the delay they imply."""
    profile = profile if profile is not None else Profile()
    solution = design_equalizer(config, profile, taps)
    return replace(profile, fir_tap=quantize_taps(solution.taps)), solution


def sweep(profile, start_phases, freq_ppm, config=None, bits=None, cycles=None, **options):
    """Closed loop for every starting phase at each frequency offset, one batch."""
    config = config if config is not None else plant.PlantConfig()
    record = sector_record() if bits is None else bits
    phases = np.tile(np.asarray(start_phases, dtype=np.float64), len(freq_ppm))
    offsets = np.repeat(np.asarray(freq_ppm, dtype=np.float64), len(start_phases))
    if cycles is None:
        cycles = (len(record) + config.gate_offset) // LANES + 2
    sampler = Sampler(record, config=config, start_phase=phases, freq_ppm=offsets, cycles=cycles)
    return run_loop(sampler, profile, **options), phases, offsets
