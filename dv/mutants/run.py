#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
JOINED = ROOT / "dv/mutants/joined.txt"
WAIVED = ROOT / "dv/mutants/waived.txt"
EQUIVALENT = ROOT / "dv/mutants/equivalent.txt"
WORK = ROOT / "build/mutants"
TIME_LIMIT = 1200


def load(path):
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


def mutate(text, number, old, new):
    """Return text with the row's fault applied, or None when its line is gone."""
    lines = text.splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # a line that moved is still the drawn line when its text is unique in the file
        matches = [i for i, line in enumerate(lines) if line.strip() == old]
        if len(matches) != 1:
            return None
        index = matches[0]
    lines[index] = lines[index].replace(old, new, 1)
    return "".join(lines)


def build_target(test):
    if test.startswith("run-top"):
        return "build-small"
    return test.replace("test-", "build-")


def run_one(row):
    ident, file_name, number, _, old, new, test = row
    copy = WORK / ident
    shutil.rmtree(copy, ignore_errors=True)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
    source = copy / file_name
    mutated = mutate(source.read_text(), number, old, new)
    if mutated is None:
        return ident, "line-gone"
    source.write_text(mutated)
    # one compile job per mutant, the pool runs MUTANT_JOBS of them side by side
    make = ["make", "-C", str(copy), "--no-print-directory", "JOBS=1"]
    built = subprocess.run(make + [build_target(test)], capture_output=True, text=True)
    if built.returncode != 0:
        return ident, "no-build"
    process = subprocess.Popen(make + test.split(), stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL, start_new_session=True)
    try:
        returncode = process.wait(timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return ident, "survived (wall-clock limit)"
    return ident, "killed" if returncode != 0 else "survived"


def main():
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    joined = load(JOINED)
    waived = load(WAIVED)
    equivalent = load(EQUIVALENT)
    for row in rows:
        if row[0] in equivalent:
            print(f"{row[0]}: equivalent, {equivalent[row[0]]}")
    selected = [row for row in rows
                if (row[0] in joined or "all" in sys.argv[1:]) and row[0] not in equivalent]
    if not selected:
        print("mutants: no mutant has joined")
        sys.exit(1)
    WORK.mkdir(parents=True, exist_ok=True)
    jobs = int(os.environ.get("MUTANT_JOBS", "4"))
    failed = 0
    killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for ident, status in pool.map(run_one, selected):
            note = ""
            if status.startswith("survived") and ident in waived:
                note = f" (waived: {waived[ident]})"
            elif status != "killed":
                failed += 1
            killed += status == "killed"
            print(f"{ident}: {status}{note}")
    print(f"mutants: {killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
