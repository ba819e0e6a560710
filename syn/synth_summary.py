#!/usr/bin/env python3
# =============================================================================
# synth_summary.py: cells, area, flops and setup slack of one top
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

# -----------------------------------------------------------------------------
# Report parsing
# -----------------------------------------------------------------------------
RESULT_KEYS = {
    "cells": re.compile(r"^cells\s+(\d+)$"),
    "flops": re.compile(r"^registers\s+(\d+)$"),
    "area": re.compile(r"^area\s+([0-9.]+)$"),
    "slack": re.compile(r"^worst slack\s+(-?[0-9.]+)$"),
}
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
BIT_INDEX = re.compile(r"\[\d+\]")


class ReportError(Exception):
    pass


def read_report(path):
    try:
        text = Path(path).read_text()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from error
    lines = [line.strip() for line in text.splitlines()]
    lines = [line for line in lines if line and not line.startswith("#")]
    if not lines:
        raise ReportError(f"{path} is empty")
    return lines


def parse_results(path):
    figures = {}
    for line in read_report(path):
        for key, pattern in RESULT_KEYS.items():
            match = pattern.match(line)
            if match:
                figures[key] = match.group(1)
    missing = [key for key in RESULT_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path} gives no {', '.join(missing)}")
    return {
        "cells": int(figures["cells"]),
        "flops": int(figures["flops"]),
        "area": float(figures["area"]),
        "slack": float(figures["slack"]),
    }


def point_name(pin):
    """Register pins lose their cell tag and pin, ports stay as they are."""
    name = pin.split("/")[0]
    return re.sub(r"\$_[A-Za-z0-9_]+$", "", name)


def parse_endpoints(path):
    endpoints = []
    for line in read_report(path):
        match = ENDPOINT.match(line)
        if match:
            endpoints.append((float(match.group(2)), point_name(match.group(3)),
                              point_name(match.group(1))))
    if not endpoints:
        raise ReportError(f"{path} lists no timed endpoint")
    return sorted(endpoints)


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def failing_groups(endpoints):
    """Negative endpoints grouped by start and end with the bit indexes cut."""
    groups = {}
    for slack, start, end in endpoints:
        if slack >= 0:
            continue
        key = (BIT_INDEX.sub("[*]", start), BIT_INDEX.sub("[*]", end))
        worst, count = groups.get(key, (slack, 0))
        groups[key] = (min(worst, slack), count + 1)
    return sorted(groups.items(), key=lambda item: item[1][0])


def summarize(args):
    results = parse_results(args.results)
    endpoints = parse_endpoints(args.endpoints)

    worst = min(results["slack"], args.estimate_slack)
    slack, start, end = endpoints[0]
    lines = [
        f"Synthesis of {args.top}",
        f"  corner                 {args.corner}",
        f"  cells                  {results['cells']}",
        f"  area                   {results['area']:.1f} um2",
        f"  flops                  {results['flops']}",
        f"  worst setup slack      {worst:.3f} ns",
        f"    ideal clock          {results['slack']:.3f} ns",
        f"    layout estimate      {args.estimate_slack:.3f} ns",
        f"  worst endpoint         {end} from {start} ({slack:.3f} ns)",
        f"  run time               {args.milliseconds / 1000:.1f} s",
    ]

    groups = failing_groups(endpoints)
    if groups:
        lines.append("  FAILED: negative setup slack (worst, endpoints, start -> end)")
        for (start, end), (worst_slack, count) in groups:
            lines.append(f"    {worst_slack:7.3f} ns {count:5d}  {start} -> {end}")
    elif worst < 0:
        lines.append("  FAILED: negative setup slack by the layout estimate")
    return "\n".join(lines) + "\n", worst >= 0 and not groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--corner", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--endpoints", required=True)
    parser.add_argument("--estimate-slack", type=float, required=True)
    parser.add_argument("--milliseconds", type=int, required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    try:
        text, met = summarize(args)
    except ReportError as error:
        print(f"synth: {args.top}: {error}", file=sys.stderr)
        return 1

    Path(args.output).write_text(text)
    sys.stdout.write(text)
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
