"""Floating-point read model on sectors from the codec model played through the Python plant."""

import sys
import zlib
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import kr_det_model as det  # noqa: E402
import kr_model as codec  # noqa: E402
import kr_plant_model as plant  # noqa: E402
import kr_read_model as read_model  # noqa: E402
import kr_signal_model as signal  # noqa: E402

KEY = 0x0123_4567_89AB_CDEF
# The plant drives its first sample after the gate edge, so the front end's
# word 0 is the idle word before it
IDLE_WORDS = 1
# Well above the waterfall, and well below it
SNR_GOOD_DB = 22.0
SNR_BAD_DB = 12.0


@pytest.fixture(scope="module")
def tables():
    return codec.load_tables()


@pytest.fixture(scope="module")
def reader(tables):
    return read_model.ReadModel(tables)


@pytest.fixture(scope="module")
def profile():
    equalized, _ = signal.profile_with_equalizer()
    return read_model.ReadProfile(signal=equalized)


def sector(tables, seed, lba=None):
    rng = np.random.default_rng(seed)
    user = rng.integers(0, 256, codec.USER_BYTES, dtype=np.uint8).tobytes()
    lba = int(rng.integers(0, 1 << 48)) if lba is None else lba
    bits, codes = codec.write_sector(user, lba, KEY, [0] * 16, tables)
    return user, lba, bits, codes


def play(bits, codes, **config):
    source = plant.Plant(plant.PlantConfig(**config))
    source.load(bits, codes)
    words = source.play(read_model.RECORD_WORDS + 16).words
    return np.concatenate([np.zeros((IDLE_WORDS, read_model.LANES)), words])


def test_noiseless_sector_reads_back(tables, reader, profile):
    user, lba, bits, codes = sector(tables, 1)
    result = reader.read(play(bits, codes), profile, lba, KEY)
    assert result.status == read_model.OK
    assert result.data == user
    assert result.mark == read_model.MARK_SM1
    assert result.global_iters == 1 and result.local_iters == 1


def test_frames_where_the_mark_was_written(tables, reader, profile):
    """SM1 ends at sector bit 215, 16 bits of gate offset and one idle word after stream bit 0,
    plus the equalizer's delay."""
    _, lba, bits, codes = sector(tables, 2)
    _, solution = signal.profile_with_equalizer()
    result = reader.read(play(bits, codes), profile, lba, KEY)
    expected = 16 + 8 * IDLE_WORDS + codec.BLOCK0_START + solution.delay
    assert result.data_start == expected


@pytest.mark.parametrize("seed", [3, 4, 5])
def test_noisy_sector_reads_back(tables, reader, profile, seed):
    user, lba, bits, codes = sector(tables, seed)
    words = play(bits, codes, awgn_on=1, snr_db=SNR_GOOD_DB, seed=seed)
    result = reader.read(words, profile, lba, KEY)
    assert result.status == read_model.OK
    assert result.data == user


def test_wrong_lba_is_rejected(tables, reader, profile):
    user, lba, bits, codes = sector(tables, 6)
    other = (lba + 1) % (1 << 48)
    result = reader.read(play(bits, codes), profile, other, KEY)
    assert result.status in (read_model.CRC_FAIL, read_model.TAG_MISMATCH)
    assert result.data is None
    # The word itself decodes as written; only the seed of the other LBA makes the CRC fail
    written = codec.WriteModel(tables).codeword(user, lba, KEY)
    assert np.array_equal(result.codeword, np.asarray(written).reshape(-1))


def test_tag_mismatch_with_matching_seed(tables, reader, profile):
    """Same seed and CRC but a tag of another LBA: the payload written carries the wrong tag."""
    rng = np.random.default_rng(7)
    user = rng.integers(0, 256, codec.USER_BYTES, dtype=np.uint8).tobytes()
    lba = int(rng.integers(0, 1 << 32))
    writer = codec.WriteModel(tables)
    payload = codec.bytes_to_bits(user + zlib.crc32(user).to_bytes(4, "little") + (lba ^ 1).to_bytes(4, "little"))
    info = np.concatenate([codec.scramble(payload, codec.seed_of(lba, KEY)), np.zeros(codec.CIRC, np.uint8)])
    bits = codec.sector_bits(codec.interleave(writer.encoder.encode(info), tables.ilv_skew), tables)
    result = reader.read(play(bits, np.zeros_like(bits)), profile, lba, KEY)
    assert result.status == read_model.TAG_MISMATCH


def test_low_snr_fails_without_data(tables, reader, profile):
    user, lba, bits, codes = sector(tables, 8)
    words = play(bits, codes, awgn_on=1, snr_db=SNR_BAD_DB, seed=8)
    result = reader.read(words, profile, lba, KEY)
    assert result.status in (read_model.DECODE_FAIL, read_model.SYNC_LOST)
    assert result.data is None
    if result.status == read_model.DECODE_FAIL:
        assert result.global_iters == 3 and result.local_iters == 12


def test_silence_is_sync_lost(reader, profile):
    words = np.zeros((read_model.RECORD_WORDS, read_model.LANES))
    result = reader.read(words, profile, 0, KEY)
    assert result.status == read_model.SYNC_LOST


def test_second_mark_frames_a_corrupted_first(tables, reader, profile):
    user, lba, bits, codes = sector(tables, 9)
    bits = bits.copy()
    bits[codec.MARK1_START:codec.MARK1_START + 8] ^= 1
    result = reader.read(play(bits, codes), profile, lba, KEY)
    assert result.mark == read_model.MARK_SM2
    assert result.status == read_model.OK and result.data == user


def test_global_iterations_rescue_a_sector(tables, reader, profile):
    """Sector 10 at 17.7 dB converges only in its third round, so the decoder's extrinsic fed
    back through the detector is what decodes it; one global iteration alone fails."""
    user, lba, bits, codes = sector(tables, 10)
    words = play(bits, codes, awgn_on=1, snr_db=17.7, seed=10)
    samples, erasures = read_model.front_end(words, profile)
    result = reader.read_equalized(samples, erasures, profile, lba, KEY)
    assert result.status == read_model.OK and result.data == user
    assert result.global_iters == 3
    assert result.rounds[:2] == [4, 4]
    single = reader.read_equalized(samples, erasures, replace(profile, global_iters=1), lba, KEY)
    assert single.status == read_model.DECODE_FAIL


def test_windowed_detector_matches_whole_sector(tables):
    """Away from segment edges the windowed detector agrees with the whole-sector float detector."""
    rng = np.random.default_rng(11)
    bits = rng.integers(0, 2, read_model.RECORD_BITS)
    target = signal.DEFAULT_TARGET
    clean = det.noiseless(bits, target)
    samples = np.clip(np.rint(clean + rng.normal(0.0, 12.0, len(bits))), -128, 127)
    erasures = np.zeros(len(bits), dtype=bool)
    llr, hard = read_model.detect(samples, erasures, np.zeros(len(bits)), target, det.SCALE_ONE)
    whole = det.detect_float(samples.astype(np.int64), target=target)
    assert np.mean(hard == whole.hard) > 0.999
    assert np.mean(hard != bits) < 0.02


def layered_min_sum(channel, schedule, scale, iterations):
    """Posteriors after whole iterations of layered normalized min-sum, check by check."""
    posterior = np.asarray(channel, dtype=np.float64).reshape(-1).copy()
    posterior[read_model.ldpc.SHORT_CIRC * codec.CIRC:(read_model.ldpc.SHORT_CIRC + 1) * codec.CIRC] = 0.0
    messages = {}
    for _ in range(iterations):
        for number, layer in enumerate(schedule.layers):
            updates = []
            for check in range(codec.CIRC):
                bits = layer.bits[:, check]
                old = messages.get((number, check), np.zeros(len(bits)))
                q = posterior[bits] - old
                others = np.where(np.eye(len(bits), dtype=bool), np.inf, np.abs(q)[None, :])
                negative = (np.count_nonzero(q < 0) - (q < 0)) % 2
                new = np.where(negative, -1.0, 1.0) * scale * others.min(axis=1)
                messages[(number, check)] = new
                updates.append((bits, q + new))
            for bits, value in updates:
                posterior[bits] = value
    return posterior.reshape(codec.CODE_COLS, codec.CIRC)


def test_decoder_scale_is_seven_eighths(tables):
    """The read model scales check messages by the decoder's 7/8 and subtracts no offset, at every
    LLR width. A round of two iterations must match a check-by-check decode at 7/8, and not one at 0.75."""
    schedule = read_model.ldpc.Schedule(tables.base_shift)
    rng = np.random.default_rng(12)
    channel = rng.normal(2.0, 2.5, (codec.CODE_COLS, codec.CIRC))
    decoded = read_model.decode_round(channel, 2, schedule)
    assert not decoded.converged and decoded.iterations == 2
    expected = layered_min_sum(channel, schedule, 7 / 8, 2)
    assert np.allclose(decoded.posterior, expected, rtol=0.0, atol=1e-9)
    earlier = layered_min_sum(channel, schedule, 0.75, 2)
    assert not np.allclose(decoded.posterior, earlier, rtol=0.0, atol=1e-3)

    # Same factor as the fixed-point decoder where its rounding and saturation do not act
    magnitudes = np.arange(0, 64, 8)
    assert np.array_equal(read_model.ldpc.normalize(magnitudes, 7), read_model.CHECK_SCALE * magnitudes)
    assert read_model.ReadModel(tables).check_scale == read_model.CHECK_SCALE
