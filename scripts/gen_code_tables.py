#!/usr/bin/env python3
"""Searches the LDPC base matrix, interleave skew and sync marks, and writes kr_code_pkg."""

import itertools
import shutil
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

ROWS = 24
COLS = 196
CIRC = 192
INFO_COLS = 172
SHORT_COL = 171
FIRST_PARITY = 172
INFO_WEIGHT = 4
X_SHIFT = 1
SKEW_STEP = 24
SKEW_VALUES = 8
MEDIA_COLS = 195
BURST = 1536
WINDOW_ROWS = 9
SPREAD_TARGET = 2
MARK_BITS = 24
SEED = 20240611

PACKAGE = Path(__file__).resolve().parents[1] / "rtl" / "pkg" / "kr_code_pkg.sv"


def log(*items):
    print(*items, flush=True)


def cyclic_adjacent(a, b):
    return (a - b) % ROWS in (1, ROWS - 1)


# Parity part


def parity_blocks():
    blocks = [(0, FIRST_PARITY, X_SHIFT), (11, FIRST_PARITY, 0), (ROWS - 1, FIRST_PARITY, X_SHIFT)]
    for k in range(ROWS - 1):
        blocks.append((k, FIRST_PARITY + 1 + k, 0))
        blocks.append((k + 1, FIRST_PARITY + 1 + k, 0))
    return blocks


# Row degree targets


def row_targets():
    # Row 11 holds the third block of column 172, so it must not be a short row.
    # Its degree then stays even, which saves one issue cycle.
    info_degree = np.array([28 if j % 3 == 1 else 29 for j in range(ROWS)])
    assert info_degree.sum() == INFO_COLS * INFO_WEIGHT and info_degree[11] == 29

    parity_even = np.zeros(ROWS, int)
    parity_odd = np.zeros(ROWS, int)
    for row, col, _ in parity_blocks():
        if col % 2 == 0:
            parity_even[row] += 1
        else:
            parity_odd[row] += 1

    even_low = np.zeros(ROWS, int)
    even_high = np.zeros(ROWS, int)
    for j in range(ROWS):
        total = info_degree[j] + parity_even[j] + parity_odd[j]
        even_low[j] = total // 2 - parity_even[j]
        even_high[j] = (total + 1) // 2 - parity_even[j]
    even = even_low.copy()
    needed = INFO_COLS * INFO_WEIGHT // 2 - even.sum()
    for j in range(ROWS):
        if needed > 0 and even_high[j] > even[j]:
            even[j] += 1
            needed -= 1
    assert needed == 0
    return even, info_degree - even


# Row sets of the info columns


def place_rows(rng):
    even_target, odd_target = row_targets()
    target = np.stack([even_target, odd_target])
    row_sets = [s for s in itertools.combinations(range(ROWS), INFO_WEIGHT)
                if not any(cyclic_adjacent(a, b) for a, b in itertools.combinations(s, 2))]

    pairs = [[0] * ROWS for _ in range(ROWS)]
    for a, b in [(0, 11), (0, ROWS - 1), (11, ROWS - 1)] + [(k, k + 1) for k in range(ROWS - 1)]:
        pairs[a][b] += 1
        pairs[b][a] += 1

    columns = [list(row_sets[rng.integers(len(row_sets))]) for _ in range(INFO_COLS)]
    degree = [[0] * ROWS for _ in range(2)]
    for c, rows in enumerate(columns):
        for r in rows:
            degree[c % 2][r] += 1
        for a, b in itertools.combinations(rows, 2):
            pairs[a][b] += 1
            pairs[b][a] += 1

    # Anneal on the sum of squared pair counts, with a growing penalty on the
    # row degree error. Uniform pair counts keep the base graph's cycle count low.
    steps = 400_000
    uniform = rng.random(steps)
    picks = rng.integers(0, 1 << 30, size=(steps, 3))
    for step in range(steps):
        temperature = 5.0 * (0.01 / 5.0) ** (step / steps)
        weight = 4.0 if step < steps // 2 else 20.0
        c = picks[step, 0] % INFO_COLS
        k = picks[step, 1] % INFO_WEIGHT
        new = picks[step, 2] % ROWS
        rows = columns[c]
        old = rows[k]
        others = rows[:k] + rows[k + 1:]
        if new in rows or any(cyclic_adjacent(new, r) for r in others):
            continue
        parity = c % 2
        deg = degree[parity]
        tgt = target[parity]
        delta = weight * ((deg[old] - 1 - tgt[old]) ** 2 - (deg[old] - tgt[old]) ** 2
                          + (deg[new] + 1 - tgt[new]) ** 2 - (deg[new] - tgt[new]) ** 2)
        for r in others:
            delta += 2 * (pairs[new][r] - pairs[old][r]) + 2
        if delta <= 0 or uniform[step] < np.exp(-delta / temperature):
            rows[k] = new
            deg[old] -= 1
            deg[new] += 1
            for r in others:
                pairs[old][r] -= 1
                pairs[r][old] -= 1
                pairs[new][r] += 1
                pairs[r][new] += 1

    if not np.array_equal(np.array(degree), target):
        raise RuntimeError("row placement missed the degree targets")

    mask = np.zeros((ROWS, COLS), bool)
    for c, rows in enumerate(columns):
        mask[rows, c] = True
    for row, col, _ in parity_blocks():
        mask[row, col] = True
    return mask


# Cycles of the base graph


def base_cycles(mask, edge_id):
    col_rows = [np.flatnonzero(mask[:, c]) for c in range(COLS)]
    shared = {}
    for c in range(COLS):
        for a, b in itertools.combinations(col_rows[c], 2):
            shared.setdefault((a, b), []).append(c)

    def columns_of(a, b):
        return shared.get((min(a, b), max(a, b)), [])

    cycles = []
    for (a, b), cols in shared.items():
        for x, y in itertools.combinations(cols, 2):
            cycles.append([edge_id[a, x], edge_id[b, x], edge_id[b, y], edge_id[a, y]])
    four = len(cycles)
    for a, b, c in itertools.combinations(range(ROWS), 3):
        for x in columns_of(a, b):
            for y in columns_of(b, c):
                if y == x:
                    continue
                for z in columns_of(c, a):
                    if z in (x, y):
                        continue
                    cycles.append([edge_id[a, x], edge_id[b, x], edge_id[b, y],
                                   edge_id[c, y], edge_id[c, z], edge_id[a, z]])

    # Pad 4-cycles with a dummy edge whose shift is 0 and sign is 0
    edges = int(mask.sum())
    members = np.full((len(cycles), 6), edges, np.int64)
    signs = np.zeros((len(cycles), 6), np.int64)
    for n, cycle in enumerate(cycles):
        members[n, :len(cycle)] = cycle
        signs[n, :len(cycle)] = [1, -1] * (len(cycle) // 2)
    return members, signs, four


class CycleSums:
    """Alternating shift sum of every base cycle, kept up to date per edge."""

    def __init__(self, members, signs, shift):
        self.members = members
        self.signs = signs
        edges = len(shift)
        flat_edge = members.ravel()
        flat_cycle = np.repeat(np.arange(len(members)), members.shape[1])
        flat_sign = signs.ravel()
        real = flat_edge < edges
        order = np.argsort(flat_edge[real], kind="stable")
        self.cycle = flat_cycle[real][order]
        self.sign = flat_sign[real][order]
        self.start = np.searchsorted(flat_edge[real][order], np.arange(edges + 1))
        self.shift = shift
        self.sums = self.recount()

    def recount(self):
        padded = np.append(self.shift, 0)
        return (self.signs * padded[self.members]).sum(1) % CIRC

    def violations(self):
        return int(np.count_nonzero(self.sums == 0))

    def conflicts(self, edge):
        span = slice(self.start[edge], self.start[edge + 1])
        cycles = self.cycle[span]
        signs = self.sign[span]
        forbidden = (self.shift[edge] - signs * self.sums[cycles]) % CIRC
        return np.bincount(forbidden, minlength=CIRC)

    def set(self, edge, value):
        span = slice(self.start[edge], self.start[edge + 1])
        cycles = self.cycle[span]
        self.sums[cycles] = (self.sums[cycles] + self.sign[span] * (value - self.shift[edge])) % CIRC
        self.shift[edge] = value


# Shifts for girth 8


def search_girth(state, free, rng, max_steps=200_000):
    # Min-conflicts on a random violated cycle, with a short tabu per value.
    tabu = np.zeros((len(state.shift), CIRC), np.int64)
    step = 0
    while state.violations():
        step += 1
        if step > max_steps:
            raise RuntimeError("girth search did not converge")
        bad = np.flatnonzero(state.sums == 0)
        cycle = bad[rng.integers(len(bad))]
        choices = [e for e in state.members[cycle] if e < len(free) and free[e]]
        edge = choices[rng.integers(len(choices))]
        score = state.conflicts(edge).astype(float)
        score[tabu[edge] > step] += 1000.0
        score += 0.5 * rng.random(CIRC)
        value = int(np.argmin(score))
        if value != state.shift[edge]:
            tabu[edge, state.shift[edge]] = step + 10
            state.set(edge, value)
    return step


# Burst spread over check rows


def window_counts(histogram):
    return sum(np.roll(histogram, -k) for k in range(WINDOW_ROWS))


def spread_cost(windows):
    return int((np.maximum(windows - SPREAD_TARGET, 0) ** 2).sum())


def spread_bursts(state, free, edge_row, edge_col, rng):
    """Anneal the skew and the shifts on the burst spread, holding girth 8.

    A 1,536-bit burst reaches into nine media rows, the outer two only in
    part. Check (j, i) sees an erased bit for each column whose value
    shift - 24 * skew lands in the burst's rows, so we count these points in
    every 9-wide window of each row and penalize windows above the target.
    """
    skew = np.zeros(COLS, np.int64)
    media = edge_col != SHORT_COL
    point = state.shift.copy()
    histogram = np.zeros((ROWS, CIRC), np.int64)
    np.add.at(histogram, (edge_row[media], point[media]), 1)
    windows = np.stack([window_counts(histogram[j]) for j in range(ROWS)])
    col_edges = [np.flatnonzero(edge_col == c) for c in range(COLS)]
    free_edges = np.flatnonzero(free)
    back = np.arange(WINDOW_ROWS)
    penalty = 50.0

    steps = 600_000
    step = 0
    while step < steps:
        step += 1
        temperature = 2.0 * (0.02 / 2.0) ** (step / steps)

        # Skew move keeps every cycle sum
        if rng.random() < 0.5:
            c = int(rng.integers(COLS))
            if c == SHORT_COL:
                continue
            change = int(rng.integers(1, SKEW_VALUES))
            trial = {}
            for e in col_edges[c]:
                j = edge_row[e]
                new = (point[e] - SKEW_STEP * change) % CIRC
                row = trial.get(j, windows[j].copy())
                row[(point[e] - back) % CIRC] -= 1
                row[(new - back) % CIRC] += 1
                trial[j] = row
            delta = sum(spread_cost(row) - spread_cost(windows[j]) for j, row in trial.items())
            if delta <= 0 or rng.random() < np.exp(-delta / temperature):
                for e in col_edges[c]:
                    j = edge_row[e]
                    new = (point[e] - SKEW_STEP * change) % CIRC
                    histogram[j, point[e]] -= 1
                    histogram[j, new] += 1
                    point[e] = new
                for j, row in trial.items():
                    windows[j] = row
                skew[c] = (skew[c] + change) % SKEW_VALUES

        # Shift move, weighed against new short cycles
        else:
            e = int(free_edges[rng.integers(len(free_edges))])
            j = edge_row[e]
            conflicts = state.conflicts(e)
            current = state.shift[e]
            delta = penalty * (conflicts - conflicts[current]).astype(float)
            if media[e]:
                row = windows[j].copy()
                row[(point[e] - back) % CIRC] -= 1
                gain = (np.maximum(row + 1 - SPREAD_TARGET, 0) ** 2
                        - np.maximum(row - SPREAD_TARGET, 0) ** 2)
                by_point = sum(np.roll(gain, k) for k in range(WINDOW_ROWS))
                delta += spread_cost(row) - spread_cost(windows[j])
                delta += np.roll(by_point, SKEW_STEP * skew[edge_col[e]] % CIRC)
            delta[current] = np.inf
            delta += 1e-3 * rng.random(CIRC)
            value = int(np.argmin(delta))
            if delta[value] <= 0 or rng.random() < np.exp(-delta[value] / temperature):
                state.set(e, value)
                if media[e]:
                    new = (value - SKEW_STEP * skew[edge_col[e]]) % CIRC
                    histogram[j, point[e]] -= 1
                    histogram[j, new] += 1
                    point[e] = new
                    windows[j] = window_counts(histogram[j])

        if step % 50_000 == 0:
            log(f"  spread step {step}: cost {spread_cost(windows)}, "
                f"worst window {windows.max()}, girth violations {state.violations()}")
        if spread_cost(windows) == 0 and state.violations() == 0:
            break

    fresh = np.zeros((ROWS, CIRC), np.int64)
    np.add.at(fresh, (edge_row[media], point[media]), 1)
    assert np.array_equal(fresh, histogram)
    assert np.array_equal(point[media], (state.shift - SKEW_STEP * skew[edge_col])[media] % CIRC)

    # The shortened column never reaches the media, so its skew is unused
    skew[SHORT_COL] = 0
    return skew, step


def worst_burst(shift_matrix, skew):
    """Worst count of erased bits on one check over every 1,536-bit burst."""
    media_col = np.array([c if c < SHORT_COL else c - 1 for c in range(COLS)])
    offsets = np.arange(CIRC)
    worst = np.zeros(ROWS, np.int64)
    for j in range(ROWS):
        cols = np.array([c for c in np.flatnonzero(shift_matrix[j] >= 0) if c != SHORT_COL])
        offset = (offsets[:, None] + shift_matrix[j, cols][None, :]) % CIRC
        media_row = (offset - SKEW_STEP * skew[cols][None, :]) % CIRC
        index = np.sort(media_row * MEDIA_COLS + media_col[cols][None, :], axis=1)
        inside = (index[:, None, :] >= index[:, :, None]) & (index[:, None, :] < index[:, :, None] + BURST)
        worst[j] = inside.sum(2).max()
    return worst


# Sync marks


MARK_MASK = np.uint32((1 << MARK_BITS) - 1)
PREAMBLE_PHASES = [0xCCCCCC, 0x999999, 0x333333, 0x666666]
PADS = PREAMBLE_PHASES + [0, (1 << MARK_BITS) - 1]


def popcount(values):
    return np.bitwise_count(values)


def shifted_windows(marks):
    """The mark itself, then every shift of it between two pad words."""
    marks = np.asarray(marks, np.uint32)
    windows = [marks]
    for pad in PADS:
        pad = np.uint32(pad)
        for k in range(1, MARK_BITS):
            windows.append(((pad << np.uint32(k)) & MARK_MASK) | (marks >> np.uint32(MARK_BITS - k)))
            windows.append(((marks << np.uint32(k)) & MARK_MASK) | (pad >> np.uint32(MARK_BITS - k)))
    return np.stack(windows, axis=-1)


def short_runs(values):
    """True where a 24-bit word has a run of one bit, at its ends included."""
    change = values ^ (values >> np.uint32(1))
    inner = (change & (change >> np.uint32(1))) & np.uint32((1 << (MARK_BITS - 2)) - 1)
    ends = (change & np.uint32(1)) | ((change >> np.uint32(MARK_BITS - 2)) & np.uint32(1))
    return (inner | ends) != 0


def pick_marks(sample=6000):
    # The detector's common error events flip bits in alternating patterns, so
    # a mark with an isolated bit takes errors more often than random data.
    # Only marks whose runs are all two bits or longer are candidates.
    candidates = np.arange(1 << MARK_BITS, dtype=np.uint32)
    candidates = candidates[~short_runs(candidates)]
    own = np.full(candidates.shape, MARK_BITS, np.uint8)
    for phase in PREAMBLE_PHASES:
        own = np.minimum(own, popcount(candidates ^ np.uint32(phase)))

    # The preamble ends in phase 0 right before the mark
    tail = np.uint32(PREAMBLE_PHASES[0])
    for k in range(1, MARK_BITS):
        window = ((tail << np.uint32(k)) & MARK_MASK) | (candidates >> np.uint32(MARK_BITS - k))
        own = np.minimum(own, popcount(window ^ candidates))

    # Scoring every pair of the best single marks (about 335,000) is too slow,
    # so pairs are drawn from an evenly spaced sample of them.
    best_own = int(own.max())
    keep = own >= best_own - 1
    pool = candidates[keep][:: max(1, int(keep.sum()) // sample)]
    own_pool = own[keep][:: max(1, int(keep.sum()) // sample)]
    windows = shifted_windows(pool)
    cross = np.empty((len(pool), len(pool)), np.uint8)
    for first in range(0, len(pool), 64):
        block = pool[first:first + 64]
        cross[first:first + 64] = popcount(block[:, None, None] ^ windows[None, :, :]).min(2)
    pair = np.minimum(np.minimum(cross, cross.T), np.minimum(own_pool[:, None], own_pool[None, :]))
    np.fill_diagonal(pair, 0)
    distance = int(pair.max())

    # Among the best pairs, take the one with the fewest windows at that distance
    best = None
    for a, b in zip(*np.nonzero(np.triu(pair == distance))):
        tight = (np.count_nonzero(popcount(pool[a] ^ windows[b]) == distance)
                 + np.count_nonzero(popcount(pool[b] ^ windows[a]) == distance))
        if best is None or tight < best[0]:
            best = (tight, int(pool[a]), int(pool[b]))
    return best[1], best[2], distance, len(pool)


# Package text


def format_rows(values, width, per_line, indent):
    lines = []
    for first in range(0, len(values), per_line):
        chunk = values[first:first + per_line]
        lines.append(indent + " ".join(f"{v},".rjust(width + 1) for v in chunk))
    lines[-1] = lines[-1].rstrip(",")
    return lines


def package_text(shift_matrix, skew, mark1, mark2):
    lines = [
        "// Generated by scripts/gen_code_tables.py. Do not edit by hand.",
        "package kr_code_pkg;",
        "",
        "  // Lint also runs on this package alone, where nothing reads these parameters.",
        "  // verilator lint_off UNUSEDPARAM",
        "",
        f"  localparam int unsigned CODE_ROWS = {ROWS};",
        f"  localparam int unsigned CODE_COLS = {COLS};",
        f"  localparam int unsigned CIRC = {CIRC};",
        "",
        "  // Base matrix, -1 is an all-zero block",
        "  // verilog_format: off",
        "  localparam shortint BASE_SHIFT [CODE_ROWS][CODE_COLS] = '{",
    ]
    for j in range(ROWS):
        degree = int(np.count_nonzero(shift_matrix[j] >= 0))
        lines.append(f"    // row {j}, degree {degree}")
        body = format_rows([str(v) for v in shift_matrix[j]], 3, 14, "       ")
        body[0] = "    '{" + body[0][6:]
        body[-1] += "}" + ("," if j < ROWS - 1 else "")
        lines.extend(body)
    lines += [
        "  };",
        "  // verilog_format: on",
        "",
        "  // Interleave skew per circulant",
        "  // verilog_format: off",
        "  localparam logic [2:0] ILV_SKEW [CODE_COLS] = '{",
    ]
    body = format_rows([f"3'd{v}" for v in skew], 4, 14, "    ")
    body[-1] += "};"
    lines += body
    lines += [
        "  // verilog_format: on",
        "",
        "  // Sync marks, bit 23 first",
        f"  localparam logic [23:0] SYNC_MARK1 = 24'h{mark1:06x};",
        f"  localparam logic [23:0] SYNC_MARK2 = 24'h{mark2:06x};",
        "",
        "  // verilator lint_on UNUSEDPARAM",
        "",
        "endpackage",
        "",
    ]
    return "\n".join(lines)


def check_format(path):
    formatter = shutil.which("verible-verilog-format")
    if formatter is None:
        raise RuntimeError("verible-verilog-format not found, cannot check the package format")
    result = subprocess.run([formatter, "--verify", str(path)], capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"verible-verilog-format would change {path}:\n{result.stdout}{result.stderr}")


# Main


def main():
    start = time.time()
    rng = np.random.default_rng(SEED)

    log("placing rows")
    mask = place_rows(rng)
    edge_row, edge_col = np.nonzero(mask)
    edges = len(edge_row)
    edge_id = -np.ones((ROWS, COLS), np.int64)
    edge_id[edge_row, edge_col] = np.arange(edges)

    shift = np.zeros(edges, np.int64)
    free = edge_col < INFO_COLS
    for row, col, value in parity_blocks():
        shift[edge_id[row, col]] = value
    shift[free] = rng.integers(CIRC, size=int(free.sum()))

    members, signs, four = base_cycles(mask, edge_id)
    log(f"base graph: {edges} blocks, {four} 4-cycles, {len(members) - four} 6-cycles")

    state = CycleSums(members, signs, shift)
    log(f"girth search from {state.violations()} violations")
    steps = search_girth(state, free, rng)
    log(f"  zero violations after {steps} steps")

    log("spreading bursts")
    skew, steps = spread_bursts(state, free, edge_row, edge_col, rng)
    state.sums = state.recount()
    if state.violations():
        raise RuntimeError("burst spreading left short cycles")
    log(f"  done after {steps} steps")

    shift_matrix = -np.ones((ROWS, COLS), np.int64)
    shift_matrix[edge_row, edge_col] = state.shift
    worst = worst_burst(shift_matrix, skew)

    log("picking sync marks")
    mark1, mark2, distance, pool = pick_marks()

    PACKAGE.write_text(package_text(shift_matrix, skew, mark1, mark2))
    check_format(PACKAGE)

    degree = np.count_nonzero(shift_matrix >= 0, axis=1)
    even = np.count_nonzero(shift_matrix[:, 0::2] >= 0, axis=1)
    odd = np.count_nonzero(shift_matrix[:, 1::2] >= 0, axis=1)
    log(f"row degrees: {degree.tolist()}")
    log(f"issue cycles per iteration: {int(np.maximum(even, odd).sum())}")
    log(f"x = {X_SHIFT}, short cycles left: {state.violations()}")
    log(f"worst erased bits on one check per burst: {int(worst.max())} (per row {worst.tolist()})")
    log(f"sync marks {mark1:06x} {mark2:06x}, minimum distance {distance} (pair pool {pool})")
    log(f"wrote {PACKAGE} in {time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
