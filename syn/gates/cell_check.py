#!/usr/bin/env python3
"""Bench comparing syn/gates/asap7_seq_cells.v with the platform's models of the same cells.

usage: cell_check.py LIBRARY_MODEL OWN_MODEL OUTPUT_DIR
Writes OUTPUT_DIR/own_cells.v (the own models renamed with the suffix _own) and
OUTPUT_DIR/rvm_gates_cell_check.v, to be run in Icarus with the platform's models.
"""

import re
import sys
from pathlib import Path

STEPS = 40000
# pins other than the clock are set to 0 with these odds when picked
LOW_ODDS = {"RESETN": 0.2, "SETN": 0.2}
INPUTS = ["CLK", "D", "SE", "SI", "ENA", "RESETN", "SETN"]
# own copies per cell that start from random register values, beside one that starts unknown
RANDOM_STARTS = 4


def headers(text):
    cells = {}
    for found in re.finditer(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", text, re.MULTILINE | re.DOTALL):
        name, ports, body = found.groups()
        ansi = re.findall(r"\b(input|output)\s+(?:reg\s+|wire\s+)?(\w+)", ports)
        if ansi:
            directions = {port: direction for direction, port in ansi}
        else:
            directions = {}
            for direction, names in re.findall(r"^\s*(input|output)\s+([^;]+);", body, re.MULTILINE):
                for port in names.split(","):
                    directions[port.strip()] = direction
            for port in ports.split(","):
                if port.strip() not in directions:
                    raise SystemExit(f"{name}: no direction for port {port.strip()}")
        cells[name] = directions
    declared = re.findall(r"^\s*module\s+(\w+)", text, re.MULTILINE)
    if sorted(declared) != sorted(cells):
        raise SystemExit(f"modules not parsed: {sorted(set(declared) - set(cells))}")
    return cells


def registers(text):
    """Register names of each module, from `output reg` ports and `reg` declarations."""
    found = {}
    for module in re.finditer(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", text, re.MULTILINE | re.DOTALL):
        name, ports, body = module.groups()
        names = re.findall(r"\boutput\s+reg\s+(\w+)", ports)
        names += re.findall(r"^\s*reg\s+(\w+)\s*;", body, re.MULTILINE)
        found[name] = names
    return found


def main():
    if len(sys.argv) != 4:
        raise SystemExit(__doc__)
    library = headers(Path(sys.argv[1]).read_text())
    own_text = Path(sys.argv[2]).read_text()
    own = headers(own_text)
    own_registers = registers(own_text)
    out = Path(sys.argv[3])

    missing = sorted(set(library) - set(own))
    extra = sorted(set(own) - set(library))
    if missing or extra:
        raise SystemExit(f"cell models differ from the library: missing {missing}, not in the library {extra}")
    for name, ports in library.items():
        if ports != own[name]:
            raise SystemExit(f"{name}: ports {own[name]} differ from the library's {ports}")
        unknown = [port for port, direction in ports.items() if direction == "input" and port not in INPUTS]
        if unknown:
            raise SystemExit(f"{name}: no stimulus for inputs {unknown}")

    names = sorted(library)
    renamed = own_text
    for name in names:
        renamed = re.sub(rf"\b{name}\b", f"{name}_own", renamed)
    (out / "own_cells.v").write_text(renamed)

    lines = ["`timescale 1ns / 10ps", "", "module rvm_gates_cell_check;", ""]
    # declared values start the inputs without an edge, so no model is woken before the first step
    lines += [f"  reg {pin} = 1'b{1 if pin in LOW_ODDS else 0};" for pin in INPUTS]
    lines += [
        "  integer step;",
        "  integer pick;",
        "  integer seed;",
        "  integer first_seed;",
        "  integer failures;",
        "  integer together;",
        "  integer same_step = 0;",
        "",
    ]

    checks = []
    copies = 1 + RANDOM_STARTS
    for index, name in enumerate(names):
        outputs = [port for port, direction in library[name].items() if direction == "output"]
        connections = ", ".join(f".{port}({port})" for port, direction in library[name].items() if direction == "input")
        for port in outputs:
            lines.append(f"  wire library_{index}_{port};")
            for copy in range(copies):
                lines.append(f"  wire own_{index}_{copy}_{port};")
        lines.append(f"  integer compared_{index} = 0;")
        lines.append(f"  integer toggles_{index} = 0;")
        library_outputs = ", ".join(f".{port}(library_{index}_{port})" for port in outputs)
        lines.append(f"  {name} library_{index} ({library_outputs}, {connections});")
        for copy in range(copies):
            own_outputs = ", ".join(f".{port}(own_{index}_{copy}_{port})" for port in outputs)
            lines.append(f"  {name}_own own_{index}_{copy} ({own_outputs}, {connections});")
        lines.append("")
        checks.append((index, name, outputs))
    lines += [
        "  task automatic compare;",
        "    begin",
    ]
    for index, name, outputs in checks:
        for port in outputs:
            lines += [
                f"      if (library_{index}_{port} === 1'b0 || library_{index}_{port} === 1'b1) begin",
                f"        compared_{index} = compared_{index} + 1;",
            ]
            for copy in range(copies):
                lines += [
                    f"        if (own_{index}_{copy}_{port} !== library_{index}_{port}) begin",
                    "          failures = failures + 1;",
                    "          if (failures <= 20)",
                    f"            $display(\"cells: {name} {port} of copy {copy} is %b, library %b, at step %0d with "
                    + " ".join(f"{pin}=%b" for pin in INPUTS)
                    + f"\", own_{index}_{copy}_{port}, library_{index}_{port}, step, {', '.join(INPUTS)});",
                    "        end",
                ]
            lines.append("      end")
    lines += ["    end", "  endtask", ""]

    for index, name, outputs in checks:
        for port in outputs:
            lines.append(f"  always @(library_{index}_{port}) toggles_{index} = toggles_{index} + 1;")
    lines.append("")

    # The first step is a rising clock edge from the start state, and after it one input changes
    # per step. In a step that moves the clock and RESETN or SETN together, the second change waits
    # behind #0, so both models take the two edges in the same order.
    lines += [
        "  initial begin",
        "    failures = 0;",
        "    seed = 1;",
        "    if (!$value$plusargs(\"seed=%d\", seed)) seed = 1;",
        "    first_seed = seed;",
    ]
    for index, name, outputs in checks:
        for copy in range(1, copies):
            for register in own_registers[name]:
                lines.append(f"    own_{index}_{copy}.{register} = $random(seed);")
    lines += [
        "    #1;",
        f"    for (step = 0; step < {STEPS}; step = step + 1) begin",
        "      pick = $unsigned($random(seed)) % 14;",
        "      if (step == 0) pick = 11;",
        "      case (pick)",
    ]
    others = [pin for pin in INPUTS if pin != "CLK"]
    for number, pin in enumerate(others):
        if pin in LOW_ODDS:
            threshold = int(LOW_ODDS[pin] * 100)
            lines.append(f"        {number}: {pin} = ($unsigned($random(seed)) % 100) >= {threshold};")
        else:
            lines.append(f"        {number}: {pin} = $random(seed);")
    asynchronous = list(LOW_ODDS)
    lines += [
        "        12, 13: begin",
        f"          together = $unsigned($random(seed)) % {len(asynchronous)};",
        "          if (pick == 12) begin",
        "            CLK = !CLK;",
        "            #0;",
        "          end",
        "          case (together)",
    ]
    lines += [f"            {number}: {pin} = !{pin};" for number, pin in enumerate(asynchronous)]
    lines += [
        "          endcase",
        "          if (pick == 13) begin",
        "            #0;",
        "            CLK = !CLK;",
        "          end",
        "          same_step = same_step + 1;",
        "        end",
        "        default: CLK = !CLK;",
        "      endcase",
        "      #1;",
        "      compare;",
        "    end",
    ]
    for index, name, outputs in checks:
        lines += [
            f"    if (compared_{index} < {STEPS * 9 // 10} * {len(outputs)} || toggles_{index} < 200) begin",
            f"      $display(\"cells: {name} compared at %0d steps with %0d output changes, too few\", "
            f"compared_{index}, toggles_{index});",
            "      failures = failures + 1;",
            "    end",
        ]
    lines += [
        f"    if (failures == 0) $display(\"cells: PASS {len(names)} cells, {copies} own copies each, {STEPS} steps, "
        "%0d with the clock and an asynchronous pin together, seed %0d\", same_step, first_seed);",
        "    else $display(\"cells: FAIL %0d mismatches\", failures);",
        "    $finish;",
        "  end",
        "",
        "endmodule",
        "",
    ]
    (out / "rvm_gates_cell_check.v").write_text("\n".join(lines))


if __name__ == "__main__":
    main()
