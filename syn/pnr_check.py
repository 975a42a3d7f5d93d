#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : Pass or fail a layout from the flow reports
# =============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK_PERIOD = 2500.0


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text().splitlines()


# -----------------------------------------------------------------------------
# Size, routing and slack by corner
# -----------------------------------------------------------------------------

CORNER_LINES = {
    "design": re.compile(r"design (\S+)$"),
    "cells": re.compile(r"cells (\d+) area ([\d.]+)$"),
    "macros": re.compile(r"macros (\d+) area ([\d.]+)$"),
    "die": re.compile(r"die ([\d.]+) x ([\d.]+)$"),
    "nets": re.compile(r"nets (\d+) unrouted (\d+)$"),
    "clock": re.compile(r"clock (\S+) period ([-\d.]+)$"),
    "corner": re.compile(r"corner (\S+) setup ([-\d.]+) hold ([-\d.]+)$"),
}


def parse_corners(path):
    found = {}
    for line in read(path):
        for key, pattern in CORNER_LINES.items():
            match = pattern.match(line)
            if match:
                name = key if key not in ("clock", "corner") else f"{key} {match.group(1)}"
                found[name] = match.groups()
                break
        else:
            raise CheckError(f"{path.name}: unparsed line '{line}'")
    required = ["design", "cells", "macros", "die", "nets", "clock core_clock"]
    required += [f"corner {corner}" for corner in CORNERS]
    for name in required:
        if name not in found:
            raise CheckError(f"{path.name}: no '{name}' line")
    return found


# -----------------------------------------------------------------------------
# Router violations
# -----------------------------------------------------------------------------

DRC_LINE = re.compile(r"\s*(violation type:|srcs:|bbox =|congestion information:|comment:)")


def count_drc(report, log):
    violations = 0
    for line in read(report):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise CheckError(f"{report.name}: unparsed line '{line}'")
        if line.strip().startswith("violation type:"):
            violations += 1

    counts = [int(value) for value in re.findall(r"Number of violations = (\d+)", "\n".join(read(log)))]
    if not counts:
        raise CheckError(f"{log.name}: no router violation count")
    if counts[-1] != violations:
        raise CheckError(f"{log.name}: router count {counts[-1]} differs from {violations} in {report.name}")
    return violations


# -----------------------------------------------------------------------------
# Final report of the flow
# -----------------------------------------------------------------------------

FINISH_SECTIONS = {
    "finish report_worst_slack": re.compile(r"worst slack (max) ([-\d.]+)$"),
    "finish setup_violation_count": re.compile(r"(setup) violation count (\d+)$"),
    "finish hold_violation_count": re.compile(r"(hold) violation count (\d+)$"),
}


def parse_finish(path):
    sections = {}
    title = None
    lines = read(path)
    for index, line in enumerate(lines):
        if line.startswith("=====") and index + 1 < len(lines):
            title = lines[index + 1].strip()
            sections[title] = []
        elif title and not line.startswith("-----") and line.strip() and line.strip() != title:
            sections[title].append(line.strip())

    values = {}
    for title, pattern in FINISH_SECTIONS.items():
        if title not in sections:
            raise CheckError(f"{path.name}: no section '{title}'")
        for line in sections[title]:
            match = pattern.match(line)
            if not match:
                raise CheckError(f"{path.name}: unparsed line '{line}' in '{title}'")
            values[match.group(1)] = float(match.group(2))
    for key in ("max", "setup", "hold"):
        if key not in values:
            raise CheckError(f"{path.name}: no '{key}' value")
    return values


# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------


def check(reports, logs):
    corners = parse_corners(reports / "6_corners.rpt")
    drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    finish = parse_finish(reports / "6_finish.rpt")

    failures = []
    period = float(corners["clock core_clock"][1])
    if period != CLOCK_PERIOD:
        failures.append(f"clock period {period} ps, not {CLOCK_PERIOD}")

    nets, unrouted = (int(value) for value in corners["nets"])
    if unrouted:
        failures.append(f"{unrouted} of {nets} nets unrouted")
    if drc:
        failures.append(f"{drc} router violations")

    setup = {}
    hold = {}
    for corner in CORNERS:
        setup[corner], hold[corner] = (float(value) for value in corners[f"corner {corner}"][1:])
        if setup[corner] < 0:
            failures.append(f"setup slack {setup[corner]} ps at {corner}")
        if hold[corner] < 0:
            failures.append(f"hold slack {hold[corner]} ps at {corner}")

    # The flow reports the worst setup slack over all corners, which must match ours
    if abs(finish["max"] - min(setup.values())) > 0.1:
        failures.append("worst slack of the final report differs from the corner report")
    if (finish["setup"] > 0) != (min(setup.values()) < 0) or (finish["hold"] > 0) != (min(hold.values()) < 0):
        failures.append("violation counts of the final report disagree with the corner slack")

    cells = corners["cells"]
    macros = corners["macros"]
    print(f"{corners['design'][0]}: cells {cells[0]} area {cells[1]} um2, macros {macros[0]} area {macros[1]} um2, "
          f"die {corners['die'][0]} x {corners['die'][1]} um")
    for corner in CORNERS:
        print(f"  {corner}: setup {setup[corner]:.1f} ps, hold {hold[corner]:.1f} ps")
    print(f"  router violations {drc}, unrouted nets {unrouted} of {nets}")
    for failure in failures:
        print(f"  FAIL {failure}")
    print("  PASS" if not failures else "  FAILED")
    return not failures


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_check.py REPORT_DIR LOG_DIR")
    try:
        passed = check(Path(sys.argv[1]), Path(sys.argv[2]))
    except CheckError as error:
        print(f"pnr_check: {error}")
        passed = False
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
