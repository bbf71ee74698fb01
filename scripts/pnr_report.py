#!/usr/bin/env python3
"""Summary of the unit layouts: cells, area, slack per corner, router DRC, unrouted nets, port delays,
clock-domain crossings and the equivalence of each routed netlist."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
# Stated clocks, 480 MHz and 240 MHz, to the picosecond
STATED_PERIODS = {"clk_ch": 2083.0, "clk_host": 4167.0}
EQUIV_RESULTS = {0: "proved", 1: "differs", 2: "undecided"}
# The timer gives a slack of about 1e30 where it times no path
UNTIMED_SLACK = 1e9
SLACK_LINE = re.compile(r"^(setup|hold) (\w+) worst slack (-?\d+(?:\.\d+)?)$")
COUNT_LINE = re.compile(r"^(clocks|cells|routed_nets|unrouted_nets|wiring_faults) (\d+)$")
AREA_LINE = re.compile(r"^area (\d+(?:\.\d+)?)$")
DESIGN_LINE = re.compile(r"^design (\w+)$")
DRC_START = re.compile(r"^\s*violation type:")
CLOCK_LINE = re.compile(r"^clock (\w+) period (\d+(?:\.\d+)?) ports (\S+)$")
REGISTERS_LINE = re.compile(r"^registers (\d+) unclocked (\d+)$")
PORT_DELAYS_LINE = re.compile(r"^port_delays inputs (\d+) outputs (\d+) without_min (\d+) without_max (\d+)$")
PORT_WITHOUT_LINE = re.compile(r"^port_without_delay (min|max) (\S+)$")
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
        elif match := CLOCK_LINE.match(line):
            name, period, ports = match.groups()
            figures.setdefault("clock_periods", {})[name] = float(period)
        elif match := REGISTERS_LINE.match(line):
            figures["registers"] = int(match.group(1))
            figures["unclocked"] = int(match.group(2))
        elif match := PORT_DELAYS_LINE.match(line):
            inputs, outputs, without_min, without_max = map(int, match.groups())
            figures["port_delays"] = {"inputs": inputs, "outputs": outputs, "min": without_min, "max": without_max}
        elif match := PORT_WITHOUT_LINE.match(line):
            limit, port = match.groups()
            figures.setdefault("ports_without", {"min": [], "max": []})[limit].append(port)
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
    needed = ["design", "clocks", "cells", "area", "routed_nets", "unrouted_nets", "wiring_faults", "registers",
              "port_delays"]
    needed += [(check, corner) for check in CHECKS for corner in CORNERS]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        raise ReportError(f"{path}: no figure for {', '.join(missing)}")
    periods = figures.get("clock_periods", {})
    if figures["clocks"] == 0 or len(periods) != figures["clocks"]:
        raise ReportError(f"{path}: {figures['clocks']} clocks but {len(periods)} clock lines")
    without = figures.setdefault("ports_without", {"min": [], "max": []})
    for limit in ("min", "max"):
        if len(without[limit]) != figures["port_delays"][limit]:
            raise ReportError(f"{path}: {figures['port_delays'][limit]} ports without a {limit} delay "
                              f"but {len(without[limit])} named")
    if figures["clocks"] > 1:
        kinds = figures.get("crossing_kinds", [])
        if "all" not in kinds:
            raise ReportError(f"{path}: a unit with two clocks needs its crossing figures")
        missing = [str((kind, corner)) for kind in kinds for corner in CORNERS
                   if ("crossing", kind, corner) not in figures]
        if missing:
            raise ReportError(f"{path}: no crossing figure for {', '.join(missing)}")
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


def read_equivalence(folder, netlist):
    """The equivalence checker's exit status for the routed netlist, as a word."""
    result = folder / "result"
    if not result.is_file():
        return "not run"
    if netlist.is_file() and result.stat().st_mtime < netlist.stat().st_mtime:
        return "stale"
    text = result.read_text().strip()
    if not text.isdigit():
        raise ReportError(f"{result}: cannot read '{text}'")
    return EQUIV_RESULTS.get(int(text), f"not checked (exit {text})")


def unit_faults(figures, drc, equivalence):
    """Every way in which one unit's layout misses the release checks."""
    faults = []
    for check in CHECKS:
        for corner in CORNERS:
            slack = figures[(check, corner)]
            if slack < 0:
                faults.append(f"negative {check} slack at {corner}")
            elif slack >= UNTIMED_SLACK:
                faults.append(f"no {check} path timed at {corner}")
    if drc:
        faults.append(f"{drc} router DRC violations")
    if figures["unrouted_nets"]:
        faults.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["wiring_faults"]:
        faults.append(f"{figures['wiring_faults']} opens or other wiring faults")
    for clock, period in sorted(figures["clock_periods"].items()):
        stated = STATED_PERIODS.get(clock)
        if stated is None:
            faults.append(f"clock {clock} has no stated period")
        elif period > stated:
            faults.append(f"clock {clock} at {period:.1f} ps, longer than the stated {stated:.0f} ps")
    if figures["unclocked"]:
        faults.append(f"{figures['unclocked']} registers reached by no clock")
    ports = figures["port_delays"]
    if ports["inputs"] + ports["outputs"] == 0:
        faults.append("no data ports")
    for limit in ("min", "max"):
        names = figures["ports_without"][limit]
        if names:
            shown = " ".join(names[:8]) + (" ..." if len(names) > 8 else "")
            faults.append(f"{len(names)} ports without a {limit} delay: {shown}")
    if equivalence != "proved":
        faults.append(f"routed netlist equivalence {equivalence}")
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, default=Path("build/pnr"), help="the pnr build folder")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = f"{'unit':<8} {'design':<20} {'cells':>7} {'area um2':>9}"
    for corner in CORNERS:
        header += f" {'setup ' + corner:>9} {'hold ' + corner:>8}"
    header += f" {'DRC':>5} {'unrouted':>8} {'ports':>9} {'equivalence':>11}  result"
    print("slack in ps, ports with a minimum and a maximum delay of all data ports")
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
            netlist = flow / "results" / "asap7" / designs[0] / "base" / "6_final.v"
            equivalence = read_equivalence(args.dir / unit / "equiv", netlist)
        except ReportError as error:
            print(f"{unit:<8} {error}")
            status = 1
            continue
        faults = unit_faults(figures, drc, equivalence)
        ports = figures["port_delays"]
        total = ports["inputs"] + ports["outputs"]
        lacking = len(set(figures["ports_without"]["min"]) | set(figures["ports_without"]["max"]))
        row = f"{unit:<8} {figures['design']:<20} {figures['cells']:>7} {figures['area']:>9.1f}"
        for corner in CORNERS:
            row += f" {figures[('setup', corner)]:>9.1f} {figures[('hold', corner)]:>8.1f}"
        row += f" {drc:>5} {figures['unrouted_nets']:>8} {f'{total - lacking}/{total}':>9} {equivalence:>11}"
        row += f"  {'FAIL' if faults else 'met'}"
        print(row)
        for fault in faults:
            print(f"{unit:<8} {fault}")
        if faults:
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
