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

| figure | measured | target | make target |
|---|---|---|---|
| response-network saturation throughput, 16x32, uniform traffic | 0.982 flit per input per cycle | 0.9 | `test-xbar` |
| request-network saturation throughput, 16x16 | 0.821 flit per input per cycle | none | `test-xbar` |
| longest head-of-queue wait under hotspot traffic | 37 cycles | stated bound 287 | `test-xbar` |
| device release response after the later of the last acknowledgment and the last read return | 4 cycles | 12 cycles | `test-top` (`release_latency`) |
| L2-hit load throughput, 16 SMs, 2 MiB resident | not measured | 85% of 512 B per cycle | `perf-top` (`perf_l2_hit`) |
| streaming reads | not measured | 90% of AXI read bandwidth | `perf-top` (`perf_stream`) |
| top-level tests, two-SM configuration | 36 of 37 pass; `l1_parity` fails | all | `test-top` |
| RTL line and branch coverage | 99.7% line, 98.7% branch, 81 of 84 cover points | 90%, every cover point | `coverage` |
| proofs | 15 of 15 (11 unbounded, 4 bounded with stated depth) | all | `formal` |
| mutants | 21 joined: 19 killed, 2 waived survivors; M26, M27 and M30 proved equivalent by eqy | every joined mutant killed or proved equivalent, at most two waived | `mutants` |
| protocol models | both pass, all eight faulty variants caught | all | `model` |

The coverage figure was measured before the last fixes of this build, and
`make coverage` prints the current one.

## Known issues

Missed targets and tests that fail:

- `l1_parity` fails: under injected L1 data parity errors a device-scope
  load is never answered and the testbench watchdog fires. This is a hang and
  must be fixed before a release.
- The 16-SM simulation model generates over 800 MB of C++ and did not finish
  compiling on this machine, so `perf_l2_hit` and `perf_stream` have never run
  and the L2-hit and streaming targets are not measured. `test-top` builds only
  the two-SM model and lists both tests as known failures; `make perf-top`
  builds the 16-SM model. The code size of the slice, the crossbar arbiter and
  the shared-memory planner must come down first.
- Three cover points are missed (eight waiters in one L1 miss, sixteen in one
  L2 miss, 160 read sectors on one port); they are listed in
  `dv/coverage/known_misses.txt`.
- Two mutants survive and are waived (`dv/mutants/waived.txt`): the L1
  pseudo-LRU bit and a replay wake-up term change only replacement order or
  latency. Mutants whose survivor analysis was not finished are not yet in
  `dv/mutants/joined.txt`: M11, M22 and M29 survive `test-l2` and need new tests (error-record backpressure, L2 victim order, victim search), and M19, M20 and M24 are not yet run to a verdict or proved equivalent.

Not built:

- Maintenance operations (write back all, invalidate all, invalidate range)
  and their registers.
- Slice hash apply: `HASH.SELECT` is stored, the active hash stays at its reset
  value.
- Patrol scrubber and event counters.
- Synthesis and layout (`make synth`, `make pnr`). The RAM wrappers have only
  their simulation models and do not yet tile the ASAP7 macros.
- System-scope atomics to system-shared lines are performed in the L2 but not
  written through to memory.

Timing, not yet measured by any synthesis run:

- The FP32 atomic forwarding loop was estimated at about 3.8 ns by a
  placement probe, against its 2.5 ns budget (design review DR-13).
- The L2 update stage does the ECC check, compare, MSHR, write-back buffer,
  replay and lock lookups, victim choice and update in one cycle.
- The L1 H stage does the 32-entry MSHR lookup, tag compare and decision in one
  cycle, and the partial-word merge in R reads, merges and writes a bank in one
  cycle.
- The coalescer's `req_ready` depends combinationally on the pipeline's
  admission, and both crossbar allocation passes sit in one cycle.

Weaknesses found by reasoning:

- A load that meets an L1 parity error is retried behind younger requests, so
  a same-warp store to that line within two cycles can be seen early.
- L1 waiters are 8 per MSHR rather than 8 per sector; a full MSHR is closed and
  a new one allocated.
- After a carve-out change the L1 zeroes the shared rows, one per cycle, which
  holds the pipeline for up to 768 cycles.
- A partial write or atomic to a line in the write-back buffer waits for the
  write response instead of merging, and only one replay is in flight per
  slice.
- A system-invalidate sweep holds the slice input for about 128 cycles.
- A double-bit tag error between the read and the write of a read-modify-write
  drops the acknowledged partial write.
- L1 parity records are dropped when their two-entry buffer is full; L2 read
  error records are lost past eight queued ones; a POISON_WRITE record is lost
  when a write error record comes in the same cycle.
- Fence completions leave the scope engine one per cycle, so about ten warps
  reaching zero together can push the last release past 12 cycles. A release
  can also wait in the in-order coalescer behind another warp's stalled line
  request.
- `rvm_l2_slice.sv` and `rvm_l1_pipe.sv` are past the 600-line guide and
  should be split.
- The elaboration target reads every module through the two-SM configuration
  and raises slang's unroll limit for the shared-memory planner.
- The L1 unit testbench starts from zero state because its L2 model is not
  reset; the top-level tests start from random state.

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
