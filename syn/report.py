#!/usr/bin/env python3
"""Print cells, area, macros and the worst setup path of every synthesized unit."""

import json
import re
import sys
from pathlib import Path


def fail(message):
    print(f"synth: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def match(pattern, text, path):
    found = re.search(pattern, text, re.MULTILINE)
    if not found:
        fail(f"no match for '{pattern}' in {path}")
    return found.group(1)


def unit_row(build, unit):
    directory = build / unit
    stat_path = directory / "stat.json"
    design = json.loads(read(stat_path)).get("design")
    if not design or "num_cells_by_type" not in design or "area" not in design:
        fail(f"no design totals in {stat_path}")
    cells = 0
    macros = 0
    for cell, count in design["num_cells_by_type"].items():
        if cell.startswith(("fakeram", "fakeregfile")):
            macros += count
        elif cell.endswith("_ASAP7_75t_R"):
            cells += count
        elif not cell.startswith("rvm_"):
            fail(f"unmapped cell {cell} in {stat_path}")

    slack_path = directory / "worst_slack.rpt"
    slack = float(match(r"^worst slack max (-?[0-9.]+)$", read(slack_path), slack_path))
    path_path = directory / "worst_path.rpt"
    path_text = read(path_path)
    arrival = float(match(r"^\s*(-?[0-9.]+)\s+data arrival time$", path_text, path_path))
    # flops are named after the net they drive, followed by their generic cell type
    start = match(r"^Startpoint: (\S+)", path_text, path_path).split("$_")[0]
    end = match(r"^Endpoint: (\S+)", path_text, path_path).split("$_")[0]
    return [unit, str(cells), f"{float(design['area']):.0f}", str(macros), f"{slack:.0f}",
            f"{arrival:.0f}", start, end]


def main():
    if len(sys.argv) < 3:
        fail("usage: report.py BUILD UNIT...")
    build = Path(sys.argv[1])
    header = ["unit", "cells", "area um2", "macros", "slack ps", "arrival ps", "start", "end"]
    units = sys.argv[2:]
    rows = [header] + [unit_row(build, unit) for unit in units]
    widths = [max(len(row[i]) for row in rows) for i in range(len(header))]
    for row in rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())
    if "rvm_l2_atomic" in units:
        loop_path = build / "rvm_l2_atomic" / "fp32_loop.rpt"
        loop_text = read(loop_path)
        arrival = float(match(r"^\s*(-?[0-9.]+)\s+data arrival time$", loop_text, loop_path))
        setup = float(match(r"^\s*(-?[0-9.]+)\s+[0-9.]+\s+library setup time$", loop_text, loop_path))
        print(f"fp32 loop of rvm_l2_atomic: {arrival + abs(setup):.0f} ps including setup")


if __name__ == "__main__":
    main()
