"""Floating-point read model: a sector's raw ADC words in, completion status and user data out.

LLRs stay in the block's LLR units (the profile's LLR scale applies) and are
never rounded or clipped. The one fixed-point value left is the a-priori
magnitude of the known mark bits in a global pass, LMAX of the build's LLR width.
"""

import os
import sys
import zlib
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kr_det_model as det  # noqa: E402
import kr_ldpc_model as ldpc  # noqa: E402
import kr_model as codec  # noqa: E402
import kr_signal_model as signal_model  # noqa: E402

LANES = 8
RECORD_BITS = det.RECORD_BITS
RECORD_WORDS = RECORD_BITS // LANES
SEGMENT_BITS = det.SEGMENT_BITS
BLOCK_BITS = det.BLOCK_BITS
WARMUP_BITS = det.WARMUP_BITS
SEGMENTS = det.RECORD_SEGMENTS
BLOCKS = det.BLOCKS
STATES = det.STATES

# Words taken before the start, which never update the front-end loops
WORDS_BEFORE_START = 2

# Framer
PREAMBLE_OFFSET = 32
SYNC_WINDOW = 48
MARK_BITS = codec.MARK_BITS
MARK_TOLERANCE = 2
SM1_END = PREAMBLE_OFFSET + codec.PREAMBLE_BITS + MARK_BITS - 1
MARK_SPACING = codec.BLOCK0_BITS + MARK_BITS
BLOCK0_BITS = codec.BLOCK0_BITS
MEDIA_BITS = codec.MEDIA_BITS

# Status codes of the completion
OK = 0
DECODE_FAIL = 1
CRC_FAIL = 2
TAG_MISMATCH = 3
SYNC_LOST = 4
STATUS_NAMES = {OK: "OK", DECODE_FAIL: "DECODE_FAIL", CRC_FAIL: "CRC_FAIL", TAG_MISMATCH: "TAG_MISMATCH",
                SYNC_LOST: "SYNC_LOST", 5: "DEADLINE"}

MARK_NONE = 0
MARK_SM1 = 1
MARK_SM2 = 2

# Check-message scale of the decoder, the same at every LLR width. The decoder
# also rounds down and saturates, which is fixed-point loss and stays out of the model.
CHECK_SCALE = 7 / 8


@dataclass
class ReadProfile:
    """Zone profile fields that the read path uses."""

    signal: signal_model.Profile = field(default_factory=signal_model.Profile)
    fir_taps: int = signal_model.FIR_TAPS
    llr_scale: int = det.SCALE_ONE
    global_iters: int = 3
    local_iters: int = 4
    llr_width: int = 6

    @property
    def target(self):
        return tuple(self.signal.target)


@dataclass
class ReadResult:
    status: int
    data: bytes = None
    mark: int = MARK_NONE
    data_start: int = -1
    global_iters: int = 0
    local_iters: int = 0
    erasures: int = 0
    rounds: list = field(default_factory=list)
    inline_hard: np.ndarray = field(default=None, repr=False)
    codeword: np.ndarray = field(default=None, repr=False)

    @property
    def name(self):
        return STATUS_NAMES.get(self.status, str(self.status))


# Front end
def front_end(words, profile):
    """Equalized samples and erasure flags of the read record's 37,792 stream bits.

    Word 0 is the first word sampled with the read gate high. We differ from the
    block in three ways: the AGC preset is the exact T / sqrt(M) rather than the
    table value, the FIR history before word 0 is zero rather than the idle
    input, and words 0 and 1 (taken before the start) carry no erasure flag.
    """
    words = np.asarray(words, dtype=np.float64).reshape(-1, LANES)
    if len(words) < RECORD_WORDS:
        words = np.concatenate([words, np.zeros((RECORD_WORDS - len(words), LANES))])
    frontend = signal_model.FrontEnd(profile.signal, runs=1, taps=profile.fir_taps)
    for index in range(RECORD_WORDS):
        frontend.step(words[index][None, :], valid=index >= WORDS_BEFORE_START)
    samples = np.empty(RECORD_BITS)
    erasures = np.zeros(RECORD_BITS, dtype=bool)
    for index in range(RECORD_WORDS):
        equalized, flag = frontend.output(index)
        samples[index * LANES:(index + 1) * LANES] = equalized[0]
        erasures[index * LANES:(index + 1) * LANES] = bool(flag[0])
    return samples, erasures


# Detector
def detect(samples, erasures, apriori, target, llr_scale):
    """Max-log-MAP with the bank's windowing, in floating point.

    Segments of 256 bits run their forward recursion from an all-equal start 32
    bits early, and each block of 32 its backward recursion after a 32-bit
    warm-up, as the cores do. Returns the extrinsic LLR and the hard decision.
    """
    count = len(samples)
    span = SEGMENTS * SEGMENT_BITS
    margin = WARMUP_BITS
    yhat = det.ideal_samples(target).astype(np.float64)
    apriori = np.asarray(apriori, dtype=np.float64)

    # Branch metrics, zero outside the sector
    dist = (np.asarray(samples, dtype=np.float64)[:, None] - yhat[None, :]) ** 2
    dist *= llr_scale / float(1 << det.DIST_SHIFT)
    dist[np.asarray(erasures, dtype=bool)] = 0.0
    bm = np.zeros((margin + span + 2 * margin, det.BRANCHES))
    bm[margin:margin + count] = apriori[:, None] * det.BRANCH_SIGN[None, :] - dist

    # Forward, one run per segment from p = -32
    segment_first = np.arange(SEGMENTS) * SEGMENT_BITS
    alpha = np.zeros((SEGMENTS, STATES))
    alpha_in = np.empty((SEGMENTS, SEGMENT_BITS, STATES))
    for position in range(-WARMUP_BITS, SEGMENT_BITS):
        if position >= 0:
            alpha_in[:, position] = alpha
        cand = alpha[:, det.BRANCH_FROM] + bm[margin + segment_first + position]
        alpha = np.maximum(cand[:, :STATES], cand[:, STATES:])
        alpha -= alpha.max(axis=1, keepdims=True)

    # Backward per block after its own warm-up
    block_first = (segment_first[:, None] + BLOCK_BITS * np.arange(BLOCKS)[None, :]).reshape(-1)
    beta = np.zeros((len(block_first), STATES))
    posterior = np.empty((len(block_first), BLOCK_BITS))
    alpha_blocks = alpha_in.reshape(SEGMENTS * BLOCKS, BLOCK_BITS, STATES)
    for offset in range(2 * BLOCK_BITS - 1, -1, -1):
        branch = bm[margin + block_first + offset]
        if offset < BLOCK_BITS:
            metric = alpha_blocks[:, offset][:, det.BRANCH_FROM] + branch + beta[:, det.BRANCH_TO]
            posterior[:, offset] = metric[:, 0::2].max(axis=1) - metric[:, 1::2].max(axis=1)
        cand = beta[:, det.BRANCH_TO] + branch
        beta = np.maximum(cand[:, 0::2], cand[:, 1::2])
        beta -= beta.max(axis=1, keepdims=True)

    posterior = posterior.reshape(-1)[:count]
    extrinsic = posterior - 2.0 * apriori
    return extrinsic / 2.0, (posterior < 0).astype(np.uint8)


# Framing
def mark_distances(hard, mark, first_end, last_end):
    bits = codec.mark_bits(mark)
    ends = np.arange(first_end, last_end + 1)
    windows = np.stack([hard[end - MARK_BITS + 1:end + 1] for end in ends])
    return ends, np.count_nonzero(windows != bits[None, :], axis=1)


def frame(hard, tables):
    """Mark used and stream bit of media data index 0, or (MARK_NONE, -1)."""
    for mark, value, centre in ((MARK_SM1, tables.sync_mark1, SM1_END),
                                (MARK_SM2, tables.sync_mark2, SM1_END + MARK_SPACING)):
        ends, distance = mark_distances(hard, value, centre - SYNC_WINDOW, centre + SYNC_WINDOW)
        best = int(np.argmin(distance))
        if distance[best] <= MARK_TOLERANCE:
            start = int(ends[best]) + 1
            return mark, start if mark == MARK_SM1 else start - MARK_SPACING
    return MARK_NONE, -1


def media_stream_bits(data_start):
    """Stream bit of every media data index."""
    index = np.arange(MEDIA_BITS)
    return data_start + index + np.where(index < BLOCK0_BITS, 0, MARK_BITS)


def media_values(values, data_start):
    """Values at the media data indices, 0 past the end of the stream."""
    stream = media_stream_bits(data_start)
    inside = stream < len(values)
    out = np.zeros(MEDIA_BITS)
    out[inside] = np.asarray(values, dtype=np.float64)[stream[inside]]
    return out


def global_apriori(extrinsic, data_start, tables, mark_llr):
    """A-priori input of a global pass: decoder extrinsic on data, known mark bits, 0 elsewhere."""
    apriori = np.zeros(RECORD_BITS)
    media = codec.interleave(extrinsic, tables.ilv_skew).astype(np.float64)
    stream = media_stream_bits(data_start)
    inside = stream < RECORD_BITS
    apriori[stream[inside]] = media[inside]
    for value, first in ((tables.sync_mark1, data_start - MARK_BITS), (tables.sync_mark2, data_start + BLOCK0_BITS)):
        known = mark_llr * (1.0 - 2.0 * codec.mark_bits(value))
        positions = first + np.arange(MARK_BITS)
        inside = (positions >= 0) & (positions < RECORD_BITS)
        apriori[positions[inside]] = known[inside]
    return apriori


# Decoder
def decode_round(channel, local_limit, schedule, check_scale=CHECK_SCALE):
    """One layered normalized min-sum round in floating point, with no offset."""
    return ldpc.decode_round_float(channel, local_limit, schedule, check_scale)


# Output checks
def check_payload(hard, lba, key):
    """Status and user bytes of a converged word's 171 payload circulants."""
    payload = codec.descramble(np.asarray(hard, dtype=np.uint8).reshape(-1), codec.seed_of(lba, key))
    data = codec.bits_to_bytes(payload)
    user = data[:codec.USER_BYTES]
    crc = int.from_bytes(data[codec.USER_BYTES:codec.USER_BYTES + 4], "little")
    tag = int.from_bytes(data[codec.USER_BYTES + 4:codec.USER_BYTES + 8], "little")
    if crc != zlib.crc32(user):
        return CRC_FAIL, user
    if tag != lba & codec.MASK32:
        return TAG_MISMATCH, user
    return OK, user


class ReadModel:
    def __init__(self, tables=None, check_scale=CHECK_SCALE):
        self.tables = tables if tables is not None else codec.load_tables()
        self.schedule = ldpc.Schedule(self.tables.base_shift)
        self.check_scale = check_scale

    def read(self, words, profile, lba, key):
        samples, erasures = front_end(words, profile)
        return self.read_equalized(samples, erasures, profile, lba, key)

    def read_equalized(self, samples, erasures, profile, lba, key):
        tables = self.tables
        global_limit = profile.global_iters if 1 <= profile.global_iters <= 3 else 3
        local_limit = ldpc.iteration_limit(profile.local_iters)
        mark_llr = float(det.llr_max(profile.llr_width))

        llr, hard = detect(samples, erasures, np.zeros(RECORD_BITS), profile.target, profile.llr_scale)
        mark, data_start = frame(hard, tables)
        erased = int(np.count_nonzero(erasures))
        if mark == MARK_NONE:
            return ReadResult(SYNC_LOST, erasures=erased, inline_hard=hard)

        # Erasure injection on the inline LLRs only
        llr = np.where(erasures, 0.0, llr)
        channel = codec.deinterleave(media_values(llr, data_start), tables.ilv_skew, fill=0.0)
        result = ReadResult(DECODE_FAIL, mark=mark, data_start=data_start, erasures=erased, inline_hard=hard)
        for number in range(global_limit):
            if number > 0:
                apriori = global_apriori(decoded.extrinsic, data_start, tables, mark_llr)
                llr, _ = detect(samples, erasures, apriori, profile.target, profile.llr_scale)
                channel = codec.deinterleave(media_values(llr, data_start), tables.ilv_skew, fill=0.0)
            decoded = decode_round(channel, local_limit, self.schedule, self.check_scale)
            result.global_iters += 1
            result.local_iters += decoded.iterations
            result.rounds.append(decoded.iterations)
            if decoded.converged:
                result.codeword = (decoded.posterior.reshape(-1) < 0).astype(np.uint8)
                result.status, user = check_payload(decoded.hard, lba, key)
                if result.status == OK:
                    result.data = user
                return result
        return result


def read_sector(words, profile, lba, key, tables=None):
    return ReadModel(tables).read(words, profile, lba, key)
