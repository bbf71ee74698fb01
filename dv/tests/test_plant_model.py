"""Python plant against its definition, and the committed plant cases against the Python plant."""

import filecmp
import os
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "plant"))

import kr_plant_model as plant  # noqa: E402
import plant_case  # noqa: E402


def step_record(ones_from=64, length=256, code=0):
    """All zeros, then ones from bit ones_from on, so one positive transition."""
    bits = np.zeros(length, dtype=np.uint8)
    bits[ones_from:] = 1
    codes = np.zeros(length, dtype=np.uint8)
    codes[ones_from] = code
    return bits, codes


def make(bits, codes=None, **config):
    model = plant.Plant(plant.PlantConfig(**config))
    model.load(bits, codes)
    return model


def random_record(length, seed):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, length, dtype=np.uint8)
    codes = np.where(np.diff(np.concatenate([[0], bits])) != 0,
                     rng.integers(0, 8, length), 0).astype(np.uint8)
    return bits, codes


# Isolated transition
def test_isolated_transition_is_lorentzian():
    bits, codes = step_record()
    model = make(bits, codes, start_phase=0.0, gate_offset=0, full_scale=4.0, amplitude=0.8,
                 pw50=2.5)
    result = model.play(20)
    offset = result.position - 64.0
    want = 0.8 / (1.0 + (2.0 * offset / 2.5) ** 2)
    # The window holds bits within 16 of the sample's own bit, and the step's
    # return to zero sits 192 bits later, outside it
    near = np.abs(np.floor(result.position) - 64.0) <= 16
    assert np.count_nonzero(near) == 33
    assert np.max(np.abs(result.signal[near] - want[near])) < 1e-12
    assert np.all(result.signal[~near] == 0.0)
    assert np.max(want[~near]) < plant.truncation_bound(16, amplitude=0.8) / 2.0


def test_pw50_is_the_half_amplitude_width():
    bits, codes = step_record()
    for pw50 in (2.0, 2.5, 3.0):
        # Sample exactly at the transition and half a PW50 either side
        model = make(bits, codes, pw50=pw50, gate_offset=0, start_phase=-0.5)
        peak = model.play(10).signal[64]
        assert peak == pytest.approx(1.0)
        model = make(bits, codes, pw50=pw50, gate_offset=0, start_phase=-0.5 + pw50 / 2.0)
        assert model.play(10).signal[64] == pytest.approx(0.5, abs=1e-12)


def test_polarity_follows_nrz():
    bits = np.zeros(256, dtype=np.uint8)
    bits[64:128] = 1
    model = make(bits, gate_offset=0, start_phase=-0.5)
    signal = model.play(24).signal
    assert signal[64] == pytest.approx(1.0, abs=0.01)
    assert signal[128] == pytest.approx(-1.0, abs=0.01)


def test_precompensation_moves_the_transition_earlier():
    for code in range(8):
        bits, codes = step_record(code=code)
        model = make(bits, codes, precomp_step=0.03, gate_offset=0, start_phase=-0.5)
        time, amp, _ = model.transitions()
        assert time[64] == pytest.approx(64.0 - 0.03 * code)
        # The peak of the pulse moves with it
        shifted = make(bits, codes, precomp_step=0.03, gate_offset=0,
                       start_phase=-0.5 - 0.03 * code)
        assert shifted.play(10).signal[64] == pytest.approx(1.0, abs=1e-12)
    # The record is framed by zeros, so a record ending in 1 returns to zero after it
    assert amp[256] == -1.0 and np.count_nonzero(amp) == 2


def test_window_truncation_is_within_its_bound():
    bits, codes = random_record(4000, 3)
    narrow = make(bits, codes, window=16, gate_offset=0).play(400).signal
    wide = make(bits, codes, window=400, gate_offset=0).play(400).signal
    error = np.max(np.abs(narrow - wide))
    assert error <= plant.truncation_bound(16)
    assert plant.truncation_bound(16) < 0.0125


# Sampling phase, PI and frequency offset
def test_static_offset_gives_that_phase_error():
    bits, codes = random_record(2000, 4)
    for start, want in ((0.23, 0.23), (0.8, -0.2), (-0.4, -0.4), (0.0, 0.0)):
        result = make(bits, codes, start_phase=start).play(100)
        assert np.allclose(result.phase_error, want, atol=1e-9)


def test_gate_offset_places_bit_zero():
    bits, codes = random_record(2000, 5)
    result = make(bits, codes, gate_offset=40).play(20)
    assert np.floor(result.position[40]) == 0.0
    assert np.floor(result.position[39]) == -1.0


def test_pi_latency_is_six_cycles():
    codes = np.full(50 + plant.PI_LATENCY, 20)
    codes[30:] = 36
    steps = plant.word_steps(codes, 50)
    # codes[m] is sampled at edge g - 6 + m, so code 30 is sampled at edge g + 24
    # and first moves word 30, driven at edge g + 30
    assert np.all(steps[:30] == 0) and np.all(steps[30:] == 16)


def test_pi_wrap_moves_one_step():
    up = plant.unwrap_codes([125, 126, 127, 0, 1])
    down = plant.unwrap_codes([2, 1, 0, 127, 126])
    assert list(np.diff(up)) == [1, 1, 1, 1]
    assert list(np.diff(down)) == [-1, -1, -1, -1]
    big = plant.unwrap_codes([120, 8, 120])
    assert list(np.diff(big)) == [16, -16]


def test_pi_code_moves_the_sampling_instant():
    bits, codes = random_record(2000, 6)
    schedule = np.full(40 + plant.PI_LATENCY, 127)
    schedule[20:] = 0
    result = make(bits, codes).play(40, schedule)
    gaps = np.diff(result.position)
    assert gaps[20 * plant.LANES - 1] == pytest.approx(1.0 + 1.0 / 128.0)
    others = np.delete(gaps, 20 * plant.LANES - 1)
    assert np.allclose(others, 1.0)


def test_frequency_offset_drifts_by_its_figure():
    bits, codes = random_record(20000, 7)
    for ppm in (2000.0, -2000.0, 500.0):
        result = make(bits, codes, freq_ppm=ppm, start_phase=0.1).play(1000)
        per_bit = np.diff(result.phase_error)
        per_bit = per_bit - np.round(per_bit)
        assert np.allclose(per_bit, ppm * 1e-6, atol=1e-9)


def test_rms_phase_error_over_bits():
    position = np.arange(100, dtype=np.float64) + 0.5 + 0.1
    assert plant.rms_phase_error(position, 10, 20) == pytest.approx(0.1)
    with pytest.raises(ValueError):
        plant.rms_phase_error(position, 500, 600)


# Disturbances
def test_asperity_span_and_decay():
    bits, codes = random_record(3000, 8)
    config = dict(full_scale=4.0, gate_offset=0)
    clean = make(bits, codes, **config).play(300)
    bumped = make(bits, codes, asperity_on=1, asperity_start=500, asperity_length=1000,
                  asperity_amp=0.7, asperity_decay=400.0, **config).play(300)
    extra = bumped.signal - clean.signal
    inside = (clean.position >= 500) & (clean.position < 1500)
    assert np.all(extra[~inside] == 0.0)
    want = 0.7 * np.exp(-(clean.position[inside] - 500.0) / 400.0)
    assert np.allclose(extra[inside], want, atol=1e-12)
    assert np.count_nonzero(inside) == 1000


def test_baseline_sine_and_walk():
    bits = np.zeros(4000, dtype=np.uint8)
    sine = make(bits, baseline_mode=plant.BASELINE_SINE, baseline_amp=0.3,
                baseline_period=800.0).play(400).signal
    assert np.allclose(sine, 0.3 * np.sin(2.0 * np.pi * np.arange(3200) / 800.0), atol=1e-12)
    walk = make(bits, baseline_mode=plant.BASELINE_WALK, baseline_amp=0.1, baseline_period=50.0,
                seed=11).play(25000).signal
    assert np.std(walk) == pytest.approx(0.1, rel=0.1)
    # Slow: neighbours are close, distant samples are not
    correlation = np.corrcoef(walk[:-1], walk[1:])[0, 1]
    assert correlation == pytest.approx(1.0 - 1.0 / 50.0, abs=0.01)


def test_snr_is_peak_squared_over_noise_variance():
    bits = np.zeros(1000, dtype=np.uint8)
    for snr_db, amplitude in ((20.0, 1.0), (14.0, 0.5)):
        result = make(bits, awgn_on=1, snr_db=snr_db, amplitude=amplitude, seed=3).play(20000)
        measured = 10.0 * np.log10(amplitude ** 2 / np.var(result.signal))
        assert measured == pytest.approx(snr_db, abs=0.1)


def test_jitter_and_transition_noise_statistics():
    bits, codes = random_record(60000, 9)
    model = make(bits, codes, jitter_pct=2.0, amp_noise_pct=5.0, width_noise_pct=4.0, seed=5)
    time, amp, width = model.transitions()
    quiet_time, quiet_amp, _ = make(bits, codes).transitions()
    moving = quiet_amp != 0.0
    assert np.std(time[moving] - quiet_time[moving]) == pytest.approx(0.02, rel=0.03)
    assert np.std(np.abs(amp[moving])) == pytest.approx(0.05, rel=0.03)
    assert np.std(width[moving]) == pytest.approx(0.04 * 2.5, rel=0.03)
    assert np.all(amp[~moving] == 0.0)


def test_random_streams_are_normal_and_distinct():
    draws = plant.normals(1, 0, plant.STREAM_NOISE, np.arange(100000))
    assert abs(np.mean(draws)) < 0.02 and np.std(draws) == pytest.approx(1.0, abs=0.02)
    other = plant.normals(1, 1, plant.STREAM_NOISE, np.arange(100000))
    assert abs(np.corrcoef(draws, other)[0, 1]) < 0.02
    again = plant.normals(1, 0, plant.STREAM_NOISE, np.arange(500, 600))
    assert np.array_equal(draws[500:600], again)


# ADC
def test_quantizer_rounds_and_saturates():
    signal = np.array([0.0, 0.49, 0.5, -0.5, -0.51, 63.4, 63.6, 200.0, -64.4, -300.0]) / 64.0
    assert list(plant.quantize(signal, 1.0)) == [0, 0, 1, 0, -1, 63, 63, 63, -64, -64]
    assert list(plant.quantize(np.array([1.25, -1.25, 0.625]), 1.25)) == [63, -64, 32]


def test_words_pack_lane_zero_low():
    words = np.array([[1, -1, 0, 0, 0, 0, 0, 2]])
    assert plant.pack_words(words) == [(2 << 49) | (0x7F << 7) | 1]


# Captures and committed cases
def test_sample_file_round_trip(tmp_path):
    words = np.random.default_rng(12).integers(-64, 64, (50, 8))
    path = tmp_path / "samples.hex"
    plant.write_samples(path, words)
    assert np.array_equal(plant.read_samples(path), words)


def test_committed_words_read_back():
    words = plant.read_samples(os.path.join(ROOT, plant_case.CASE_DIR, "static_adc.hex"))
    assert words.shape == (plant_case.CASES["static"]["cycles"], plant.LANES)
    # The preamble swings both ways and the quantizer stays in range
    assert words.min() < -10 and words.max() > 10 and words.max() <= 63


def test_capture_round_trip(tmp_path):
    bits, codes = random_record(800, 10)
    path = tmp_path / "wcap.hex"
    plant.write_capture(path, bits, codes, header="test")
    lead = np.zeros(16, dtype=np.uint8)
    with open(path) as handle:
        lines = handle.read().splitlines()
    assert lines[0] == "# test" and len(lines) == 101
    again_bits, again_codes = plant.read_capture(path)
    assert np.array_equal(again_bits, bits) and np.array_equal(again_codes, codes)
    plant.write_capture(path, np.concatenate([lead, bits]), np.concatenate([lead, codes]))
    skipped_bits, _ = plant.read_capture(path, skip_cycles=2)
    assert np.array_equal(skipped_bits, bits)


def test_case_precompensation_follows_the_format():
    bits = np.array([1, 1, 0, 1, 0, 0, 1], dtype=np.uint8)
    codes = plant_case.precomp(bits)
    # Index {a[k-2], a[k-1], a[k], a[k+1]} with zeros around the record
    table = plant_case.PRECOMP_TABLE
    assert list(codes) == [table[0b0011], 0, table[0b1101], table[0b1010], table[0b0100], 0,
                           table[0b0010]]


def test_committed_cases_match_the_model(tmp_path):
    """The SystemVerilog plant is checked against these files, so they must be the model's."""
    plant_case.write_all(str(tmp_path))
    committed = os.path.join(ROOT, plant_case.CASE_DIR)
    names = sorted(os.listdir(tmp_path))
    assert names == sorted(os.listdir(committed))
    _, mismatch, errors = filecmp.cmpfiles(tmp_path, committed, names, shallow=False)
    assert not mismatch and not errors
