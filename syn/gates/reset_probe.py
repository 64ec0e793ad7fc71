#!/usr/bin/env python3
"""Reset probe: remove the reset of one flop at a time and count how often gates-reset fails.

usage: reset_probe.py BLOCK FOLDER [--only REGEX] [--sample N] -- VERILOG_MODEL...
The block is mapped as make gates-reset maps it (syn/gates/synth.tcl, with the environment of
that rule), once as it is and once per probed flop with the asynchronous reset of that one flop
bit removed before the flops are mapped. Each netlist runs the reset bench that block.py writes.
--only keeps the flops whose names match, and --sample spreads N flops evenly over those left.
The netlists are deliberately faulty copies, written to FOLDER only.
"""

import json
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SYNTH = ROOT / "syn" / "gates" / "synth.tcl"
BLOCK_PY = ROOT / "syn" / "pnr" / "block.py"
BENCH = [ROOT / "syn" / "gates" / "tb" / "rvm_gates_reset_seq.sv",
         ROOT / "syn" / "gates" / "tb" / "rvm_gates_known.sv"]
SIM_JOBS = int(os.environ.get("GATES_PROBE_JOBS", "2"))

RESET_FLOP = re.compile(r"\$_DFFE?_[NP]([NP])[01][NP]?_")
OTHER_ASYNC = re.compile(r"\$_(DFFSRE?|ALDFFE?|DLATCHSR|DLATCH_[NP][NP][01])_")


def split_script():
    """The mapping script up to the generic synthesis, and the mapping after it without the
    report and the netlist output."""
    lines = SYNTH.read_text().splitlines()
    marks = [index for index, line in enumerate(lines) if line.startswith("synth ")]
    outputs = [index for index, line in enumerate(lines) if line.startswith("write_verilog ")]
    if len(marks) != 1 or len(outputs) != 1:
        raise SystemExit(f"probe: {SYNTH} needs one synth and one write_verilog line")
    head = lines[:marks[0] + 1]
    tail = [line for line in lines[marks[0] + 1:outputs[0]] if not line.startswith("tee ")]
    return head, tail, lines[outputs[0]].split()[:-1]


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-c", str(script)], cwd=ROOT,
                            stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
    if result.returncode:
        raise SystemExit(f"probe: yosys failed, see {log}\n{result.stderr[-2000:]}")


def list_flops(block, folder, head):
    """Reset flop bits after the generic synthesis, by cell name and the net that they drive."""
    script = folder / "list.tcl"
    design = folder / "generic.json"
    script.write_text("\n".join(head + [
        "yosys rename -enumerate -pattern probe_flop_% {t:$_DFF_*} {t:$_DFFE_*}",
        f"write_json {design}"]) + "\n")
    yosys(script, folder / "list.log")
    module = json.loads(design.read_text())["modules"][block]
    names = {}
    for name, net in module["netnames"].items():
        if net["hide_name"]:
            continue
        for index, bit in enumerate(net["bits"]):
            label = name if len(net["bits"]) == 1 else f"{name}[{index}]"
            if bit not in names or len(label) < len(names[bit]):
                names[bit] = label
    flops = []
    for cell, body in module["cells"].items():
        if OTHER_ASYNC.fullmatch(body["type"]):
            raise SystemExit(f"probe: {block} has a {body['type']} cell ({cell}), which the probe "
                             "does not handle")
        found = RESET_FLOP.fullmatch(body["type"])
        if not found:
            continue
        bit = body["connections"]["Q"][0]
        inactive = "1'1" if found.group(1) == "N" else "1'0"
        flops.append((names.get(bit, cell), cell, inactive))
    design.unlink()
    return sorted(flops, key=lambda flop: natural(flop[0]))


def natural(text):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", text)]


def map_netlists(block, folder, head, tail, write, probed):
    """One yosys run: the netlist as it is, then one per probed flop."""
    lines = head + ["yosys rename -enumerate -pattern probe_flop_% {t:$_DFF_*} {t:$_DFFE_*}",
                    "design -save probe_generic"]
    runs = [("base", None, None)] + [(f"flop{number}", cell, inactive)
                                     for number, (_, cell, inactive) in probed]
    for name, cell, inactive in runs:
        lines.append("design -load probe_generic")
        if cell:
            lines += [f"connect -port {cell} R {inactive}", f"opt_dff {cell}"]
        lines += tail
        lines.append(" ".join(write + [str(folder / f"{name}.v")]))
    script = folder / "map.tcl"
    script.write_text("\n".join(lines) + "\n")
    yosys(script, folder / "map.log")
    return [name for name, _, _ in runs]


def simulate(block, folder, name, models):
    run = folder / name
    run.mkdir(exist_ok=True)
    build = subprocess.run(["iverilog", "-g2012", "-o", str(run / "sim"), "-s", f"{block}_reset_tb",
                            *map(str, BENCH), str(folder / "bench.sv"), str(folder / f"{name}.v"),
                            *models], cwd=ROOT, capture_output=True, text=True)
    if build.returncode:
        (run / "build.log").write_text(build.stdout + build.stderr)
        return "error", "build failed"
    try:
        result = subprocess.run(["vvp", "-n", str(run / "sim")], cwd=ROOT, capture_output=True,
                                text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return "error", "time-out"
    (run / "run.log").write_text(result.stdout + result.stderr)
    (run / "sim").unlink()
    if re.search(rf"^reset-x: {block} PASS", result.stdout, re.MULTILINE):
        return "missed", ""
    if re.search(rf"^reset-x: {block} FAIL", result.stdout, re.MULTILINE):
        first = next((line for line in result.stdout.splitlines()
                      if line.startswith("reset-x: ") and " is " in line), "")
        return "caught", first[len("reset-x: "):]
    return "error", "no result line"


def main():
    arguments = sys.argv[1:]
    if "--" not in arguments or arguments.index("--") < 2:
        raise SystemExit(__doc__)
    models = arguments[arguments.index("--") + 1:]
    options = arguments[:arguments.index("--")]
    block, folder = options[0], Path(options[1]).resolve()
    sample = int(options[options.index("--sample") + 1]) if "--sample" in options else 0
    only = re.compile(options[options.index("--only") + 1] if "--only" in options else "")
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("flop*.v"):
        stale.unlink()

    wrapper = folder / f"{block}_wrapper.sv"
    subprocess.run([sys.executable, str(BLOCK_PY), "wrapper", block, str(wrapper)], check=True)
    os.environ.update(GATES_TOP=block, GATES_WRAPPER=str(wrapper),
                      GATES_NETLIST=str(folder / "base.v"))
    head, tail, write = split_script()
    flops = list_flops(block, folder, head)
    if not flops:
        raise SystemExit(f"probe: {block} has no flop with a reset")

    # an even spread over the flops in name order
    numbered = [(number, flop) for number, flop in enumerate(flops) if only.search(flop[0])]
    if not numbered:
        raise SystemExit(f"probe: no flop of {block} matches {only.pattern}")
    if 0 < sample < len(numbered):
        numbered = [numbered[index * len(numbered) // sample] for index in range(sample)]
    names = map_netlists(block, folder, head, tail, write,
                         [(number, flop) for number, flop in numbered])
    subprocess.run([sys.executable, str(BLOCK_PY), "reset", block, str(folder / "base.v"),
                    str(folder / "bench.sv")], check=True)

    with ThreadPoolExecutor(SIM_JOBS) as pool:
        results = list(pool.map(lambda name: simulate(block, folder, name, models), names))
    base, probed = results[0], results[1:]
    lines = ["base passes" if base[0] == "missed" else f"base fails: {base[0]} {base[1]}"]
    for (number, (flop, _, _)), (verdict, detail) in zip(numbered, probed):
        lines.append(f"{verdict} flop{number} {flop}{': ' + detail if detail else ''}")
    caught = sum(verdict == "caught" for verdict, _ in probed)
    errors = sum(verdict == "error" for verdict, _ in probed)
    summary = (f"probe: {block} caught {caught} of {len(probed)} flops without reset "
               f"({len(flops)} reset flops in the block)")
    if errors:
        summary += f", {errors} did not run"
    (folder / "probe.txt").write_text("\n".join(lines + [summary]) + "\n")
    print("\n".join(line for line in lines if not line.startswith("caught")))
    print(summary)
    if base[0] != "missed":
        print(f"probe: {block} FAIL, the netlist without a fault does not pass ({base[1]})")
        return 1
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
