"""Transaction-level reference model of Krafla-RDC, codec half."""

import os
import sys
import zlib
from dataclasses import dataclass

import numpy as np

# Sector format
USER_BYTES = 4096
BEAT_BYTES = 16
USER_BEATS = USER_BYTES // BEAT_BYTES
PAYLOAD_BYTES = USER_BYTES + 8
PAYLOAD_BITS = PAYLOAD_BYTES * 8
CIRC = 192
CODE_ROWS = 24
CODE_COLS = 196
PAYLOAD_CIRCS = PAYLOAD_BITS // CIRC
SHORT_CIRC = PAYLOAD_CIRCS
PARITY_FIRST = SHORT_CIRC + 1
CODE_BITS = CODE_COLS * CIRC
MEDIA_CIRCS = CODE_COLS - 1
MEDIA_BITS = MEDIA_CIRCS * CIRC

PREAMBLE_BITS = 192
MARK_BITS = 24
BLOCK0_BITS = 1152
POSTAMBLE_BITS = 32
MARK1_START = PREAMBLE_BITS
BLOCK0_START = MARK1_START + MARK_BITS
MARK2_START = BLOCK0_START + BLOCK0_BITS
BLOCK1_START = MARK2_START + MARK_BITS
POSTAMBLE_START = BLOCK1_START + MEDIA_BITS - BLOCK0_BITS
SECTOR_BITS = POSTAMBLE_START + POSTAMBLE_BITS
LANES = 8
PRECOMP_BITS = 3
SECTOR_CYCLES = SECTOR_BITS // LANES
FULL_RATE_CYCLES = 4736
WRITE_LATENCY = 6

# Seed and scrambler
MASK32 = 0xFFFFFFFF
SEED_ADD = 0x9E3779B9
SEED_ZERO_SUBSTITUTE = 0x5A5AC3C3
LFSR_FEEDBACK = (31, 21, 1, 0)


# Tables
@dataclass(frozen=True)
class CodeTables:
    base_shift: np.ndarray
    ilv_skew: np.ndarray
    sync_mark1: int
    sync_mark2: int


def load_tables():
    try:
        import code_tables
    except ImportError:
        sys.path.append(os.path.dirname(os.path.abspath(__file__)))
        import code_tables

    tables = code_tables.load()
    return CodeTables(
        base_shift=np.asarray(tables.base_shift, dtype=np.int64),
        ilv_skew=np.asarray(tables.ilv_skew, dtype=np.int64),
        sync_mark1=int(tables.sync_mark1),
        sync_mark2=int(tables.sync_mark2),
    )


# Payload
def beats_to_bytes(beats):
    """Data beats as 128-bit integers to the 4,096 user bytes."""
    return b"".join(int(beat).to_bytes(BEAT_BYTES, "little") for beat in beats)


def bytes_to_beats(user_bytes):
    return [int.from_bytes(user_bytes[i : i + BEAT_BYTES], "little") for i in range(0, len(user_bytes), BEAT_BYTES)]


def crc32(user_bytes):
    return zlib.crc32(bytes(user_bytes)) & MASK32


def payload_bytes(user_bytes, lba):
    user_bytes = bytes(user_bytes)
    if len(user_bytes) != USER_BYTES:
        raise ValueError(f"payload needs {USER_BYTES} user bytes, got {len(user_bytes)}")
    return user_bytes + crc32(user_bytes).to_bytes(4, "little") + (lba & MASK32).to_bytes(4, "little")


def bytes_to_bits(data):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()


# Seed
def seed_mix(lba, key):
    """Seed before the zero substitution (b in the sector format)."""
    lba_low = lba & MASK32
    lba_high = (lba >> 32) & 0xFFFF
    a = lba_low ^ (key & MASK32)
    a = (a + (((key >> 32) & MASK32) ^ lba_high)) & MASK32
    b = a ^ ((a << 13) & MASK32)
    b ^= b >> 17
    b ^= (b << 5) & MASK32
    return (b + SEED_ADD) & MASK32


def seed_of(lba, key):
    b = seed_mix(lba, key)
    return SEED_ZERO_SUBSTITUTE if b == 0 else b


# Scrambler
def lfsr_sequence(seed, length):
    """Scrambler output m[0 .. length-1], state s[31] first."""
    out = np.empty(length, dtype=np.uint8)
    state = seed & MASK32
    for k in range(length):
        out[k] = state >> 31
        feedback = 0
        for tap in LFSR_FEEDBACK:
            feedback ^= (state >> tap) & 1
        state = ((state << 1) & MASK32) | feedback
    return out


def scramble(bits, seed):
    bits = np.asarray(bits, dtype=np.uint8)
    return bits ^ lfsr_sequence(seed, bits.size)


descramble = scramble


# Encoder
def circulant_apply(vector, shift):
    """Contribution of one circulant block to its check row: out[i] = v[(i + s) mod 192]."""
    return np.roll(vector, -int(shift))


class Encoder:
    def __init__(self, base_shift):
        base = np.asarray(base_shift, dtype=np.int64)
        if base.shape != (CODE_ROWS, CODE_COLS):
            raise ValueError(f"base matrix shape {base.shape}")
        self.base = base
        self._check_parity_part()
        self.x_shift = int(base[0, PARITY_FIRST])
        self.info_entries = [
            [(c, int(base[j, c])) for c in range(PARITY_FIRST) if base[j, c] >= 0] for j in range(CODE_ROWS)
        ]

    def _check_parity_part(self):
        base = self.base
        x = base[0, PARITY_FIRST]
        column = base[:, PARITY_FIRST]
        expected = np.full(CODE_ROWS, -1)
        expected[[0, 11, 23]] = [x, 0, x]
        if x < 0 or not np.array_equal(column, expected):
            raise ValueError("parity column 172 is not x, 0, x in rows 0, 11 and 23")
        for k in range(CODE_ROWS - 1):
            expected = np.full(CODE_ROWS, -1)
            expected[[k, k + 1]] = 0
            if not np.array_equal(base[:, PARITY_FIRST + 1 + k], expected):
                raise ValueError(f"parity column {PARITY_FIRST + 1 + k} is not on the dual diagonal")

    def row_syndromes(self, info):
        """Syndromes of the info part, info is (172, 192)."""
        syndromes = np.zeros((CODE_ROWS, CIRC), dtype=np.uint8)
        for j, entries in enumerate(self.info_entries):
            for c, shift in entries:
                syndromes[j] ^= circulant_apply(info[c], shift)
        return syndromes

    def encode(self, info_bits):
        """Codeword (196, 192) from the 172 info circulants (payload and shortened zeros)."""
        info = np.asarray(info_bits, dtype=np.uint8).reshape(PARITY_FIRST, CIRC)
        syndromes = self.row_syndromes(info)
        parity = np.zeros((CODE_ROWS, CIRC), dtype=np.uint8)

        # Sum of all rows leaves parity 172 alone
        parity[0] = np.bitwise_xor.reduce(syndromes, axis=0)
        p172_shifted = circulant_apply(parity[0], self.x_shift)

        # Dual diagonal, top down
        parity[1] = syndromes[0] ^ p172_shifted
        for k in range(1, CODE_ROWS - 1):
            parity[k + 1] = syndromes[k] ^ parity[k]
            if k == 11:
                parity[k + 1] ^= parity[0]

        return np.concatenate([info, parity]).astype(np.uint8)

    def syndrome(self, codeword):
        codeword = np.asarray(codeword, dtype=np.uint8).reshape(CODE_COLS, CIRC)
        out = np.zeros((CODE_ROWS, CIRC), dtype=np.uint8)
        for j in range(CODE_ROWS):
            for c in np.flatnonzero(self.base[j] >= 0):
                out[j] ^= circulant_apply(codeword[c], self.base[j, c])
        return out


# Interleave
def interleave_map(ilv_skew):
    """Codeword circulant and offset of every media data index."""
    d = np.arange(MEDIA_BITS)
    row = d // MEDIA_CIRCS
    column = d % MEDIA_CIRCS
    circulant = np.where(column < SHORT_CIRC, column, column + 1)
    offset = (row + 24 * np.asarray(ilv_skew, dtype=np.int64)[circulant]) % CIRC
    return circulant, offset


def interleave(codeword, ilv_skew):
    """Media data bits in media order from a (196, 192) codeword."""
    circulant, offset = interleave_map(ilv_skew)
    return np.asarray(codeword).reshape(CODE_COLS, CIRC)[circulant, offset]


def deinterleave(media, ilv_skew, fill=0):
    """Codeword (196, 192) from media-order values, shortened circulant set to fill."""
    media = np.asarray(media)
    if media.shape[0] != MEDIA_BITS:
        raise ValueError(f"need {MEDIA_BITS} media values, got {media.shape[0]}")
    circulant, offset = interleave_map(ilv_skew)
    codeword = np.full((CODE_COLS, CIRC) + media.shape[1:], fill, dtype=media.dtype)
    codeword[circulant, offset] = media
    return codeword


# Sector bits
def mark_bits(mark):
    return np.array([(mark >> (MARK_BITS - 1 - i)) & 1 for i in range(MARK_BITS)], dtype=np.uint8)


def pattern_1100(length):
    return np.resize(np.array([1, 1, 0, 0], dtype=np.uint8), length)


def sector_bits(media, tables):
    media = np.asarray(media, dtype=np.uint8)
    return np.concatenate(
        [
            pattern_1100(PREAMBLE_BITS),
            mark_bits(tables.sync_mark1),
            media[:BLOCK0_BITS],
            mark_bits(tables.sync_mark2),
            media[BLOCK0_BITS:],
            pattern_1100(POSTAMBLE_BITS),
        ]
    )


def media_from_sector(bits):
    bits = np.asarray(bits)
    return np.concatenate([bits[BLOCK0_START:MARK2_START], bits[BLOCK1_START:POSTAMBLE_START]])


# Precompensation
def precomp_codes(bits, precomp_table):
    """Code per sector bit, with zeros before and after the sector."""
    table = np.asarray(precomp_table, dtype=np.uint8)
    if table.shape != (16,) or table.max(initial=0) > 7:
        raise ValueError("precompensation table needs 16 codes of 3 bits")
    a = np.asarray(bits, dtype=np.uint8)
    padded = np.concatenate([np.zeros(2, dtype=np.uint8), a, np.zeros(1, dtype=np.uint8)])
    before2 = padded[:-3]
    before1 = padded[1:-2]
    after1 = padded[3:]
    index = (before2 << 3) | (before1 << 2) | (a << 1) | after1
    return np.where(a != before1, table[index], 0).astype(np.uint8)


# Cycle view of the write port
def pack_cycles(bits, codes):
    """Per-cycle write_nrz and write_precomp words, lane 0 in the low bits."""
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, LANES)
    codes = np.asarray(codes, dtype=np.int64).reshape(-1, LANES)
    lanes = np.arange(LANES)
    nrz = (bits << lanes).sum(axis=1)
    precomp = (codes << (PRECOMP_BITS * lanes)).sum(axis=1)
    return nrz, precomp


def unpack_cycles(nrz, precomp):
    nrz = np.asarray(nrz, dtype=np.int64)
    precomp = np.asarray(precomp, dtype=np.int64)
    lanes = np.arange(LANES)
    bits = ((nrz[:, None] >> lanes) & 1).reshape(-1)
    codes = ((precomp[:, None] >> (PRECOMP_BITS * lanes)) & 7).reshape(-1)
    return bits.astype(np.uint8), codes.astype(np.uint8)


# Whole write path
class WriteModel:
    def __init__(self, tables=None):
        self.tables = tables if tables is not None else load_tables()
        self.encoder = Encoder(self.tables.base_shift)

    def codeword(self, user_bytes, lba, key):
        payload = bytes_to_bits(payload_bytes(user_bytes, lba))
        scrambled = scramble(payload, seed_of(lba, key))
        info = np.concatenate([scrambled, np.zeros(CIRC, dtype=np.uint8)])
        return self.encoder.encode(info)

    def sector(self, user_bytes, lba, key):
        return sector_bits(interleave(self.codeword(user_bytes, lba, key), self.tables.ilv_skew), self.tables)

    def write_sector(self, user_bytes, lba, key, precomp_table):
        bits = self.sector(user_bytes, lba, key)
        return bits, precomp_codes(bits, precomp_table)

    # Read-side helpers
    def payload_from_sector(self, bits, lba, key):
        """Descrambled payload bytes of a sector's NRZ bits, no decoding."""
        codeword = deinterleave(media_from_sector(bits), self.tables.ilv_skew)
        scrambled = codeword[:PAYLOAD_CIRCS].reshape(-1)
        return bits_to_bytes(descramble(scrambled, seed_of(lba, key)))


def write_sector(user_bytes, lba, key, precomp_table, tables=None):
    return WriteModel(tables).write_sector(user_bytes, lba, key, precomp_table)
