"""The nominal equalizer taps in kr_pkg against their generator and the plant model."""

import re
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
import gen_fir_taps  # noqa: E402

# Each row must equalize the nominal channel to within this of the target power
ERROR_LIMIT_DB = -15.0


def test_nominal_taps():
    lines = gen_fir_taps.table()
    text = gen_fir_taps.PACKAGE.read_text()
    pattern = re.escape(gen_fir_taps.BEGIN) + r".*?" + re.escape(gen_fir_taps.END) + r"\n"
    found = re.search(pattern, text, re.S)
    assert found, "generated block missing from kr_pkg"
    assert found.group(0) == gen_fir_taps.block(lines), "kr_pkg differs from scripts/gen_fir_taps.py"
    for count, delay, codes, error_db in lines:
        taps = np.array(codes[:count])
        assert int(np.argmax(taps)) == count // 2, (count, taps)
        assert all(code == 0 for code in codes[count:]), (count, codes)
        assert error_db < ERROR_LIMIT_DB, (count, error_db)
        assert 0 <= delay < count
