"""Decoder model against facts that do not come from the model."""

import os
import sys

import galois
import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import kr_ldpc_model as ldpc  # noqa: E402
import kr_model as codec  # noqa: E402

GF2 = galois.GF(2)
WIDTHS = [5, 6, 7]


@pytest.fixture(scope="module")
def base_shift():
    return ldpc.load_base_shift()


@pytest.fixture(scope="module")
def schedule(base_shift):
    return ldpc.Schedule(base_shift)


@pytest.fixture(scope="module")
def parity_check(base_shift):
    """H over GF(2), one block row of 192 checks at a time."""
    rows = []
    checks = np.arange(ldpc.CIRC)
    for row in range(ldpc.CODE_ROWS):
        matrix = GF2.Zeros((ldpc.CIRC, ldpc.CODE_COLS * ldpc.CIRC))
        for column in np.flatnonzero(base_shift[row] >= 0):
            matrix[checks, column * ldpc.CIRC + (checks + int(base_shift[row, column])) % ldpc.CIRC] = 1
        rows.append(matrix)
    return rows


@pytest.fixture(scope="module")
def codewords(base_shift, parity_check):
    """Random codewords from the codec model's encoder, each checked with H."""
    rng = np.random.default_rng(20261220)
    encoder = codec.Encoder(base_shift)
    words = []
    for _ in range(3):
        info = np.zeros((ldpc.SHORT_CIRC + 1, ldpc.CIRC), dtype=np.uint8)
        info[: ldpc.PAYLOAD_CIRCS] = rng.integers(0, 2, (ldpc.PAYLOAD_CIRCS, ldpc.CIRC))
        word = encoder.encode(info)
        assert is_codeword(parity_check, word)
        words.append(word)
    return words


def is_codeword(parity_check, word):
    vector = GF2(np.asarray(word, dtype=np.uint8).reshape(-1))
    return all(not np.any(np.asarray(matrix @ vector)) for matrix in parity_check)


def strong_llrs(word, width):
    lmax, _ = ldpc.limits(width)
    llr = np.where(np.asarray(word) == 0, lmax, -lmax).astype(np.int64)
    llr[ldpc.SHORT_CIRC] = lmax
    return llr


def awgn_llrs(word, width, snr_db, rng):
    lmax, _ = ldpc.limits(width)
    sigma = np.sqrt(1.0 / (2.0 * (171 / 195) * 10 ** (snr_db / 10.0)))
    received = (1.0 - 2.0 * word) + sigma * rng.standard_normal(word.shape)
    llr = np.clip(np.round(2.0 * received / sigma**2 * lmax / 12.0), -lmax, lmax).astype(np.int64)
    llr[ldpc.SHORT_CIRC] = lmax
    return llr


# Scalar reference of one round, written check by check from the arithmetic section
def scalar_round(llr, width, max_iters, base_shift):
    lmax, pmax = ldpc.limits(width)
    posterior = {}
    for c in range(ldpc.CODE_COLS):
        for o in range(ldpc.CIRC):
            posterior[c, o] = max(int(llr[c][o]), -lmax)
    channel = dict(posterior)
    rows = [[c for c in range(ldpc.CODE_COLS) if base_shift[j][c] >= 0 and c != 171] for j in range(24)]
    message = {}
    for iteration in range(1, max_iters + 1):
        clean = True
        for j in range(ldpc.CODE_ROWS):
            updates = {}
            for i in range(ldpc.CIRC):
                bits = [(c, (i + int(base_shift[j][c])) % ldpc.CIRC) for c in rows[j]]
                if sum(posterior[v] < 0 for v in bits) % 2:
                    clean = False
                q = [max(-pmax, min(pmax, posterior[v] - message.get((j, i, v[0]), 0))) for v in bits]
                m = [min(7 * abs(x) // 8, (1 << width) - 1) for x in q]
                k = m.index(min(m))
                min1 = m[k]
                min2 = min(m[:k] + m[k + 1 :])
                parity = sum(x < 0 for x in q) % 2
                for e, v in enumerate(bits):
                    magnitude = min2 if e == k else min1
                    negative = parity ^ (q[e] < 0)
                    message[j, i, v[0]] = -magnitude if negative else magnitude
                    updates[v] = max(-pmax, min(pmax, q[e] + message[j, i, v[0]]))
            for v, value in updates.items():
                if (value < 0) != (posterior[v] < 0):
                    clean = False
                posterior[v] = value
        if clean:
            return True, iteration, posterior, channel
    return False, max_iters, posterior, channel


# Worked example of the arithmetic section
def test_document_example_w6():
    # Column 0 is the example's (P 40, R_old -70), column 1 holds min1 = 10
    posterior = np.array([[40], [-12], [50]])
    old = np.array([[-70], [0], [0]])
    new, after = ldpc.check_update(posterior, old, 6)
    assert 7 * 110 // 8 == 96 and ldpc.normalize(110, 6) == 63
    assert new[0, 0] == -10
    assert after[0, 0] == 100
    # Column 1 gets min2 = 43 from column 2, with sign S xor s = 0
    assert new[1, 0] == 43 and after[1, 0] == 31
    assert new[2, 0] == -10 and after[2, 0] == 40


def test_normalization_rounds_down():
    assert [int(ldpc.normalize(a, 6)) for a in range(10)] == [0, 0, 1, 2, 3, 4, 5, 6, 7, 7]
    for width in WIDTHS:
        _, pmax = ldpc.limits(width)
        magnitudes = np.arange(pmax + 1)
        expected = np.minimum(np.floor(0.875 * magnitudes), (1 << width) - 1).astype(np.int64)
        assert np.array_equal(ldpc.normalize(magnitudes, width), expected)


def test_limits_match_the_width_table():
    assert ldpc.limits(6) == (31, 127)
    assert ldpc.normalize(ldpc.limits(6)[1], 6) == 63
    for width in WIDTHS:
        lmax, pmax = ldpc.limits(width)
        assert ldpc.normalize(pmax, width) == (1 << width) - 1
        assert pmax == (1 << (width + 1)) - 1 and lmax == (1 << (width - 1)) - 1


def test_saturation_and_signed_zero():
    # Q saturates at PMAX before normalization
    new, after = ldpc.check_update(np.array([[120], [60], [60]]), np.array([[-70], [0], [0]]), 6)
    assert new[0, 0] == 52 and after[0, 0] == 127
    new, after = ldpc.check_update(np.array([[120], [127], [127]]), np.array([[-70], [0], [0]]), 6)
    assert list(new[:, 0]) == [63, 63, 63] and list(after[:, 0]) == [127, 127, 127]
    # A zero magnitude with a negative sign is an ordinary zero
    new, after = ldpc.check_update(np.array([[0], [-5], [20]]), np.zeros((3, 1), dtype=int), 6)
    assert list(new[:, 0]) == [-4, 0, 0]
    assert list(after[:, 0]) == [-4, -5, 20]


def test_iteration_limit_field():
    assert [ldpc.iteration_limit(v) for v in range(8)] == [4, 1, 2, 3, 4, 4, 4, 4]


def test_issue_cycles_follow_the_rows(schedule, base_shift):
    degrees = [int(np.sum(base_shift[j] >= 0)) - int(base_shift[j, 171] >= 0) for j in range(24)]
    assert schedule.issue_cycles(1) == max(degrees)
    # Even and odd columns differ by at most one in every row
    assert schedule.issue_cycles(2) == -(-max(degrees) // 2)


# Noiseless and near-noiseless codewords
@pytest.mark.parametrize("width", WIDTHS)
def test_noiseless_codeword_converges_in_one(width, codewords, schedule):
    for word in codewords:
        result = ldpc.decode_round(strong_llrs(word, width), width, 4, schedule)
        assert result.converged and result.iterations == 1
        assert np.array_equal(result.hard, word[:171])


@pytest.mark.parametrize("width", WIDTHS)
def test_flipped_strong_llrs_are_corrected(width, codewords, schedule):
    rng = np.random.default_rng(width)
    lmax, _ = ldpc.limits(width)
    for word in codewords:
        llr = strong_llrs(word, width)
        flat = llr.reshape(-1)
        positions = rng.choice(np.setdiff1d(np.arange(196 * 192), np.arange(171 * 192, 172 * 192)), 12, False)
        flat[positions] = -flat[positions]
        result = ldpc.decode_round(llr, width, 4, schedule)
        assert result.converged and result.iterations >= 2
        assert np.array_equal(result.hard, word[:171])

        # Cut at one iteration the round fails and the extrinsic points back to the codeword
        cut = ldpc.decode_round(llr, width, 1, schedule)
        assert not cut.converged and cut.iterations == 1
        extrinsic = cut.extrinsic.reshape(-1)
        truth = np.where(word.reshape(-1) == 0, 1, -1)
        assert np.all(extrinsic[positions] * truth[positions] > 0)
        assert np.all(np.abs(extrinsic) <= lmax)
        assert not np.any(cut.extrinsic[171])


@pytest.mark.parametrize("width", WIDTHS)
def test_noisy_rounds_decode_to_codewords(width, codewords, schedule, parity_check):
    rng = np.random.default_rng(100 + width)
    for word in codewords:
        result = ldpc.decode_round(awgn_llrs(word, width, 5.0, rng), width, 4, schedule)
        assert result.converged
        full = np.concatenate([result.hard, np.zeros((1, 192), np.uint8), word[172:]])
        assert np.array_equal(result.hard, word[:171])
        assert is_codeword(parity_check, full)


# Special inputs
@pytest.mark.parametrize("width", WIDTHS)
def test_all_erasure_round(width, schedule):
    # Every posterior stays 0, which decides 0, and the all-zero word satisfies every check
    result = ldpc.decode_round(np.zeros((196, 192), dtype=int), width, 4, schedule)
    assert result.converged and result.iterations == 1
    assert not np.any(result.hard)
    assert not np.any(result.posterior)
    assert not np.any(result.extrinsic)


@pytest.mark.parametrize("width", WIDTHS)
def test_most_negative_code_is_taken_as_minus_lmax(width, codewords, schedule):
    rng = np.random.default_rng(7)
    lmax, _ = ldpc.limits(width)
    llr = awgn_llrs(codewords[0], width, 4.4, rng)
    edge = np.argwhere(llr == -lmax)
    assert len(edge) > 0
    wrapped = llr.copy()
    wrapped[tuple(edge.T)] = -lmax - 1
    for limit in (1, 4):
        a = ldpc.decode_round(llr, width, limit, schedule)
        b = ldpc.decode_round(wrapped, width, limit, schedule)
        assert (a.converged, a.iterations) == (b.converged, b.iterations)
        assert np.array_equal(a.hard, b.hard) and np.array_equal(a.extrinsic, b.extrinsic)


def test_shortened_circulant_data_is_ignored(codewords, schedule):
    rng = np.random.default_rng(11)
    llr = awgn_llrs(codewords[1], 6, 4.4, rng)
    junk = llr.copy()
    junk[171] = rng.integers(-32, 32, 192)
    for limit in (2, 4):
        a = ldpc.decode_round(llr, 6, limit, schedule)
        b = ldpc.decode_round(junk, 6, limit, schedule)
        assert (a.converged, a.iterations) == (b.converged, b.iterations)
        assert np.array_equal(a.extrinsic, b.extrinsic)
        assert not np.any(b.extrinsic[171])


def test_column_order_within_a_layer_does_not_matter(codewords, schedule, base_shift):
    rng = np.random.default_rng(12)
    shuffled = ldpc.Schedule(base_shift)
    for layer_number, layer in enumerate(shuffled.layers):
        order = rng.permutation(len(layer.columns))
        shuffled.layers[layer_number] = ldpc.Layer(layer.columns[order], layer.shifts[order], layer.bits[order])
    llr = awgn_llrs(codewords[2], 6, 4.0, rng)
    a = ldpc.decode_round(llr, 6, 4, schedule)
    b = ldpc.decode_round(llr, 6, 4, shuffled)
    assert (a.converged, a.iterations) == (b.converged, b.iterations)
    assert np.array_equal(a.posterior, b.posterior)


@pytest.mark.parametrize("width,snr_db,limit", [(5, 4.2, 2), (6, 4.4, 4), (7, 9.0, 4)])
def test_model_matches_scalar_reference(width, snr_db, limit, codewords, schedule, base_shift):
    rng = np.random.default_rng(width * 31)
    lmax, _ = ldpc.limits(width)
    llr = awgn_llrs(codewords[0], width, snr_db, rng)
    llr.reshape(-1)[rng.choice(196 * 192, 40, False)] = -lmax - 1
    converged, iterations, posterior, channel = scalar_round(llr, width, limit, base_shift)
    result = ldpc.decode_round(llr, width, limit, schedule)
    assert (result.converged, result.iterations) == (converged, iterations)
    for c in range(196):
        if c == 171:
            continue
        row = np.array([posterior[c, o] for o in range(192)])
        assert np.array_equal(result.posterior[c], row)
        if not converged:
            expected = np.clip(row - np.array([channel[c, o] for o in range(192)]), -lmax, lmax)
            assert np.array_equal(result.extrinsic[c], expected)


# Floating-point model
def test_float_model_decodes(codewords, schedule):
    rng = np.random.default_rng(21)
    word = codewords[0]
    clean = ldpc.decode_round_float(np.where(word == 0, 8.0, -8.0), 4, schedule)
    assert clean.converged and clean.iterations == 1 and np.array_equal(clean.hard, word[:171])

    sigma = np.sqrt(1.0 / (2.0 * (171 / 195) * 10 ** 0.5))
    received = (1.0 - 2.0 * word) + sigma * rng.standard_normal(word.shape)
    noisy = ldpc.decode_round_float(2.0 * received / sigma**2, 4, schedule)
    assert noisy.converged and np.array_equal(noisy.hard, word[:171])

    failed = ldpc.decode_round_float(2.0 * received / sigma**2, 1, schedule)
    assert not failed.converged and not np.any(failed.extrinsic[171])
