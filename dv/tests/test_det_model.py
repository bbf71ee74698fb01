"""Detector model against facts that do not come from the model itself."""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import kr_det_model as det  # noqa: E402

WIDTHS = (5, 6, 7)
OTHER_TARGET = (12, 36, 44, 24, 8)

# Fixed-point and float models must agree on at least this share of hard
# decisions at a raw error rate near 1e-2 (noise sigma 16 with S = 1.0)
FLOAT_AGREEMENT_MIN = 0.99


def noisy(rng, bits, target, sigma):
    clean = det.noiseless(bits, target)
    samples = np.rint(clean + rng.normal(0.0, sigma, len(bits)))
    return np.clip(samples, det.SAMPLE_MIN, det.SAMPLE_MAX).astype(np.int64)


def window_reference(samples, erasures, apriori, target, scale, width, bit, window=None):
    """Posterior of one bit from a plain scalar run over the window the windowing table gives.

    A window (first forward bit, first warm-up bit) given explicitly replaces the table.
    """
    count = len(samples)
    yhat = det.ideal_samples(target)
    la = np.maximum(np.asarray(apriori), -det.llr_max(width))

    def metric(index, branch):
        if index < 0 or index >= count:
            return 0
        a = la[index] if branch % 2 == 0 else -la[index]
        if erasures[index]:
            return int(a)
        err = min(abs(int(samples[index]) - int(yhat[branch])), 255)
        return int(a) - min((err * err * scale) // 8192, 255)

    segment, position = divmod(bit, 256)
    block = position // 32
    forward_start, warmup_start = window or (256 * segment - 32, 256 * segment + 32 * block + 63)
    alpha = [0] * 16
    for index in range(forward_start, bit):
        alpha = [max(alpha[(s + 16 * top) >> 1] + metric(index, s + 16 * top) for top in (0, 1))
                 for s in range(16)]
    beta = [0] * 16
    for index in range(warmup_start, bit, -1):
        beta = [max(beta[(2 * s + low) & 15] + metric(index, 2 * s + low) for low in (0, 1))
                for s in range(16)]
    sums = [alpha[j >> 1] + metric(bit, j) + beta[j & 15] for j in range(32)]
    return max(sums[0::2]) - max(sums[1::2])


def test_record_geometry():
    assert det.RECORD_BITS == 37712 + 64 + 16
    assert det.RECORD_SEGMENTS == 148
    assert det.RECORD_BITS - 256 * 147 == 160
    assert det.RECORD_BITS % det.BEAT_SAMPLES == 0
    assert det.target_word(det.DEFAULT_TARGET) == 0x10282810
    assert [det.branch_range(width) for width in WIDTHS] == [285, 317, 381]
    assert 5 * det.branch_range(7) == 1905


def test_default_target_range():
    yhat = det.ideal_samples(det.DEFAULT_TARGET)
    assert yhat.min() == -112 and yhat.max() == 112
    # Branch 0b00001 is a[k] = 1 after four zeros
    assert yhat[1] == 16 - 40 - 40 - 16


@pytest.mark.parametrize("width", WIDTHS)
@pytest.mark.parametrize("target", [det.DEFAULT_TARGET, OTHER_TARGET])
def test_noiseless_decisions(width, target):
    rng = np.random.default_rng(10 + width)
    bits = rng.integers(0, 2, det.RECORD_BITS)
    result = det.detect(det.noiseless(bits, target), target=target, width=width)
    assert np.array_equal(result.hard, bits)
    assert np.all(np.where(bits == 0, result.llr > 0, result.llr < 0))


def test_sixty_four_off():
    yhat = det.ideal_samples(det.DEFAULT_TARGET)
    for branch in (0, 7, 19, 31):
        samples = np.array([yhat[branch] + 64 if yhat[branch] < 0 else yhat[branch] - 64])
        bm = det.branch_metrics(samples)
        assert bm[0, branch] == -16


def test_single_error_cost_in_branch_metrics():
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, 64)
    samples = det.noiseless(bits, det.DEFAULT_TARGET)
    bm = det.branch_metrics(samples)
    flipped = bits.copy()
    flipped[30] ^= 1
    padded = np.concatenate([np.zeros(4, np.int64), flipped])
    cost = 0
    for k in range(30, 34):
        branch = sum(int(padded[k + 4 - i]) << i for i in range(5))
        cost -= bm[k, branch]
    assert cost == 4 * (16**2 + 40**2 + 40**2 + 16**2) // 256 == 58


@pytest.mark.parametrize("width", WIDTHS)
def test_single_error_cost_all_zero_sector(width):
    # With constant data every error event costs at least the single error,
    # so every extrinsic value is 58 half units, less at the sector end where
    # the flipped bit touches fewer samples
    samples = np.full(det.RECORD_BITS, -112)
    result = det.detect(samples, width=width)
    assert np.all(result.extrinsic[:-3] == 58)
    assert list(result.extrinsic[-3:]) == [25 + 25 + 4, 25 + 4, 4]
    expected = np.minimum([29, 27, 15, 2], det.llr_max(width))
    assert list(result.llr[-4:]) == list(expected)
    assert np.all(result.llr[:-3] == min(29, det.llr_max(width)))
    assert np.all(result.hard == 0)


@pytest.mark.parametrize("width", WIDTHS)
def test_apriori_weight(width):
    samples = np.full(det.RECORD_BITS, -112)
    bit = 1000
    base = det.detect(samples, width=width)
    for value in range(-det.llr_max(width), det.llr_max(width) + 1, 3):
        apriori = np.zeros(det.RECORD_BITS, np.int64)
        apriori[bit] = value
        result = det.detect(samples, apriori=apriori, width=width)
        assert result.posterior[bit] == base.posterior[bit] + 2 * value
        assert result.extrinsic[bit] == base.extrinsic[bit]
        assert result.llr[bit] == base.llr[bit]
        assert result.hard[bit] == (58 + 2 * value < 0)


def test_apriori_tie_and_most_negative_code():
    samples = np.full(det.RECORD_BITS, -112)
    apriori = np.zeros(det.RECORD_BITS, np.int64)
    apriori[500] = -29
    apriori[600] = -30
    result = det.detect(samples, apriori=apriori, width=6)
    assert result.posterior[500] == 0 and result.hard[500] == 0
    assert result.posterior[600] == -2 and result.hard[600] == 1

    for width in WIDTHS:
        low = np.zeros(det.RECORD_BITS, np.int64)
        low[700] = -(1 << (width - 1))
        clipped = low.copy()
        clipped[700] = -det.llr_max(width)
        first = det.detect(samples, apriori=low, width=width)
        second = det.detect(samples, apriori=clipped, width=width)
        assert np.array_equal(first.posterior, second.posterior)
        assert np.array_equal(first.llr, second.llr)


def test_erasure_distance_is_zero():
    samples = np.array([-128, 0, 127, 50])
    erasures = np.array([True, True, True, False])
    apriori = np.array([5, -7, 0, 0])
    bm = det.branch_metrics(samples, erasures, apriori)
    for row, value in enumerate(apriori[:3]):
        assert np.array_equal(bm[row], value * det.BRANCH_SIGN)
    assert bm[3].min() < 0


def test_erased_sample_value_does_not_matter():
    rng = np.random.default_rng(4)
    bits = rng.integers(0, 2, det.RECORD_BITS)
    samples = noisy(rng, bits, det.DEFAULT_TARGET, 10.0)
    erasures = np.zeros(det.RECORD_BITS, bool)
    places = [0, 255, 256, 5000, 5001, 5002, det.RECORD_BITS - 1]
    erasures[places] = True
    first = det.detect(samples, erasures)
    corrupted = samples.copy()
    corrupted[places] = rng.integers(-128, 128, len(places))
    second = det.detect(corrupted, erasures)
    assert np.array_equal(first.posterior, second.posterior)
    assert np.array_equal(first.hard[places], bits[places])


def test_all_erased_gives_zero():
    samples = np.zeros(det.RECORD_BITS, np.int64)
    result = det.detect(samples, np.ones(det.RECORD_BITS, bool))
    assert np.all(result.posterior == 0) and np.all(result.llr == 0) and np.all(result.hard == 0)


def test_windowing_against_scalar_runs():
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, det.RECORD_BITS)
    samples = noisy(rng, bits, OTHER_TARGET, 14.0)
    erasures = rng.random(det.RECORD_BITS) < 0.01
    apriori = rng.integers(-32, 32, det.RECORD_BITS)
    scale = 0x2C
    result = det.detect(samples, erasures, apriori, OTHER_TARGET, scale, 6)
    picks = [0, 1, 31, 32, 255, 256, 287, 288, 300, 511, 512, 4096 + 63, 4096 + 64]
    picks += [256 * 146 + 255, 256 * 147, 256 * 147 + 31, 256 * 147 + 64, det.RECORD_BITS - 1]
    picks += list(rng.integers(0, det.RECORD_BITS, 20))
    for bit in picks:
        expected = window_reference(samples, erasures, apriori, OTHER_TARGET, scale, 6, int(bit))
        assert result.posterior[bit] == expected, bit


def test_bit_300_window():
    # Bit 300 sees samples 224 to 351 only
    rng = np.random.default_rng(6)
    bits = rng.integers(0, 2, det.RECORD_BITS)
    samples = noisy(rng, bits, det.DEFAULT_TARGET, 16.0)
    base = det.detect(samples)
    outside = samples.copy()
    outside[:224] = rng.integers(-128, 128, 224)
    outside[352:] = rng.integers(-128, 128, det.RECORD_BITS - 352)
    assert det.detect(outside).posterior[300] == base.posterior[300]
    zeros = np.zeros(det.RECORD_BITS, np.int64)
    expected = window_reference(samples, zeros.astype(bool), zeros, det.DEFAULT_TARGET,
                                det.SCALE_ONE, 6, 300, (224, 351))
    assert base.posterior[300] == expected


@pytest.mark.parametrize("width", WIDTHS)
def test_modulo_metrics_are_exact(width):
    # Large a-priori values of random sign and saturated distances widen the
    # metric spread as far as the inputs allow
    rng = np.random.default_rng(20 + width)
    bits = rng.integers(0, 2, det.RECORD_BITS)
    samples = noisy(rng, bits, det.DEFAULT_TARGET, 60.0)
    high = det.llr_max(width)
    apriori = rng.choice([-high - 1, -high, high], det.RECORD_BITS)
    erasures = rng.random(det.RECORD_BITS) < 0.05
    exact = det.detect(samples, erasures, apriori, scale=255, width=width)
    modular = det.detect(samples, erasures, apriori, scale=255, width=width, modular=True)
    assert np.array_equal(exact.posterior, modular.posterior)
    assert np.array_equal(exact.llr, modular.llr)
    assert exact.largest_compare <= 5 * det.branch_range(width) < det.METRIC_HALF
    assert exact.largest_spread <= 4 * det.branch_range(width)
    assert modular.largest_sum < 1 << (det.SUM_BITS - 1)
    print(f"W={width}: largest compared difference {exact.largest_compare}, "
          f"spread {exact.largest_spread}, bound {5 * det.branch_range(width)}")


def test_llr_rounding_and_clip():
    extrinsic = np.array([-200, -4, -3, -2, -1, 0, 1, 2, 3, 4, 200])
    assert list(det.output_llr(extrinsic, 6)) == [-31, -2, -2, -1, -1, 0, 1, 1, 2, 2, 31]
    assert list(det.output_llr(np.array([-40, 40]), 5)) == [-15, 15]


def test_fixed_and_float_agree():
    rng = np.random.default_rng(7)
    bits = rng.integers(0, 2, det.RECORD_BITS)
    samples = noisy(rng, bits, det.DEFAULT_TARGET, 16.0)
    fixed = det.detect(samples, width=6)
    reference = det.detect_float(samples, width=6)
    agreement = float(np.mean(fixed.hard == reference.hard))
    rounded = np.clip(np.rint(reference.llr), -31, 31)
    print(f"hard-decision agreement {agreement:.5f} (floor {FLOAT_AGREEMENT_MIN}), "
          f"error rate fixed {np.mean(fixed.hard != bits):.4f} "
          f"float {np.mean(reference.hard != bits):.4f}, "
          f"mean |LLR difference| {np.mean(np.abs(fixed.llr - rounded)):.3f}")
    assert agreement >= FLOAT_AGREEMENT_MIN


def test_float_noiseless():
    rng = np.random.default_rng(8)
    bits = rng.integers(0, 2, 4096)
    reference = det.detect_float(det.noiseless(bits, det.DEFAULT_TARGET))
    assert np.array_equal(reference.hard, bits)
    assert np.all(np.where(bits == 0, reference.llr > 0, reference.llr < 0))


def read_hex(path):
    lines = path.read_text().splitlines()
    return [line for line in lines if line.strip() and not line.startswith("//")]


def unpack_beats(lines, bits_per_lane, signed=False):
    mask = (1 << bits_per_lane) - 1
    values = []
    for line in lines:
        word = int(line, 16)
        values += [(word >> (lane * bits_per_lane)) & mask for lane in range(det.BEAT_SAMPLES)]
    values = np.array(values, dtype=np.int64)
    if signed:
        values = np.where(values >> (bits_per_lane - 1), values - (1 << bits_per_lane), values)
    return values


def test_committed_cases_match_model():
    # The committed inputs, run through the model again, give the committed outputs
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "unit" / "det_exact"))
    import det_case

    for plan in det_case.PLANS:
        folder = det_case.CASES
        samples = unpack_beats(read_hex(folder / f"{plan.name}_sample.hex"), 8, signed=True)
        erasures = np.zeros(det.RECORD_BITS, bool)
        erasures[[int(line, 16) for line in read_hex(folder / f"{plan.name}_erasure.hex")]] = True
        stored = np.zeros(det.RECORD_BITS, np.int64)
        if plan.apriori:
            stored = unpack_beats(read_hex(folder / f"{plan.name}_apriori.hex"),
                                  det_case.APRIORI_BITS, signed=True)
        case = det_case.Case(plan, None, samples, erasures, stored)
        files, _, _ = det_case.case_files(case)
        committed = sorted(path.name for path in folder.glob(f"{plan.name}_*.hex"))
        assert committed == sorted(files)
        for name, lines in files.items():
            assert read_hex(folder / name) == [line for line in lines if not line.startswith("//")]
