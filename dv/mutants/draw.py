#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf, half from control logic and half from data logic, and each line's
fault is drawn from the fixed operator list below. Rows are appended; existing rows are kept.
"""
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
HEADER = "id\tfile\tline\tclass\told\tnew\ttest\n"

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<!\+)\+(?![+:])", "-"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|count|credit|busy|full|empty|grant|hit|stall|hold|last|"
    r"pending|open|epoch|alloc|free|done|idle|request|apply")
SKIP = re.compile(
    r"^\s*(//|logic\b|input\b|output\b|parameter\b|localparam\b|typedef\b|import\b|"
    r"module\b|endmodule|assert\b|assume\b|cover\b|else \$|\$error|\$fatal|function\b|"
    r"for \(genvar|\.)")


def unit_test(path):
    name = path.name
    if name.startswith(("rvm_xbar", "rvm_age_arb")):
        return "test-xbar"
    if name.startswith("rvm_l2_atomic"):
        return "test-atomic"
    if name.startswith(("rvm_coalescer", "rvm_l1_rsp", "rvm_l1_scope")):
        return "test-coalescer"
    if name.startswith("rvm_l1_"):
        return "test-l1"
    if name.startswith(("rvm_l2_", "rvm_secded")):
        return "test-l2"
    if name.startswith(("rvm_csr", "rvm_err_log")):
        return "run-top TEST=csr_regs"
    if name.startswith("rvm_maint"):
        return "run-top TEST=maint_wb_all CFG=small"
    return "run-top TEST=random"


def candidates(names):
    pools = {"control": [], "data": []}
    for path in sorted((ROOT / "rtl").glob("rvm_*.sv")):
        if path.name in ("rvm_pkg.sv", "rvm_mss.sv") or names and path.name not in names:
            continue
        in_assertions = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if text.strip().startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if in_assertions:
                if text.strip().startswith("`endif"):
                    in_assertions = False
                continue
            if SKIP.search(text) or "<=" not in text and "=" not in text and "if" not in text:
                continue
            code = text.split("//")[0]
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                pools[kind].append(f"{path.relative_to(ROOT)}\t{number}")
    return pools


def shuf(lines, count):
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    # later draws may name the rtl files to draw from, for example the units without a row
    names = set(sys.argv[2:])
    rows = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {tuple(row.split("\t")[1:3]) for row in rows}
    next_id = max((int(row.split("\t")[0][1:]) for row in rows), default=0) + 1
    pools = candidates(names)
    added = []
    for kind in ("control", "data"):
        pool = [line for line in pools[kind] if tuple(line.split("\t")) not in taken]
        for line in shuf(pool, (count + (kind == "control")) // 2):
            file_name, number = line.split("\t")
            code = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            options = [op for op in OPERATORS if re.search(op[1], code.split("//")[0])]
            name = shuf([op[0] for op in options], 1)[0]
            _, pattern, replacement = next(op for op in options if op[0] == name)
            mutated = re.sub(pattern, replacement, code, count=1)
            added.append(f"M{next_id:02d}\t{file_name}\t{number}\t{kind}\t{code.strip()}\t"
                         f"{mutated.strip()}\t{unit_test(ROOT / file_name)}")
            next_id += 1
    with TABLE.open("w") as table:
        table.write(HEADER)
        for row in rows + added:
            table.write(row + "\n")
    print(f"draw: {len(added)} rows added, {len(rows) + len(added)} in the table")


if __name__ == "__main__":
    main()
