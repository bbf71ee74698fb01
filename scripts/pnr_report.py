#!/usr/bin/env python3
"""Summary of the unit layouts: cells, area, slack per corner, router DRC, unrouted nets and clock-domain crossings."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK_LINE = re.compile(r"^(setup|hold) (\w+) worst slack (-?\d+(?:\.\d+)?)$")
COUNT_LINE = re.compile(r"^(clocks|cells|routed_nets|unrouted_nets) (\d+)$")
AREA_LINE = re.compile(r"^area (\d+(?:\.\d+)?)$")
DESIGN_LINE = re.compile(r"^design (\w+)$")
DRC_START = re.compile(r"^\s*violation type:")
CROSSING_KINDS_LINE = re.compile(r"^crossing_kinds ((?:\w+ ?)+)$")
CROSSING_LINE = re.compile(
    r"^crossing (\w+) (\w+) worst slack (none|-?\d+(?:\.\d+)?) endpoints (\d+) unbounded (\d+)$"
)


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        if match := SLACK_LINE.match(line):
            check, corner, value = match.groups()
            figures[(check, corner)] = float(value)
        elif match := COUNT_LINE.match(line):
            figures[match.group(1)] = int(match.group(2))
        elif match := AREA_LINE.match(line):
            figures["area"] = float(match.group(1))
        elif match := DESIGN_LINE.match(line):
            figures["design"] = match.group(1)
        elif match := CROSSING_KINDS_LINE.match(line):
            figures["crossing_kinds"] = match.group(1).split()
        elif match := CROSSING_LINE.match(line):
            kind, corner, slack, endpoints, unbounded = match.groups()
            figures[("crossing", kind, corner)] = (
                None if slack == "none" else float(slack),
                int(endpoints),
                int(unbounded),
            )
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    needed = ["design", "clocks", "cells", "area", "routed_nets", "unrouted_nets"]
    needed += [(check, corner) for check in CHECKS for corner in CORNERS]
    if figures.get("clocks", 0) > 1:
        kinds = figures.get("crossing_kinds", [])
        if "all" not in kinds:
            raise ReportError(f"{path}: a unit with two clocks needs its crossing figures")
        needed += [("crossing", kind, corner) for kind in kinds for corner in CORNERS]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        raise ReportError(f"{path}: no figure for {', '.join(missing)}")
    return figures


def count_drc(path):
    """Violations in the router's DRC report; an empty file means none."""
    if not path.is_file():
        raise ReportError(f"no router DRC report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if DRC_START.match(line):
            count += 1
        elif line.strip() and count == 0:
            raise ReportError(f"{path}: cannot read '{line.strip()}'")
    return count


def crossing_faults(figures):
    """Kinds of crossing with no bounded path, an unbounded one, or negative slack, each with its kind."""
    faults = []
    for kind in figures["crossing_kinds"]:
        for corner in CORNERS:
            slack, endpoints, unbounded = figures[("crossing", kind, corner)]
            if endpoints == 0 or slack is None:
                faults.append((kind, f"no {kind} crossing timed at {corner}"))
            elif unbounded:
                faults.append((kind, f"{unbounded} {kind} crossing endpoints without a limit at {corner}"))
            elif slack < 0:
                faults.append((kind, f"{kind} crossings miss their limit at {corner}"))
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, default=Path("build/pnr"), help="the pnr build folder")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = f"{'unit':<8} {'design':<20} {'cells':>7} {'area um2':>9}"
    for corner in CORNERS:
        header += f" {'setup ' + corner:>9} {'hold ' + corner:>8}"
    header += f" {'DRC':>5} {'unrouted':>8}  result"
    print("slack in ps")
    print(header)
    status = 0
    crossings = []
    for unit in args.units:
        flow = args.dir / unit / "flow"
        try:
            designs = sorted(p.name for p in (flow / "reports" / "asap7").glob("*") if p.is_dir())
            if len(designs) != 1:
                raise ReportError(f"{flow}: expected the reports of one design, found {len(designs)}")
            reports = flow / "reports" / "asap7" / designs[0] / "base"
            figures = read_signoff(reports / "6_signoff.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"{unit:<8} {error}")
            status = 1
            continue
        slacks = [figures[(check, corner)] for check in CHECKS for corner in CORNERS]
        clean = min(slacks) >= 0 and drc == 0 and figures["unrouted_nets"] == 0
        row = f"{unit:<8} {figures['design']:<20} {figures['cells']:>7} {figures['area']:>9.1f}"
        for corner in CORNERS:
            row += f" {figures[('setup', corner)]:>9.1f} {figures[('hold', corner)]:>8.1f}"
        row += f" {drc:>5} {figures['unrouted_nets']:>8}  {'met' if clean else 'FAIL'}"
        print(row)
        if not clean:
            status = 1
        if figures["clocks"] > 1:
            crossings.append((unit, figures))

    # Worst slack of the paths between the clocks against their delay limits
    if crossings:
        print()
        print("clock-domain crossings, worst slack in ps against the delay limits, and endpoints")
        header = f"{'unit':<8} {'kind':<10}"
        for corner in CORNERS:
            header += f" {'slack ' + corner:>9}"
        header += f" {'endpoints':>9}  result"
        print(header)
        for unit, figures in crossings:
            faults = crossing_faults(figures)
            for kind in figures["crossing_kinds"]:
                row = f"{unit:<8} {kind:<10}"
                for corner in CORNERS:
                    slack = figures[("crossing", kind, corner)][0]
                    row += f" {'none' if slack is None else f'{slack:.1f}':>9}"
                endpoints = figures[("crossing", kind, CORNERS[0])][1]
                failed = any(faulty == kind for faulty, _ in faults)
                row += f" {endpoints:>9}  {'FAIL' if failed else 'met'}"
                print(row)
            for _, fault in faults:
                print(f"{unit:<8} {fault}")
            if faults:
                status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
