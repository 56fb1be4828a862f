#!/usr/bin/env python3
"""Print the figures of a synthesized netlist's timing report."""

import re
import sys
from pathlib import Path

PATHS_LISTED = 10
SEQUENTIAL = re.compile(r"DFF|fakeram|ASYNC")


def fail(message):
    print(f"synth timing: {message}", file=sys.stderr)
    sys.exit(1)


def field(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        fail(f"report has no {name} line")
    return match.group(1)


def paths(text):
    found = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.split("\n", 1)[0].split(" (")[0]
        end = field(block, r"^Endpoint: (\S+)", "endpoint")
        slack = float(field(block, r"^\s+(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", "slack"))
        arrival = block.split("data arrival time")[0]
        cells = re.findall(r"^\s+\d+\s+[\d.]+\s+[\d.]+ [v^] \S+/\S+ \((\w+)\)$", arrival,
                           re.MULTILINE)
        levels = sum(1 for cell in cells if not SEQUENTIAL.match(cell))
        found.append((slack, start, end, levels))
    return found


def main():
    if len(sys.argv) != 2:
        fail("usage: timing_summary.py REPORT")
    report = Path(sys.argv[1])
    if not report.is_file():
        fail(f"{report} is missing")
    text = report.read_text()

    cells = int(field(text, r"^cells (\d+)$", "cells"))
    area = float(field(text, r"^area ([\d.]+)$", "area"))
    macros = int(field(text, r"^macros (\d+)$", "macros"))
    if "section unbuffered" not in text or "section buffered" not in text:
        fail("report lacks the unbuffered or the buffered section")
    unbuffered, buffered = text.split("section buffered", 1)
    if "section reset outputs" not in buffered:
        fail("report lacks the reset outputs section")
    buffered, reset = buffered.split("section reset outputs", 1)
    raw_worst = float(field(unbuffered, r"^worst slack max (-?[\d.]+)$", "unbuffered worst slack"))
    raw_tns = float(field(unbuffered, r"^tns max (-?[\d.]+)$", "unbuffered total negative slack"))
    trees = int(field(buffered, r"^trees (\d+)$", "buffer tree count"))
    worst = float(field(buffered, r"^worst slack max (-?[\d.]+)$", "worst slack"))
    tns = float(field(buffered, r"^tns max (-?[\d.]+)$", "total negative slack"))
    found = paths(buffered)
    if not found:
        fail("report has no paths")
    if cells == 0:
        fail("netlist has no cells")
    if abs(found[0][0] - worst) > 0.1:
        fail(f"worst slack {worst} does not match the first path ({found[0][0]})")
    reset_paths = paths(reset)
    if not reset_paths:
        fail("no timed path from rst_n to an output")

    print(f"cells            {cells}")
    print(f"area             {area:.1f} um2")
    print(f"macros           {macros}")
    print(f"unbuffered       worst slack {raw_worst:.1f} ps, total negative {raw_tns:.1f} ps")
    print(f"buffer trees     {trees} nets")
    print(f"worst slack      {worst:.1f} ps")
    print(f"total negative   {tns:.1f} ps")
    print(f"worst path       {found[0][1]} -> {found[0][2]}, {found[0][3]} levels")
    print(f"reset to output  worst slack {reset_paths[0][0]:.1f} ps, {reset_paths[0][2]}, "
          f"{reset_paths[0][3]} levels")
    print("worst endpoints (slack ps, levels, start -> end):")
    for slack, start, end, levels in found[:PATHS_LISTED]:
        print(f"  {slack:9.1f} {levels:3d}  {start} -> {end}")
    if worst < 0:
        fail(f"setup slack is negative ({worst:.1f} ps)")
    if reset_paths[0][0] < 0:
        fail(f"setup slack from rst_n to an output is negative ({reset_paths[0][0]:.1f} ps)")


if __name__ == "__main__":
    main()
