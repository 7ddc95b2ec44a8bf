#!/usr/bin/env python3
"""Layout sign-off check of one unit."""

import argparse
import re
import sys
from pathlib import Path

SIGNOFF_LINES = {
    "design": re.compile(r"^design (\w+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "die_um": re.compile(r"^die_um ([\d.]+) ([\d.]+)$"),
    "die_area_um2": re.compile(r"^die_area_um2 ([\d.]+)$"),
    "signal_nets": re.compile(r"^signal_nets (\d+)$"),
    "unrouted_nets": re.compile(r"^unrouted_nets (\d+)$"),
    "setup_slack_ps": re.compile(r"^setup_slack_ps (\w+) (-?[\d.]+)$"),
    "hold_slack_ps": re.compile(r"^hold_slack_ps (\w+) (-?[\d.]+)$"),
    "reset_recovery_slack_ps": re.compile(r"^reset_recovery_slack_ps (\w+) (-?[\d.]+)$"),
    "reset_removal_slack_ps": re.compile(r"^reset_removal_slack_ps (\w+) (-?[\d.]+)$"),
}
PER_CORNER = ("setup_slack_ps", "hold_slack_ps", "reset_recovery_slack_ps", "reset_removal_slack_ps")

DRC_LINES = (
    re.compile(r"^violation type: .+$"),
    re.compile(r"^\s+srcs:.*$"),
    re.compile(r"^\s+comment:.*$"),
    re.compile(r"^\s+bbox = .+$"),
    re.compile(r"^\s*$"),
)

FINISH_COUNTS = {
    "setup_violation_count": re.compile(r"^setup violation count (\d+)$"),
    "hold_violation_count": re.compile(r"^hold violation count (\d+)$"),
}


def fail(message):
    print(f"check_layout: {message}")
    sys.exit(1)


def read_signoff(path, corners):
    figures = {key: {} for key in PER_CORNER}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            fail(f"{path.name}:{number}: unparsed line '{line}'")
        if key in PER_CORNER:
            figures[key][match.group(1)] = float(match.group(2))
        elif key == "die_um":
            figures[key] = (float(match.group(1)), float(match.group(2)))
        elif key == "design":
            figures[key] = match.group(1)
        else:
            figures[key] = float(match.group(1))
    for key in SIGNOFF_LINES:
        if key not in figures:
            fail(f"{path.name}: no '{key}' line")
    for key in PER_CORNER:
        if sorted(figures[key]) != sorted(corners):
            fail(f"{path.name}: '{key}' covers {sorted(figures[key])}, expected {sorted(corners)}")
    return figures


def count_drc(path):
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not any(pattern.match(line) for pattern in DRC_LINES):
            fail(f"{path.name}:{number}: unparsed line '{line}'")
        if line.startswith("violation type:"):
            violations += 1
    return violations


def read_finish_counts(path):
    counts = {}
    for line in path.read_text().splitlines():
        for key, pattern in FINISH_COUNTS.items():
            match = pattern.match(line)
            if match:
                counts[key] = int(match.group(1))
    for key in FINISH_COUNTS:
        if key not in counts:
            fail(f"{path.name}: no '{key}' section")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True, type=Path, help="the flow's reports folder")
    parser.add_argument("--corners", required=True, nargs="+")
    parser.add_argument("--summary", required=True, type=Path)
    args = parser.parse_args()

    paths = {name: args.reports / name for name in ("6_signoff.rpt", "5_route_drc.rpt", "6_finish.rpt")}
    for path in paths.values():
        if not path.is_file():
            fail(f"missing report {path}")

    # Read every report
    figures = read_signoff(paths["6_signoff.rpt"], args.corners)
    drc = count_drc(paths["5_route_drc.rpt"])
    counts = read_finish_counts(paths["6_finish.rpt"])

    # Collect the violations
    problems = []
    if figures["unrouted_nets"] > 0:
        problems.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if drc > 0:
        problems.append(f"{drc} router DRC violations")
    for key in PER_CORNER:
        for corner, slack in figures[key].items():
            if slack < 0:
                problems.append(f"{key.replace('_slack_ps', '').replace('_', ' ')} slack {slack} ps at {corner}")
    for key, count in counts.items():
        if count > 0:
            problems.append(f"{key.replace('_', ' ')} {count}")

    # Write the summary line
    slacks = " ".join(
        f"{key.replace('_slack_ps', '')}_{corner}={figures[key][corner]:.1f}"
        for corner in args.corners
        for key in PER_CORNER
    )
    verdict = "pass" if not problems else "fail"
    summary = (
        f"{figures['design']} {verdict} cells={figures['cells']:.0f} macros={figures['macros']:.0f} "
        f"die_um2={figures['die_area_um2']:.1f} {slacks} drc={drc} "
        f"unrouted={figures['unrouted_nets']:.0f} routed={'yes' if figures['unrouted_nets'] == 0 else 'no'}"
    )
    args.summary.write_text(summary + "\n")
    print(f"check_layout: {summary}")
    for problem in problems:
        print(f"check_layout: {figures['design']}: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
