"""Detector bank model: bit-exact windowed max-log-MAP and a floating-point sector reference."""

from dataclasses import dataclass

import numpy as np

# A read record: the sector, the largest read-gate lead (64) and the SM1 search margin (16)
RECORD_BITS = 37792
SEGMENT_BITS = 256
BLOCK_BITS = 32
WARMUP_BITS = 32
BLOCKS = SEGMENT_BITS // BLOCK_BITS
RECORD_SEGMENTS = -(-RECORD_BITS // SEGMENT_BITS)
BEAT_SAMPLES = 16

STATES = 16
BRANCHES = 32
TAPS = 5
SAMPLE_MIN = -128
SAMPLE_MAX = 127
ERR_MAX = 255
DIST_MAX = 255
DIST_SHIFT = 13
SCALE_ONE = 0x20

METRIC_BITS = 12
METRIC_MOD = 1 << METRIC_BITS
METRIC_HALF = METRIC_MOD >> 1
SUM_BITS = 14

DEFAULT_TARGET = (16, 40, 40, 16, 0)

# Branch j spans a[k] (bit 0) to a[k-4] (bit 4)
BRANCH = np.arange(BRANCHES)
BRANCH_FROM = BRANCH >> 1
BRANCH_TO = BRANCH & (STATES - 1)
BRANCH_BIT = BRANCH & 1
BRANCH_SIGN = 1 - 2 * BRANCH_BIT


def llr_max(width):
    return (1 << (width - 1)) - 1


def branch_range(width):
    return DIST_MAX + 2 * llr_max(width)


def target_word(target):
    """Target taps as the 40-bit port value, t0 in the low byte."""
    return sum((tap & 0xFF) << (8 * index) for index, tap in enumerate(target))


def ideal_samples(target):
    """Noiseless sample yhat_j of every branch."""
    taps = np.asarray(target, dtype=np.int64)
    bits = (BRANCH[:, None] >> np.arange(TAPS)[None, :]) & 1
    return (2 * bits - 1) @ taps


def noiseless(bits, target):
    """Target output for NRZ bits, with a[k] = 0 before the first bit."""
    bits = np.asarray(bits, dtype=np.int64)
    x = np.concatenate([-np.ones(TAPS - 1, dtype=np.int64), 2 * bits - 1])
    taps = np.asarray(target, dtype=np.int64)
    return np.convolve(x, taps)[TAPS - 1 : TAPS - 1 + len(bits)]


def apriori_value(apriori, width):
    """A-priori port value as used: the most negative code is read as -LMAX."""
    value = np.asarray(apriori, dtype=np.int64)
    low, high = -(1 << (width - 1)), llr_max(width)
    if value.size and (value.min() < low or value.max() > high):
        raise ValueError(f"a-priori input outside {width} bits")
    return np.maximum(value, -high)


def _inputs(samples, erasures, apriori, width):
    samples = np.asarray(samples, dtype=np.int64)
    if samples.size and (samples.min() < SAMPLE_MIN or samples.max() > SAMPLE_MAX):
        raise ValueError("sample outside 8 bits")
    count = len(samples)
    erasures = np.zeros(count, bool) if erasures is None else np.asarray(erasures, bool)
    apriori = np.zeros(count, np.int64) if apriori is None else np.asarray(apriori, np.int64)
    if erasures.shape != (count,) or apriori.shape != (count,):
        raise ValueError("samples, erasures and a-priori differ in length")
    return samples, erasures, apriori_value(apriori, width)


def distances(samples, erasures, target, scale):
    """D_j per sample, shape (samples, 32)."""
    if not 0 <= scale <= 255:
        raise ValueError("llr_scale is 8 bits unsigned")
    err = np.minimum(np.abs(samples[:, None] - ideal_samples(target)[None, :]), ERR_MAX)
    dist = np.minimum((err * err * scale) >> DIST_SHIFT, DIST_MAX)
    dist[erasures] = 0
    return dist


def branch_metrics(samples, erasures=None, apriori=None, target=DEFAULT_TARGET, scale=SCALE_ONE,
                   width=6):
    """BM_j = A_j - D_j in half LLR units, shape (samples, 32)."""
    samples, erasures, apriori = _inputs(samples, erasures, apriori, width)
    dist = distances(samples, erasures, target, scale)
    return apriori[:, None] * BRANCH_SIGN[None, :] - dist


def output_llr(extrinsic, width):
    """E halved, rounded half away from zero, clipped to LMAX."""
    extrinsic = np.asarray(extrinsic, dtype=np.int64)
    high = llr_max(width)
    return np.clip((extrinsic + (extrinsic > 0)) >> 1, -high, high)


@dataclass
class Detection:
    llr: np.ndarray
    hard: np.ndarray
    posterior: np.ndarray
    extrinsic: np.ndarray
    largest_compare: int = 0
    largest_spread: int = 0
    largest_sum: int = 0


# Add-compare-select in true integers, or in 12-bit modulo arithmetic when
# modular is set, as the hardware does it
def _select(first, second, modular):
    if not modular:
        return np.maximum(first, second)
    keep_first = ((first - second) % METRIC_MOD) < METRIC_HALF
    return np.where(keep_first, first, second)


def _forward(alpha, bm, modular):
    cand = alpha[..., BRANCH_FROM] + bm
    if modular:
        cand %= METRIC_MOD
    return _select(cand[..., :STATES], cand[..., STATES:], modular), cand


def _backward(beta, bm, modular):
    cand = beta[..., BRANCH_TO] + bm
    if modular:
        cand %= METRIC_MOD
    return _select(cand[..., 0::2], cand[..., 1::2], modular), cand


def _relative(metric, modular):
    """Metrics relative to state 0, as signed 12-bit values in the hardware."""
    rel = metric - metric[..., :1]
    if modular:
        rel = (rel + METRIC_HALF) % METRIC_MOD - METRIC_HALF
    return rel


class _Stats:
    def __init__(self):
        self.compare = 0
        self.spread = 0
        self.sum = 0

    def candidates(self, cand, half):
        self.compare = max(self.compare, int(np.abs(cand[..., :half] - cand[..., half:]).max()))

    def pairs(self, cand):
        self.compare = max(self.compare, int(np.abs(cand[..., 0::2] - cand[..., 1::2]).max()))

    def vector(self, metric):
        self.spread = max(self.spread, int((metric.max(-1) - metric.min(-1)).max()))


def detect(samples, erasures=None, apriori=None, target=DEFAULT_TARGET, scale=SCALE_ONE, width=6,
           modular=False):
    """Bank output for one sector: windowed max-log-MAP per 256-bit segment.

    With modular set, path metrics are kept modulo 4,096 and compared by the
    sign of their 12-bit difference. Without it they are true integers, and
    the largest compared difference and spread are recorded.
    """
    samples, erasures, apriori = _inputs(samples, erasures, apriori, width)
    count = len(samples)
    segments = -(-count // SEGMENT_BITS)
    bm = apriori[:, None] * BRANCH_SIGN[None, :] - distances(samples, erasures, target, scale)

    # Zero branch metrics outside the sector
    bm_pad = np.zeros((WARMUP_BITS + segments * SEGMENT_BITS + WARMUP_BITS, BRANCHES), np.int64)
    bm_pad[WARMUP_BITS : WARMUP_BITS + count] = bm
    base = SEGMENT_BITS * np.arange(segments) + WARMUP_BITS
    stats = _Stats()

    # Forward, positions -32 to 255
    alpha = np.zeros((segments, STATES), np.int64)
    alpha_before = np.empty((segments, SEGMENT_BITS, STATES), np.int64)
    for position in range(-WARMUP_BITS, SEGMENT_BITS):
        if position >= 0:
            alpha_before[:, position] = alpha
        alpha, cand = _forward(alpha, bm_pad[base + position], modular)
        if not modular:
            stats.candidates(cand, STATES)
            stats.vector(alpha)

    # Backward warm-up, 32b + 63 down to 32b + 32, every block at once
    block_start = BLOCK_BITS * np.arange(BLOCKS)
    index = base[:, None] + block_start[None, :]
    beta = np.zeros((segments, BLOCKS, STATES), np.int64)
    for step in range(WARMUP_BITS):
        beta, cand = _backward(beta, bm_pad[index + BLOCK_BITS + WARMUP_BITS - 1 - step], modular)
        if not modular:
            stats.pairs(cand)
            stats.vector(beta)

    # Backward, 32b + 31 down to 32b, with the LLRs
    posterior = np.zeros((segments, BLOCKS, BLOCK_BITS), np.int64)
    rows = np.arange(segments)[:, None]
    for step in range(BLOCK_BITS):
        offset = BLOCK_BITS - 1 - step
        bm_now = bm_pad[index + offset]
        alpha_now = alpha_before[rows, block_start[None, :] + offset]
        metric = (_relative(alpha_now, modular)[..., BRANCH_FROM] + bm_now
                  + _relative(beta, modular)[..., BRANCH_TO])
        stats.sum = max(stats.sum, int(np.abs(metric).max()))
        if modular and stats.sum >= (1 << (SUM_BITS - 1)):
            raise OverflowError("branch sum outside 14 bits")
        posterior[:, :, offset] = metric[..., 0::2].max(-1) - metric[..., 1::2].max(-1)
        beta, cand = _backward(beta, bm_now, modular)
        if not modular:
            stats.pairs(cand)
            stats.vector(beta)

    posterior = posterior.reshape(-1)[:count]
    extrinsic = posterior - 2 * apriori
    return Detection(output_llr(extrinsic, width), (posterior < 0).astype(np.int64), posterior,
                     extrinsic, stats.compare, stats.spread, stats.sum)


@dataclass
class FloatDetection:
    llr: np.ndarray
    hard: np.ndarray
    posterior: np.ndarray


def detect_float(samples, erasures=None, apriori=None, target=DEFAULT_TARGET, scale=SCALE_ONE,
                 width=6):
    """Floating-point max-log-MAP over the whole sector, no windowing and no clipping.

    Branch metrics are -(y - yhat)^2 * S / 8192 plus the a-priori term, in the
    same half LLR units. Both recursions start all-equal at the sector ends.
    The LLR is the extrinsic value in LLR units.
    """
    samples, erasures, apriori = _inputs(samples, erasures, apriori, width)
    count = len(samples)
    diff = samples[:, None].astype(float) - ideal_samples(target)[None, :]
    dist = diff * diff * (scale / float(1 << DIST_SHIFT))
    dist[erasures] = 0.0
    bm = apriori[:, None] * BRANCH_SIGN[None, :] - dist

    alpha = np.zeros((count + 1, STATES))
    for k in range(count):
        cand = alpha[k, BRANCH_FROM] + bm[k]
        alpha[k + 1] = np.maximum(cand[:STATES], cand[STATES:])
        alpha[k + 1] -= alpha[k + 1].max()

    beta = np.zeros((count + 1, STATES))
    for k in range(count - 1, -1, -1):
        cand = beta[k + 1, BRANCH_TO] + bm[k]
        beta[k] = np.maximum(cand[0::2], cand[1::2])
        beta[k] -= beta[k].max()

    metric = alpha[:-1][:, BRANCH_FROM] + bm + beta[1:][:, BRANCH_TO]
    posterior = metric[:, 0::2].max(1) - metric[:, 1::2].max(1)
    extrinsic = posterior - 2 * apriori
    return FloatDetection(extrinsic / 2.0, (posterior < 0).astype(np.int64), posterior)
