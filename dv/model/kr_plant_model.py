"""Head, media, phase interpolator and ADC plant, the NumPy twin of the SystemVerilog kr_plant."""

import math
from dataclasses import dataclass, field, fields

import numpy as np

LANES = 8
ADC_BITS = 7
ADC_MIN = -(1 << (ADC_BITS - 1))
ADC_MAX = (1 << (ADC_BITS - 1)) - 1
ADC_SCALE = float(1 << (ADC_BITS - 1))
PI_BITS = 7
PI_CODES = 1 << PI_BITS
PI_LATENCY = 6
PRECOMP_BITS = 3

# Random streams, shared with the SystemVerilog plant
STREAM_JITTER = 1
STREAM_AMPLITUDE = 2
STREAM_WIDTH = 3
STREAM_NOISE = 4
STREAM_BASELINE = 5

BASELINE_OFF = 0
BASELINE_SINE = 1
BASELINE_WALK = 2

MASK64 = (1 << 64) - 1
GOLDEN = 0x9E3779B97F4A7C15
MIX1 = 0xBF58476D1CE4E5B9
MIX2 = 0x94D049BB133111EB
TWO_POW_MINUS_53 = 1.0 / 9007199254740992.0
TWO_PI = 2.0 * math.pi


@dataclass
class PlantConfig:
    """Knobs of the plant. Lengths and positions are in bit periods T."""

    amplitude: float = 1.0
    pw50: float = 2.5
    full_scale: float = 1.25
    precomp_step: float = 0.02
    jitter_pct: float = 0.0
    amp_noise_pct: float = 0.0
    width_noise_pct: float = 0.0
    awgn_on: int = 0
    snr_db: float = 30.0
    baseline_mode: int = BASELINE_OFF
    baseline_amp: float = 0.0
    baseline_period: float = 2000.0
    asperity_on: int = 0
    asperity_start: int = 0
    asperity_length: int = 0
    asperity_amp: float = 0.0
    asperity_decay: float = 0.0
    freq_ppm: float = 0.0
    start_phase: float = 0.0
    gate_offset: int = 16
    window: int = 16
    seed: int = 1

    def items(self):
        return [(f.name, getattr(self, f.name)) for f in fields(self)]

    def noise_sigma(self):
        return self.amplitude * 10.0 ** (-self.snr_db / 20.0)


# Counter-based random numbers: draw (stream, index) is the same in both plants
def _mix64(z):
    z = (z ^ (z >> np.uint64(30))) * np.uint64(MIX1)
    z = (z ^ (z >> np.uint64(27))) * np.uint64(MIX2)
    return z ^ (z >> np.uint64(31))


def stream_key(seed, playback, stream):
    z = (seed + GOLDEN * (playback * 16 + stream + 1)) & MASK64
    return int(_mix64(np.array([z], dtype=np.uint64))[0])


def uniforms(key, index, slot):
    index = np.asarray(index, dtype=np.uint64)
    with np.errstate(over="ignore"):
        z = np.uint64(key) + np.uint64(GOLDEN) * (np.uint64(2) * index + np.uint64(slot + 1))
        bits = _mix64(z) >> np.uint64(11)
    return (bits.astype(np.float64) + 0.5) * TWO_POW_MINUS_53


def normals(seed, playback, stream, index):
    """Box-Muller on two uniforms per draw, cosine branch only."""
    key = stream_key(seed, playback, stream)
    first = uniforms(key, index, 0)
    second = uniforms(key, index, 1)
    return np.sqrt(-2.0 * np.log(first)) * np.cos(TWO_PI * second)


# Phase interpolator
def unwrap_codes(codes):
    """Continuous step count of a PI code sequence: 127 to 0 is one step up."""
    codes = np.asarray(codes, dtype=np.int64) & (PI_CODES - 1)
    deltas = (np.diff(codes) + PI_CODES // 2) % PI_CODES - PI_CODES // 2
    return np.concatenate([codes[:1], codes[0] + np.cumsum(deltas)])


def word_steps(codes, cycles):
    """Unwrapped PI steps of words 0 .. cycles-1 after the gate, relative to word 0.

    codes[m] is the code sampled at edge g - PI_LATENCY + m, where edge g samples
    the gate high and drives word 0, so word n takes codes[n].
    """
    if np.ndim(codes) == 0:
        codes = np.full(cycles + PI_LATENCY, int(codes))
    codes = np.asarray(codes)
    if len(codes) < cycles:
        raise ValueError("PI schedule shorter than the playback")
    steps = unwrap_codes(codes)[:cycles]
    return steps - steps[0]


# Position and phase error
def phase_error(position):
    """Sampling instant minus the nearest bit centre, in T. Bit k is centred at k + 0.5."""
    position = np.asarray(position, dtype=np.float64)
    return position - np.floor(position) - 0.5


def rms_phase_error(position, first_bit, last_bit):
    position = np.asarray(position, dtype=np.float64)
    bit = np.floor(position)
    chosen = (bit >= first_bit) & (bit <= last_bit)
    if not chosen.any():
        raise ValueError("no sample in that bit range")
    return float(np.sqrt(np.mean(phase_error(position[chosen]) ** 2)))


# Write captures
def read_capture(path, skip_cycles=0):
    """NRZ bits and precompensation codes from lines 'NN PPPPPP', lane 0 in the low bits."""
    nrz, precomp = [], []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            nrz.append(int(words[0], 16))
            precomp.append(int(words[1], 16))
    nrz = np.array(nrz[skip_cycles:], dtype=np.int64)
    precomp = np.array(precomp[skip_cycles:], dtype=np.int64)
    lanes = np.arange(LANES)
    bits = ((nrz[:, None] >> lanes) & 1).reshape(-1)
    codes = ((precomp[:, None] >> (PRECOMP_BITS * lanes)) & 7).reshape(-1)
    return bits.astype(np.uint8), codes.astype(np.uint8)


def write_capture(path, bits, codes, header=None):
    bits = np.asarray(bits, dtype=np.int64)
    codes = np.asarray(codes, dtype=np.int64)
    if len(bits) % LANES:
        raise ValueError("a capture holds whole cycles")
    lanes = np.arange(LANES)
    nrz = (bits.reshape(-1, LANES) << lanes).sum(axis=1)
    precomp = (codes.reshape(-1, LANES) << (PRECOMP_BITS * lanes)).sum(axis=1)
    with open(path, "w") as handle:
        if header:
            handle.write(f"# {header}\n")
        for word, code in zip(nrz, precomp):
            handle.write(f"{word:02x} {code:06x}\n")


def pack_words(words):
    """ADC words as integers with lane 0 in the low 7 bits, as adc_sample is packed."""
    words = np.asarray(words, dtype=np.int64).reshape(-1, LANES) & ((1 << ADC_BITS) - 1)
    return [sum(int(value) << (ADC_BITS * lane) for lane, value in enumerate(row)) for row in words]


def unpack_words(values):
    mask = (1 << ADC_BITS) - 1
    words = np.array([[(int(value) >> (ADC_BITS * lane)) & mask for lane in range(LANES)]
                      for value in values], dtype=np.int64).reshape(-1, LANES)
    return np.where(words > ADC_MAX, words - (1 << ADC_BITS), words)


def write_samples(path, words, header=None):
    """One line per cycle, the word packed as on adc_sample, as the SystemVerilog plant does."""
    with open(path, "w") as handle:
        if header:
            handle.write(f"# {header}\n")
        handle.writelines(f"{word:014x}\n" for word in pack_words(words))


def read_samples(path):
    """ADC words (cycles x 8, signed) from a sample file of either plant."""
    with open(path) as handle:
        values = [int(line, 16) for line in handle.read().splitlines()
                  if line.strip() and not line.startswith("#")]
    return unpack_words(values)


@dataclass
class Playback:
    words: np.ndarray
    position: np.ndarray
    signal: np.ndarray
    steps: np.ndarray = field(repr=False)

    @property
    def samples(self):
        return self.words.reshape(-1)

    @property
    def phase_error(self):
        return phase_error(self.position)


class Plant:
    def __init__(self, config=None):
        self.config = config if config is not None else PlantConfig()
        self.bits = np.zeros(0, dtype=np.uint8)
        self.codes = np.zeros(0, dtype=np.uint8)

    def load(self, bits, codes=None):
        self.bits = np.asarray(bits, dtype=np.uint8) & 1
        if codes is None:
            codes = np.zeros(len(self.bits), dtype=np.uint8)
        self.codes = np.asarray(codes, dtype=np.uint8) & 7
        if len(self.codes) != len(self.bits):
            raise ValueError("one precompensation code per bit")

    def load_capture(self, path, skip_cycles=0):
        self.load(*read_capture(path, skip_cycles))

    def transitions(self, playback=0):
        """Time, signed amplitude and width of every bit 0 .. N; zero amplitude means none.

        The record is framed by zeros, so bit N (just past the record) is a
        transition when the last bit is 1.
        """
        cfg = self.config
        count = len(self.bits) + 1
        value = np.concatenate([self.bits, [0]]).astype(np.int64)
        before = np.concatenate([[0], self.bits]).astype(np.int64)
        sign = (value - before).astype(np.float64)
        code = np.concatenate([self.codes, [0]]).astype(np.float64)
        index = np.arange(count)

        jitter = np.zeros(count)
        amp_noise = np.zeros(count)
        width_noise = np.zeros(count)
        if cfg.jitter_pct != 0.0:
            jitter = normals(cfg.seed, playback, STREAM_JITTER, index)
        if cfg.amp_noise_pct != 0.0:
            amp_noise = normals(cfg.seed, playback, STREAM_AMPLITUDE, index)
        if cfg.width_noise_pct != 0.0:
            width_noise = normals(cfg.seed, playback, STREAM_WIDTH, index)

        time = (index.astype(np.float64) - cfg.precomp_step * code) + cfg.jitter_pct * 0.01 * jitter
        amp = sign * (cfg.amplitude * (1.0 + cfg.amp_noise_pct * 0.01 * amp_noise))
        width = cfg.pw50 * (1.0 + cfg.width_noise_pct * 0.01 * width_noise)
        amp = np.where(sign != 0.0, amp, 0.0)
        return time, amp, width

    def positions(self, cycles, pi_codes=0):
        cfg = self.config
        steps = word_steps(pi_codes, cycles)
        sample = np.arange(cycles * LANES, dtype=np.float64)
        word_step = np.repeat(steps, LANES).astype(np.float64)
        origin = 0.5 + cfg.start_phase - float(cfg.gate_offset)
        rate = 1.0 + cfg.freq_ppm * 1e-6
        return origin + rate * (sample + word_step / 128.0), steps

    def play(self, cycles, pi_codes=0, playback=0):
        """ADC words of the cycles after a read gate (word 0 is driven at the gate edge).

        playback is the number of earlier gates, which keys the noise as in the
        SystemVerilog plant.
        """
        cfg = self.config
        position, steps = self.positions(cycles, pi_codes)
        samples = len(position)
        time, amp, width = self.transitions(playback)
        count = len(time)

        # Lorentzian sum over the window, in ascending bit order like the SystemVerilog loop
        signal = np.zeros(samples)
        centre = np.floor(position).astype(np.int64)
        for offset in range(-cfg.window, cfg.window + 1):
            bit = centre + offset
            valid = (bit >= 0) & (bit < count)
            safe = np.where(valid, bit, 0)
            valid &= amp[safe] != 0.0
            distance = 2.0 * (position - time[safe]) / width[safe]
            term = amp[safe] / (1.0 + distance * distance)
            signal = np.where(valid, signal + term, signal)

        sample = np.arange(samples, dtype=np.float64)
        if cfg.baseline_mode == BASELINE_SINE:
            signal = signal + cfg.baseline_amp * np.array(
                [math.sin(value) for value in 2.0 * math.pi * sample / cfg.baseline_period])
        elif cfg.baseline_mode == BASELINE_WALK:
            signal = signal + self._walk(samples, playback)

        if cfg.asperity_on:
            start = float(cfg.asperity_start)
            inside = (position >= start) & (position < start + float(cfg.asperity_length))
            if cfg.asperity_decay > 0.0:
                bump = np.array([cfg.asperity_amp * math.exp(-(x - start) / cfg.asperity_decay)
                                 if hit else 0.0 for x, hit in zip(position, inside)])
            else:
                bump = np.full(samples, cfg.asperity_amp)
            signal = np.where(inside, signal + bump, signal)

        if cfg.awgn_on:
            noise = normals(cfg.seed, playback, STREAM_NOISE, np.arange(samples))
            signal = signal + cfg.noise_sigma() * noise

        words = quantize(signal, cfg.full_scale).reshape(cycles, LANES)
        return Playback(words, position, signal, steps)

    def _walk(self, samples, playback):
        """First-order low-pass random walk, RMS baseline_amp, time constant in samples."""
        cfg = self.config
        draws = normals(cfg.seed, playback, STREAM_BASELINE, np.arange(samples))
        pole = 1.0 - 1.0 / cfg.baseline_period
        gain = cfg.baseline_amp * math.sqrt(1.0 - pole * pole)
        walk = np.empty(samples)
        level = cfg.baseline_amp * float(draws[0]) if samples else 0.0
        for index in range(samples):
            if index:
                level = pole * level + gain * float(draws[index])
            walk[index] = level
        return walk


def quantize(signal, full_scale):
    """Round to nearest (half up) on a scale where full_scale reads 64, then saturate."""
    scale = ADC_SCALE / full_scale
    code = np.floor(np.asarray(signal) * scale + 0.5)
    return np.clip(code, ADC_MIN, ADC_MAX).astype(np.int64)


def lorentzian(t, amplitude=1.0, pw50=2.5):
    """Isolated transition response, t in T from the transition."""
    t = np.asarray(t, dtype=np.float64)
    return amplitude / (1.0 + (2.0 * t / pw50) ** 2)


def truncation_bound(window, pw50=2.5, amplitude=1.0):
    """Largest signal left out by the window: both alternating tails, each below its first term."""
    return 2.0 * float(lorentzian(window, amplitude, pw50))
