#!/usr/bin/env python3
# =============================================================================
# summary.py: layout figures and pass criteria per build and corner
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

# -----------------------------------------------------------------------------
# Report parsing
# -----------------------------------------------------------------------------
FIGURE_LINE = re.compile(r"^(\w+)\s+(.*)$")
CORNER_LINE = re.compile(r"^(\S+)\s+setup\s+(-?[0-9.]+)\s+hold\s+(-?[0-9.]+)$")
CLOCK_LINE = re.compile(r"^(\S+)\s+([0-9.]+)$")
PATH_LINE = re.compile(r"^path (\S+) (setup|hold) (-?[0-9.]+) (\d+) (\S+) (\S+)$")
VIOLATION_LINE = re.compile(r"^\s*violation type:", re.IGNORECASE)
BIT_INDEX = re.compile(r"\[\d+\]")
SINGLE_FIGURES = ("design", "cells", "area_um2", "utilization", "core_um", "die_um",
                  "nets_to_route", "nets_routed")


class ReportError(Exception):
    pass


def read_lines(path):
    try:
        text = path.read_text()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from error
    return [line.rstrip() for line in text.splitlines()]


def parse_signoff(path, corners):
    figures = {"corners": {}, "open": [], "clocks": {}}
    for line in read_lines(path):
        if not line.strip():
            continue
        match = FIGURE_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        key, value = match.group(1), match.group(2).strip()
        if key == "corner":
            corner = CORNER_LINE.match(value)
            if not corner:
                raise ReportError(f"{path}: unparsed corner line '{line}'")
            figures["corners"][corner.group(1)] = (float(corner.group(2)),
                                                   float(corner.group(3)))
        elif key == "clock":
            clock = CLOCK_LINE.match(value)
            if not clock:
                raise ReportError(f"{path}: unparsed clock line '{line}'")
            figures["clocks"][clock.group(1)] = float(clock.group(2))
        elif key == "net_open":
            figures["open"].append(value)
        elif key in SINGLE_FIGURES:
            figures[key] = value
        else:
            raise ReportError(f"{path}: unknown figure '{key}'")

    missing = [key for key in SINGLE_FIGURES if key not in figures]
    missing += [f"corner {corner}" for corner in corners if corner not in figures["corners"]]
    if not figures["clocks"]:
        missing.append("clock")
    if missing:
        raise ReportError(f"{path} gives no {', '.join(missing)}")
    try:
        for key in ("cells", "nets_to_route", "nets_routed"):
            figures[key] = int(figures[key])
        for key in ("area_um2", "utilization"):
            figures[key] = float(figures[key])
        figures["core_um"] = [float(size) for size in figures["core_um"].split()]
        figures["die_um"] = [float(size) for size in figures["die_um"].split()]
    except ValueError as error:
        raise ReportError(f"{path}: {error}") from error
    if len(figures["core_um"]) != 2 or len(figures["die_um"]) != 2:
        raise ReportError(f"{path}: core or die size is not two numbers")
    return figures


def parse_paths(path):
    paths = []
    ended = False
    for line in read_lines(path):
        if not line.strip():
            continue
        if line == "end":
            ended = True
            continue
        match = PATH_LINE.match(line)
        if not match or ended:
            raise ReportError(f"{path}: unparsed line '{line}'")
        corner, check, slack, depth, start, end = match.groups()
        paths.append((corner, check, float(slack), int(depth), start, end))
    if not ended:
        raise ReportError(f"{path} is cut short (no end line)")
    return paths


def parse_wiring(path):
    lines = [line for line in read_lines(path) if line.strip()]
    match = re.match(r"^wiring_faults (\d+)$", lines[0]) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{path}: no single wiring_faults line")
    return int(match.group(1))


def count_violations(path):
    """Router DRC reports hold one 'violation type' line per marker."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return sum(1 for line in read_lines(path) if VIOLATION_LINE.match(line))


# -----------------------------------------------------------------------------
# Summary of one build
# -----------------------------------------------------------------------------
def failing_groups(paths):
    """Failing paths grouped by start and end with the bit indexes cut."""
    groups = {}
    for corner, check, slack, depth, start, end in paths:
        key = (corner, check, BIT_INDEX.sub("[*]", start), BIT_INDEX.sub("[*]", end))
        worst, count, deepest = groups.get(key, (slack, 0, depth))
        groups[key] = (min(worst, slack), count + 1, max(deepest, depth))
    return sorted(groups.items(), key=lambda item: item[1][0])


def summarize(root, platform, build, corners, clock_mhz):
    reports = root / build / "flow" / "reports" / platform / build / "base"
    figures = parse_signoff(reports / "6_signoff.rpt", corners)
    paths = parse_paths(reports / "6_failing_paths.rpt")
    route_drc = count_violations(reports / "5_route_drc.rpt")
    final_drc = count_violations(reports / "6_final_drc.rpt")
    wiring = parse_wiring(reports / "6_wiring.rpt")

    routed = f"{figures['nets_routed']}/{figures['nets_to_route']}"
    rows = []
    for corner in corners:
        setup, hold = figures["corners"][corner]
        rows.append(f"  {build:<10} {corner:<6} {figures['cells']:>7} "
                    f"{figures['area_um2']:>11.0f} {figures['utilization']:>6.1f} "
                    f"{setup:>8.3f} {hold:>8.3f} {routed:>13} {wiring:>6} {route_drc:>9} "
                    f"{final_drc:>9}")

    failures = []
    for clock, period in figures["clocks"].items():
        if abs(period * clock_mhz / 1000 - 1) > 1e-4:
            failures.append(f"clock {clock} has a period of {period:.4f} ns, "
                            f"not that of {clock_mhz:g} MHz")
    if figures["nets_routed"] != figures["nets_to_route"]:
        unrouted = figures["nets_to_route"] - figures["nets_routed"]
        failures.append(f"{unrouted} nets not routed: {' '.join(figures['open'])}")
    if wiring:
        failures.append(f"{wiring} wiring faults (opens, dead ends, rings or joints)")
    if route_drc:
        failures.append(f"{route_drc} DRC violations left by the router")
    if final_drc:
        failures.append(f"{final_drc} DRC violations in the final layout")
    for corner in corners:
        setup, hold = figures["corners"][corner]
        if setup < 0:
            failures.append(f"negative setup slack at the {corner} corner ({setup:.3f} ns)")
        if hold < 0:
            failures.append(f"negative hold slack at the {corner} corner ({hold:.3f} ns)")
    core = min(figures["core_um"])
    die_margin = min(die - core_side for die, core_side
                     in zip(figures["die_um"], figures["core_um"])) / 2
    notes = [f"  {build}: {figures['design']}, core {figures['core_um'][0]:.1f} x "
             f"{figures['core_um'][1]:.1f} um, {die_margin:.1f} um inside the die"]
    if core < 100:
        failures.append(f"core side {core:.1f} um is under the 100 um that the power ring needs")

    for (corner, check, start, end), (worst, count, depth) in failing_groups(paths):
        notes.append(f"    {check} {corner}: {worst:7.3f} ns, {count:3d} endpoints, "
                     f"depth up to {depth:2d}, {start} -> {end}")
    return rows, notes, failures


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True, type=Path)
    parser.add_argument("--platform", required=True)
    parser.add_argument("--corners", required=True)
    parser.add_argument("--clock-mhz", required=True, type=float)
    parser.add_argument("--output", type=Path)
    parser.add_argument("builds", nargs="+")
    args = parser.parse_args()
    corners = args.corners.split()

    lines = [f"Layout at {args.clock_mhz:g} MHz",
             f"  {'build':<10} {'corner':<6} {'cells':>7} {'area um2':>11} {'util %':>6} "
             f"{'setup ns':>8} {'hold ns':>8} {'routed nets':>13} {'opens':>6} "
             f"{'route DRC':>9} {'final DRC':>9}"]
    details = []
    status = 0
    for build in args.builds:
        try:
            rows, notes, failures = summarize(args.root, args.platform, build, corners,
                                               args.clock_mhz)
        except ReportError as error:
            lines.append(f"  {build:<10} no figures")
            details.append(f"  {build}: FAILED: {error}")
            status = 1
            continue
        lines += rows
        details += notes
        for failure in failures:
            details.append(f"  {build}: FAILED: {failure}")
        status = status or (1 if failures else 0)

    lines += [""] + details
    lines.append("")
    lines.append("PASSED" if status == 0 else "FAILED")
    text = "\n".join(lines) + "\n"
    output = args.output or args.root / "summary.txt"
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text(text)
    sys.stdout.write(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
