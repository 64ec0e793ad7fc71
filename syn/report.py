#!/usr/bin/env python3
"""Print cells, area, macros and the worst setup path of every synthesized unit, time the
connections between units, and fail on negative slack."""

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


# Connections between units. The top only wires units together, apart from a few gates in its
# assigns, which are charged this much.
TOP = Path("rtl/rvm_mss.sv")
GLUE_PS = 60.0
UNCONSTRAINED = 1e20
SKIPPED_SIGNALS = {"clk", "rst_n", "rst_n_sync"}


def bus_of(name):
    return name.split("[")[0]


def read_ports(path):
    """Worst slack per port bus, and per pair of buses joined by a path through the unit."""
    clock = None
    ports = {}
    throughs = {}
    for line in read(path).splitlines():
        fields = line.split()
        if fields[0] == "clock" and len(fields) == 3:
            clock = (float(fields[1]), float(fields[2]))
        elif fields[0] in ("input", "output") and len(fields) == 3:
            direction, slack = fields[0], float(fields[2])
            bus = bus_of(fields[1])
            if ports.get(bus, (direction,))[0] not in (direction, "unused"):
                fail(f"port {bus} has bits of both directions in {path}")
            worst = min(slack, ports.get(bus, (direction, UNCONSTRAINED * 10))[1])
            ports[bus] = (direction, worst)
        elif fields[0] == "unused" and len(fields) == 2:
            ports.setdefault(bus_of(fields[1]), ("unused", UNCONSTRAINED * 10))
        elif fields[0] == "through" and len(fields) == 4:
            key = (fields[1], bus_of(fields[2]))
            throughs[key] = min(float(fields[3]), throughs.get(key, UNCONSTRAINED * 10))
        else:
            fail(f"unparsed line '{line}' in {path}")
    if clock is None:
        fail(f"no clock line in {path}")
    return clock, ports, throughs


def identifiers(expression):
    """Signal names of an expression, without fields, casts, constants or loop indices."""
    expression = re.sub(r"\.\w+", "", expression)
    names = re.findall(r"(?<!')\b([a-z][a-z0-9_]*)\b(?!\s*')", expression)
    return [name for name in names if name not in ("sm", "slice", "port")]


def read_top():
    """Each top signal with the unit ports on it, and the signals that feed each assign."""
    text = re.sub(r"//.*", "", read(TOP))
    # the assertions and their bookkeeping are not part of the netlist
    text = re.sub(r"`ifndef SYNTHESIS.*?`endif", "", text, flags=re.DOTALL)
    signals = {}
    for module, body in re.findall(r"^\s*(rvm_\w+)\s*(?:#\s*\(.*?\))?\s*u_\w+\s*\((.*?)\);",
                                   text, re.MULTILINE | re.DOTALL):
        for port, expression in re.findall(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", body):
            names = identifiers(expression)
            if names and names[0] not in SKIPPED_SIGNALS:
                signals.setdefault(names[0], []).append((module, port))
    header = text[:text.index(");")]
    top_inputs = set(re.findall(r"^\s*input\b.*?(\w+)\s*(?:\[[^\]]*\]\s*)*,?\s*$", header, re.MULTILINE))
    top_outputs = set(re.findall(r"^\s*output\b.*?(\w+)\s*(?:\[[^\]]*\]\s*)*,?\s*$", header, re.MULTILINE))
    glue = {}
    for left, right in re.findall(r"^\s*assign\s+(.+?)\s*=\s*(.+?);", text, re.MULTILINE):
        target = identifiers(left)[0]
        glue[target] = identifiers(right)
    return signals, glue, top_inputs, top_outputs


def check_connections(build, units):
    """Time every connection between units from their port slacks and print the worst ones."""
    signals, glue, top_inputs, top_outputs = read_top()
    modules = {module for ends in signals.values() for module, _ in ends}
    missing = sorted(modules - {"rvm_reset_sync"} - set(units))
    if missing:
        print(f"connections: not checked, because {', '.join(missing)} was not synthesized")
        return None
    clock = None
    ports = {}
    throughs = {}
    for module in sorted(modules - {"rvm_reset_sync"}):
        unit_clock, ports[module], throughs[module] = read_ports(build / module / "ports.rpt")
        if clock not in (None, unit_clock):
            fail(f"{module} was timed with another clock")
        clock = unit_clock
    period, uncertainty = clock
    side = period / 2 - uncertainty

    def direction(module, port):
        if port not in ports[module]:
            fail(f"no port {port} of {module} in its ports.rpt")
        return ports[module][port][0]

    # receivers of each signal, through the top's assigns
    receivers = {}
    for signal, ends in signals.items():
        receivers[signal] = [(module, port, 0.0) for module, port in ends
                             if direction(module, port) == "input"]
    for target, sources in glue.items():
        for source in sources:
            receivers.setdefault(source, []).extend(
                (module, port, GLUE_PS) for module, port, _ in receivers.get(target, []))

    # the ports of the top keep a quarter period outside, as a unit's ports do
    def in_slack_of(module, port):
        return side if module == "top" else ports[module][port][1]

    for signal in top_outputs:
        receivers.setdefault(signal, []).append(("top", signal, 0.0))

    results = []

    def follow(route, slack_sum, glue_sum, signal, depth, crossed):
        if depth > 8:
            fail(f"path through more than eight units from {route[0]}")
        for module, port, glue_ps in receivers.get(signal, []):
            in_slack = in_slack_of(module, port)
            hops = route + [f"{module}.{port}"]
            # a route that joins no two units is timed by the unit checks alone
            joins = crossed or (module != "top" and not route[-1].startswith("top."))
            if in_slack < UNCONSTRAINED and joins:
                # each unit's check charged every connection of the route a quarter period on
                # each side and the uncertainty, so side is taken off once per connection
                total = slack_sum + in_slack - (depth + 1) * side - glue_sum - glue_ps
                results.append((total, " -> ".join(hops)))
            if module == "top":
                continue
            for (start, end), through_slack in throughs[module].items():
                if start != port:
                    continue
                for next_signal, ends in signals.items():
                    if (module, end) in ends:
                        follow(hops + [f"{module}.{end}"], slack_sum + through_slack,
                               glue_sum + glue_ps, next_signal, depth + 1, joins)

    for signal in top_inputs:
        follow([f"top.{signal}"], side, 0.0, signal, 0, False)
    for signal, ends in signals.items():
        for module, port in ends:
            out_slack = ports[module][port][1]
            if direction(module, port) == "output" and out_slack < UNCONSTRAINED:
                follow([f"{module}.{port}"], out_slack, 0.0, signal, 0, False)

    if not results:
        fail("no connection between units was timed")
    results.sort()
    print(f"connections between units, {len(results)} timed, worst first:")
    for total, route in results[:10]:
        print(f"  {total:7.0f} ps  {route}")
    return results[0][0] >= 0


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
    failed = [row[0] for row in rows[1:] if float(row[4]) < 0]
    connections = check_connections(build, units)
    if connections is False:
        failed.append("a connection between units")
    if failed:
        fail(f"negative setup slack in {', '.join(failed)}")
    if connections is None:
        fail("connections between units not checked")


if __name__ == "__main__":
    main()
