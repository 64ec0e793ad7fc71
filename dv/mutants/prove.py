#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with eqy."""
import pathlib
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


def main():
    ident = sys.argv[1]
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
    config = work / f"{ident}.eqy"
    config.write_text(SECTION.format(name="gold", files=gold_files, top=top)
                      + SECTION.format(name="gate", files=gate_files, top=top)
                      + "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
    result = subprocess.run(["eqy", "-f", str(config), "-d", str(work / "run")], cwd=work)
    print(f"{ident}: {'equivalent' if result.returncode == 0 else 'not proved'}")
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
