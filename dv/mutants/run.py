#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
import time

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
        return "build-full" if "CFG=full" in test.split() else "build-coverage"
    return test.replace("test-", "build-")


def test_command(test):
    # Two-SM tests run on the coverage model, which test-top has already built in make check
    if test.startswith("run-top"):
        return test.split() + ["RUN_TOP_SMALL_MODEL=coverage"]
    return test.split()


def timed(command, limit=None):
    """Run a command in its own process group, return its status, whether the limit stopped it,
    and the cpu and wall seconds of the command and everything it started."""
    start = time.monotonic()
    process = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                               start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(limit, stop) if limit else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return (process.returncode, expired.is_set(), usage.ru_utime + usage.ru_stime,
            time.monotonic() - start)


def build_design(target):
    """Build the unmutated bench, which fills the object cache that every mutant copy reads."""
    returncode, _, cpu, wall = timed(["make", "-C", str(ROOT), "--no-print-directory", target])
    print(f"mutants: {target} of the design, {cpu:.0f} s cpu, {wall:.0f} s wall", flush=True)
    return returncode == 0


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
        return ident, "line-gone", "not built"
    source.write_text(mutated)
    # One compile job per mutant, and the pool runs MUTANT_JOBS of them side by side. A mutant
    # changes a few of the generated C++ files, and ccache supplies the objects of the others.
    # The test stops at its first failing run, because any failure kills the mutant.
    make = ["make", "-C", str(copy), "--no-print-directory", "JOBS=1", "STOP_AT_FAILURE=1"]
    returncode, _, build_cpu, build_wall = timed(make + [build_target(test)])
    times = f"build {build_cpu:.0f} s cpu, {build_wall:.0f} s wall"
    if returncode != 0:
        return ident, "no-build", times
    returncode, expired, test_cpu, test_wall = timed(make + test_command(test), TIME_LIMIT)
    times += f"; test {test_cpu:.0f} s cpu, {test_wall:.0f} s wall"
    if expired:
        return ident, "survived (wall-clock limit)", times
    return ident, "killed" if returncode != 0 else "survived", times


def main():
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    joined = load(JOINED)
    waived = load(WAIVED)
    equivalent = load(EQUIVALENT)
    for row in rows:
        if row[0] in equivalent:
            print(f"{row[0]}: equivalent, {equivalent[row[0]]}")
    # named rows run alone, for example "run.py M06 M31"
    named = [arg for arg in sys.argv[1:] if arg != "all"]
    unknown = [name for name in named if name not in {row[0] for row in rows}]
    if unknown:
        print(f"mutants: no row {' '.join(unknown)} in the table")
        sys.exit(2)
    selected = [row for row in rows
                if (row[0] in joined or "all" in sys.argv[1:]) and row[0] not in equivalent
                and (not named or row[0] in named)]
    if not selected:
        print("mutants: no mutant has joined")
        sys.exit(1)
    WORK.mkdir(parents=True, exist_ok=True)
    # the copies share the design's object cache, also when the script is started without make
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
    jobs = int(os.environ.get("MUTANT_JOBS", "4"))

    # Each design build is made once before its mutants run, so that they do not all compile
    # the whole bench at the same time. A design that does not build fails the target.
    failed = 0
    for target in sorted({build_target(row[6]) for row in selected}):
        if not build_design(target):
            print(f"mutants: the unmutated design of {target} does not build")
            failed += 1
    if failed:
        print(f"mutants: 0 passed, {failed} failed")
        sys.exit(1)

    killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for ident, status, times in pool.map(run_one, selected):
            note = ""
            if status.startswith("survived") and ident in waived:
                note = f" (waived: {waived[ident]})"
            elif status != "killed":
                failed += 1
            killed += status == "killed"
            print(f"{ident}: {status}{note} ({times})", flush=True)
    print(f"mutants: {killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
