#!/usr/bin/env python3
"""Run each line of the port fault lists and check that it stops on the broken rule's assertion,
or passes where its message is "none". With --plant, write the copies of the units that carry the
planted faults of the outputs."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

INJECTED = re.compile(r"^port fault (\S+) on (\d+) at time (\d+), cycle (\d+), clock period (\d+)$")
PLANTED = re.compile(r"^planted fault (\S+) on (\d+) at time (\d+), cycle (\d+), clock period (\d+)$")
TESTBENCH_ERROR = re.compile(r"^ERROR cycle \d+: ")
ASSERTION = re.compile(r"^\[(\d+)\] %Error: \S*rvm_mss\.sv:\d+: Assertion failed in (\S+): rvm_mss: (.*)$")
# any line by which the testbench, the simulator or an assertion reports a failure or an end
FAILURE = re.compile(r"%Error|%Fatal|%Warning|^ERROR|^test-top: |watchdog|cycle limit")
# the message of a line whose fault falls where the rules do not apply, and whose run must pass
QUIET = "none"
QUIET_FAILURE = re.compile(r"%Error|%Fatal|%Warning|^ERROR|FAIL|watchdog|cycle limit")


# the units that drive the outputs of rvm_mss, the outputs that their planted faults change, and
# the inputs that a fault hides from the unit's own logic
PLANTED_UNITS = {
    "rvm_mem_port": ["axi_aw_valid", "axi_aw", "axi_w_valid", "axi_w", "axi_b_ready", "axi_ar_valid",
                     "axi_ar", "axi_r_ready", "axi_aw_ready", "axi_w_ready"],
    "rvm_l1_rsp": ["rsp_valid", "rsp"],
    "rvm_l1_ports": ["sm_req_ready"],
    "rvm_csr": ["pready", "prdata", "pslverr", "irq"],
}
SNIPPETS = pathlib.Path(__file__).resolve().parent / "port_faults"


def plant(root):
    """Give each unit of PLANTED_UNITS in the copy at root the fault logic between its own logic
    and its ports: the body drives planted_<output> and reads planted_<input>, and the inserted
    code connects them to the ports."""
    common = (SNIPPETS / "planted.svh").read_text()
    for unit, outputs in PLANTED_UNITS.items():
        path = pathlib.Path(root) / "rtl" / f"{unit}.sv"
        lines = path.read_text().splitlines(keepends=True)
        header_end = next((number for number, line in enumerate(lines)
                           if line.rstrip() == ");"), None)
        if header_end is None:
            sys.exit(f"port faults: no end of the port list in {path}")
        body = "".join(lines[header_end + 1:])
        for name in outputs:
            # a struct field of the same name keeps its name
            declaration = re.compile(rf"^\s*\w+(\s*\[[^\]]*\])*\s+{name}\s*;\s*$", re.M)
            renamed = []
            for line in body.splitlines(keepends=True):
                if not declaration.match(line):
                    line = re.sub(rf"(?<![.\w]){name}\b", f"planted_{name}", line)
                renamed.append(line)
            body = "".join(renamed)
            if f"planted_{name}" not in body:
                sys.exit(f"port faults: {unit} never uses {name}")
        snippet = common + "\n" + (SNIPPETS / f"{unit}.svh").read_text()
        path.write_text("".join(lines[:header_end + 1]) + "\n" + snippet + "\n" + body)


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


def run_case(case, binary, log_dir, timeout, planted):
    log_path = os.path.join(log_dir, case_name(case) + ".log")
    command = [
        binary,
        f"+test={case['test']}",
        f"+seed={case['seed']}",
        f"+verilator+seed+{case['seed']}",
        "+verilator+rand+reset+2",
        f"+{'planted_fault' if planted else 'port_fault'}={case['fault']}",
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
    return judge(case, code, lines, log_path, seconds, planted)


def judge(case, code, lines, log_path, seconds, planted=False):
    def failed(reason):
        return False, f"{reason}, log {log_path}"

    if code is None:
        return failed("time-out")
    injected = None
    first_failure = None
    # The testbench checks the outputs too, half a cycle before the edge on which the assertions
    # sample them, so its error lines are counted but do not end the search for a planted fault.
    # An input fault can change an output in its own cycle (the APB read data follows the address),
    # so the error lines after it are treated the same way when the assertion is due at the first
    # edge, where the run stops before the testbench samples another cycle.
    testbench_errors = 0
    for line in lines:
        match = (PLANTED if planted else INJECTED).match(line)
        if match and injected is None:
            injected = match
        if TESTBENCH_ERROR.match(line) and (planted or (injected is not None and case["edges"] == 1)):
            testbench_errors += 1
            continue
        if FAILURE.search(line) and first_failure is None:
            first_failure = line
    if injected is None:
        return failed("the fault was never applied")
    if (injected.group(1), int(injected.group(2))) != (case["fault"], case["index"]):
        return failed(f"applied {injected.group(1)} on {injected.group(2)} instead")
    if case["message"] == QUIET:
        failures = [line for line in lines if QUIET_FAILURE.search(line)]
        if failures:
            return failed(f"expected no failure, got '{failures[0]}'")
        if code != 0 or f"test-top: {case['test']} PASS" not in lines:
            return failed(f"expected the test to pass, exit {code}")
        return True, f"no assertion fired and the test passed, {seconds:.1f} s"
    if first_failure is None:
        return failed(f"the run ended without a failure (exit {code})")
    if code == 0:
        return failed(f"exit 0 after '{first_failure}'")
    match = ASSERTION.match(first_failure)
    if match is None:
        return failed(f"first failure is not a port assertion: '{first_failure}'")
    if match.group(3) != case["message"]:
        return failed(f"another assertion fired first: '{match.group(3)}'")

    # Faults are reported at a falling edge, so the first rising edge comes half a period later
    applied = int(injected.group(3))
    fired = int(match.group(1))
    edge = (fired - applied) / int(injected.group(5)) + 0.5
    if edge != case["edges"]:
        return failed(f"'{match.group(3)}' fired at rising edge {edge:g} after the fault, "
                      f"expected {case['edges']}")
    note = f", {testbench_errors} testbench errors" if planted or testbench_errors else ""
    return True, (f"'{case['message']}' at rising edge {case['edges']} after cycle "
                  f"{injected.group(4)}{note}, {seconds:.1f} s")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests/cases/port_faults.txt")
    parser.add_argument("--binary")
    parser.add_argument("--logs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--only", help="run the lines of this fault only")
    parser.add_argument("--planted-list", help="list of the planted faults of the outputs")
    parser.add_argument("--planted-binary", help="two-SM model built from the planted copy")
    parser.add_argument("--plant", metavar="ROOT", help="plant the output faults in the copy at ROOT")
    args = parser.parse_args()

    if args.plant:
        plant(args.plant)
        return 0

    if not args.logs:
        sys.exit("test-port-assertions: --logs is required")
    runs = [(case, args.binary, False) for case in read_list(args.list)]
    if args.planted_list:
        runs += [(case, args.planted_binary, True) for case in read_list(args.planted_list)]
    if args.only:
        runs = [run for run in runs if run[0]["fault"] == args.only]
    if not runs:
        sys.exit("test-port-assertions: no cases to run")
    for binary in sorted({run[1] for run in runs}):
        if not binary or not os.access(binary, os.X_OK):
            sys.exit(f"test-port-assertions: no model at {binary}")
    os.makedirs(args.logs, exist_ok=True)

    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda run: run_case(run[0], run[1], args.logs, args.timeout, run[2]),
                                runs))

    passed = 0
    quiet = 0
    cases = [run[0] for run in runs]
    for (case, _, planted), (ok, text) in zip(runs, results):
        kind = "planted " if planted else ""
        label = (f"{kind}{case['fault']} on {case['index']} (cycle {case['cycle']}, {case['test']}, "
                 f"seed {case['seed']})")
        print(f"{'PASS' if ok else 'FAIL'} {label}: {text}")
        passed += ok
        quiet += ok and case["message"] == QUIET
    print(f"test-port-assertions: {passed} of {len(cases)} lines pass, {passed - quiet} faults caught "
          f"by their own assertion and {quiet} runs without an assertion, "
          f"{time.monotonic() - start:.0f} s")
    return 0 if passed == len(cases) else 1


if __name__ == "__main__":
    sys.exit(main())
