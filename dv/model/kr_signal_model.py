"""Floating-point model of the front end and timing recovery, closed around the plant."""

import math
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np
import scipy.linalg

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_plant_model as plant  # noqa: E402

LANES = 8
PI_CODES = 128
CODES_PER_BIT = 128
FE_LATENCY = 12
PI_LATENCY = 6
CODE_TO_WORD = PI_LATENCY + 1
SLEW_LIMIT = 16
ANGLE_LATENCY = 4
MM_LATENCY = 6
ANGLE_DELAY = ANGLE_LATENCY + CODE_TO_WORD
MM_DELAY = FE_LATENCY + MM_LATENCY + CODE_TO_WORD
FREQ_LIMIT = 10240 / 4096
DOUBT_LIMIT = 24
MM_LIMIT = 512
EQ_MIN, EQ_MAX = -128, 127
AGC_MIN, AGC_MAX = -256, 255
TAP_FRACTION = 256
TAP_MIN, TAP_MAX = -512, 511
FIR_TAPS = 12
DEFAULT_TARGET = (16, 32, 0, -32, -16)

# Zero-phase start, in cycles after the gate
FIRST_ANGLE_WORD = 3
COARSE_CYCLE = FIRST_ANGLE_WORD + ANGLE_LATENCY
FINE_CYCLE = COARSE_CYCLE + 2
PREDICT_WORDS = 13
SETTLE_WORDS = 2

# Weights of the ki term of the errors formed one and two cycles ago
PENDING_WEIGHTS = ((1, 1.0), (2, 2.0))

# Acquisition shift ceilings by angle count m (word 3 is m = 1)
ACQ_SCHEDULE = ((5, 3, 4), (7, 3, 5), (9, 3, 6), (10, 4, 6), (15, 4, 7), (None, 4, 8))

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
    acq_kp_shift: int = 4
    acq_ki_shift: int = 10
    acq_bits: int = 208
    trk_kp_shift: int = 6
    trk_ki_shift: int = 12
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
    """Plays a record for a batch of runs that share the record and noise but not the phase."""

    def __init__(self, bits, codes=None, config=None, start_phase=(0.0,), freq_ppm=(0.0,),
                 cycles=0):
        self.config = config if config is not None else plant.PlantConfig()
        self.plant = plant.Plant(self.config)
        self.plant.load(bits, codes)
        self.time, self.amp, self.width = self.plant.transitions()
        self.count = len(self.time)
        self.runs = len(start_phase)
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
        self.noise = np.zeros(cycles * LANES)
        if cfg.awgn_on:
            self.noise = cfg.noise_sigma() * plant.normals(cfg.seed, 0, plant.STREAM_NOISE,
                                                           np.arange(len(sample)))
        self.position = np.zeros((self.runs, cycles * LANES))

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
            valid &= self.amp[safe] != 0.0
            distance = 2.0 * (position - self.time[safe]) / self.width[safe]
            term = self.amp[safe] / (1.0 + distance * distance)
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
            signal = signal + self.noise[lanes][None, :]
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
def preamble_angle(raw):
    """Angle of each raw word against the period-4 preamble, in codes (512 a turn)."""
    raw = np.asarray(raw, dtype=np.float64)
    in_phase = raw[..., 0] - raw[..., 2] + raw[..., 4] - raw[..., 6]
    quadrature = raw[..., 1] - raw[..., 3] + raw[..., 5] - raw[..., 7]
    return np.arctan2(-quadrature, in_phase) * (4 * CODES_PER_BIT) / (2.0 * math.pi)


def preamble_error(raw):
    """Sampling error of a preamble word in codes, positive when late."""
    return wrap(preamble_angle(raw) - CODES_PER_BIT / 2)


class Slicer:
    """Decision-feedback slicer against the target, with the ideal samples it implies."""

    def __init__(self, target, runs):
        self.target = np.asarray(target, dtype=np.float64)
        self.sign = 1.0 if self.target[0] >= 0 else -1.0
        self.past = np.ones((runs, len(self.target) - 1))

    def step(self, word):
        """Decisions and ideal samples of a word, and whether any slicer error reaches DOUBT_LIMIT."""
        decisions = np.zeros(word.shape)
        ideal = np.zeros(word.shape)
        for lane in range(word.shape[1]):
            feedback = self.past @ self.target[1:]
            difference = word[:, lane] - feedback
            decision = self.sign * np.where(difference >= 0, 1.0, -1.0)
            decisions[:, lane] = decision
            ideal[:, lane] = self.target[0] * decision + feedback
            self.past = np.concatenate([decision[:, None], self.past[:, :-1]], axis=1)
        doubt = np.any(np.abs(word - ideal) >= DOUBT_LIMIT, axis=1)
        return decisions, ideal, doubt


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
    doubt: np.ndarray
    words: np.ndarray
    decisions: np.ndarray
    equalized: np.ndarray
    accumulator: np.ndarray
    integrator: np.ndarray
    mm_used: np.ndarray

    def rms(self, first_bit, last_bit):
        return np.array([plant.rms_phase_error(row, first_bit, last_bit) for row in self.position])

    def pi_schedule(self, run, initial=0):
        """Codes in the order the plant samples them, for Plant.play."""
        before = np.full(CODE_TO_WORD, initial, dtype=np.int64)
        return np.concatenate([before, self.codes[run]]) % PI_CODES


def acquisition_shifts(profile, word):
    """Profile shifts, lowered to the schedule for the angle of this word."""
    count = word - FIRST_ANGLE_WORD + 1
    for last, kp_shift, ki_shift in ACQ_SCHEDULE:
        if last is None or count <= last:
            return min(profile.acq_kp_shift, kp_shift), min(profile.acq_ki_shift, ki_shift)


class TimingLoop:
    """Zero-phase start and second-order loop, batched over runs."""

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

    def form(self, cycle, error, word, delay, shifts, use=True, modulo=False):
        """Error that the present accumulator would see, less the two errors still pending."""
        kp = 4.0 * 2.0 ** -shifts[0]
        ki = 4.0 * 2.0 ** -shifts[1]
        now = error + (self.accumulator - self.code_in_force(word)) - delay * self.integrator
        for age, weight in PENDING_WEIGHTS:
            if cycle - age in self.formed:
                earlier, kp_earlier, ki_earlier, _ = self.formed[cycle - age]
                now = now - (kp_earlier + weight * ki_earlier) * earlier
        if modulo:
            now = wrap(now)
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
        move = np.clip(np.round(self.accumulator) - self.code, -SLEW_LIMIT, SLEW_LIMIT)
        self.code = self.code + move


def run_loop(sampler, profile, cycles=None, closed=True):
    """Closed loop from the read gate, word 0 on the port in cycle 0.

    The code in the flop during cycle c moves word c + 7. Actions of cycle c
    (steps, due loop terms) set the accumulator of cycle c + 1, and the code
    of cycle c + 1 slews toward it.
    """
    runs = sampler.runs
    cycles = sampler.cycles if cycles is None else cycles
    front = FrontEnd(profile, runs)
    loop = TimingLoop(profile, runs)
    slicer = Slicer(profile.target, runs)
    length = profile.acq_bits // LANES
    first_mm_word = length + SETTLE_WORDS
    tracking_shifts = (profile.trk_kp_shift, profile.trk_ki_shift)

    codes = np.zeros((runs, cycles), dtype=np.int64)
    angle_error = np.full((runs, cycles), np.nan)
    mm_error = np.full((runs, cycles), np.nan)
    doubt = np.zeros((runs, cycles), dtype=bool)
    mm_used = np.zeros((runs, cycles), dtype=bool)
    words = np.zeros((runs, cycles, LANES), dtype=np.int64)
    decisions = np.zeros((runs, cycles * LANES))
    equalized = np.zeros((runs, cycles * LANES))
    accumulators = np.zeros((runs, cycles))
    integrators = np.zeros((runs, cycles))
    media = {}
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
        error = preamble_error(raw)
        angle_error[:, cycle] = error
        media[cycle] = wrap(error - loop.code_in_force(cycle))

        # Equalized word, slicer and Mueller-Muller error
        eq_word = cycle - FE_LATENCY
        if eq_word >= 0:
            samples, flag = front.output(eq_word)
            sliced, ideal, doubted = slicer.step(samples)
            lanes = slice(eq_word * LANES, (eq_word + 1) * LANES)
            decisions[:, lanes] = sliced
            equalized[:, lanes] = samples
            mm = mueller_muller(samples, ideal, last_sample, last_ideal)
            last_sample, last_ideal = samples[:, -1], ideal[:, -1]
            mm_error[:, eq_word] = mm
            doubt[:, eq_word] = doubted
            ready_mm[eq_word + FE_LATENCY + MM_LATENCY] = (eq_word, mm, ~flag & ~doubted)

        if not closed:
            loop.slew()
            continue

        # Zero-phase start
        angle_word = cycle - ANGLE_LATENCY
        mm_ready = ready_mm.pop(cycle, None)
        if cycle == COARSE_CYCLE:
            loop.advance(cycle)
            loop.accumulator = loop.code + wrap(-media[FIRST_ANGLE_WORD] - loop.code)
        elif cycle == FINE_CYCLE:
            first = media[FIRST_ANGLE_WORD]
            rise4 = wrap(media[FIRST_ANGLE_WORD + 1] - first)
            rise5 = wrap(media[FIRST_ANGLE_WORD + 2] - first)
            predicted = first + rise4 / 2.0 + (0.25 + PREDICT_WORDS / 2.0) * rise5
            loop.advance(cycle)
            loop.accumulator = loop.code + wrap(-predicted - loop.code)
            loop.set_integrator(-rise5 / 2.0)
        else:
            # Errors are formed against this cycle's accumulator, before it moves
            if FINE_CYCLE < cycle and angle_word < length:
                loop.form(cycle, angle_error[:, angle_word], angle_word, ANGLE_DELAY,
                          acquisition_shifts(profile, angle_word), modulo=True)
            elif mm_ready is not None and mm_ready[0] >= first_mm_word:
                word, mm, use = mm_ready
                loop.form(cycle, mm, word, MM_DELAY, tracking_shifts, use=use)
                mm_used[:, word] = use
            loop.advance(cycle)
        loop.slew()

    return LoopResult(codes, sampler.position, angle_error, mm_error, doubt, words, decisions,
                      equalized, accumulators, integrators, mm_used)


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
