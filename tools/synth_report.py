#!/usr/bin/env python3
"""Summarize a synthesis run: worst slack and path, cells, area and macros."""

import re
import sys
from pathlib import Path

MACRO_PREFIX = "RM_IHPSG13_"


def fail(message):
    print(f"synth_report: {message}", file=sys.stderr)
    sys.exit(1)


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"{path} is missing or empty")
    return path.read_text()


def find(pattern, text, what):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"no {what} section")
    return match


def main():
    if len(sys.argv) != 2:
        fail("usage: synth_report.py BUILD_FOLDER")
    folder = Path(sys.argv[1])
    log = read(folder, "synth.log")
    results = read(folder, "results.rpt")
    estimate = read(folder, "estimate.rpt")
    paths = read(folder, "paths.rpt")
    cells = read(folder, "cells.rpt")
    sta = read(folder, "sta.rpt")

    # Read the layout estimate, which the tool builds for
    note = find(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)$", log,
                "FLOW-040 summary in synth.log")
    if "[FLOW-042]" in log:
        print("synth_report: the clock was out of reach (FLOW-042)")
    latest = find(r"^Path from (\S+) to (\S+): starts at [-\d.]+, arrives at ([-\d.]+), "
                  r"is needed at ([-\d.]+), slack ([-\d.]+)$", estimate, "latest path in estimate.rpt")
    estimate_slack = float(latest.group(5))

    # Read the ideal-clock timing with wires by fan-out
    checks_slack = float(find(r"^worst slack ([-\d.]+)$", results, "worst slack in results.rpt").group(1))
    checks_tns = float(find(r"^total negative slack ([-\d.]+)$", results, "negative slack in results.rpt").group(1))
    endpoint = find(r"^Endpoint (\S+), slack ([-\d.]+)$", paths, "endpoint in paths.rpt")
    startpoint = find(r"^Startpoint (\S+),", paths, "startpoint in paths.rpt")

    # Read the open static timer's view of the netlist, with pin loads only
    sta_setup = float(find(r"^worst setup slack ([-\d.]+)$", sta, "setup slack in sta.rpt").group(1))
    sta_tns = float(find(r"^total negative setup slack ([-\d.]+)$", sta, "negative slack in sta.rpt").group(1))
    sta_hold = float(find(r"^worst hold slack ([-\d.]+)$", sta, "hold slack in sta.rpt").group(1))
    sta_start = find(r"^Startpoint: (\S+)", sta, "startpoint in sta.rpt").group(1)
    sta_end = find(r"^Endpoint: (\S+)", sta, "endpoint in sta.rpt").group(1)

    # Count cells and macros
    total = find(r"^\s+(\d+)\s+([\d.]+) cells$", cells, "cell total in cells.rpt")
    macro_count, macro_area = 0, 0.0
    macro_lines = []
    for count, area, name in re.findall(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", cells, re.M):
        if name.startswith(MACRO_PREFIX):
            macro_count += int(count)
            macro_area += float(area)
            macro_lines.append(f"  {int(count):4d} x {name}  {float(area) / 1e6:.3f} mm2")
    if macro_count == 0:
        fail("no SRAM macros in cells.rpt")

    cell_count = int(total.group(1))
    total_area = float(total.group(2))
    summary = [
        f"worst setup slack (layout estimate): {estimate_slack:.3f} ns",
        f"  path: {latest.group(1)} -> {latest.group(2)}",
        f"  summary: {note.group(4)}",
        f"worst setup slack (ideal clock, wire load by fan-out, before repair): {checks_slack:.3f} ns, "
        f"total negative {checks_tns:.3f} ns",
        f"  path: {startpoint.group(1)} -> {endpoint.group(1)}",
        f"worst setup slack (netlist in OpenSTA, ideal clock, pin loads only): {sta_setup:.3f} ns, "
        f"total negative {sta_tns:.3f} ns, worst hold {sta_hold:.3f} ns before hold repair",
        f"  path: {sta_start} -> {sta_end}",
        f"cells: {cell_count} ({int(note.group(2))} registers), of which {macro_count} macros",
        f"standard cell area: {(total_area - macro_area) / 1e6:.3f} mm2",
        f"macro area: {macro_area / 1e6:.3f} mm2",
        *macro_lines,
        f"total area: {total_area / 1e6:.3f} mm2",
    ]
    text = "\n".join(summary) + "\n"
    (folder / "summary.txt").write_text(text)
    print(text, end="")
    if estimate_slack < 0:
        fail("the clock is missed by the layout estimate")
    if checks_slack < 0:
        fail("the clock is missed with wire loads by fan-out")
    if sta_setup < 0:
        fail("the clock is missed by static timing of the netlist")


if __name__ == "__main__":
    main()
