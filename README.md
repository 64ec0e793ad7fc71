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
  errors (shared memory). A store or atomic enters the pipeline right behind
  a load of its line and waits in a hold queue in front of the sender until
  that load's parity check.
- L1 miss handling: 32 MSHRs with epochs and the close/no-install rule, up to
  8 waiters per sector (32 per MSHR) in a RAM list, a ninth waiter seals the
  MSHR (it still installs) and opens a new one, fill buffer installed in
  one pass, response reservation so both response ports sink a flit every
  cycle.
- Scope engine: write and read counters for 48 warps, workgroup, device and
  system fences, flash invalidation, system invalidates to every slice. Fence
  completions leave as a warp mask in their own field of the SM response, so
  any number of warps complete in one transfer.
- Crossbar: 16x16 request and 16x32 response networks, 16-entry virtual output
  queues, two-stage age allocator (the five oldest eligible heads of each
  input are ranked into registers a cycle ahead, and two passes over disjoint
  outputs grant from them), credit flow, registered stall output for the
  counters.
- L2 slice: 16-way sets with sector valid, dirty and poison bits, tree
  pseudo-LRU, per-policy allocation, replay queue, SECDED on tags and data,
  32 MSHRs with line buffers and a three-stage responder, 16-entry
  write-back buffer that applies the update stage's command a cycle later
  with a bypass into its lookups, byte-mask forwarding and retry of failed
  writes, system-shared write-through of stores and atomics,
  system-invalidate sweeps, maintenance sweeps of one set and way per pass, and
  a patrol scrubber that reads every sector and tag at the lowest priority and
  corrects, invalidates or poisons what it finds.
- L2 atomic unit: 32- and 64-bit integer atomics and FP32 add with forwarding.
  Atomics to one hot word reach one lane per cycle with two-lane flits, and
  responses of system-shared atomics wait for their write in a queue of their
  own.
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
| response-network saturation throughput, 16x32, uniform traffic | 0.949 flit per input per cycle | 0.9 | `test-xbar` |
| request-network saturation throughput, 16x16 | 0.727 flit per input per cycle | none | `test-xbar` |
| longest head-of-queue wait under hotspot traffic, 16x16, counting request cycles with a slice credit | 35 cycles request, 33 response | stated bound 287 | `test-xbar` |
| L2-hit load throughput, 16 SMs, 2 MiB resident, 20,000 cycles | 478.7 B per cycle, 93.5% of 512 B | 85% of 512 B per cycle | `test-top` (`perf_l2_hit`, full) |
| streaming reads, memory latency 144 plus up to 32 cycles | 92.1% of the AXI read bandwidth of 8 ports | 90% | `test-top` (`perf_stream`, full) |
| device release after the later of the last acknowledgment and the last read return, 48 warps of one SM together under load | 2 cycles at most | 12 cycles | `test-top` (`release_burst`, full and small) |
| adds to one 64-bit word, one lane per cycle with two-lane flits | 4,096 lanes from two SMs in 4,428 cycles; 8,192 lanes from 16 SMs in 8,531 cycles | one lane per cycle (the tests allow 2,000 cycles over the lane count) | `test-top` (`hot_atomics` small, `hot_atomics_all_sms` full) |
| top-level tests | 85 of 86 pass (73 two-SM, 13 full); `l1_load_store` (small) fails on its rate check | all | `test-top` |
| RTL line and branch coverage, two-SM tests | 99.3% line, 98.9% branch, 87 of 87 cover points | 90%, every cover point | `coverage` |
| proofs | 17 of 17 (13 unbounded, 4 bounded with stated depth) | all | `formal` |
| mutants | 25 rows (M02, M04, M09, M24 and M27 left with their lines): 22 joined, 21 killed and 1 waived survivor; M26 and M30 proved equivalent by eqy, M20 equivalent by identical elaborated netlists | every joined mutant killed or proved equivalent, at most two waived | `mutants` |
| 16-SM testbench model build | 203 s during a `.ci/run` on 8 cores; 511 to 683 s with 2 compile jobs on a loaded machine (earlier measurement); peak 2.2 GB | about ten minutes on 2 cores | `build-full` |
| FP32 atomic forwarding loop, slow corner, before placement | 2,259 ps including setup | 2,500 ps budget, 2,778 ps clock | `synth` |
| `.ci/run` on 8 cores, clean clone, empty HOME | 1,578 s (26 minutes), passed | about 30 minutes | `check` |

`make synth` maps each unit once at full size, keeps the hierarchy below it,
takes the RAM macros as black boxes with their liberty timing, and times it
with OpenSTA at the slow corner (RVT SS libraries, 2,778 ps, a quarter period
of delay on every port, no wires). The figures come from several source trees
of this development round, named in `doc/microarchitecture.rst` (Synthesis).
The slice and the crossbar were measured on their final RTL; the L1 on RTL
before its flit budget grew from four entries to six. No single `make synth`
has run on the final tree.

| unit | cells | macros | worst setup slack | worst path |
|---|---|---|---|---|
| `rvm_l1` | 1,039,073 | 144 | 400 ps | `u_coalescer/b_remaining[2]` to `u_rsp/count[265]` |
| `rvm_l2_slice` | 432,197 | 136 | -123 ps | `u_issue/t_lock[0]` to the read enable of `u_mshr/u_merge` |
| `rvm_xbar` | 782,940 | 240 | -437 ps | `u_rsp_net/g_in[12].u_voq/entry_dest[2]` to `u_rsp_net/g_in[0].u_voq/next_entry[60]` |
| `rvm_mem_port` | 11,481 | 0 | 1,410 ps | `rd_id_busy[62]` to `read_table[427]` |
| `rvm_csr` | 12,050 | 0 | 476 ps | `paddr[5]` to `u_counters/value[382]` |
| `rvm_err_log` | 5,114 | 0 | 1,197 ps | `in_valid[22]` to `last_grant[3]` |
| `rvm_l2_atomic` | 19,501 | 0 | 491 ps | `u_fadd.b[32]` to `r_result[236]` |

`make pnr` has routed three blocks of the two-SM build (slacks at the slow (WC)
and fast (BC) corners after routing, with extracted parasitics; details in
`doc/microarchitecture.rst`, Layout):

| block | cells | DRC | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|
| `rvm_err_log_block` | 1,595 | 0 | 1,633.6 ps | 7.3 ps | 1,871.5 ps | 27.2 ps |
| `rvm_csr_block` | 13,591 | 0 | 478.4 ps | 27.8 ps | 965.9 ps | 23.7 ps |
| `rvm_mem_port_block` | 18,280 | 0 | 967.9 ps | 28.5 ps | 1,187.8 ps | 25.5 ps |

## Known issues

Missed targets and tests that fail:

- `l1_load_store` (small) fails its rate check and is listed in
  `dv/tests/known_failures.txt`. A load and a store of one warp to one
  resident line take about 5.3 cycles a pair against the 5.26 allowed (a
  store alone, 3.76 cycles, plus 1.5), and pairs from two warps take 5.64
  cycles, against 4.66 before the hold queue. The likely cause, from
  reasoning only, is that a load holds a flit entry from T to H in case it
  misses while stores to the line keep the sender full.
- `rvm_l2_slice` misses the clock by 123 ps and `rvm_xbar` by 437 ps in
  `make synth`, after two attempts at each (they were at -722 and -810 ps).
  In the slice the update decision is complete at 1,099 ps and the rest of
  the path lies in the miss handler, where the stager's take waits for the
  install pass of the same cycle. In the crossbar the path runs from the
  destination of a head that is new to the grant stage through its pass
  choice, the second-pass arbiter and the choice between an input's two
  grants, to the queue's link logic. Both are described in
  `doc/microarchitecture.rst` (Synthesis).
- `make pnr` fails, because only three of its eight blocks have been routed:
  `rvm_err_log_block`, `rvm_csr_block` and `rvm_mem_port_block` pass every
  check at both corners. `rvm_l2_atomic_block`,
  `rvm_xbar_block` (two by two, whole), `rvm_l2_lock`, `rvm_l2_replay` and
  `rvm_l1_mshr_block` (a quarter of the MSHRs) have not been routed.
  `rvm_l1` and `rvm_l2_slice` are far past 40,000 cells even at two SMs and
  have no block of their own, so paths that cross their units are not timed
  after layout.
- The gate-level checks of `make pnr` have run only in part. The reset check
  from unknown state in Icarus passes on the Yosys netlists of all seven
  blocks, and on the synthesized and the routed netlists of the error log,
  CSR block and memory port from the layout flow. The top-level test
  on netlists passed for `err_storm` with the routed error log, and for
  `csr_regs` and `random` with the synthesized CSR block and memory port.
  The atomic unit, crossbar, lock and replay netlists have not run a
  top-level test, and there is no netlist of the whole two-SM top (its
  generic mapping in Yosys had not finished after an hour).
- The proof of the memory port's read-sector budget runs with two read IDs,
  because `abc pdr` did not finish it with four in 40 minutes. With four IDs
  the budget is checked only in simulation, by `make formal-sva`, which is not
  part of CI.
- One mutant survives and is waived (`dv/mutants/waived.txt`): the L1
  pseudo-LRU bit changes only the replacement order. M20 is shown equivalent
  by netlist identity of the elaborated mutant and design, because its eqy
  run does not finish; it is not proved by eqy.

Weaknesses found by reasoning or by probes:

- The two-stage crossbar allocator lowered the request-network saturation
  rate of `make test-xbar` from 0.809 to 0.727 flit per input per cycle (no
  target is set) and the response network's from 0.972 to 0.949. A head whose
  output regains a credit is offered a cycle later, and an input's age is
  taken from its ranking of the cycle before. The head-wait bound counts only
  cycles in which the slice holds a credit, and it is checked in simulation
  only. The proof `rsp_2x4_d2_order` takes about 165 s alone but reached its
  540 s limit once on a machine at load 20.
- The crossbar's output switches select each output bit with a 16-to-1
  multiplexer on a binary index, about 451,000 of its 782,940 cells.
- The L1 grew by 187,312 cells to 1,039,073. Its retry queue (97,419 cells)
  stores the whole pass with the line request's data, which a retry never
  uses.
- A line refetched after a parity error on a load hit is not installed, and
  flits behind a held store wait about two cycles. The older fill of a sealed
  L1 MSHR can install after the newer fill of the MSHR that replaced it,
  which only racy loads can see.
- After a carve-out change the L1 zeroes the shared rows in free bank cycles,
  and shared-memory passes wait for it for up to 768 cycles.
- `sm_req_ready` depends on `sm_req.op` and, for a fence, on its malformed
  check, so that a fence passes stalled line requests. The SM must not derive
  `sm_req_valid` or `sm_req` from it.
- A second write to a line in the write-back buffer always waits for the
  write response. The merge into an entry before its AW is never taken,
  because every update command marks its entry queued, so the buffer's merge
  logic is unused. A partial write or atomic to a buffered line also waits
  for the write response instead of merging.
- The replay queue is strict first-in first-out per slice and issues one
  replay every second cycle. Single-lane atomics to one word should reach only
  about half a lane per cycle, because each atomic pass takes a second data
  slot (not measured). Responses of system-shared atomics wait in arrival
  order, at most eight per slice.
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
  first waits in the holding register is lost and counted in `ERR_OVERFLOW`.
  FATAL is raised when the first is delivered.
- Every L2 pipeline pass writes its tag set back, which costs tag RAM power.
- `tag_merge_drop`, the directed test of an acknowledged write under a tag
  error, reaches the lock-pass rebuild in one of its 48 rounds, and
  `scrub_store_race` checks data only, so it does not show a store meeting a
  correction made by the scrubber. The scrub tests run on the two-SM model
  only.
- `make elab` reads every unit at its product parameters, and the top-level
  glue only through the two-SM wrapper. Yosys with `read_slang` makes a copy
  of every one of the 16 L1s and slices, and an elaboration of the 16-SM top
  with its hierarchy kept was stopped at 16.5 GB after 11 minutes in `proc`.
  The units cannot be read as black boxes because they have type parameters.
  Verilator lint and slang read the full top.
- `make synth` times each unit alone against a quarter period on its ports,
  before placement and without wires or high-fanout buffering, so paths
  between units are not timed end to end.
- `make pnr` times the ports against one virtual clock with a 50 ps latency,
  which cannot follow both corners: at the slow corner the port hold checks
  are pessimistic (hence many hold buffers) and the input setup checks
  optimistic. The RAM macros have liberty files of one corner only.
- The reset check of the gate-level netlists holds every input idle, so a
  flop without reset that matters only once traffic starts is not caught,
  and the cell models have no delays.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, listed by `rtl/rvm_mss.f` |
| `rtl/asap7/` | behavioural models of the ASAP7 macros that the RAM wrappers tile |
| `syn/` | the two-SM, two-slice wrapper, the Yosys elaboration script, the synthesis and timing scripts, the layout flow (`syn/pnr/`) and the gate-level checks (`syn/gates/`) |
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
`small`). `make model` runs the Murphi models (it installs `rumur` with apt),
`make synth` maps and times every unit with the ASAP7 libraries of the
OpenROAD flow, and `make pnr` takes the blocks of the two-SM build (units
whole where they are under 40,000 cells, otherwise units inside them, listed
in `PNR_BLOCKS` of `syn/pnr.mk`) through the OpenROAD flow from one
configuration and one SDC and then runs the gate-level checks on their
netlists (`make gates`); none of these is part of CI. The FP32 vectors are regenerated and
compared by `make check-fp32-vectors`, which needs the PyPI package
`softfloatpy`.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with yices, Python 3 and, where installed, ccache. `make synth` also needs
OpenSTA (`sta`) and `$FLOW_HOME` of the OpenROAD flow scripts, and
`make pnr` the OpenROAD flow and Icarus Verilog.
