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
  warps' stalled line requests and a waiting malformed fence.
- L1: five-stage pipeline (tag read, compare, hit decision, data, result),
  4-way sectored cache with 128 B lines in 32 banks, hit under miss,
  write-through no-allocate stores with byte-masked update, streaming
  insertion, carve-out of 0 to 4 ways applied at drain (cache traffic goes on
  while the shared rows are zeroed), shared memory with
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
  queues, age allocator with a second pass that runs beside the first on the
  next heads of each input, credit flow, registered stall output for the
  counters.
- L2 slice: 16-way sets with sector valid, dirty and poison bits, tree
  pseudo-LRU, per-policy allocation, replay queue, SECDED on tags and data,
  32 MSHRs with line buffers and a three-stage responder, 16-entry
  write-back buffer with byte-mask forwarding, write merge before AW and retry
  of failed writes, system-shared write-through of stores and atomics,
  system-invalidate sweeps, maintenance sweeps of one set and way per pass, and
  a patrol scrubber that reads every sector and tag at the lowest priority and
  corrects, invalidates or poisons what it finds.
- L2 atomic unit: 32- and 64-bit integer atomics and FP32 add with forwarding.
- Memory port: AXI4 master per two slices, unique ARIDs, 160-sector read
  admission counted per burst until RLAST, bursts of one to four beats, RRESP,
  RUSER and WUSER handling.
- Maintenance: write back all, invalidate all and invalidate range from APB,
  ordered behind all earlier traffic (SM ports held, L1s drained, then the
  slice sweeps), with busy, done, an error count and an interrupt. A slice
  hash change takes effect only through such an operation.
- Control and status: carve-out, aperture and hash shadow registers, error
  record queue whose overflow count also takes every record a source could
  not hold, five interrupt sources, 15 event counters of 48 bits with freeze
  and clear, patrol scrub interval.
- RAM wrappers tile the ASAP7 fakeram and fakeregfile macros in synthesis and
  keep their own behavioural models in simulation.

## Measured results

Each figure names the make target that measured it. The top-level tests run
on the product configuration (16 SMs, 16 slices, 8 ports, `full`) and on the
two-SM build (`small`).

| figure | measured | target | make target |
|---|---|---|---|
| response-network saturation throughput, 16x32, uniform traffic | 0.972 flit per input per cycle | 0.9 | `test-xbar` |
| request-network saturation throughput, 16x16 | 0.809 flit per input per cycle | none | `test-xbar` |
| longest head-of-queue wait under hotspot traffic, 16x16 | 35 cycles request, 30 response | stated bound 287 | `test-xbar` |
| L2-hit load throughput, 16 SMs, 2 MiB resident, 20,000 cycles | 483.4 B per cycle, 94.4% of 512 B | 85% of 512 B per cycle | `test-top` (`perf_l2_hit`, full) |
| streaming reads, memory latency 144 plus up to 32 cycles | 92.3% of the AXI read bandwidth of 8 ports | 90% | `test-top` (`perf_stream`, full) |
| device release after the later of the last acknowledgment and the last read return, 48 warps of one SM together under load | 2 cycles at most | 12 cycles | `test-top` (`release_burst`, full and small) |
| top-level tests | 78 of 79 pass (67 two-SM, 12 full); `hot_atomics` (small) fails on its rate check | all | `test-top` |
| RTL line and branch coverage, two-SM tests | 99.3% line, 98.8% branch, 87 of 87 cover points | 90%, every cover point | `coverage` |
| proofs | 17 of 17 (13 unbounded, 4 bounded with stated depth) | all | `formal` |
| mutants | 26 rows (M02, M04, M24 and M27 left with their lines): 23 joined, 22 killed and 1 waived survivor; M26 and M30 proved equivalent by eqy, M20 equivalent by identical elaborated netlists | every joined mutant killed or proved equivalent, at most two waived | `mutants` |
| 16-SM testbench model build | 209 s during a `.ci/run` on 8 cores; 511 to 683 s with 2 compile jobs on a loaded machine (earlier measurement); peak 2.2 GB | about ten minutes on 2 cores | `build-full` |
| FP32 atomic forwarding loop, slow corner, before placement | 2,259 ps including setup | 2,500 ps budget, 2,778 ps clock | `synth` |
| `.ci/run` on 8 cores, clean clone, empty HOME | 1,455 s (24 minutes), passed | about 30 minutes | `check` |

`make synth` maps each unit once at full size, keeps the hierarchy below it,
takes the RAM macros as black boxes with their liberty timing, and times it
with OpenSTA at the slow corner (RVT SS libraries, 2,778 ps, a quarter period
of delay on every port, no wires). The figures come from three source trees
of this development round, named in `doc/microarchitecture.rst` (Synthesis);
the crossbar was measured before its allocator change.

| unit | cells | macros | worst setup slack | worst path |
|---|---|---|---|---|
| `rvm_l1` | 851,761 | 144 | 325 ps | `u_coalescer/b_remaining[4]` to `u_rsp/count[165]` |
| `rvm_l2_slice` | 415,266 | 136 | -722 ps | `u_issue/t_set[1]` to `u_wbuf/state[47]` |
| `rvm_xbar` | 704,994 | 240 | -810 ps | `u_req_net/g_credit.credit_count[32]` to `stall` |
| `rvm_mem_port` | 11,481 | 0 | 1,410 ps | `rd_id_busy[62]` to `read_table[427]` |
| `rvm_csr` | 12,050 | 0 | 476 ps | `paddr[5]` to `u_counters/value[382]` |
| `rvm_err_log` | 5,114 | 0 | 1,197 ps | `in_valid[22]` to `last_grant[3]` |
| `rvm_l2_atomic` | 19,501 | 0 | 491 ps | `u_fadd.b[32]` to `r_result[236]` |

## Known issues

Missed targets and tests that fail:

- Atomics to one hot word reach about one lane per two cycles against one per
  cycle (`hot_atomics`, small: 4,096 lane adds from two SMs in 8,523 cycles,
  with every old value and the final count right). They wait in the L2 replay
  queue, which has one replay in flight per slice, so the slice releases about
  one two-lane flit per three to four cycles. Listed in
  `dv/tests/known_failures.txt`.
- `rvm_l2_slice` misses the clock by 722 ps and `rvm_xbar` by 810 ps in
  `make synth` (tables in `doc/microarchitecture.rst`, Synthesis). In the
  slice the update decision and the write-back buffer lookup still make a
  round trip in one cycle. The crossbar figure was taken before its second
  allocation pass moved beside the first, and the new allocator has not been
  synthesized.
- The proof of the memory port's read-sector budget runs with two read IDs,
  because `abc pdr` did not finish it with four in 40 minutes. With four IDs
  the budget is checked only in simulation, by `make formal-sva`, which is not
  part of CI.
- One mutant survives and is waived (`dv/mutants/waived.txt`): the L1
  pseudo-LRU bit changes only the replacement order. M20 is shown equivalent
  by netlist identity of the elaborated mutant and design, because its eqy
  run does not finish; it is not proved by eqy.

Not built:

- `make pnr`.

Weaknesses found by reasoning or by probes:

- The request-network saturation rate of `make test-xbar` fell from 0.821 to
  0.809 flit per input per cycle with the new allocator (no target is set).
  The random phase of that bench shows request head waits of 332 cycles
  against the stated 287, in traffic where slices hold back credit, which
  the bound excludes; the bench checks the bound only in its hotspot phase.
- A store or atomic waits up to about five cycles behind a load of the same
  line in the L1 pipeline, which costs throughput for a load followed by a
  store to one line.
- A ninth waiter on one L1 sector closes the open miss, so that line is not
  installed.
- After a carve-out change the L1 zeroes the shared rows in free bank cycles,
  and shared-memory passes wait for it for up to 768 cycles.
- `sm_req_ready` depends on `sm_req.op` and, for a fence, on its malformed
  check, so that a fence passes stalled line requests. The SM must not derive
  `sm_req_valid` or `sm_req` from it.
- A partial write or atomic to a line in the write-back buffer waits for the
  write response instead of merging, and only one replay is in flight per
  slice.
- The response of a system-shared atomic waits at the head of the slice's
  atomic response queue for its AXI write, so atomics to other lines of that
  slice wait behind it.
- A system-invalidate sweep holds the slice input for about 128 cycles, and a
  maintenance sweep for about 2,048 passes plus its write-backs. A saturated
  slice can hold the patrol scrubber off for any time, and an error whose
  correction is refused because the line holds a lock is found again in the
  next pass.
- After a write-back-all a dirty sector that meets a new double-bit error
  becomes clean without its poison bit, and a later read refetches the
  poisoned copy from memory. A read with errors in several sectors starts a
  correction for the lowest sector only.
- A second uncontained record that meets a full slice record queue while the
  first waits in the holding register is counted in `ERR_OVERFLOW` but does
  not raise FATAL.
- Every L2 pipeline pass writes its tag set back, which costs tag RAM power.
- `tag_merge_drop`, the directed test of an acknowledged write under a tag
  error, reaches the lock-pass rebuild in one of its 48 rounds (the rebuild
  is hit 168 times over the two-SM suite in `make coverage`), and
  `scrub_store_race` checks data only, so it does not show a store meeting a
  correction made by the scrubber. The scrub tests
  run on the two-SM model only.
- `make elab` reads every unit at its product parameters, and the top-level
  glue only through the two-SM wrapper. Yosys with `read_slang` makes a copy
  of every one of the 16 L1s and slices, and an elaboration of the 16-SM top
  with its hierarchy kept was stopped at 16.5 GB after 11 minutes in `proc`.
  The units cannot be read as black boxes because they have type parameters.
  Verilator lint and slang read the full top.
- `make synth` times each unit alone against a quarter period on its ports,
  before placement and without wires or high-fanout buffering, so paths
  between units are not timed end to end.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, listed by `rtl/rvm_mss.f` |
| `rtl/asap7/` | behavioural models of the ASAP7 macros that the RAM wrappers tile |
| `syn/` | the two-SM, two-slice wrapper, the Yosys elaboration script and the synthesis and timing scripts |
| `include/` | register header |
| `dv/tb/` | top-level testbench and reference model |
| `dv/xbar/`, `dv/atomic/`, `dv/coalescer/`, `dv/l1/`, `dv/l2/`, `dv/csr/`, `dv/err_log/`, `dv/sram/` | unit testbenches |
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
