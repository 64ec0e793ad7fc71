#!/usr/bin/env python3
"""Print the layout figures of every block and fail on any violation or missing figure."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "macros", "area", "routed_nets", "unrouted_nets", "untimed_ports"] + [
    f"{corner}_{check}_{kind}" for corner in CORNERS for check in ("setup", "hold")
    for kind in ("slack", "tns")]

# slack above this is the value that the timer gives when no path is constrained
UNCONSTRAINED = 1e20


def read_figures(path):
    """Read the block report written by report.tcl, one name and number a line."""
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        found = re.fullmatch(r"(\w+) (-?[0-9.]+(?:e[+-]?[0-9]+)?)", line.strip())
        if not found:
            raise ValueError(f"unparsed line '{line}' in {path}")
        figures[found.group(1)] = float(found.group(2))
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ValueError(f"no {', '.join(missing)} in {path}")
    return figures


def read_drc(log_path):
    """Take the violation count of the router's last iteration from its log."""
    if not log_path.is_file():
        raise ValueError(f"missing log {log_path}")
    counts = re.findall(r"Number of violations = ([0-9]+)", log_path.read_text())
    if not counts:
        raise ValueError(f"no violation count in {log_path}")
    return int(counts[-1])


def read_latency(path):
    """Take the earliest and latest clock arrival at a flop from a clock latency report."""
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    found = re.search(r"^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$", path.read_text(), re.MULTILINE)
    if not found:
        raise ValueError(f"no latency line in {path}")
    return float(found.group(1)), float(found.group(2))


def block_row(build, block):
    base = Path("asap7") / block / "base"
    report = build / "reports" / base / "6_block.rpt"
    route_log = build / "logs" / base / "5_2_route.log"
    netlist = build / "results" / base / "6_final.v"
    figures = read_figures(report)
    drc = read_drc(route_log)
    # a report left from an earlier layout of the block is older than the new route or netlist
    if not netlist.is_file():
        raise ValueError(f"missing netlist {netlist}")
    if report.stat().st_mtime < max(route_log.stat().st_mtime, netlist.stat().st_mtime):
        raise ValueError(f"{report} is older than the route log or the netlist, so the layout "
                         "has not finished")
    # a block without flops has no clock tree (reports before the flop count have flops)
    if figures.get("flops", 1) == 0:
        arrivals = {corner: None for corner in CORNERS}
    else:
        arrivals = {corner: read_latency(build / "reports" / base / f"6_{corner}_latency.rpt")
                    for corner in CORNERS}
    faults = []
    # a port without its delays, or an end point without a clock, drops out of the slacks
    if figures["untimed_ports"] > 0:
        faults.append(f"{figures['untimed_ports']:.0f} ports or end points not timed, "
                      f"see {build / 'reports' / base / '6_check_setup.rpt'}")
    if figures["unrouted_nets"] > 0:
        faults.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["routed_nets"] == 0:
        faults.append("no routed net")
    if drc > 0:
        faults.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{corner}_{check}_slack"]
            if slack >= UNCONSTRAINED:
                faults.append(f"no constrained {check} path at {corner}")
            elif slack < 0:
                faults.append(f"{check} slack {slack:.1f} ps at {corner}")
    row = [block, f"{figures['cells']:.0f}", f"{figures['macros']:.0f}", f"{figures['area']:.0f}",
           f"{figures['routed_nets']:.0f}", f"{figures['unrouted_nets']:.0f}", str(drc)]
    row += [f"{figures[f'{corner}_{check}_slack']:.1f}" for corner in CORNERS
            for check in ("setup", "hold")]
    row += ["no flops" if arrivals[corner] is None else
            f"{arrivals[corner][0]:.1f} to {arrivals[corner][1]:.1f}" for corner in CORNERS]
    return row, faults


def main():
    if len(sys.argv) < 3:
        print("usage: check.py BUILD BLOCK...", file=sys.stderr)
        return 1
    build = Path(sys.argv[1])
    header = ["block", "cells", "macros", "area um2", "routed", "unrouted", "DRC",
              "WC setup", "WC hold", "BC setup", "BC hold", "WC clock", "BC clock"]
    rows = [header]
    failed = False
    for block in sys.argv[2:]:
        try:
            row, faults = block_row(build, block)
        except ValueError as error:
            row, faults = [block] + ["-"] * (len(header) - 1), [str(error)]
        rows.append(row)
        for fault in faults:
            print(f"pnr: {block}: {fault}", file=sys.stderr)
            failed = True
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    print("pnr: failed" if failed else "pnr: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
