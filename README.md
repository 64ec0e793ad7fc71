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
  per lane and logged. A fence enters the scope engine when the port takes it
  and waits only for its own warp's earlier requests, so it passes other
  warps' stalled line requests.
- L1: 4-way sectored cache with 128 B lines in 32 banks, hit under miss,
  write-through no-allocate stores with byte-masked update, streaming
  insertion, carve-out of 0 to 4 ways applied at drain, shared memory with
  bank-conflict replay, parity with in-order refetch (cache) or per-lane
  errors (shared memory).
- L1 miss handling: 32 MSHRs with epochs and the close/no-install rule, up to
  8 waiters per sector (32 per MSHR) in a RAM list, fill buffer installed in
  one pass, response reservation so both response ports sink a flit every
  cycle.
- Scope engine: write and read counters for 48 warps, workgroup, device and
  system fences, flash invalidation, system invalidates to every slice. Fence
  completions leave as a warp mask in their own field of the SM response, so
  any number of warps complete in one transfer.
- Crossbar: 16x16 request and 16x32 response networks, 16-entry virtual output
  queues, two-pass age allocator, credit flow, stall output for the counters.
- L2 slice: 16-way sets with sector valid, dirty and poison bits, tree
  pseudo-LRU, per-policy allocation, replay queue, SECDED on tags and data,
  32 MSHRs with line buffers, 16-entry write-back buffer with byte-mask
  forwarding, write merge before AW and retry of failed writes, system-shared
  write-through, system-invalidate sweeps, maintenance sweeps of one set and
  way per pass.
- L2 atomic unit: 32- and 64-bit integer atomics and FP32 add with forwarding.
- Memory port: AXI4 master per two slices, unique ARIDs, 160-sector read
  admission, bursts of one to four beats, RRESP, RUSER and WUSER handling.
- Maintenance: write back all, invalidate all and invalidate range from APB,
  ordered behind all earlier traffic (SM ports held, L1s drained, then the
  slice sweeps), with busy, done, an error count and an interrupt. A slice
  hash change takes effect only through such an operation.
- Control and status: carve-out, aperture and hash shadow registers, error
  record queue whose overflow count also takes every record a source could
  not hold, five interrupt sources, 15 event counters of 48 bits with freeze
  and clear.
- RAM wrappers tile the ASAP7 fakeram and fakeregfile macros in synthesis and
  keep their own behavioural models in simulation.

## Measured results

Each figure names the make target that measured it. The top-level tests run
on the product configuration (16 SMs, 16 slices, 8 ports, `full`) and on the
two-SM build (`small`).

| figure | measured | target | make target |
|---|---|---|---|
| response-network saturation throughput, 16x32, uniform traffic | 0.982 flit per input per cycle | 0.9 | `test-xbar` |
| request-network saturation throughput, 16x16 | 0.821 flit per input per cycle | none | `test-xbar` |
| longest head-of-queue wait under hotspot traffic, 16x16 | 31 cycles request, 37 response | stated bound 287 | `test-xbar` |
| L2-hit load throughput, 16 SMs, 2 MiB resident, 20,000 cycles | 486.3 B per cycle, 95.0% of 512 B | 85% of 512 B per cycle | `test-top` (`perf_l2_hit`, full) |
| streaming reads, memory latency 144 plus up to 32 cycles | 44.8% of the AXI read bandwidth of 8 ports | 90% | `test-top` (`perf_stream`, full) |
| device release after the later of the last acknowledgment and the last read return, 48 warps of one SM together under load | 2 cycles at most | 12 cycles | `test-top` (`release_burst`, full and small) |
| top-level tests | 64 of 70 pass (60 two-SM, 10 full); `perf_stream` and `atomics` (full), `sys_atomics`, `scrub_single`, `scrub_double` and `scrub_traffic` fail | all | `test-top` |
| RTL line and branch coverage, two-SM tests | 98.5% line, 97.4% branch, 85 of 86 cover points (one known miss) | 90%, every cover point | `coverage` |
| proofs | 16 of 16 (12 unbounded, 4 bounded with stated depth) | all | `formal` |
| mutants | 29 rows (M27 left with its line): 25 joined, 23 killed and 2 waived survivors; M26 and M30 proved equivalent by eqy, M20 and M24 equivalent by identical elaborated netlists | every joined mutant killed or proved equivalent, at most two waived | `mutants` |
| 16-SM testbench model build | 178 s during a `.ci/run` on 8 cores; 511 to 683 s with 2 compile jobs on a machine at load 25; peak 2.2 GB | about ten minutes on 2 cores | `build-full` |
| FP32 atomic forwarding loop, slow corner, before placement | 2,530 ps including setup | 2,500 ps budget, 2,778 ps clock | `synth` |
| `.ci/run` on 8 cores, clean clone, empty HOME | 1,464 s (24 minutes), passed | about 30 minutes | `check` |

`make synth` maps each unit once at full size and times it with OpenSTA at the
slow corner (RVT SS libraries, 2,778 ps, a quarter period of delay on every
port, no wires). The units that finished:

| unit | cells | worst setup slack | worst path |
|---|---|---|---|
| `rvm_err_log` | 2,787 | 463 ps | `in_valid[28]` to `in_ready[8]` |
| `rvm_csr` | 11,456 | 803 ps | `paddr[7]` to `maint_start` |
| `rvm_mem_port` | 11,122 | 1,392 ps | `rd_id_busy[62]` to `read_table[117]` |
| `rvm_l2_atomic` | 19,393 | 246 ps | `x_operand_unpacked` to `x_fadd_base` |

## Known issues

Missed targets and tests that fail:

- Streaming reads reach 44.8% of the AXI read bandwidth against 90%
  (`perf_stream`, full). A probe showed the L1 MSHRs full in 72 to 88% of
  cycles while the L2 slices keep about half of their MSHRs free and the
  ports about half of their 160 read sectors, so a miss spends about 275
  cycles between the L1 and the slice. The slice takes a new miss only about
  every 18 cycles. One analysis has been made and no fix yet.
- With 16 SMs adding to one 64-bit word (`atomics`, full), requests of
  SMs 0 to 2 wait from about cycle 160 until the 20,000-cycle watchdog while
  SMs 3 to 15 finish and later requests of the same SMs are answered. It is
  either a lost answer or a starvation at one hot word, and it breaks the
  requirement that every warp is answered within 20,000 cycles; its cause is
  not found. The two-SM run passes. It must be fixed before a release.
- The cover point of sixteen waiters on one L2 miss is not reached
  (`dv/coverage/known_misses.txt`).
- Two mutants survive and are waived (`dv/mutants/waived.txt`): the L1
  pseudo-LRU bit and a replay wake-up term change only replacement order or
  latency. M20 and M24 are shown equivalent by netlist identity of the
  elaborated mutant and design, because their eqy runs do not finish (about
  four and eleven hours); they are not proved by eqy.

Not built:

- Write-through of system-scope atomics to system-shared lines: they are
  performed in the L2 and answered without an AXI write (`sys_atomics`
  fails).
- Patrol scrubber: `SCRUB_INTERVAL` reaches the slices and has no effect, so
  the scrub counters stay at zero (`scrub_single`, `scrub_double` and
  `scrub_traffic` fail).
- `make pnr`, and `make synth` of `rvm_l2_slice` (stopped by the memory limit),
  `rvm_l1` and `rvm_xbar` (not finished), so their paths are not measured.

Timing, not yet fixed or measured:

- The FP32 atomic loop meets the clock but misses its 2.5 ns budget by
  30 ps (design review DR-13).
- The L2 update stage still does the ECC check, compare, MSHR, write-back
  buffer, replay and lock lookups, victim choice and update in one cycle.
- The L1 H stage still does the tag compare and the decision in one cycle
  (the MSHR lookup moved to T, and the partial-word merge writes one cycle
  after R).
- Both crossbar allocation passes sit in one cycle.
- `rvm_err_log` is combinational from `in_valid` to `in_ready`, and
  `sm_req_ready` depends on `sm_req.op`.

Weaknesses found by reasoning:

- A store or atomic waits up to about four cycles behind a load of the same
  line in the L1 pipeline, which costs throughput for a load followed by a
  store to one line.
- A ninth waiter on one L1 sector closes the open miss, so that line is not
  installed.
- After a carve-out change the L1 zeroes the shared rows, one per cycle, which
  holds the pipeline for up to 768 cycles.
- A partial write or atomic to a line in the write-back buffer waits for the
  write response instead of merging, and only one replay is in flight per
  slice.
- A system-invalidate sweep holds the slice input for about 128 cycles, and a
  maintenance sweep for about 2,048 passes plus its write-backs.
- After a write-back-all a dirty sector that meets a new double-bit error
  becomes clean without its poison bit, and a later read refetches the
  poisoned copy from memory. A read with errors in several sectors starts a
  correction for the lowest sector only.
- A LOST_WRITE record dropped at a full slice queue is counted in
  `ERR_OVERFLOW` but does not raise FATAL.
- A malformed fence waiting for the coalescer's first stage holds the port,
  so a later good fence can miss the 12-cycle bound behind another warp's
  stalled request.
- An atomic that waits for a fill is counted as an L2 miss and again as a hit.
- `make elab` reads every unit at its product parameters, and the top-level
  glue only through the two-SM wrapper, because the flattened 16-SM top needs
  more than 6 GB in Yosys. Verilator lint and slang read the full top.
- `make synth` flattens each unit and times unit ports against a quarter
  period, so paths between units are not timed end to end.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, listed by `rtl/rvm_mss.f` |
| `rtl/asap7/` | behavioural models of the ASAP7 macros that the RAM wrappers tile |
| `syn/` | the two-SM, two-slice wrapper, the Yosys elaboration script and the synthesis and timing scripts |
| `include/` | register header |
| `dv/tb/` | top-level testbench and reference model |
| `dv/xbar/`, `dv/atomic/`, `dv/coalescer/`, `dv/l1/`, `dv/l2/`, `dv/csr/`, `dv/sram/` | unit testbenches |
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
builds), `test` (unit testbenches, and the top-level tests on both the 16-SM
and the two-SM models, including the throughput and release measurements),
`elab` (Yosys), `coverage`, `formal` and `mutants`, with parallelism taken
from `nproc`. One test runs alone with `make run-top TEST=name CFG=full` (or
`small`). `make model` runs the Murphi models (it installs `rumur` with apt)
and `make synth` maps and times every unit with the ASAP7 libraries of the
OpenROAD flow; neither is part of CI. The FP32 vectors are regenerated and
compared by `make check-fp32-vectors`, which needs the PyPI package
`softfloatpy`.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with yices, Python 3 and, where installed, ccache. `make synth` also needs
OpenSTA (`sta`) and `$FLOW_HOME` of the OpenROAD flow scripts.
