#!/usr/bin/env python3
"""Merge the coverage data of the tests, apply the exclusions and report the figures."""

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNITS = ["common", "hif", "seq", "wrf", "fe", "tr", "det", "sync", "ilv", "ldpc", "sched", "adapt", "top"]
TARGET = 90.0
FIELD = re.compile(r"\x01([^\x02]*)\x02([^\x01]*)")
POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)


class Failure(Exception):
    pass


def read_rows(path, columns):
    """Rows of a '|' list; '#' starts a comment."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            cells = [cell.strip() for cell in line.split("|")]
            rows.append((number, cells + [""] * (columns - len(cells))))
    return rows


def fields(key):
    return dict(FIELD.findall(key))


def normal_key(key):
    """Drop the instance path and the parameter suffix of the module name.

    The unit benches and the top level reach the same lines through other
    hierarchies and builds, so points are merged by source position.
    """
    parts = []
    for name, value in FIELD.findall(key):
        if name == "h":
            continue
        if name == "page":
            value = re.sub(r"^(v_\w+/\w+?)__.*$", r"\1", value)
        parts.append(f"\x01{name}\x02{value}")
    return "".join(parts)


def read_points(path):
    points = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise Failure(f"{path}:{number}: cannot read this line")
        points[match["key"]] = points.get(match["key"], 0) + int(match["count"])
    return points


def write_points(path, points):
    lines = ["# SystemC::Coverage-3"]
    lines += [f"C '{key}' {count}" for key, count in sorted(points.items())]
    path.write_text("\n".join(lines) + "\n")


def start_line(info):
    match = re.match(r"\d+", info.get("S", "")) or re.match(r"\d+", info.get("l", ""))
    return int(match[0]) if match else 0


def gather(results, known):
    """Coverage files of every test that passed or is a known issue."""
    files, problems = [], []
    for results_path in results:
        if not results_path.exists():
            problems.append(f"no results in {results_path}: the tests did not run")
            continue
        for line in results_path.read_text().splitlines():
            name, status, _, log, *_ = line.split("\t") + [""] * 4
            if status != "pass" and name not in known:
                problems.append(f"{name} failed, so its data is not merged")
                continue
            data = Path(log).with_name("coverage.dat")
            if not data.exists() or data.stat().st_size == 0:
                problems.append(f"{name} wrote no coverage data ({data})")
                continue
            files.append((name, status, data))
    return files, problems


def exclusions(path):
    rows = []
    for number, cells in read_rows(path, 5):
        file, first, last, text, reason = cells
        if not (file and first.isdigit() and last.isdigit() and text and reason):
            raise Failure(f"{path}:{number}: needs file, first, last, text and reason")
        source = ROOT / file
        lines = source.read_text().splitlines() if source.exists() else []
        first, last = int(first), int(last)
        if first > len(lines) or not lines[first - 1].strip().startswith(text):
            raise Failure(f"{path}:{number}: {file} line {first} does not start with {text!r}")
        rows.append((file, first, last))
    return rows


def unit_files(unit):
    if unit == "top":
        return ["rtl/top/kr_rdc.sv"]
    listing = ROOT / f"rtl/{unit}/{unit}.f"
    return [line.strip() for line in listing.read_text().splitlines()
            if line.strip().endswith(".sv")]


def summary(data):
    """Line and branch figures of verilator_coverage for one data file."""
    report = subprocess.run(["verilator_coverage", "--report", "summary", str(data)],
                            capture_output=True, text=True)
    if report.returncode != 0:
        raise Failure(f"verilator_coverage --report summary {data}: {report.stderr.strip()}")
    figures = {}
    for line in report.stdout.splitlines():
        match = re.match(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)", line)
        if match:
            figures[match[1]] = (float(match[2]), int(match[3]), int(match[4]))
    return figures


def cover_labels(sources):
    labels = {}
    for source in sources:
        for label in COVER_LABEL.findall((ROOT / source).read_text()):
            labels[label] = source
    return labels


def merge(options):
    out = options.out
    out.mkdir(parents=True, exist_ok=True)
    known = {name: reason for _, (name, reason) in read_rows(options.known, 2)}
    files, problems = gather(options.results, known)
    if not files:
        raise Failure("no test left coverage data")

    # Sum every point by source position
    merged = collections.Counter()
    for _, _, data in files:
        for key, count in read_points(data).items():
            merged[normal_key(key)] += count
    write_points(out / "all.dat", merged)

    # Exclusions, each of which must still match a point
    rows = exclusions(options.exclude)
    used = [0] * len(rows)
    kept = {}
    for key, count in merged.items():
        info = fields(key)
        start = start_line(info)
        hit = [index for index, (file, first, last) in enumerate(rows)
               if info.get("f") == file and first <= start <= last]
        for index in hit:
            used[index] += 1
        if not hit:
            kept[key] = count
    for (file, first, last), count in zip(rows, used):
        if count == 0:
            problems.append(f"the exclusion of {file} lines {first} to {last} matches no point")

    # Figures by unit and for the design; checkers, binds and the testbench
    # are in no unit's list
    report = []
    missed = []
    design = {}
    for unit in UNITS:
        names = set(unit_files(unit))
        points = {key: count for key, count in kept.items() if fields(key).get("f") in names}
        design.update(points)
        write_points(out / f"unit_{unit}.dat", points)
        figures = summary(out / f"unit_{unit}.dat") if points else {}
        report.append((unit, figures))
        low = any(figures.get(kind, (100.0,))[0] < TARGET for kind in ("line", "branch"))
        if low:
            lines = sorted({(fields(key)["f"], start_line(fields(key)))
                            for key, count in points.items() if count == 0})
            missed.append((unit, lines))
    write_points(out / "design.dat", design)
    total = summary(out / "design.dat")
    report.append(("design", total))
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(out / "design.dat")], capture_output=True, check=False)

    text = [f"Coverage of the design files, merged from {len(files)} tests "
            f"({sum(status == 'pass' for _, status, _ in files)} passing, "
            f"{sum(status != 'pass' for _, status, _ in files)} known issues that ran to their end)",
            f"{'unit':8} {'line':22} {'branch':22}"]
    for unit, figures in report:
        cells = [f"{figures[kind][0]:.1f}% ({figures[kind][1]}/{figures[kind][2]})"
                 if kind in figures else "no points" for kind in ("line", "branch")]
        text.append(f"{unit:8} {cells[0]:22} {cells[1]:22}")
    for unit, lines in missed:
        text.append(f"{unit} is under {TARGET:.0f}%, points never reached:")
        by_file = collections.defaultdict(list)
        for file, line in lines:
            by_file[file].append(str(line))
        for file, numbers in by_file.items():
            text.append(f"  {file}: {', '.join(numbers)}")

    for kind in ("line", "branch"):
        if kind not in total:
            problems.append(f"no {kind} figure for the design")
        elif total[kind][0] < TARGET:
            name = f"coverage/{kind}"
            if name in known:
                text.append(f"KNOWN    {name}: {total[kind][0]:.1f}% under {TARGET:.0f}%; known issue: {known[name]}")
            else:
                problems.append(f"{kind} coverage {total[kind][0]:.1f}% is under {TARGET:.0f}%")

    # Cover points of the cover files, read from the merged data by label
    labels = cover_labels(options.cover_file)
    counts = collections.Counter()
    for key, count in merged.items():
        info = fields(key)
        if info.get("page", "").startswith("v_user") and info.get("f") in options.cover_file:
            counts[info.get("o", "")] += count
    text.append(f"{'cover point':34} hits")
    unmet = 0
    for label in sorted(labels):
        hits = sum(count for name, count in counts.items() if re.search(rf"\b{label}\b", name))
        name = f"cover/{label}"
        note = ""
        if hits == 0:
            if name in known:
                note = f"KNOWN: {known[name]}"
            else:
                note = "NOT HIT"
                unmet += 1
        text.append(f"{label:34} {hits:8}  {note}")
    if not labels and options.cover_file:
        problems.append("no cover point found in " + ", ".join(options.cover_file))
    if unmet:
        problems.append(f"{unmet} cover points were not hit")

    text += unique_points(files, set(design), options.cover_file)

    (out / "summary.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    return problems


def unique_points(files, design_keys, cover_files):
    """Per test, the design and cover points that no other merged test reaches.

    A test with none adds nothing to the figures, which helps when the
    coverage test lists are chosen.
    """
    reached = {}
    for name, _, data in files:
        keys = set()
        for key, count in read_points(data).items():
            if count == 0:
                continue
            key = normal_key(key)
            info = fields(key)
            cover = info.get("page", "").startswith("v_user") and info.get("f") in cover_files
            if key in design_keys or cover:
                keys.add(key)
        reached[name] = keys
    hits = collections.Counter(key for keys in reached.values() for key in keys)
    text = [f"{'test':40} {'points':>7} {'only here':>9}"]
    for name in sorted(reached):
        only = sum(hits[key] == 1 for key in reached[name])
        text.append(f"{name:40} {len(reached[name]):7} {only:9}")
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True, help="folder for the merged data")
    parser.add_argument("--results", type=Path, nargs="+", required=True, help="results.tsv of each run")
    parser.add_argument("--known", type=Path, default=ROOT / "dv/tests/known_issues.txt")
    parser.add_argument("--exclude", type=Path, default=ROOT / "rtl/lint/coverage_exclude.txt")
    parser.add_argument("--cover-file", nargs="*", default=[], help="files whose cover points must be hit")
    options = parser.parse_args()
    try:
        problems = merge(options)
    except (Failure, OSError) as error:
        problems = [str(error)]
    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: " + ("met" if not problems else f"{len(problems)} problems"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
