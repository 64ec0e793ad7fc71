#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with eqy, or with --identical show that
Yosys elaborates the mutant and the design to the same netlist, or with --sequential prove with
eqy and abc pdr that the mutant's outputs equal the design's in every cycle after a reset."""
import json
import pathlib
import re
import subprocess
import sys

from run import mutate

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants/eqy"

SECTION = """[{name}]
read_slang -DSYNTHESIS --unroll-limit 100000 {files} --top {top}
prep -top {top}
memory_map
opt_clean

"""


IDENTITY = """read_slang -DSYNTHESIS --unroll-limit 100000 {files} --top {top}
prep -top {top} -flatten
opt -full
clean -purge
rename -enumerate
write_rtlil {out}
"""


# Each side is read and reset on its own: one cycle of reset leaves the register values that
# become the init values, and rst_n stays free after it. Only the ports are matched, so eqy keeps
# the module in partitions that hold its registers, and abc pdr proves each from that state.
RESET = """[{name}]
read_slang -DSYNTHESIS --unroll-limit 100000 {files} --top {top}
prep -top {top}
async2sync
dffunmap
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
memory_map
opt_clean

"""


PORTS = """read_slang -DSYNTHESIS --unroll-limit 100000 {files} --top {top}
prep -top {top}
write_json {out}
"""


def ports(work, files, top):
    script = work / "ports.ys"
    out = work / "ports.json"
    script.write_text(PORTS.format(files=files, top=top, out=out))
    subprocess.run(["yosys", "-q", "-s", str(script)], cwd=work, check=True)
    return list(json.loads(out.read_text())["modules"][top]["ports"])


def sequential(work, gold_files, gate_files, top):
    """Unbounded proof by eqy that no input sequence after reset tells the mutant from the design."""
    config = work / "sequential.eqy"
    config.write_text(RESET.format(name="gold", files=gold_files, top=top)
                      + RESET.format(name="gate", files=gate_files, top=top)
                      + "[match *]\nnodefault\n"
                      + "".join(f"gold-match {port}\n" for port in ports(work, gold_files, top))
                      + "\n[strategy pdr]\nuse sby\nxprop off\nengine abc pdr\n")
    result = subprocess.run(["eqy", "-f", str(config), "-d", str(work / "sequential")], cwd=work)
    return result.returncode == 0


def elaborate(work, name, files, top):
    """Elaborated netlist of one side, without source locations."""
    script = work / f"{name}.ys"
    out = work / f"{name}.il"
    script.write_text(IDENTITY.format(files=files, top=top, out=out))
    subprocess.run(["yosys", "-q", "-s", str(script)], cwd=work, check=True)
    return [line for line in out.read_text().splitlines()
            if not re.match(r"\s*attribute \\src ", line)]


def main():
    identical = "--identical" in sys.argv[1:]
    ident = next(arg for arg in sys.argv[1:] if not arg.startswith("--"))
    row = next(line.split("\t") for line in TABLE.read_text().splitlines()[1:]
               if line.split("\t")[0] == ident)
    _, file_name, number, _, old, new, _ = row
    work = WORK / ident
    work.mkdir(parents=True, exist_ok=True)
    mutated = mutate((ROOT / file_name).read_text(), number, old, new)
    if mutated is None:
        sys.exit(f"{ident}: line gone")
    gate = work / pathlib.Path(file_name).name
    gate.write_text(mutated)
    top = pathlib.Path(file_name).stem
    listed = [ROOT / name for name in (ROOT / "rtl/rvm_mss.f").read_text().split()]
    gold_files = " ".join(str(path) for path in listed)
    gate_files = " ".join(str(gate if path == ROOT / file_name else path) for path in listed)
    if "--sequential" in sys.argv[1:]:
        proved = sequential(work, gold_files, gate_files, top)
        print(f"{ident}: {'equivalent from reset' if proved else 'not proved'}")
        sys.exit(0 if proved else 1)
    if identical:
        same = elaborate(work, "gold", gold_files, top) == elaborate(work, "gate", gate_files, top)
        print(f"{ident}: {'identical netlists' if same else 'netlists differ'}")
        sys.exit(0 if same else 1)
    config = work / f"{ident}.eqy"
    config.write_text(SECTION.format(name="gold", files=gold_files, top=top)
                      + SECTION.format(name="gate", files=gate_files, top=top)
                      + "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
    result = subprocess.run(["eqy", "-f", str(config), "-d", str(work / "run")], cwd=work)
    print(f"{ident}: {'equivalent' if result.returncode == 0 else 'not proved'}")
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
