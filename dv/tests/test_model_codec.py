"""Codec half of the reference model against facts that do not come from the model."""

import os
import sys
import zlib

import galois
import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import kr_model as model  # noqa: E402

GF2 = galois.GF(2)
MASK32 = 0xFFFFFFFF


@pytest.fixture(scope="module")
def tables():
    return model.load_tables()


@pytest.fixture(scope="module")
def writer(tables):
    return model.WriteModel(tables)


@pytest.fixture
def rng():
    return np.random.default_rng(20261220)


# Independent parity-check matrix, one block row at a time
def block_row_matrix(base_shift, row):
    matrix = GF2.Zeros((model.CIRC, model.CODE_BITS))
    checks = np.arange(model.CIRC)
    for column in np.flatnonzero(base_shift[row] >= 0):
        shift = int(base_shift[row, column])
        matrix[checks, column * model.CIRC + (checks + shift) % model.CIRC] = 1
    return matrix


def galois_syndrome(base_shift, codeword_bits):
    vector = GF2(np.asarray(codeword_bits, dtype=np.uint8).reshape(-1))
    return np.concatenate([np.asarray(block_row_matrix(base_shift, j) @ vector) for j in range(model.CODE_ROWS)])


# Scrambler
def test_lfsr_polynomial_is_the_specified_one():
    # Feedback taps of s[31:0] give m[k+32] = sum m[k+31-t], so x^(31-t) terms
    characteristic = galois.Poly.Degrees([32] + [31 - t for t in model.LFSR_FEEDBACK], field=GF2)
    specified = galois.Poly.Degrees([32, 22, 2, 1, 0], field=GF2)
    assert characteristic == specified.reverse()


def test_lfsr_is_maximal_length_by_order():
    poly = galois.Poly.Degrees([32, 22, 2, 1, 0], field=GF2)
    x = galois.Poly.Degrees([1], field=GF2)
    one = galois.Poly([1], field=GF2)
    period = 2**32 - 1
    assert pow(x, period, poly) == one
    primes, _ = galois.factors(period)
    assert sorted(primes) == [3, 5, 17, 257, 65537]
    for prime in primes:
        assert pow(x, period // prime, poly) != one
    assert poly.is_primitive()
    assert poly.reverse().is_primitive()


def test_lfsr_follows_recurrence(rng):
    seed = int(rng.integers(1, 2**32))
    m = model.lfsr_sequence(seed, 3000).astype(int)
    assert [int(v) for v in m[:32]] == [(seed >> (31 - i)) & 1 for i in range(32)]
    k = np.arange(3000 - 32)
    assert np.array_equal(m[k + 32], m[k + 31] ^ m[k + 30] ^ m[k + 10] ^ m[k])


def test_scramble_is_an_involution(rng):
    bits = rng.integers(0, 2, model.PAYLOAD_BITS, dtype=np.uint8)
    seed = int(rng.integers(1, 2**32))
    scrambled = model.scramble(bits, seed)
    assert not np.array_equal(scrambled, bits)
    assert np.array_equal(model.descramble(scrambled, seed), bits)


# Seed
def unshift_left(value, shift):
    result = value
    for _ in range(32 // shift + 1):
        result = value ^ ((result << shift) & MASK32)
    return result


def unshift_right(value, shift):
    result = value
    for _ in range(32 // shift + 1):
        result = value ^ (result >> shift)
    return result


def inverse_seed_mix(b, lba_high, key):
    """LBA[31:0] whose seed before substitution is b, step by step backwards."""
    b = (b - 0x9E3779B9) & MASK32
    b = unshift_left(b, 5)
    b = unshift_right(b, 17)
    a = unshift_left(b, 13)
    a = (a - (((key >> 32) & MASK32) ^ lba_high)) & MASK32
    return a ^ (key & MASK32)


def test_seed_worked_example():
    # LBA 0 and key 0 leave only the final constant
    assert model.seed_of(0, 0) == 0x9E3779B9


def test_seed_is_a_bijection_of_the_low_lba(rng):
    for _ in range(2000):
        key = int(rng.integers(0, 2**63)) * 2 + int(rng.integers(0, 2))
        lba = int(rng.integers(0, 2**48))
        b = model.seed_mix(lba, key)
        assert inverse_seed_mix(b, lba >> 32, key) == lba & MASK32
        target = int(rng.integers(0, 2**32))
        low = inverse_seed_mix(target, lba >> 32, key)
        assert model.seed_mix((lba >> 32) << 32 | low, key) == target


def test_seed_is_distinct_over_many_lbas(rng):
    key = int(rng.integers(0, 2**63))
    base = int(rng.integers(0, 2**16)) << 32
    seeds = {model.seed_mix(base | low, key) for low in range(1 << 16)}
    assert len(seeds) == 1 << 16


def test_zero_seed_lba_gets_substitute(rng):
    for _ in range(20):
        key = int(rng.integers(0, 2**63))
        lba_high = int(rng.integers(0, 2**16))
        low = inverse_seed_mix(0, lba_high, key)
        lba = lba_high << 32 | low
        assert model.seed_mix(lba, key) == 0
        assert model.seed_of(lba, key) == 0x5A5AC3C3
        assert model.seed_of(lba ^ 1, key) == model.seed_mix(lba ^ 1, key) != 0


# Payload
def test_crc_and_tag_layout(rng):
    user = rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
    lba = int(rng.integers(0, 2**48))
    payload = model.payload_bytes(user, lba)
    assert len(payload) == 4104
    assert payload[:4096] == user
    assert int.from_bytes(payload[4096:4100], "little") == zlib.crc32(user)
    assert int.from_bytes(payload[4100:4104], "little") == lba & MASK32
    assert zlib.crc32(b"123456789") == 0xCBF43926 == model.crc32(b"123456789")


def test_payload_bit_and_beat_order():
    user = bytes(range(256)) * 16
    beats = model.bytes_to_beats(user)
    assert len(beats) == 256
    assert beats[0] & 0xFF == 0 and (beats[0] >> 120) == 15
    assert model.beats_to_bytes(beats) == user
    bits = model.bytes_to_bits(b"\x01\x80")
    assert list(bits) == [1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1]


# Encoder
def test_encoder_meets_every_check(tables, writer, rng):
    for _ in range(3):
        user = rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
        lba = int(rng.integers(0, 2**48))
        key = int(rng.integers(0, 2**63))
        codeword = writer.codeword(user, lba, key)
        assert not np.asarray(galois_syndrome(tables.base_shift, codeword)).any()
        assert not codeword[model.SHORT_CIRC].any()
        assert codeword[model.PARITY_FIRST :].any()


def test_encoder_on_unit_info_vectors(tables, writer, rng):
    encoder = writer.encoder
    for column in rng.choice(model.PARITY_FIRST - 1, 4, replace=False):
        info = np.zeros((model.PARITY_FIRST, model.CIRC), dtype=np.uint8)
        info[column, int(rng.integers(0, model.CIRC))] = 1
        codeword = encoder.encode(info)
        assert not np.asarray(galois_syndrome(tables.base_shift, codeword)).any()


def test_galois_check_sees_a_flipped_bit(tables, writer, rng):
    user = rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
    codeword = writer.codeword(user, 7, 9).copy()
    column = int(rng.integers(0, 196))
    codeword[column, int(rng.integers(0, 192))] ^= 1
    weight = int((np.asarray(tables.base_shift)[:, column] >= 0).sum())
    assert np.asarray(galois_syndrome(tables.base_shift, codeword)).sum() == weight


# Interleave
def test_interleave_is_a_bijection(tables):
    circulant, offset = model.interleave_map(tables.ilv_skew)
    index = circulant * model.CIRC + offset
    written = np.setdiff1d(np.arange(model.CODE_BITS), np.arange(171 * 192, 172 * 192))
    assert np.array_equal(np.sort(index), written)


def test_interleave_round_trip(tables, rng):
    codeword = rng.integers(0, 2, (model.CODE_COLS, model.CIRC), dtype=np.uint8)
    codeword[model.SHORT_CIRC] = 0
    media = model.interleave(codeword, tables.ilv_skew)
    assert np.array_equal(model.deinterleave(media, tables.ilv_skew), codeword)


def test_interleave_definition_by_hand(tables):
    skew = np.asarray(tables.ilv_skew)
    circulant, offset = model.interleave_map(skew)
    for d in (0, 170, 171, 194, 195, 37439):
        row, column = divmod(d, 195)
        c = column if column < 171 else column + 1
        assert circulant[d] == c
        assert offset[d] == (row + 24 * int(skew[c])) % 192


# Sector and precompensation
def test_sector_layout(tables, writer, rng):
    user = rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
    bits = writer.sector(user, 3, 4)
    assert bits.size == 37712 == 4714 * 8
    assert list(bits[:8]) == [1, 1, 0, 0, 1, 1, 0, 0]
    assert list(bits[188:192]) == [1, 1, 0, 0]
    mark1 = int("".join(str(b) for b in bits[192:216]), 2)
    mark2 = int("".join(str(b) for b in bits[1368:1392]), 2)
    assert mark1 == tables.sync_mark1 and mark2 == tables.sync_mark2
    assert list(bits[37680:37684]) == [1, 1, 0, 0] and list(bits[-4:]) == [1, 1, 0, 0]
    media = model.interleave(writer.codeword(user, 3, 4), tables.ilv_skew)
    assert np.array_equal(bits[216:1368], media[:1152])
    assert np.array_equal(bits[1392:37680], media[1152:])


def test_precomp_worked_example():
    table = np.arange(16) % 8
    bits = np.array([0, 1, 1, 0, 1, 0, 0, 1], dtype=np.uint8)
    # Transitions at 1, 3, 4, 5 and 7, index {a[k-2], a[k-1], a[k], a[k+1]}
    expected = [0, table[0b0011], 0, table[0b1101], table[0b1010], table[0b0100], 0, table[0b0010]]
    assert list(model.precomp_codes(bits, table)) == expected


def test_precomp_first_bit_after_silence():
    table = np.full(16, 5)
    assert list(model.precomp_codes(np.array([1, 0], dtype=np.uint8), table)) == [5, 5]
    assert list(model.precomp_codes(np.array([0, 0], dtype=np.uint8), table)) == [0, 0]


def test_cycle_packing_round_trip(rng):
    bits = rng.integers(0, 2, 80, dtype=np.uint8)
    codes = rng.integers(0, 8, 80, dtype=np.uint8)
    nrz, precomp = model.pack_cycles(bits, codes)
    assert nrz[0] == sum(int(bits[i]) << i for i in range(8))
    assert precomp[0] & 7 == codes[0]
    back_bits, back_codes = model.unpack_cycles(nrz, precomp)
    assert np.array_equal(back_bits, bits) and np.array_equal(back_codes, codes)


def test_payload_comes_back_from_sector(writer, rng):
    user = rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
    lba = int(rng.integers(0, 2**48))
    key = int(rng.integers(0, 2**63))
    bits, codes = writer.write_sector(user, lba, key, rng.integers(0, 8, 16))
    assert codes.shape == bits.shape
    assert writer.payload_from_sector(bits, lba, key) == model.payload_bytes(user, lba)
