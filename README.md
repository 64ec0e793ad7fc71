# Ruvuma-MSS

Ruvuma-MSS is the scoped-coherence memory subsystem of a 16-SM GPU, written in
SystemVerilog. Each SM has an L1 with a coalescer and request checker, a
128 KiB array shared between cache and shared memory, 32 MSHRs and a scope
engine. A crossbar connects the L1s to sixteen 256 KiB L2 slices with SECDED,
and every two slices share one 256-bit AXI4 memory port. An APB4 slave holds
the mode and error registers. Everything runs on one clock (360 MHz target)
and one active-low asynchronous reset.

```
 SM0..SM15 request/response ports (structs)              APB4 ── rvm_csr ── irq
      │                                                            │
 ┌────▼────────────── rvm_l1 (x16) ─────────────────┐              │
 │ rvm_coalescer → rvm_l1_pipe ⇄ rvm_l1_mshr        │              │
 │ rvm_l1_sender, rvm_l1_scope, rvm_l1_rsp          │              │
 └────┬──────────────────────────────▲──────────────┘              │
      │ request network              │ response network (2 ports per L1)
 ┌────▼─────────────── rvm_xbar ─────┴──────────────┐              │
 └────┬──────────────────────────────▲──────────────┘              │
 ┌────▼──────────── rvm_l2_slice (x16) ─────────────┐   rvm_err_log┤
 │ rvm_l2_tag → rvm_l2_data ⇄ rvm_l2_atomic         │              │
 │ rvm_l2_mshr, rvm_l2_wbuf, rvm_l2_ecc             │              │
 └────┬─────────────────────────────────────────────┘              │
 ┌────▼──────────── rvm_mem_port (x8, two slices each) ────────────┘
 └──── AXI4 256-bit to memory
```

The ports, registers and memory model are specified in `doc/interface.rst`.
The design review table is `doc/design_review.rst`, the design rules that the
protocol models rely on are in `doc/microarchitecture.rst`, the models in
`doc/models.rst`, the proofs in `doc/formal.rst` and the test plan with its
cover points in `doc/test_plan.rst`. Software sees the registers through
`include/rvm_regs.h`.

## Features

- Coalescer and request checker per SM: 32-lane loads, stores, atomics and
  fences become line requests with sector and byte masks; aperture,
  alignment, atomic, shared-range and malformed-request errors are answered
  per lane and logged.
- L1: 4-way sectored cache with 128 B lines in 32 banks, hit under miss,
  write-through no-allocate stores with byte-masked update, streaming
  insertion, carve-out of 0 to 4 ways applied at drain, shared memory with
  bank-conflict replay, parity with refetch (cache) or per-lane errors (shared
  memory).
- L1 miss handling: 32 MSHRs with epochs and the close/no-install rule, fill
  buffer installed in one pass, response reservation so both response ports
  sink a flit every cycle.
- Scope engine: write and read counters for 48 warps, workgroup, device and
  system fences, flash invalidation, system invalidates to every slice.
- Crossbar: 16x16 request and 16x32 response networks, 16-entry virtual output
  queues, two-pass age allocator, credit flow.
- L2 slice: 16-way sets with sector valid, dirty and poison bits, tree
  pseudo-LRU, per-policy allocation, replay queue, SECDED on tags and data,
  32 MSHRs with line buffers, 16-entry write-back buffer with byte-mask
  forwarding, write merge before AW and retry of failed writes, system-shared
  write-through, system-invalidate sweeps.
- L2 atomic unit: 32- and 64-bit integer atomics and FP32 add with forwarding.
- Memory port: AXI4 master per two slices, unique ARIDs, 160-sector read
  admission, bursts of one to four beats, RRESP, RUSER and WUSER handling.
- Control and status: carve-out, aperture and hash shadow registers, error
  record queue with overflow count, interrupts.

## Measured results

Each figure names the make target that measured it.

RESULTS_TABLE

## Known issues

KNOWN_ISSUES

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, listed by `rtl/rvm_mss.f` |
| `syn/` | the two-SM, two-slice wrapper and the Yosys elaboration script |
| `include/` | register header |
| `dv/tb/` | top-level testbench and reference model |
| `dv/xbar/`, `dv/atomic/`, `dv/coalescer/`, `dv/l1/`, `dv/l2/` | unit testbenches |
| `dv/formal/` | SymbiYosys proofs and their Verilator twins |
| `dv/coverage/` | coverage build, cover points and exclusions |
| `dv/model/` | Murphi models of the scope protocol and the L1 pipeline |
| `dv/mutants/` | mutant table and scripts |
| `dv/tests/cases/` | test lists and vectors written by the project |
| `doc/` | specification and design documents |

## Use

The test command, which CI runs, is

```
make check
```

It runs `lint` (Verilator `-Wall` and slang on the full and the two-SM
builds), `test` (unit testbenches and the top-level tests), `elab` (Yosys),
`coverage`, `formal` and `mutants`. `make model` runs the Murphi models (it
installs `rumur` with apt) and `make perf-top` builds the 16-SM configuration
and runs the two throughput measurements; neither is part of CI. The FP32
vectors are regenerated and compared by `make check-fp32-vectors`, which needs
the PyPI package `softfloatpy`.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with yices, and Python 3.
