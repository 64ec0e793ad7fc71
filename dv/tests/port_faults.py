#!/usr/bin/env python3
"""Run each line of the port fault list and check that it stops on the broken rule's assertion."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

INJECTED = re.compile(r"^port fault (\S+) on (\d+) at time (\d+), cycle (\d+), clock period (\d+)$")
ASSERTION = re.compile(r"^\[(\d+)\] %Error: \S*rvm_mss\.sv:\d+: Assertion failed in (\S+): rvm_mss: (.*)$")
# any line by which the testbench, the simulator or an assertion reports a failure or an end
FAILURE = re.compile(r"%Error|%Fatal|%Warning|^ERROR|^test-top: |watchdog|cycle limit")


def read_list(path):
    cases = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 6)
            if len(fields) != 7:
                sys.exit(f"{path}:{number}: expected seven fields, got {len(fields)}")
            fault, index, test, seed, cycle, edges, message = fields
            cases.append({
                "fault": fault,
                "index": int(index),
                "test": test,
                "seed": int(seed),
                "cycle": int(cycle),
                "edges": int(edges),
                "message": message,
            })
    return cases


def case_name(case):
    return f"{case['fault']}_{case['index']}_c{case['cycle']}"


def run_case(case, binary, log_dir, timeout):
    log_path = os.path.join(log_dir, case_name(case) + ".log")
    command = [
        binary,
        f"+test={case['test']}",
        f"+seed={case['seed']}",
        f"+verilator+seed+{case['seed']}",
        "+verilator+rand+reset+2",
        f"+port_fault={case['fault']}",
        f"+port_fault_index={case['index']}",
        f"+port_fault_cycle={case['cycle']}",
        f"+verilator+coverage+file+{os.path.join(log_dir, case_name(case) + '.dat')}",
    ]
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.monotonic() - start
    with open(log_path, errors="replace") as log:
        lines = [line.rstrip("\n") for line in log]
    return judge(case, code, lines, log_path, seconds)


def judge(case, code, lines, log_path, seconds):
    def failed(reason):
        return False, f"{reason}, log {log_path}"

    if code is None:
        return failed("time-out")
    injected = None
    first_failure = None
    for line in lines:
        match = INJECTED.match(line)
        if match and injected is None:
            injected = match
        if FAILURE.search(line) and first_failure is None:
            first_failure = line
    if injected is None:
        return failed("the fault was never applied")
    if (injected.group(1), int(injected.group(2))) != (case["fault"], case["index"]):
        return failed(f"applied {injected.group(1)} on {injected.group(2)} instead")
    if first_failure is None:
        return failed(f"the run ended without a failure (exit {code})")
    if code == 0:
        return failed(f"exit 0 after '{first_failure}'")
    match = ASSERTION.match(first_failure)
    if match is None:
        return failed(f"first failure is not a port assertion: '{first_failure}'")
    if match.group(3) != case["message"]:
        return failed(f"another assertion fired first: '{match.group(3)}'")

    # inputs change at the falling edge, so the first rising edge comes half a period later
    applied = int(injected.group(3))
    fired = int(match.group(1))
    edge = (fired - applied) / int(injected.group(5)) + 0.5
    if edge != case["edges"]:
        return failed(f"'{match.group(3)}' fired at rising edge {edge:g} after the fault, "
                      f"expected {case['edges']}")
    return True, (f"'{case['message']}' at rising edge {case['edges']} after cycle "
                  f"{injected.group(4)}, {seconds:.1f} s")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests/cases/port_faults.txt")
    parser.add_argument("--binary", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--only", help="run the lines of this fault only")
    args = parser.parse_args()

    cases = read_list(args.list)
    if args.only:
        cases = [case for case in cases if case["fault"] == args.only]
    if not cases:
        sys.exit("test-port-assertions: no cases to run")
    if not os.access(args.binary, os.X_OK):
        sys.exit(f"test-port-assertions: no model at {args.binary}")
    os.makedirs(args.logs, exist_ok=True)

    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda case: run_case(case, args.binary, args.logs, args.timeout), cases))

    passed = 0
    for case, (ok, text) in zip(cases, results):
        label = f"{case['fault']} on {case['index']} (cycle {case['cycle']}, {case['test']}, seed {case['seed']})"
        print(f"{'PASS' if ok else 'FAIL'} {label}: {text}")
        passed += ok
    print(f"test-port-assertions: {passed} of {len(cases)} faults caught by their own assertion, "
          f"{time.monotonic() - start:.0f} s")
    return 0 if passed == len(cases) else 1


if __name__ == "__main__":
    sys.exit(main())
