"""Code tables read from the kr_code_pkg package."""

import re
from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

import numpy as np

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "kr_code_pkg.sv"


@dataclass(frozen=True)
class CodeTables:
    rows: int
    cols: int
    circ: int
    base_shift: np.ndarray
    ilv_skew: np.ndarray
    sync_mark1: int
    sync_mark2: int


_SIZE = re.compile(r"localparam\s+int\s+unsigned\s+(CODE_ROWS|CODE_COLS|CIRC)\s*=\s*(\d+)")
_BASE = re.compile(r"localparam\s+shortint\s+BASE_SHIFT\s*\[\s*CODE_ROWS\s*\]\s*\[\s*CODE_COLS\s*\]"
                   r"\s*=\s*'\{(.*)\}", re.S)
_SKEW = re.compile(r"localparam\s+logic\s*\[\s*2\s*:\s*0\s*\]\s*ILV_SKEW\s*\[\s*CODE_COLS\s*\]"
                   r"\s*=\s*'\{(.*)\}", re.S)
_MARK = re.compile(r"localparam\s+logic\s*\[\s*23\s*:\s*0\s*\]\s*(SYNC_MARK[12])\s*=\s*24'h([0-9a-fA-F_]+)")
_ROWS = re.compile(r"\s*'\{[^{}]*\}\s*(?:,\s*'\{[^{}]*\}\s*)*")
_ROW = re.compile(r"'\{([^{}]*)\}")


def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def _items(body, pattern, what):
    values = []
    for item in body.split(","):
        match = re.fullmatch(pattern, item.strip())
        if match is None:
            raise ValueError(f"{what}: cannot parse item {item.strip()!r}")
        values.append(int(match.group(1)))
    return values


def parse(text):
    text = _strip_comments(text)
    body = re.fullmatch(r"\s*package\s+kr_code_pkg\s*;(.*)endpackage\s*(?::\s*kr_code_pkg\s*)?", text, re.S)
    if body is None:
        raise ValueError("kr_code_pkg: package header or endpackage not found")

    sizes = {}
    base = skew = None
    marks = {}
    seen = set()
    for statement in body.group(1).split(";"):
        statement = statement.strip()
        if not statement:
            continue
        name = re.search(r"(\w+)\s*(?:\[[^\]]*\]\s*)*=", statement)
        if name is not None:
            if name.group(1) in seen:
                raise ValueError(f"kr_code_pkg: {name.group(1)} declared twice")
            seen.add(name.group(1))
        if match := _SIZE.fullmatch(statement):
            sizes[match.group(1)] = int(match.group(2))
        elif match := _BASE.fullmatch(statement):
            base = match.group(1)
        elif match := _SKEW.fullmatch(statement):
            skew = match.group(1)
        elif match := _MARK.fullmatch(statement):
            marks[match.group(1)] = int(match.group(2).replace("_", ""), 16)
        else:
            raise ValueError(f"kr_code_pkg: unexpected statement {statement[:60]!r}")

    missing = {"CODE_ROWS", "CODE_COLS", "CIRC"} - sizes.keys()
    missing |= {"SYNC_MARK1", "SYNC_MARK2"} - marks.keys()
    if base is None:
        missing.add("BASE_SHIFT")
    if skew is None:
        missing.add("ILV_SKEW")
    if missing:
        raise ValueError(f"kr_code_pkg: missing {sorted(missing)}")
    rows, cols, circ = sizes["CODE_ROWS"], sizes["CODE_COLS"], sizes["CIRC"]

    # Base matrix, one '{...} group per row
    if _ROWS.fullmatch(base) is None:
        raise ValueError("BASE_SHIFT: body is not a list of '{...} rows")
    groups = _ROW.findall(base)
    if len(groups) != rows:
        raise ValueError(f"BASE_SHIFT: {len(groups)} rows, expected {rows}")
    matrix = []
    for n, group in enumerate(groups):
        values = _items(group, r"(-?\d+)", f"BASE_SHIFT row {n}")
        if len(values) != cols:
            raise ValueError(f"BASE_SHIFT row {n}: {len(values)} entries, expected {cols}")
        matrix.append(values)
    base_shift = np.array(matrix, dtype=np.int64)
    if np.any((base_shift < -1) | (base_shift >= circ)):
        raise ValueError("BASE_SHIFT: entry outside -1 .. CIRC-1")

    ilv_skew = np.array(_items(skew, r"3'd([0-7])", "ILV_SKEW"), dtype=np.int64)
    if len(ilv_skew) != cols:
        raise ValueError(f"ILV_SKEW: {len(ilv_skew)} entries, expected {cols}")

    for name, value in marks.items():
        if value >= 1 << 24:
            raise ValueError(f"{name}: wider than 24 bits")

    return CodeTables(rows, cols, circ, base_shift, ilv_skew, marks["SYNC_MARK1"], marks["SYNC_MARK2"])


@lru_cache(maxsize=None)
def _load(path):
    return parse(Path(path).read_text())


def load(path=PACKAGE):
    """Return the tables; arrays are copies, so callers may change them."""
    tables = _load(str(path))
    return CodeTables(tables.rows, tables.cols, tables.circ, tables.base_shift.copy(),
                      tables.ilv_skew.copy(), tables.sync_mark1, tables.sync_mark2)
