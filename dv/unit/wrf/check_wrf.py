#!/usr/bin/env python3
"""Checks the sectors captured by the write formatter testbench.

Usage: check_wrf.py CAPTURE_DIR CODE_PKG_SV
"""
import sys
import zlib
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import code_tables  # noqa: E402

CIRC = 192
ROWS = 24
COLS = 196
SHORT = 171
SECTOR_BITS = 37712


def parse_pkg(path):
    tables = code_tables.load(path)
    marks = {"SYNC_MARK1": tables.sync_mark1, "SYNC_MARK2": tables.sync_mark2}
    return tables.base_shift, tables.ilv_skew, marks


def bits_msb_first(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def scrambler(seed, count):
    m = np.zeros(count, dtype=np.uint8)
    m[:32] = bits_msb_first(seed, 32)
    for k in range(count - 32):
        m[k + 32] = m[k + 31] ^ m[k + 30] ^ m[k + 10] ^ m[k]
    return m


def check(name, in_path, out_path, base, skew, marks):
    faults = []
    lines = in_path.read_text().split()
    seed, tag = int(lines[0], 16), int(lines[1], 16)
    table_word = int(lines[2], 16)
    table = [(table_word >> (3 * n)) & 7 for n in range(16)]
    user = b"".join(int(v, 16).to_bytes(16, "little") for v in lines[3:3 + 256])
    out = [line.split() for line in out_path.read_text().splitlines()]
    if len(out) != SECTOR_BITS // 8:
        return [f"{len(out)} groups captured"]
    a = np.array([(int(n, 16) >> i) & 1 for n, _ in out for i in range(8)], dtype=np.uint8)
    pre = np.array([int(p, 16) for _, p in out], dtype=np.int64)
    codes = np.array([(pre[k // 8] >> (3 * (k % 8))) & 7 for k in range(SECTOR_BITS)])

    # Fields
    pattern = np.array([1, 1, 0, 0] * 48, dtype=np.uint8)
    if not np.array_equal(a[:192], pattern):
        faults.append("preamble")
    if not np.array_equal(a[192:216], bits_msb_first(marks["SYNC_MARK1"], 24)):
        faults.append("SM1")
    if not np.array_equal(a[1368:1392], bits_msb_first(marks["SYNC_MARK2"], 24)):
        faults.append("SM2")
    if not np.array_equal(a[37680:], pattern[:32]):
        faults.append("postamble")

    # De-interleave
    media = np.concatenate([a[216:1368], a[1392:37680]])
    cw = np.zeros((COLS, CIRC), dtype=np.uint8)
    d = np.arange(media.size)
    r, p = d // 195, d % 195
    c = np.where(p < SHORT, p, p + 1)
    o = (r + 24 * skew[c]) % CIRC
    cw[c, o] = media

    # Parity checks
    bad_checks = 0
    for j in range(ROWS):
        acc = np.zeros(CIRC, dtype=np.uint8)
        for col in range(COLS):
            s = base[j, col]
            if s >= 0:
                acc ^= np.roll(cw[col], -s)
        bad_checks += int(acc.sum())
    if bad_checks:
        faults.append(f"{bad_checks} of 4608 parity checks fail")

    # Payload
    payload = cw[:SHORT].reshape(-1) ^ scrambler(seed, SHORT * CIRC)
    data = np.packbits(payload, bitorder="little").tobytes()
    if data[:4096] != user:
        faults.append("user data")
    crc = zlib.crc32(user)
    if data[4096:4100] != crc.to_bytes(4, "little"):
        faults.append(f"CRC {data[4096:4100].hex()} != zlib {crc:08x}")
    if data[4100:4104] != tag.to_bytes(4, "little"):
        faults.append("tag")

    # Precompensation
    ext = np.concatenate([[0, 0], a, [0]]).astype(int)
    expect = np.zeros(SECTOR_BITS, dtype=int)
    for k in range(SECTOR_BITS):
        b2, b1, b0, n1 = ext[k], ext[k + 1], ext[k + 2], ext[k + 3]
        if b0 != b1:
            expect[k] = table[(b2 << 3) | (b1 << 2) | (b0 << 1) | n1]
    wrong = int((expect != codes).sum())
    if wrong:
        faults.append(f"{wrong} precompensation codes")
    print(f"{name}: {4608 - bad_checks}/4608 checks hold, CRC {crc:08x}, "
          f"{'ok' if not faults else 'FAIL ' + ', '.join(faults)}")
    return faults


def main():
    capture, pkg = Path(sys.argv[1]), sys.argv[2]
    base, skew, marks = parse_pkg(pkg)
    failed = 0
    checked = 0
    for in_path in sorted(capture.glob("*_in.txt")):
        name = in_path.name[:-len("_in.txt")]
        out_path = capture / f"{name}_out.txt"
        if not out_path.exists():
            print(f"{name}: no capture")
            failed += 1
            continue
        checked += 1
        failed += bool(check(name, in_path, out_path, base, skew, marks))
    if checked == 0:
        print("no sectors to check")
        return 1
    print(f"{checked} sectors checked, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
