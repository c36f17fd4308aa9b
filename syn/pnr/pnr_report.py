#!/usr/bin/env python3
"""Layout summary of the routed top, and the check of its targets."""

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")

SLACK_LINE = re.compile(r"^slack (\S+) setup (-?\d+\.\d+) hold (-?\d+\.\d+)$")
NETS_LINE = re.compile(r"^nets (\d+) routed (\d+)$")
AREA_LINE = re.compile(r"^area core (\d+\.\d+) macros (\d+\.\d+) cells (\d+\.\d+)$")
UTILIZATION_LINE = re.compile(r"^utilization (\d+\.\d+)$")
DRC_START = re.compile(r"^\s*violation type:")


def fail(message):
    print(f"pnr_report: FAIL, {message}")
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def read_signoff(path):
    """Parse every line of the figures that the final report hook writes."""
    slacks = {}
    figures = {}
    for line in read_text(path):
        if match := SLACK_LINE.match(line):
            slacks[match[1]] = (float(match[2]), float(match[3]))
        elif match := NETS_LINE.match(line):
            figures["nets"] = int(match[1])
            figures["routed"] = int(match[2])
        elif match := AREA_LINE.match(line):
            figures["core_area"] = float(match[1])
            figures["macro_area"] = float(match[2])
            figures["cell_area"] = float(match[3])
        elif match := UTILIZATION_LINE.match(line):
            figures["utilization"] = float(match[1])
        else:
            fail(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        if corner not in slacks:
            fail(f"{path}: no slack at the {corner} corner")
    for key in ("nets", "core_area", "utilization"):
        if key not in figures:
            fail(f"{path}: no {key} figure")
    return slacks, figures


def count_drc(path):
    """Count the violations in the router's DRC report (empty when clean)."""
    lines = read_text(path)
    count = sum(1 for line in lines if DRC_START.match(line))
    if count == 0 and any(line.strip() for line in lines):
        fail(f"{path}: lines but no violation entries")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the flow")
    parser.add_argument("design", help="design nickname")
    args = parser.parse_args()

    reports = args.work / "reports" / PLATFORM / args.design / "base"
    results = args.work / "results" / PLATFORM / args.design / "base"
    print(f"pnr_report: reading {reports}")
    for name in ("6_final.odb", "6_final.v", "6_final.def"):
        if not (results / name).is_file():
            fail(f"{results / name} is missing")

    slacks, figures = read_signoff(reports / "6_signoff.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")

    misses = []
    print(f"  nets routed        {figures['routed']} of {figures['nets']}")
    if figures["routed"] != figures["nets"]:
        misses.append(f"{figures['nets'] - figures['routed']} nets unrouted")
    print(f"  router DRC         {drc} violations")
    if drc:
        misses.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        setup, hold = slacks[corner]
        print(f"  {corner:<5} corner       setup {setup:8.3f} ns, hold {hold:8.3f} ns")
        if setup < 0:
            misses.append(f"setup slack {setup:.3f} ns at the {corner} corner")
        if hold < 0:
            misses.append(f"hold slack {hold:.3f} ns at the {corner} corner")
    print(f"  core area          {figures['core_area'] / 1e6:.3f} mm2 "
          f"(macros {figures['macro_area'] / 1e6:.3f} mm2, "
          f"cells {figures['cell_area'] / 1e6:.3f} mm2)")
    print(f"  utilization        {figures['utilization']:.1f} %")

    if misses:
        for miss in misses:
            print(f"pnr_report: MISS, {miss}")
        fail(f"{len(misses)} layout targets missed")
    print("pnr_report: PASS, every net routed, no DRC violation, no negative slack")


if __name__ == "__main__":
    main()
