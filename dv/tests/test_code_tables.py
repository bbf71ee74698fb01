"""Properties of the base matrix, interleave skew and sync marks in kr_code_pkg."""

import math
import sys
from pathlib import Path

import galois
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import code_tables  # noqa: E402

ROWS = 24
COLS = 196
CIRC = 192
SHORT = 171
PARITY = 172
INFO_WEIGHT = 4
MEDIA_COLS = 195
MEDIA_BITS = 37_440
BURST = 1536
BURST_HITS = 8
LANES = 24
BLOCKS = 8
TRANSPOSE_BANKS = 8
ISSUE_BUDGET = 377
MARK_BITS = 24
PREAMBLE_BITS = 192
MIN_MARK_DISTANCE = 7


@pytest.fixture(scope="module")
def tables():
    return code_tables.load()


@pytest.fixture(scope="module")
def shifts(tables):
    return tables.base_shift


# Shared helpers


def syndrome(shifts, codeword):
    """Check (j, i) is the XOR of bit (c, (i + shift) mod CIRC) over the row's blocks."""
    checks = np.zeros((ROWS, CIRC), np.uint8)
    offsets = np.arange(CIRC)
    for j, c in zip(*np.nonzero(shifts >= 0)):
        checks[j] ^= codeword[c, (offsets + shifts[j, c]) % CIRC]
    return checks


def media_map(skew):
    d = np.arange(MEDIA_BITS)
    row = d // MEDIA_COLS
    column = d % MEDIA_COLS
    circulant = np.where(column < SHORT, column, column + 1)
    offset = (row + LANES * skew[circulant]) % CIRC
    return circulant, offset, row


def padded(lists):
    width = max(len(x) for x in lists)
    table = np.full((len(lists), width), -1, np.int64)
    for n, x in enumerate(lists):
        table[n, :len(x)] = x
    return table


def closed_walk_sums(shifts, length):
    """Alternating sums of every closed non-backtracking walk visiting `length` rows.

    The walk is a_0 x_0 a_1 x_1 ... a_(L-1) x_(L-1) a_0 with a_(k+1) != a_k and
    x_(k+1) != x_k, taken cyclically. Rows and columns may repeat otherwise.
    """
    present = shifts >= 0
    col_rows = padded([np.flatnonzero(present[:, c]) for c in range(COLS)])
    row_cols = padded([np.flatnonzero(present[j]) for j in range(ROWS)])
    sums = []
    for a0 in range(ROWS):
        # Walk state: first column, current row, current column, partial sum
        x0 = np.flatnonzero(present[a0])
        row = np.full(len(x0), a0)
        col = x0.copy()
        total = shifts[a0, x0]
        for _ in range(length - 1):
            down = col_rows[col]
            walk, k = np.nonzero((down >= 0) & (down != row[:, None]))
            row2 = down[walk, k]
            across = row_cols[row2]
            step, k = np.nonzero((across >= 0) & (across != col[walk][:, None]))
            walk = walk[step]
            row2 = row2[step]
            col2 = across[step, k]
            total = total[walk] - shifts[row2, col[walk]] + shifts[row2, col2]
            x0, row, col = x0[walk], row2, col2
        close = present[a0, col] & (row != a0) & (col != x0)
        sums.append((total[close] - shifts[a0, col[close]]) % CIRC)
    return np.concatenate(sums)


def lifted_graph(shifts):
    var_checks = np.full((COLS * CIRC, INFO_WEIGHT), -1, np.int64)
    fill = np.zeros(COLS * CIRC, np.int64)
    degree = int((shifts >= 0).sum(1).max())
    check_vars = np.full((ROWS * CIRC, degree), -1, np.int64)
    check_fill = np.zeros(ROWS * CIRC, np.int64)
    offsets = np.arange(CIRC)
    for j, c in zip(*np.nonzero(shifts >= 0)):
        checks = j * CIRC + offsets
        variables = c * CIRC + (offsets + shifts[j, c]) % CIRC
        var_checks[variables, fill[variables]] = checks
        fill[variables] += 1
        check_vars[checks, check_fill[checks]] = variables
        check_fill[checks] += 1
    return var_checks, check_vars


def short_cycle_at(root, var_checks, check_vars):
    """Length of a cycle of 4 or 6 within three steps of the root, or None."""
    level1 = var_checks[root][var_checks[root] >= 0]

    reached = check_vars[level1]
    keep = (reached >= 0) & (reached != root)
    level2 = reached[keep]
    via2 = np.broadcast_to(level1[:, None], reached.shape)[keep]
    if len(np.unique(level2)) < len(level2):
        return 4

    reached = var_checks[level2]
    keep = (reached >= 0) & (reached != via2[:, None])
    level3 = np.concatenate([level1, reached[keep]])
    if len(np.unique(level3)) < len(level3):
        return 6
    return None


def media_rows(shifts):
    return [np.array([c for c in np.flatnonzero(shifts[j] >= 0) if c != SHORT]) for j in range(ROWS)]


# Matrix structure


def test_sizes(tables):
    assert (tables.rows, tables.cols, tables.circ) == (ROWS, COLS, CIRC)
    assert tables.base_shift.shape == (ROWS, COLS)
    assert tables.ilv_skew.shape == (COLS,)


def test_info_columns_have_weight_four(shifts):
    weight = (shifts[:, :PARITY] >= 0).sum(0)
    assert np.all(weight == INFO_WEIGHT), np.flatnonzero(weight != INFO_WEIGHT)


def test_parity_part(shifts):
    first = shifts[:, PARITY]
    assert np.flatnonzero(first >= 0).tolist() == [0, 11, ROWS - 1]
    x = first[0]
    print(f"x = {x}")
    assert x != 0
    assert first[ROWS - 1] == x and first[11] == 0

    for k in range(ROWS - 1):
        column = shifts[:, PARITY + 1 + k]
        assert np.flatnonzero(column >= 0).tolist() == [k, k + 1], k
        assert column[k] == 0 and column[k + 1] == 0, k


def test_row_sum_isolates_first_parity_circulant(shifts):
    field = galois.GF(2)
    modulus = galois.Poly.Degrees([CIRC, 0], field=field)
    one = galois.Poly([1], field=field)
    zero = galois.Poly([0], field=field)
    for c in range(PARITY, COLS):
        total = zero
        for j in np.flatnonzero(shifts[:, c] >= 0):
            total += galois.Poly.Degrees([int(shifts[j, c])], field=field)
        assert total % modulus == (one if c == PARITY else zero), c


def test_encoded_codeword_has_zero_syndrome(shifts):
    rng = np.random.default_rng(1)
    codeword = np.zeros((COLS, CIRC), np.uint8)
    codeword[:SHORT] = rng.integers(0, 2, size=(SHORT, CIRC))

    # Parity 172 from the sum of all rows, then down the dual diagonal
    codeword[PARITY] = np.bitwise_xor.reduce(syndrome(shifts, codeword), axis=0)
    for k in range(ROWS - 1):
        codeword[PARITY + 1 + k] = syndrome(shifts, codeword)[k]

    assert not syndrome(shifts, codeword).any()
    codeword[5, 17] ^= 1
    assert syndrome(shifts, codeword).sum() == INFO_WEIGHT


# Girth


@pytest.mark.parametrize("length", [2, 3])
def test_no_zero_sum_closed_walks(shifts, length):
    sums = closed_walk_sums(shifts, length)
    print(f"closed walks of length {2 * length}: {len(sums)}, zero sums: {np.count_nonzero(sums == 0)}")
    assert len(sums) > 0
    assert np.count_nonzero(sums == 0) == 0


def planted_four_cycle(shifts):
    broken = shifts.copy()
    for x in range(PARITY):
        for y in range(x + 1, PARITY):
            common = np.flatnonzero((shifts[:, x] >= 0) & (shifts[:, y] >= 0))
            if len(common) >= 2:
                a, b = common[:2]
                broken[a, y] = (shifts[a, x] - shifts[b, x] + shifts[b, y]) % CIRC
                return broken, x
    raise AssertionError("no two info columns share two rows")


def planted_six_cycle(shifts):
    broken = shifts.copy()
    info = [set(np.flatnonzero(shifts[j, :PARITY] >= 0)) for j in range(ROWS)]
    for a in range(ROWS):
        for b in range(ROWS):
            for c in range(ROWS):
                for x in info[a] & info[b]:
                    for y in (info[b] & info[c]) - {x}:
                        for z in (info[c] & info[a]) - {x, y}:
                            if len({a, b, c}) == 3:
                                broken[a, z] = (shifts[a, x] - shifts[b, x] + shifts[b, y]
                                                - shifts[c, y] + shifts[c, z]) % CIRC
                                return broken, x
    raise AssertionError("no 6-cycle among info columns")


@pytest.mark.parametrize("plant, length", [(planted_four_cycle, 2), (planted_six_cycle, 3)])
def test_girth_checks_catch_planted_cycle(shifts, plant, length):
    broken, column = plant(shifts)
    assert np.count_nonzero(closed_walk_sums(broken, length) == 0) > 0
    var_checks, check_vars = lifted_graph(broken)
    assert short_cycle_at(column * CIRC + 37, var_checks, check_vars) is not None


def test_lifted_graph_has_no_short_cycles(shifts):
    var_checks, check_vars = lifted_graph(shifts)
    rng = np.random.default_rng(2)
    roots = np.concatenate([np.arange(COLS) * CIRC + rng.integers(CIRC, size=COLS),
                            rng.integers(COLS * CIRC, size=128)])
    found = {int(root): short_cycle_at(root, var_checks, check_vars) for root in roots}
    bad = {root: length for root, length in found.items() if length is not None}
    print(f"lifted graph: {len(roots)} roots searched, short cycles at {len(bad)}")
    assert not bad


# Decoder schedule constraints


def test_no_info_column_in_adjacent_rows(shifts):
    present = shifts[:, :PARITY] >= 0
    adjacent = present & np.roll(present, -1, axis=0)
    assert not adjacent.any(), np.argwhere(adjacent)


def test_even_odd_balance(shifts):
    even = (shifts[:, 0::2] >= 0).sum(1)
    odd = (shifts[:, 1::2] >= 0).sum(1)
    assert np.all(np.abs(even - odd) <= 1), np.flatnonzero(np.abs(even - odd) > 1)


def test_row_degrees_and_issue_cycles(shifts):
    degree = (shifts >= 0).sum(1)
    info = (shifts[:, :PARITY] >= 0).sum(1)
    issue = int(np.maximum((shifts[:, 0::2] >= 0).sum(1), (shifts[:, 1::2] >= 0).sum(1)).sum())
    print(f"row degrees {degree.tolist()}")
    print(f"info blocks per row {info.tolist()}")
    print(f"issue cycles per iteration {issue}")
    assert set(info.tolist()) <= {28, 29}
    assert issue <= ISSUE_BUDGET


# Interleave


def test_interleave_is_bijection(tables):
    circulant, offset, _ = media_map(tables.ilv_skew)
    assert not np.any(circulant == SHORT)
    bits = np.sort(circulant * CIRC + offset)
    expected = np.array([c * CIRC + o for c in range(COLS) if c != SHORT for o in range(CIRC)])
    assert np.array_equal(bits, expected)


def test_burst_meets_each_circulant_at_most_eight_times(tables):
    circulant, _, _ = media_map(tables.ilv_skew)
    hits = np.zeros((MEDIA_BITS + 1, COLS), np.int16)
    hits[np.arange(1, MEDIA_BITS + 1), circulant] = 1
    hits = np.cumsum(hits, axis=0, dtype=np.int16)
    window = hits[BURST:] - hits[:-BURST]
    assert window.shape[0] == MEDIA_BITS - BURST + 1
    assert window.max() <= BURST_HITS


def test_decoder_pair_access_has_no_bank_conflict():
    block = np.arange(BLOCKS)
    bank = 2 * block[None, :] + (np.arange(COLS)[:, None] % 2)
    address = np.broadcast_to(np.arange(COLS)[:, None] // 2, bank.shape)
    assert address.max() == COLS // 2 - 1
    assert len(np.unique(bank * 1000 + address)) == COLS * BLOCKS

    # Every even circulant with every odd one
    evens = np.repeat(bank[0::2], COLS // 2, axis=0)
    odds = np.tile(bank[1::2], (COLS // 2, 1))
    access = np.sort(np.concatenate([evens, odds], axis=1), axis=1)
    assert access.shape == ((COLS // 2) ** 2, 2 * BLOCKS)
    assert np.all(np.diff(access, axis=1) > 0)


def test_transposer_input_has_no_bank_conflict():
    bank = (np.arange(MEDIA_BITS) % TRANSPOSE_BANKS).reshape(-1, TRANSPOSE_BANKS)
    assert np.all(np.sort(bank, axis=1) == np.arange(TRANSPOSE_BANKS))


def test_each_word_gathers_one_row_group(tables):
    circulant, offset, row = media_map(tables.ilv_skew)
    word = circulant * BLOCKS + offset // LANES
    order = np.argsort(word, kind="stable")
    counts = np.bincount(word, minlength=COLS * BLOCKS)
    written = np.array([c != SHORT for c in range(COLS) for _ in range(BLOCKS)])
    assert np.all(counts[written] == LANES) and np.all(counts[~written] == 0)
    group = (row // LANES)[order].reshape(-1, LANES)
    lane = (offset % LANES)[order].reshape(-1, LANES)
    assert np.all(group == group[:, :1])
    assert np.all(np.sort(lane, axis=1) == np.arange(LANES))


def burst_worst(shifts, skew, step=None):
    """Most erased bits seen by one check over all bursts (or bursts at `step`)."""
    circulant, offset, _ = media_map(skew)
    media_index = np.full((COLS, CIRC), -1, np.int64)
    media_index[circulant, offset] = np.arange(MEDIA_BITS)
    rows = media_rows(shifts)
    width = max(len(r) for r in rows)
    neighbours = np.full((ROWS, CIRC, width), -10 * MEDIA_BITS, np.int64)
    checks = np.arange(CIRC)
    for j, columns in enumerate(rows):
        neighbours[j, :, :len(columns)] = media_index[columns, (checks[:, None] + shifts[j, columns]) % CIRC]

    if step is None:
        # Every window that starts on one of the check's own bits
        ordered = np.sort(neighbours.reshape(-1, width), axis=1)
        inside = (ordered[:, None, :] >= ordered[:, :, None]) & (ordered[:, None, :] < ordered[:, :, None] + BURST)
        inside &= ordered[:, :, None] >= 0
        return int(inside.sum(2).max())

    worst = 0
    starts = np.arange(0, MEDIA_BITS - BURST + 1, step)
    flat = neighbours.reshape(-1, width)
    for first in range(0, len(starts), 32):
        start = starts[first:first + 32, None, None]
        erased = ((flat[None] >= start) & (flat[None] < start + BURST)).sum(2)
        worst = max(worst, int(erased.max()))
    return worst


def test_burst_spread_over_checks(tables, shifts):
    # A burst erases at most 8 of the 192 offsets of any circulant, so a row
    # with n media blocks takes at most 8n erased bits over its 192 checks.
    # The best skew gives no check more than the ceiling of that average,
    # and a burst aligned to a media row gives every circulant at least 7.
    degree = np.array([len(r) for r in media_rows(shifts)])
    bound = math.ceil(BURST_HITS * degree.max() / CIRC)
    floor = int(max(math.ceil(7 * n / CIRC) for n in degree))

    exact = burst_worst(shifts, tables.ilv_skew)
    stepped = burst_worst(shifts, tables.ilv_skew, step=8)
    unskewed = burst_worst(shifts, np.zeros(COLS, np.int64))
    print(f"worst erased bits per check: {exact} (step 8: {stepped}, without skew: {unskewed}, bound {bound})")
    assert floor <= stepped <= exact <= bound


# Sync marks


PREAMBLE = np.tile(np.array([1, 1, 0, 0], np.uint8), PREAMBLE_BITS // 4)


def mark_bits(value):
    return np.array([(value >> (MARK_BITS - 1 - k)) & 1 for k in range(MARK_BITS)], np.uint8)


def distance(mark, sequence, starts):
    windows = np.stack([sequence[s:s + MARK_BITS] for s in starts])
    return int((windows != mark_bits(mark)).sum(1).min())


@pytest.fixture(scope="module")
def marks(tables):
    return {"SM1": tables.sync_mark1, "SM2": tables.sync_mark2}


def test_marks_against_preamble(marks):
    starts = range(PREAMBLE_BITS - MARK_BITS + 1)
    found = {name: distance(mark, PREAMBLE, starts) for name, mark in marks.items()}
    print(f"distance to preamble windows: {found}")
    assert min(found.values()) >= MIN_MARK_DISTANCE


def test_marks_against_preamble_tail(marks):
    # Windows that start inside the preamble and run into a mark
    starts = range(PREAMBLE_BITS - MARK_BITS + 1, PREAMBLE_BITS)
    found = {}
    for name, mark in marks.items():
        for other_name, other in marks.items():
            sequence = np.concatenate([PREAMBLE, mark_bits(other)])
            found[(name, other_name)] = distance(mark, sequence, starts)
    print(f"distance to preamble followed by a mark: {found}")
    assert min(found.values()) >= MIN_MARK_DISTANCE


def test_marks_against_each_other(marks):
    # The other mark shifted by 1 to 23 bits, with its free side filled by
    # zeros, ones or the preamble at each of its four phases
    pads = {"zeros": np.zeros(MARK_BITS, np.uint8), "ones": np.ones(MARK_BITS, np.uint8)}
    for phase in range(4):
        pads[f"preamble{phase}"] = PREAMBLE[phase:phase + MARK_BITS]
    pairs = [("SM1", "SM2"), ("SM2", "SM1")]
    direct = int((mark_bits(marks["SM1"]) != mark_bits(marks["SM2"])).sum())
    found = {"SM1/SM2": direct}
    for name, other in pairs:
        for pad_name, pad in pads.items():
            sequence = np.concatenate([pad, mark_bits(marks[other]), pad])
            found[(name, other, pad_name)] = distance(
                marks[name], sequence, list(range(1, MARK_BITS)) + list(range(MARK_BITS + 1, 2 * MARK_BITS)))
    print(f"distance between marks: {direct}, to shifted marks: {min(found.values())}")
    assert min(found.values()) >= MIN_MARK_DISTANCE


def test_marks_have_no_isolated_bit(marks):
    # Runs of one bit draw the detector's alternating error events
    for name, mark in marks.items():
        bits = mark_bits(mark)
        edges = np.flatnonzero(np.diff(bits)) + 1
        runs = np.diff(np.concatenate([[0], edges, [MARK_BITS]]))
        print(f"{name} {mark:06x} runs {runs.tolist()}")
        assert runs.min() >= 2
