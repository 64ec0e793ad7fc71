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
  that load's parity check. Stores and atomics count against six flit
  entries and loads between tag compare and hit decision against three of
  their own, so stores do not wait for a load that may miss. The flit, hold,
  beat and response queues sit in RAMs.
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
  queues, an age-based output-first allocator with two iterations that works
  from registered queue heads and credits only, registered one-hot grants that
  pop the queue in the next cycle and drive an AND-OR output select, credit
  flow with the pending grant subtracted, and a registered stall output for
  the counters.
- L2 slice: 16-way sets with sector valid, dirty and poison bits, tree
  pseudo-LRU written one cycle after its pass with forwarding to the next
  pass of the set, per-policy allocation, replay queue, SECDED on tags and
  data with the tag decoder beside the compare (a pass that reads a tag error
  changes nothing, writes the corrected set back and is retried, and a
  one-set repair copy keeps a stuck tag bit from stopping its set), a
  decision split by pass kind, sector locks for partial stores, which later
  partial stores to the sector join and stores to other sectors of the line
  take side by side, corrections that carry no data, take a sector lock from
  the result stage (one lock is kept for them), read the sector again and
  write only an error that is still there, a refill merged under a partial
  store whose read finds a new double-bit error in a clean sector,
  32 MSHRs with line buffers, a miss-handler stager that acts only on
  registered install outcomes, and a three-stage responder, a tag set written
  only when a pass changes it, 16-entry write-back buffer that applies the
  update stage's registered command a cycle later and counts it in the next
  pass's lookup and free count, keeps a store's entry open to merges for 16
  cycles (system-shared atomics merge too), forwards by byte mask and retries
  failed writes, system-shared
  write-through of stores and atomics, system-invalidate sweeps, maintenance
  sweeps of one set and way per pass, and a patrol scrubber that reads every
  sector and tag at the lowest priority, takes the next slot once a read has
  waited 64 cycles, and corrects, invalidates or poisons what it finds.
- L2 atomic unit: 32- and 64-bit integer atomics and FP32 add with forwarding.
  An atomic right behind another on its sector skips the array read and takes
  the older result's data slot, and atomics of one line issue from the replay
  queue right behind its head, so atomics to one hot word reach one per cycle
  whatever their lane count. Responses of system-shared atomics wait for
  their write in a queue of their own.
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

### Release 1.0 sign-off

Release 1.0 is not signed off: the layout of the two-SM build with the clock
uncertainty is not complete.

| check | make target | result | commit |
|---|---|---|---|
| lint (Verilator `-Wall`, slang; 16-SM and two-SM) | `lint`, in `check` | pass | `abd7170` |
| unit testbenches | `test`, in `check` | all pass (crossbar 14, atomic 16 and 16, RAM wrappers, coalescer, L1, L2 three seeds, record queue 6, error log 3, CSR 6) | `abd7170` |
| top-level tests, 16-SM and two-SM | `test`, in `check` | 111 of 113; `tag_merge_drop` and `tag_merge_drop_two` fail (known failures) | `abd7170` |
| elaboration (Yosys) | `elab`, in `check` | pass, the top through the two-SM wrapper | `abd7170` |
| coverage | `coverage`, in `check` | 99.4% line, 98.6% branch, 87 of 87 cover points | `abd7170` |
| proofs and their SVA twins | `formal`, `formal-sva`, in `check` | 22 of 22, twins pass on three seeds | `abd7170` |
| equivalence of the L2 MSHR split | `formal-equiv` | 152 of 152 and 180 of 180 partitions at 2 and 4 MSHRs, the reference copy carrying the same read issue order, lookup, stager hold and kept-entry count | the MSHR files and `.eqy` files of `3ae4404` (unchanged since) |
| port assertion faults | `check-port-assertions`, in `check` | 57 of 57 faults stop on their own assertion | `abd7170` |
| mutants | `mutants`, in `check` | 24 of 24 killed, 4 equivalent, none waived | `abd7170` (M20's equivalence shown at `b23bad9`, its unit unchanged since) |
| protocol models | `model` | 3 of 3 with no error, 19 of 19 faulty variants caught | `21c41aa` (models unchanged since) |
| `.ci/run` | `check` | pass, 39.0 minutes on eight cores of an otherwise idle machine, 158.1 CPU-minutes, over the 120 of the budget (Known issues) | `4c4ad3c` |
| synthesis of every unit | `synth` | pass: 9 of 9 units meet the clock, the tightest `rvm_xbar` by 15.9 ps and `rvm_l2_slice` by 29.5 ps; 74 connections between units, none negative; 84 minutes one unit after another beside layout runs | `4addb98`, every unit in one run |
| layout with the clock uncertainty | `pnr` | fails: 36 of 45 blocks routed and clean at both corners; 9 not routed with the released RTL and settings | runs of RTL and settings unchanged in the released tree |
| gate-level checks | `gates-reset`, `gates-top` | each of the 36 routed blocks passes reset from X, 30 of them their top-level test with the routed netlist in place, and two reduced ones theirs with a two-SM Yosys netlist of the unit | runs of RTL unchanged in the released tree |

What fails or was not run:

- `tag_merge_drop` and `tag_merge_drop_two` fail, because their stimulus does
  not reach the drop of a locked line; `make test-l2` covers the case.
- 9 blocks are not routed with the clock uncertainty and the released RTL
  and settings, so they have no gate-level check on a routed netlist, and
  `make pnr` fails.
  Three routed blocks have had no top-level test with their netlist in place
  (`rvm_l1_shared_ctrl_block`, `rvm_coalescer_bytes_block` and
  `rvm_l2_line_buffer_block`). A block laid out at reduced sizes runs its
  top-level test with a two-SM Yosys netlist of its unit in place, not its
  routed netlist.
- `make formal-equiv` and `make model` are not part of `make check`.
- The 16-SM top is elaborated by Yosys only through the two-SM wrapper.

### Figures

Each figure names the make target that measured it. The top-level tests run
on the product configuration (16 SMs, 16 slices, 8 ports, `full`) and on the
two-SM build (`small`).

| figure | measured | target | make target |
|---|---|---|---|
| response-network saturation throughput, 16x32, uniform traffic | 1.000 flit per input per cycle | 0.9 | `test-xbar` |
| request-network saturation throughput, 16x16 | 0.887 flit per input per cycle | none | `test-xbar` |
| longest head-of-queue wait over every phase, 16x16, counting request cycles with a slice credit | 40 cycles request, 42 response | stated bound 287 | `test-xbar` |
| L2-hit load throughput, 16 SMs, 2 MiB resident, 20,000 cycles | 493.3 B per cycle, 96.3% of 512 B | 85% of 512 B per cycle | `test-top` (`perf_l2_hit`, full) |
| streaming reads, memory latency 144 plus up to 32 cycles | 92.1% of the AXI read bandwidth of 8 ports, longest load wait 688 cycles | 90% | `test-top` (`perf_stream`, full) |
| longest load wait under a 24,000-cycle stream of whole-line loads, memory latency 144 to 176 cycles | 574 cycles at two SMs (489 to 579 over seeds 1 to 5) and 574 at 16 SMs, 93.0% of the AXI read bandwidth | every request answered within 20,000 cycles | `test-top` (`stream_wait`, small and full) |
| device release after the later of the last acknowledgment and the last read return, 48 warps of one SM together under load | 2 cycles at most | 12 cycles | `test-top` (`release_burst`, full and small) |
| adds to one 64-bit word with two-lane flits | 4,096 lanes from two SMs in 4,445 cycles; 8,192 lanes from 16 SMs in 8,534 cycles | one lane per cycle (the tests allow 2,000 cycles over the lane count) | `test-top` (`hot_atomics` small, `hot_atomics_all_sms` full) |
| single-lane atomics to one 64-bit word, every warp of every SM | 64-bit add: 4,128 lanes from two SMs in 4,457 cycles, 4,608 from 16 SMs in 4,940; FP32 add: 4,128 in 4,156 and 4,608 in 4,636; CAS loops exact | one atomic per cycle (the tests allow 2,000 cycles over the count) | `test-top` (`hot_atomics_single_lane`, small and full) |
| back-to-back partial stores to one resident line of a slice | 64 to one sector in 92 cycles, 64 to the four sectors in turn in 134 cycles (385 cycles each with the same stimulus on the tree before the sector locks) | none (the test allows 2 cycles per store plus 16) | `test-l2` |
| load and store pairs to one resident L1 line, two-SM | stores alone 1.16 cycles a request; load then store, store then load and two warps 1.00 | store alone plus 1.5 cycles a pair | `test-top` (`l1_load_store`, small) |
| longest wait of a sector load while both SMs send full-sector stores to the other sectors of its line for 30,000 and 24,000 cycles | 219 and 239 cycles, 20,466 stores | every request answered within 20,000 cycles | `test-top` (`merge_install_wait`, small) |
| longest request wait, random mix of every warp of both SMs on 48 lines of two sets of slice 0, 24,000 cycles | 1,196 cycles over 5,321 requests | every request answered within 20,000 cycles | `test-top` (`wait_probe`, small) |
| write-back buffer merge, 192 system-shared stores to 4 lines | 52 AW bursts, exact bytes and strobes | fewer bursts than stores | `test-top` (`wbuf_merge`, small) |
| top-level tests | 111 of 113 pass (98 two-SM, 15 full); `tag_merge_drop` and `tag_merge_drop_two` fail (Known issues) | all | `test-top` |
| RTL line and branch coverage, two-SM tests | 99.4% line, 98.6% branch, 87 of 87 cover points | 90%, every cover point | `coverage` |
| proofs | 22 of 22 (19 unbounded, 3 bounded with stated depth), the longest 33 s wall on 2 cores and 95 s on 6 cores beside layout runs | all | `formal` |
| protocol models | slice pipeline model: 4,363,187 states in 151 s with no error, its liveness property included (commit `21c41aa`, 37 min for the whole target on two verifier threads beside layout runs); 19 of 19 faulty variants of the three models caught, nine of them of the slice model, the slowest in 207 s (`doc/models.rst`) | no error, each model within 300 s, every variant caught | `model` |
| equivalence of the L2 MSHR split with the unit before it, with the same later changes applied to both | 152 of 152 eqy partitions proved at 2 MSHRs and 2 waiters (555 s), 180 of 180 at 4 MSHRs and 4 waiters (839 s), one thread each beside other builds; not part of `make check` | every output equal in every cycle from reset, at a stated small size | `formal-equiv` |
| SVA twins of the proofs, three seeds | pass | all | `formal-sva` |
| port assertions of `rvm_mss`, protocol faults | 57 of 57 stop on their own assertion at the expected edge: 32 on what the block receives (19 SM request hold faults, 2 R EXOKAY, a stray R, early and missing RLAST, a stray B, B EXOKAY, two PENABLE without a setup phase, PADDR, PWRITE and PWDATA changed in the access phase, PSEL dropped in a wait state) and 25 on what it sends, planted on copies of `rvm_mem_port`, `rvm_l1_ports`, `rvm_l1_rsp` and `rvm_csr`; a stray R beat as `rst_n` rises fires nothing; 89 s wall and 2.4 CPU-minutes in the two-core `.ci/run` below, the planted copy's build included | every such assertion shown to fire | `check-port-assertions` (in `make check`) |
| mutants | 28 rows: 24 joined and 4 equivalent (M20 by identical elaborated netlists, M26 and M30 by eqy, M35 by eqy with an `sby` strategy proving the miter from reset with abc pdr), none waived; M28 and M01 left the table because their lines are gone; all 24 joined rows killed in the six-core `.ci/run` below (456 s wall, 26.9 CPU-minutes) | every joined mutant killed or proved equivalent, at most two waived | `mutants` |
| 16-SM testbench model build | 293 s wall, 8.4 CPU-minutes, in the two-core `.ci/run` below with an empty compiler cache | about ten minutes on 2 cores | `build-full` |
| `.ci/run`, clean clone, empty HOME and compiler cache, eight cores with nothing else running, commit `4c4ad3c` | passed: 2,338 s (39.0 minutes) wall, 158.1 CPU-minutes (lint and elaboration 10.2, proofs 1.1, SVA twins 0.6, tests 103.6, coverage report 0.1, port assertion faults 3.6, mutants 38.7); 16-SM model build 232 s, 12.4 CPU-minutes | 80 minutes on 2 cores, 120 CPU-minutes | `check` |
| `.ci/run`, clean clone, empty HOME and compiler cache, two cores to itself (`taskset -c 0,1`, layout runs on the other six), commit `fda2224` | passed: 2,805 s (46.8 minutes) wall, 85.7 CPU-minutes (lint and elaboration 6.0, proofs 0.9, SVA twins 0.5, tests 61.9, coverage report 0.1, port assertion faults 2.4, mutants 14.0) | 80 minutes on 2 cores, 120 CPU-minutes | `check` |
| FP32 atomic forwarding loop, slow corner, before placement | 2,259 ps including setup | 2,500 ps budget, 2,778 ps clock | `synth` |

`make synth` maps each unit once at full size, keeps the hierarchy below it,
takes the RAM macros as black boxes with their liberty timing, and times it
with OpenSTA at the slow corner (RVT SS libraries, 2,778 ps, a quarter period
of delay on every port, a setup uncertainty of 277.8 ps, no wires). It then
times every connection between units from the units' port slacks
(`doc/microarchitecture.rst`, Synthesis). Every figure below is of the
released RTL, from one plain `make synth` of every unit at commit `4addb98`.

| unit | cells (macros apart) | macros | worst setup slack | total negative slack | worst path |
|---|---|---|---|---|---|
| `rvm_l1` | 838,992 | 300 | 183.2 ps | 0 | a bank macro's read data through the bank read's parity check to `u_pipe/u_access/u_beats/late` |
| `rvm_xbar` | 660,518 | 240 | 15.9 ps | 0 | `u_rsp_net/u_alloc/grant_in[81]` to `grant_in[133]` |
| `rvm_l2_slice` | 474,049 | 136 | 29.5 ps | 0 | `u_issue/t_kind[2]` through the update unit's line of the pass, the write-back buffer's line lookup and the request decision to the lock table's `allocate[2]` |
| `rvm_l2_atomic` | 19,501 | 0 | 213.5 ps | 0 | `u_fadd.b[32]` to `r_result[236]` |
| `rvm_csr` | 12,109 | 0 | 281.5 ps | 0 | `paddr[6]` to `u_counters/value[185]` |
| `rvm_mem_port` | 11,982 | 0 | 1,147.3 ps | 0 | `rd_id_busy[61]` to `read_table[376]` |
| `rvm_err_log` | 5,114 | 0 | 919.6 ps | 0 | `in_valid[22]` to `last_grant[3]` |
| `rvm_maint` | 523 | 0 | 1,459.3 ps | 0 | `errors[0]` to `errors[1]` |
| `rvm_mss_status` | 21 | 0 | 963.5 ps | 0 | `slice_init_done[9]` to `l2_ready` |

The connection check over the nine units' reports (`syn/report.py`, as
`make synth` runs it) times 74 connections between units, and none is
negative. The tightest is `rvm_mss_status.l2_ready` into `rvm_l1` and on to
`sm_req_ready` at 760 ps, then the error-drop count of the slice to
`rvm_err_log` at 810 ps. The first through the crossbar is `rvm_xbar.rsp_out`
to `rvm_l1.net_rsp` at 1,074 ps. Mapping took 47 minutes for the crossbar
(3.5 GB), 17 minutes for `rvm_l1` and 9 minutes for the slice (1.5 GB each)
beside layout runs.

`make pnr` takes the blocks of `syn/pnr/blocks.txt` through layout. A unit
under 40,000 cells is a block of its own at the parameters of the two-SM
build, and a larger one is laid out at a reduced size (marked reduced in
`blocks.txt`). `rvm_mss`, `rvm_l1`, `rvm_l1_pipe`, `rvm_l2_slice`,
`rvm_l2_mshr`, `rvm_coalescer` and `rvm_l1_shared` only connect their units,
and `block.py cover`, which `make pnr-layout` runs first, fails if a module of
the two-SM build is in no block and not on that list, or if a module in no
block holds a flop of its own. Cell counts of units not yet laid out are from
the flow's synthesis step (`doc/microarchitecture.rst`, Layout), and those of
the slice's own units from the Yosys mapping of `make gates-reset`.

| block | units covered | sizes |
|---|---|---|
| `rvm_err_log_block` | `rvm_err_log`, `rvm_fifo` | four sources |
| `rvm_reset_sync_block` | `rvm_reset_sync` | two stages |
| `rvm_maint_block` | `rvm_maint` | two-SM |
| `rvm_csr_block` | `rvm_csr`, `rvm_csr_counters`, `rvm_fifo` | two-SM |
| `rvm_mem_port_block` | `rvm_mem_port`, `rvm_fifo` | two-SM |
| `rvm_xbar_block` | `rvm_xbar`, `rvm_xbar_net`, `rvm_xbar_alloc`, `rvm_xbar_voq`, `rvm_age_arb`, `rvm_sram_1r1w` | 2 by 2, whole |
| `rvm_coalescer_ctrl_block` | `rvm_coalescer_ctrl`, `rvm_fifo` | two-SM, 36,028 cells |
| `rvm_coalescer_bytes_block` | `rvm_coalescer_bytes` | one of eight byte lanes, 18,168 cells |
| `rvm_l1_tags_block` | `rvm_l1_tags`, `rvm_sram_1r1w` | two-SM |
| `rvm_l1_decide_block` | `rvm_l1_decide` | two-SM, 5,976 cells |
| `rvm_l1_hold_block` | `rvm_l1_hold`, `rvm_sram_1r1w` | two-SM, depth 9 |
| `rvm_l1_access_block` | `rvm_l1_access`, `rvm_l1_banks`, `rvm_l1_queue`, `rvm_fifo`, `rvm_sram_1p`, `rvm_sram_1r1w` | 64 of 256 sets, 35,830 cells |
| `rvm_l1_shared_ctrl_block` | `rvm_l1_shared_ctrl` | two-SM, 18,840 cells |
| `rvm_l1_shared_plan_block` | `rvm_l1_shared_plan` | 8 of 32 banks, one of four slices, 22,493 cells |
| `rvm_l1_shared_lanes_block` | `rvm_l1_shared_lanes` | 8 of 32 lanes, one of four slices, 25,989 cells |
| `rvm_l1_admit_block` | `rvm_l1_admit`, `rvm_fifo` | two-SM, 6,278 cells |
| `rvm_l1_pass_stage_block` | `rvm_l1_pass_stage` | two-SM (T, C and H stages), 5,421 cells |
| `rvm_l1_bank_stage_block` | `rvm_l1_bank_stage` | two-SM (D and R stages), 6,895 cells |
| `rvm_l1_ports_block` | `rvm_l1_ports`, `rvm_fifo` | two-SM, 2,456 cells |
| `rvm_mss_status_block` | `rvm_mss_status` | two-SM, 3 cells |
| `rvm_l1_mshr_block` | `rvm_l1_mshr`, `rvm_sram_1r1w` | 4 of 32 MSHRs |
| `rvm_l1_sender_block` | `rvm_l1_sender`, `rvm_l1_queue`, `rvm_fifo`, `rvm_sram_1r1w` | depth 10, 8 of 32 atomic slots, 20,822 cells |
| `rvm_l1_scope_block` | `rvm_l1_scope` | two-SM, 48 warps |
| `rvm_l1_rsp_block` | `rvm_l1_rsp`, `rvm_l1_queue`, `rvm_sram_1r1w` | 4 of 32 lanes |
| `rvm_l2_tag_block` | `rvm_l2_tag`, `rvm_secded_enc`, `rvm_secded_dec`, `rvm_sram_1r1w` | two-SM |
| `rvm_l2_data_block` | `rvm_l2_data`, `rvm_l2_ecc`, `rvm_secded_enc`, `rvm_secded_dec`, `rvm_sram_1p` | two-SM |
| `rvm_l2_issue_block` | `rvm_l2_issue`, `rvm_fifo` | two-SM, 8 locks, 8 jobs |
| `rvm_l2_decide_block` | `rvm_l2_decide`, `rvm_l2_decide_request`, `rvm_l2_decide_lock`, `rvm_l2_decide_install`, `rvm_l2_decide_sweep`, `rvm_l2_decide_scrub` | two-SM, 8 locks |
| `rvm_l2_sweep_block` | `rvm_l2_sweep` | two-SM |
| `rvm_l2_scrub_block` | `rvm_l2_scrub` | two-SM |
| `rvm_l2_lock_block` | `rvm_l2_lock` | two-SM, 8 locks |
| `rvm_l2_amo_path_block` | `rvm_l2_amo_path`, `rvm_l2_atomic`, `rvm_l2_atomic_fadd`, `rvm_fifo` | 8 of 16 slots |
| `rvm_l2_atomic_block` | `rvm_l2_atomic`, `rvm_l2_atomic_fadd` | two-SM, forwarding window 1 |
| `rvm_l2_replay_block` | `rvm_l2_replay`, `rvm_sram_1r1w` | two-SM, 16 entries |
| `rvm_l2_line_buffer_block` | `rvm_l2_line_buffer`, `rvm_sram_1r1w` | 32 entries, as in the MSHR unit |
| `rvm_l2_wbuf_block` | `rvm_l2_wbuf`, `rvm_l2_line_buffer`, `rvm_sram_1r1w` | 2 of 16 entries |
| `rvm_l2_rsp_block` | `rvm_l2_rsp`, `rvm_sram_1r1w` | 4 of 8 jobs |
| `rvm_l2_errq_block` | `rvm_l2_errq`, `rvm_fifo` | seven sources, depth 8 |
| `rvm_l2_mshr_table_block` | `rvm_l2_mshr_table` | two-SM, 32 MSHRs, 22,857 cells |
| `rvm_l2_mshr_written_block` | `rvm_l2_mshr_written` | two-SM, 32 MSHRs, 36,134 cells |
| `rvm_l2_mshr_fill_block` | `rvm_l2_mshr_fill`, `rvm_fifo`, `rvm_sram_1r1w` | two-SM, 32 MSHRs, 16,111 cells |
| `rvm_l2_update_block` | `rvm_l2_update` | two-SM, 8 locks, 1,383 cells |
| `rvm_l2_result_block` | `rvm_l2_result` | two-SM, 8 locks, 9,852 cells |
| `rvm_l2_events_block` | `rvm_l2_events` | two-SM, 478 cells |
| `rvm_l2_drain_block` | `rvm_l2_drain` | two-SM, 299 cells |

The ports of a block are timed against the clock arrival at one flop of the
block at the same corner, so the port timing follows the clock tree at both
corners. The SDC (`syn/pnr/constraint.sdc`) charges a clock uncertainty of
100 ps for setup and 30 ps for hold. Of the setup figure, 50 ps is kept for
the period jitter of the clock source, 30 ps for the skew between the clock
trees of two blocks, which the port timing leaves out, and 20 ps for the
difference between the router's parasitics and sign-off extraction. The hold
figure is the same 30 ps of skew between blocks, because a short path from a
neighbour's flop fails at the fast corner. The flow repairs hold with a margin
above it, 10 ps for most blocks and more for the five named in
`doc/microarchitecture.rst` (Layout). Layouts made before the SDC had an
uncertainty no longer count, so each block is laid out again from the RTL, and
no ECO was made.

Routed with this SDC (`make pnr-layout` and `syn/pnr/check.py`, slacks after
routing with extracted parasitics and the uncertainty; reset from X with a
directed sequence and traffic by `make gates-reset GATES_FROM=pnr`; the
top-level test by `make gates-top GATES_FROM=pnr`, with the routed netlist in
place of its unit in a two-SM model of the same commit, except the tag unit,
the MSHR fill unit, the scrubber and the hold queue, whose top-level tests ran
together in one model of commit `45ead7f` and again, with the gate checks of
the released tree, at `b526bff`).
The commit is that of the layout run, and the effective flow settings of
every block in the table are the same in the released tree.
`git diff` shows the files of each block's units unchanged from it to the
released tree, except `rvm_l2_pkg`, whose changes are a field of the slice's
stage record and one of the decision record, types that none of these units
uses, and `rvm_l1_pipe_pkg`, whose changes are new types and the request of
the L1 pass, which only the admission and pass stage blocks laid out at
`b23bad9` use, and `rvm_l1_admit`, whose retry entry was declared as the
pass request of R after its layout. Yosys elaborates the unit before and
after that change to the same netlist. A block laid out at a reduced size
cannot replace its unit in the two-SM model. Its routed netlist has the reset
check only, and its top-level test runs with a netlist that `make gates-top`
maps with Yosys from the block's line without the reducing overrides, for
`GATES_FROM=pnr` too (`doc/microarchitecture.rst`, Gate-level checks). The
shell of `rvm_l2_line_buffer_block` takes the netlist in the MSHR units, whose
line buffers have the block's 32 entries, and the RTL in the write-back
buffers, whose line buffers have 16.

| block | commit | cells | macros | DRC | WC setup | WC hold | BC setup | BC hold | reset from X | top-level test |
|---|---|---|---|---|---|---|---|---|---|---|
| `rvm_reset_sync_block` | `dbe4983` | 14 | 0 | 0 | 1,839.2 ps | 49.2 ps | 1,918.4 ps | 4.1 ps | pass | `reset_mid` pass |
| `rvm_l2_drain_block` | `dbe4983` | 463 | 0 | 0 | 880.4 ps | 64.8 ps | 1,098.6 ps | 12.0 ps | pass | `maint_wb_all` pass |
| `rvm_l1_ports_block` | `dbe4983` | 3,002 | 0 | 0 | 740.2 ps | 48.2 ps | 1,047.0 ps | 7.3 ps | pass | `coalescing` pass |
| `rvm_mss_status_block` | `dbe4983` | 18 | 0 | 0 | 988.6 ps | 107.1 ps | 1,155.6 ps | 26.5 ps | pass | `event_counters` pass |
| `rvm_l2_sweep_block` | `dbe4983` | 1,100 | 0 | 0 | 920.6 ps | 48.6 ps | 1,120.5 ps | 4.1 ps | pass | `maint_inv_range` pass |
| `rvm_err_log_block` | `dbe4983` | 1,580 | 0 | 0 | 1,452.3 ps | 48.9 ps | 1,733.6 ps | 5.7 ps | pass | `err_storm` pass |
| `rvm_maint_block` | `dbe4983` | 781 | 0 | 0 | 1,384.1 ps | 57.5 ps | 1,704.2 ps | 8.3 ps | pass | `maint_wb_all` pass |
| `rvm_l2_events_block` | `dbe4983` | 1,124 | 0 | 0 | 347.3 ps | 64.4 ps | 846.3 ps | 4.0 ps | pass | `scrub_tag_double` pass |
| `rvm_l2_replay_block` | `90adfc4` | 6,428 | 8 | 0 | 589.9 ps | 64.6 ps | 976.9 ps | 9.5 ps | pass | `write_order` pass |
| `rvm_csr_block` | `959bbdd` | 12,831 | 0 | 0 | 416.8 ps | 46.0 ps | 856.3 ps | 2.7 ps | pass | `csr_regs` pass |
| `rvm_mem_port_block` | `dbe4983` | 14,935 | 0 | 0 | 896.1 ps | 50.9 ps | 1,080.9 ps | 3.8 ps | pass | `port_sector_limit` pass |
| `rvm_l2_errq_block` | `69a4a70` | 21,873 | 0 | 0 | 457.8 ps | 38.4 ps | 908.0 ps | 1.8 ps | pass | `ecc_double` pass |
| `rvm_l2_atomic_block` | `69a4a70` | 20,628 | 0 | 0 | 327.7 ps | 51.7 ps | 1,606.6 ps | 9.7 ps | pass | `random_atomics` pass |
| `rvm_l1_scope_block` | `69a4a70` | 17,922 | 0 | 0 | 967.1 ps | 43.9 ps | 1,193.1 ps | 5.3 ps | pass | `release_latency` pass |
| `rvm_l2_result_block` | `69a4a70` | 21,758 | 0 | 0 | 432.1 ps | 33.3 ps | 793.7 ps | 6.4 ps | pass | `ecc_double` pass |
| `rvm_l1_shared_ctrl_block` | `69a4a70` | 20,688 | 0 | 0 | 763.5 ps | 47.1 ps | 1,073.5 ps | 5.0 ps | pass | not run |
| `rvm_coalescer_bytes_block` | `69a4a70` | 19,935 | 0 | 0 | 579.5 ps | 65.3 ps | 1,310.5 ps | 13.4 ps | pass | not run |
| `rvm_l2_line_buffer_block` | `3003319` | 19,155 | 24 | 0 | 898.8 ps | 63.1 ps | 1,425.6 ps | 2.4 ps | pass | not run with the routed netlist |
| `rvm_l2_lock_block` | `4d3591f` | 20,799 | 0 | 0 | 279.9 ps | 49.6 ps | 812.6 ps | 5.4 ps | pass | `atomic_lock` pass |
| `rvm_l2_amo_path_block` | `4d3591f` | 37,613 | 0 | 0 | 229.7 ps | 45.8 ps | 913.2 ps | 7.1 ps | pass | `atomics` pass, two-SM Yosys netlist |
| `rvm_l1_shared_lanes_block` | `70a23e8` | 28,236 | 0 | 0 | 119.3 ps | 57.3 ps | 700.2 ps | 7.6 ps | pass | `shared_banks` pass |
| `rvm_l1_admit_block` | `b23bad9` | 9,719 | 0 | 0 | 242.6 ps | 61.5 ps | 780.5 ps | 2.7 ps | pass | `l1_load_store` pass, in one model with the pass stage's netlist |
| `rvm_l1_pass_stage_block` | `b23bad9` | 10,490 | 0 | 0 | 1,135.4 ps | 54.0 ps | 1,546.4 ps | 7.9 ps | pass | `l1_load_store` pass, in one model with the admission netlist |
| `rvm_l1_decide_block` | `7bb7dc7` | 11,880 | 0 | 0 | 208.0 ps | 59.7 ps | 784.8 ps | 1.7 ps | pass (no flops) | `fill_race` pass |
| `rvm_l1_bank_stage_block` | `b192c54` | 13,445 | 0 | 0 | 1,123.6 ps | 65.4 ps | 1,549.1 ps | 7.7 ps | pass | `l1_parity` pass |
| `rvm_l2_rsp_block` | `8a44cb8` | 29,245 | 0 | 0 | 553.5 ps | 40.1 ps | 950.5 ps | 2.8 ps | pass | `random` pass, two-SM Yosys netlist |
| `rvm_l2_issue_block` | `8a44cb8` | 18,122 | 0 | 0 | 381.4 ps | 40.2 ps | 874.3 ps | 5.4 ps | pass | `random` pass |
| `rvm_l1_shared_plan_block` | `8a44cb8` | 24,204 | 0 | 0 | 126.1 ps | 100.6 ps | 683.8 ps | 19.6 ps | pass (no flops) | `shared_banks` pass |
| `rvm_l2_decide_block` | `8fd0046` | 20,783 | 0 | 0 | 32.2 ps | 66.7 ps | 663.7 ps | 5.3 ps | pass (no flops) | `random` pass |
| `rvm_l2_update_block` | `a6c5cfe` | 4,043 | 0 | 0 | 608.8 ps | 69.3 ps | 963.4 ps | 7.3 ps | pass | `write_order` pass |
| `rvm_l2_mshr_table_block` | `a6c5cfe` | 24,963 | 0 | 0 | 82.2 ps | 50.5 ps | 721.3 ps | 6.5 ps | pass | `fill_race` pass |
| `rvm_l2_tag_block` | `d955451` | 37,803 | 12 | 0 | 825.0 ps | 80.2 ps | 1,410.2 ps | 14.3 ps | pass | `random` pass |
| `rvm_l2_mshr_fill_block` | `66263a8` | 21,506 | 28 | 0 | 571.5 ps | 53.7 ps | 971.2 ps | 1.1 ps | pass | `fill_error` pass |
| `rvm_l2_scrub_block` | `4addb98` | 439 | 0 | 0 | 954.0 ps | 50.1 ps | 1,136.7 ps | 7.3 ps | pass | `scrub_single` pass |
| `rvm_l1_hold_block` | `72068a3` | 10,156 | 28 | 0 | 476.4 ps | 88.2 ps | 869.8 ps | 8.5 ps | pass | `l1_parity_stores` pass |
| `rvm_l2_wbuf_block` | `6c2dbc7` | 41,903 | 0 | 0 | 391.3 ps | 55.1 ps | 871.1 ps | 7.6 ps | pass | not run (reduced) |

The top-level tests run on the project's own models of the ASAP7 sequential
cells (`syn/gates/asap7_seq_cells.v`), because Verilator 5.052 does not
simulate the library's model of `DFFASRHQNx1_ASAP7_75t_R`. `make gates-cells`
compares the 33 own models with the library's in Icarus on 40,000 random
steps, five own copies per cell of which four start from random register
values, with about one step in seven moving the clock and `RESETN` or `SETN`
in the same time step, and finds no difference (seeds 1, 7 and 12,345). On netlists mapped by Yosys in the same way
(`make gates-top`), `csr_regs`, `port_sector_limit`, `maint_inv_range`,
`scrub_single`, `atomic_lock`, `write_order` and `ecc_double` passed with the
CSR block, memory port, sweep, scrubber, lock, replay queue and record queue
in place, on the RTL before the sector locks of the slice and the registered
maintenance start of `rvm_csr`. Reset from X with the directed sequence
passed on the flow-synthesized netlists (not routed) of 28 blocks before the
ports of the L1 pipeline units were narrowed. Of the narrowed units it passes
for the bank stage and the sender, and for admission and the decision unit
as they were before the pass of T, C and H lost its shared-memory offsets, and
it fails for `rvm_l1_access_block` (Known issues). The check of
`rvm_l1_access_block` leaves the bank read words of `beat` unchecked, as it
does `bank_read_data`, because a directed sequence that never reads the banks
can hand the R stage a load hit whose macros still hold the power-up X, which
the pipeline's D-to-R order rules out.

## Known issues

Missed targets and tests that fail:

- `make pnr` fails. Of the 45 blocks of `syn/pnr/blocks.txt`, 36 are routed
  with the clock uncertainty of the SDC from RTL and flow settings unchanged
  in the released tree and pass every check at both corners and the reset
  check from X (Measured results). Four blocks met the clock at their second
  attempt, each with a larger repair margin: `rvm_l2_result_block` and
  `rvm_l2_update_block` with hold repaired 20 ps above the uncertainty (first
  attempts -2.6 ps and -0.4 ps of BC hold), `rvm_l2_tag_block` with 25 ps
  (first attempt -7.5 ps on a register file's write address), and
  `rvm_l2_decide_block`, which has no flops, with setup repaired 50 ps above
  zero (first attempt -35.0 ps of WC setup). `rvm_l1_hold_block` passed once
  its register files were placed in columns by `syn/pnr/macros.tcl`, after
  MPL-0040 at 30% and PSM-0069 at 20% with the macro placer. Layouts of
  earlier rounds, made without the uncertainty or of RTL changed since, are
  not counted. The nine others:
  - `rvm_l1_sender_block`, first attempt with its register files in columns
    (`e929d5a`): routed with no DRC violation, 29,917 cells, WC setup
    458.4 ps, BC setup 857.3 ps, but BC hold -5.4 ps on a register file's
    write data, which lost 19.2 ps from the global-route estimate to
    extraction. Its second attempt, which repairs hold 25 ps above the
    uncertainty, was stopped before its detailed route to leave memory to
    `rvm_l2_wbuf_block`, which is not an attempt. Its earlier runs were killed
    for memory or time, which are not attempts either.
  - `rvm_xbar_block` has its own settings now: pins on two layer pairs at
    least four tracks apart and cells padded by one site. Its global route
    with them has no overflow (WC setup 748.2 ps and BC hold 10.3 ps as
    global-route estimates), and its detailed route has not been run. Its
    earlier attempts failed at 40% (182 global-route overflows), at 30% (40
    hold buffers not placed) and in detailed route (6,382 violations, killed
    for memory at 13.3 GB). About 2,300 hold buffers sit between its flit
    inputs and the register files' write data, because the macros need 50 ps
    of hold on a path that has only an input buffer. Registering the VOQ
    write data, tried up to global route on a copy, placed more hold buffers
    (3,098), so it was not taken.
  - `rvm_l1_rsp_block` places its register files in columns by
    `syn/pnr/macros.tcl`, and `rvm_l2_data_block` places its 64 banks by
    sector on a fixed die (`syn/pnr/data_macros.tcl`), because with the macro
    placer its read path from a bank to `read_data` missed setup by
    1,261 ps after the clock tree, with 1,768 ps of the path in wire buffers.
    If the new floorplan does not close, the data unit needs a register
    between the bank read and `read_data`. `rvm_l1_tags_block` is placed at 45% with
    hold repaired 25 ps above the uncertainty. None of the three has been
    routed with these settings.
  - `rvm_coalescer_ctrl_block` and `rvm_l2_mshr_written_block` have been taken
    through the flow up to global route only, without overflow (BC hold
    estimates 10.0 ps and 19.9 ps, WC setup 81.1 ps and 450.3 ps), and
    `rvm_l1_access_block` up to the clock tree, where its BC hold was
    -2.2 ps after 7,942 hold buffers around 81 macros that the macro placer
    packed 4 µm apart, and its global route had overflow when it was
    stopped. `rvm_l1_mshr_block` has not been laid out.
  `make pnr` lays out three blocks at a time on this machine, with the
  twelve largest one after another in one lane (`syn/pnr.mk`). A full run
  has not been made. Detailed routing is the long step and the large one in
  memory: in this round `rvm_l2_tag_block` took 2 h 33 min with a detailed
  route of 13.2 GB, `rvm_l2_wbuf_block` 114 minutes and 13.7 GB,
  `rvm_l1_sender_block` 90 minutes and 12.8 GB,
  `rvm_l2_mshr_fill_block` 97 minutes and 8.9 GB, and `rvm_l1_hold_block`
  44 minutes and 7.2 GB, each with three threads beside other layouts.
  `rvm_l2_mshr_fill_block` meets hold at the fast corner by 1.1 ps,
  `rvm_l1_decide_block` by 1.7 ps, `rvm_l2_errq_block` by 1.8 ps,
  `rvm_l2_line_buffer_block` by 2.4 ps and `rvm_l1_admit_block` by 2.7 ps.
- The top-level scrub tests do not check that passes pause during
  maintenance operations and sweeps, the cycle in which a new
  `SCRUB_INTERVAL` value reaches each slice, or the way and sector order
  within a set (`make test-l2` checks the read spacing and urgency at the
  unit).
- `tag_merge_drop` and `tag_merge_drop_two` (small) fail. The fault hook
  flips a random way on every tag read, and once a read of a set has failed,
  the tag unit's repair copy serves every later read of that set until a read
  of another set fails. Nothing else in the slice reads another set during an
  attempt, so in round 0 no lock pass reads the row (0 of 48 and 0 of 96) and
  the line stays whole in all 24 attempts (seed 319). A lost store is excused
  only by a `TAG_DOUBLE` record that names an entry in which the line was
  found during the attempt. With loads of other sets after each
  store the case was reached in 3 of 16 rounds, but drops outside a lock then
  lost acknowledged stores in 7 of 35 attempts, which the test does not
  excuse. The case is tested by `make test-l2` (lock drop phase). Listed in
  `dv/tests/known_failures.txt`.
- The gate-level top-level check runs one test per block, often a short
  directed one: `fill_race` checks 9 responses in 614 cycles with the routed
  MSHR table in place, and `shared_banks` 104 responses with the shared bank
  plan. Only the blocks checked with `random` (issue stage, decision unit)
  see thousands of responses.
- A block laid out at reduced sizes runs its top-level test with a netlist
  that Yosys maps from its unit at the two-SM sizes, not with the netlist
  that was laid out, which has the reset check only and, for the access unit,
  the MSHR unit and the sender, `make gates-unit`. With Yosys netlists
  (`make gates-top GATES_FROM=yosys`), `rvm_l2_rsp_block` (`random`),
  `rvm_l2_amo_path_block` (`atomics`) and `rvm_l2_line_buffer_block`
  (`partial_uncached`, its own netlist in the MSHR units) pass. The models of
  the other five reduced blocks have not been built, because the machine ran
  out of memory during their Verilator builds. A stuck-at-0 fault planted on
  one read-data bit of a copy of the line buffer's netlist was not caught by
  `partial_uncached`, so no failing top-level test with a netlist in place
  has been shown. A layout netlist counts as current when its wrapper
  matches and is older than it, so a change inside a unit that leaves its
  ports and parameters alone is not caught. `make gates-unit`, which builds a unit bench with the
  netlist in place, passed for `rvm_l1_access_block` and
  `rvm_l1_sender_block` (the flow's synthesized netlists, before their ports
  were narrowed) and `rvm_l1_mshr_block` (Yosys netlist), and has not been
  run on the narrowed units or on routed netlists. With a netlist in place
  the L1 bench leaves out its counts of closes, merge writes and sender
  bypasses, and the bypass check, because they read signals inside these
  units.
- A change inside a unit that leaves its header as it was is not seen by the
  gate checks' test for a stale layout, which compares the wrapper and the
  netlist's age only.
- Reset from X fails on the flow-synthesized netlist of the narrowed
  `rvm_l1_access_block`. The directed sequence's part that sets every other
  input to 1 now sets the 91-bit R pass to a load of sector 0 together with
  a valid R hit, so the R stage reads bank rows that no write has touched,
  and the retry push, the error record and the beat outputs go X. Before, the
  same 1 fell on an unused data bit. The pipeline's D-to-R order rules such
  a pass out. The check needs the banks written first, which the `write:`
  field of `syn/pnr/blocks.txt` cannot express for a write inside the D
  plan.
- `rvm_l2_mshr_fill_block` passed reset from X on its Yosys netlist
  (`make gates-reset`) with its waiter and fill RAMs written first (`write:`
  in `syn/pnr/blocks.txt`), before the stager's read hold was added. It has
  not been run on the released RTL.

Weaknesses found by reasoning or by probes:

- A complete L2 MSHR entry that merging stores keep from the picker is
  bounded by one count for the whole table, which follows one kept entry at
  a time and holds new requests once it reaches 16. `make test-l2` (kept
  stream phase) measures 27 cycles from complete to installed against 35,
  and `merge_install_wait` (small) answers its loads 219 and 239 cycles after
  acceptance under 30,000 and 24,000 cycles of stores to the other sectors
  of their lines. Several entries kept at once are not tested, and the cost
  in throughput of the hold, which lasts until the followed entry is picked,
  is not measured.
- A replay head keeps every kind of entry (MSHR, write-back buffer entry,
  lock) that it found taken, from that pass until it leaves the queue. In
  `make test-l2`, with a new request timed to each release, a head waiting
  for an MSHR took one within one release (158 to 167 cycles, bound two
  releases), one waiting for a lock within one release (10 cycles), and a
  miss with a dirty victim, which needs an MSHR and a write-back entry, left
  in the first of its rounds (bound two). Lock passes of refill locks, which
  the same MSHR release wakes, and corrections, which take any free lock, can
  still take an entry ahead of a waiting head. This has not been tested. A
  head that replays for another reason also keeps every kind that happened
  to be taken.
- While an urgent scrub read retries on a way whose refill lock waits for a
  fill, the issue stage holds new requests for about one memory read:
  174 to 186 cycles with read latencies of 144 to 176 cycles, against bounds
  of 201 and 217 cycles built from the read latency, the fill, install and
  lock pass and the scrub retry (`make test-l2`, urgent scrub hold).
- The longest-wait checks of `stream_wait` and `perf_stream` hold every load
  to the 20,000 cycles of the specification, so a read that waits far longer
  than the 490 to 690 cycles measured, but less, passes. The 24,000-cycle
  stream of `stream_wait` exceeds the 20,200 cycles that the fault before the
  read issue mend needed by little, and the test has no R-burst interleaving.
- `l2_wb_entries` can be any count from 2 to 16, which elaboration checks.
  The L2 unit bench runs at 16 entries only.
- The L1 unit test of the atomic return order allows 1,000 cycles, about ten
  times the measured waits, a margin rather than a derived bound. The L1's
  atomics of different warps have no answer order in the specification.

- A system-shared atomic answered `RVM_ERR_DATA` for a double-bit error in a
  clean sector leaves memory's copy as it was, but still costs one write
  burst (a beat with no strobe when no store shares the buffer entry) and
  its write response.
- While an atomic's correction waits for a free sector lock, its line is
  held and no atomic is admitted to the slice, so atomics stall until a lock
  frees. At most four corrections wait. That a clean-marked correction meets
  no store, lock or eviction of its sector between the atomic and its lock
  pass is asserted only while it waits, and argued from the RTL from the
  lock's allocation to its read.
- The shortened decision paths are shown to keep the slice's behaviour by
  the unit and top-level tests only. A SAT comparison of the old and the new
  `rvm_l2_decide` ran out of its 25 minutes undecided. When two ways hit at
  once, which corrupted tags alone can cause, the hit way is now the OR of
  their indices rather than the lowest.
- The slice pipeline model cannot tell a poisoned clean sector from an
  invalidated one, models fill failures only from poison written to memory,
  and gives an atomic with a single-bit error no correction
  (`doc/models.rst`). Its faults are lasting, so it does not contain the
  case of a correction whose second read finds no error, which
  `amo_double_locks` reached.
- An atomic answered `RVM_ERR_DATA` for a failed fill while it waited in the
  replay queue is marked by the fill's error record. A load or store held
  behind it in the queue is not a waiter of the failed miss, so a lasting
  fault costs it one more read and record before it is answered with the
  error, and an atomic queued after the record while the failed miss still
  matches opens one more miss. The error job's data lanes carry the last
  array read.
- The write-back buffer holds every read of an evicted or failed-install line
  for the two cycles until the line's data reach the entry. Failed-install
  entries carry no poison, so for them this only costs replays.
- `make test-l2` places the dirty victim of its write-back buffer window phase
  in way 0 and sector 0 only, and its memory model ignores WUSER, so the
  phase checks the poisoned write-back through its `POISON_WRITE` record. Its
  atomic error phase flips bits only in words that the atomics leave alone.
- `wbuf_poison_race` counts its window at the ports (a load answered between
  the AW and the B of a poisoned write-back of its line), which can count
  loads that did not meet the two-cycle window inside the slice.
  `mode_write_apply` takes the apply cycle from the `MODE_PENDING` timing of a
  lone write, because the apply is not visible at the ports.
  `amo_fill_fail` checks the error records only once every atomic has been
  answered.
- A read's correction goes to the lowest checked sector with any ECC error,
  poisoned sectors included (`rvm_l2_result`). A single-bit error in a sector
  above a poisoned one is then not corrected by that read, and a new
  double-bit error above a poisoned sector starts no correction, until a
  read of that sector alone or the scrubber finds it.
- `.ci/run` misses its CPU budget: it used 158.1 CPU-minutes (budget 120)
  in 39.0 minutes on eight cores of this machine with nothing else running,
  at `4c4ad3c`. The same steps took about half as long again as at
  `abd7170` (lint and elaboration 10.2 against 6.4 CPU-minutes, top-level
  tests 62.2 CPU-minutes of runs, mutants 38.7 against 26.9), where the only
  added work is the two scrub tests (`scrub_interval`, `scrub_restart`,
  about 69 s of CPU each on the coverage model). It has not been run on two
  cores since `fda2224`.
- `make model` passes within its 300 s limit per model, but with little
  margin under load: the slowest faulty variant of the slice model took
  207 s on two verifier threads beside layout runs.
- `scrub_traffic` (small) now runs its fault traffic until the scrub pass
  counter, read over APB, shows a completed pass in every slice, and fails
  past the bound of `doc/interface.rst` (`292 * l2_sets * l2_ways` cycles,
  598,016 at two SMs). Because the counter adds the slices together, the test
  checks every split of the counted passes between the two slices and works
  at two slices only. `scrub_pass_load` measures one pass per slice under
  load and single-bit corrections, and the measured pass includes re-reads
  and record stalls that the bound leaves out.
- Every port assertion of `rvm_mss` is shown to fire by
  `make check-port-assertions` (`doc/microarchitecture.rst`, Top level). The
  rule that AW and W stay within `wr_ids` bursts of each other is shown on its
  W side only, because AW cannot lead by more than `wr_ids` bursts without
  reusing an AWID, which the AWID assertion catches first. The PSEL hold rule
  can only be met at reset release, because the CSR block answers without
  wait states. No assertion checks that a B comes after the last beat of its
  W burst. For PADDR, PWRITE and PWDATA changed in the access phase,
  `rvm_csr`'s own assertion fails at the same edge, and the test relies on
  Verilator printing the assertion of `rvm_mss` first.
- With the slice's late update commands, every L2 miss requests memory one
  cycle later, the cycle after an atomic drop admits fewer atomics, and a
  system invalidation in the cycle after a system-shared flag clears may sweep
  instead of answering at once.
- No top-level test drops a line by an uncorrectable tag error while
  partial stores hold locks on it. `make test-l2` (lock drop phase) does so
  with one and with two locks.
- Every double-bit tag error makes an `UNCONTAINED` `TAG_DOUBLE` record and
  raises FATAL, also when the way was clean or invalid, because the dirty bits
  are part of the damaged entry and cannot tell a dirty way from a clean one
  (two random flips in a 46-bit entry make a way with one dirty sector read
  as clean in 42 of 1,035 cases, and a clean way read as dirty in 174). A tag
  error in a clean way therefore raises FATAL although no written data was
  lost. A tag read logs one record, for the lowest way with a double-bit error
  or else the lowest with a single-bit error, so a further single-bit error
  in the same read is corrected without a record of its own.
- A maintenance operation starts one cycle after its APB command, because
  the start leaves `rvm_csr` from a flop, and its hold rises in the second
  cycle after the command.
- Any edit of `syn/pnr/blocks.txt` remaps every gate-level netlist and
  rebuilds every gate-level model. `make gates-cells` does not change two
  inputs of a cell in one time step in no set order, because the library's
  table primitives then depend on the simulator's order of evaluation.
- `rsp_2x4_d2_bound`, the bounded proof of the crossbar's head-wait bound
  (depth 22), took 315 s on a machine at load 40 against its 540 s limit, above
  the third of the limit that the other proofs keep. The head-wait bound
  counts only cycles in which the slice holds a credit, and it is checked by
  that bounded proof and in simulation.
- A partial store whose read finds a new double-bit error in a clean sector
  is acknowledged without an error and holds its line until the sector has
  been refilled from memory under its bytes. A correction whose second read
  finds no error, or that finds no free lock and is dropped, still counts in
  `SCRUB_CORRECTED` or `ECC_CORRECTED`, because the record describes the read
  that found the error. A scrub read whose correction found no free lock is
  made again once a lock is free, and logs and counts the error a second
  time.
- The fault hooks invert bits of one read, not of the stored codeword. A
  correction's second read that is flipped again therefore poisons a sector
  that a full-sector store reached between the two reads, which a stored
  error could not do, and `store_over_double` accepts a sector still poisoned
  after such a store when the load ahead of it met the error. With the
  listed flip rate `ecc_double` almost always leaves its sector clean, so its
  poisoned write-back and reload are rarely reached.
- The hold queue's push drives the write enables of its 28 macros without a
  stage register, and in `make synth` it reaches them through one inverter
  that the mapping does not size for the macro pins. The staged write of the sender's flit queue adds
  about 2,500 flip-flops per L1.
- The L1's flit, hold, beat and response queues sit in RAMs, tiled into 156
  `fakeregfile_32x46` macros per L1 (49, 51, 28 and 28, counted in
  `make synth`), probably more area than the flip-flops they replace, and
  their reads add the macro's clock-to-output delay to the queue heads. The
  eight 4,096-bit fill arrays of the L1 MSHRs sit exactly at the wrapper's
  threshold and stay in flip-flops.
- A line refetched after a parity error on a load hit is not installed, and
  flits behind a held store wait about two cycles. The older fill of a sealed
  L1 MSHR can install after the newer fill of the MSHR that replaced it,
  which only racy loads can see.
- After a carve-out change the L1 zeroes the shared rows in free bank cycles,
  and shared-memory passes wait for it for up to 768 cycles.
- `sm_req_ready` depends on `sm_req.op` and, for a fence, on its malformed
  check, so that a fence passes stalled line requests. The SM must not derive
  `sm_req_valid` or `sm_req` from it.
- System-shared stores are acknowledged and uncached write misses reach AW up
  to about 20 cycles later, because a store's write-back buffer entry stays
  open to merges for 16 cycles. A non-system-shared atomic to a buffered
  line, a system-shared atomic that meets a closed entry, a second atomic and
  a store that meets an eviction still wait for the write response.
- A system-shared atomic never follows another into the atomic unit, so
  system-shared atomics to one word stay at about half a lane per cycle, and
  an atomic issued behind a replay head that then stays costs one squashed
  pass. Responses of system-shared atomics wait in arrival order, at most
  eight per slice.
- Each L2 miss spends at least five cycles in the stager instead of three, and
  the tag unit holds about 624 more flip-flops per slice for the entries it
  compares against.
- A system-invalidate sweep holds the slice input for about 128 cycles, and a
  maintenance sweep for about 2,048 passes plus its write-backs. An urgent
  scrub read can take a cycle from a lock pass or an install. Corrections
  never hold the issue stage. At two SMs neither loads alone nor loads mixed
  with atomics keep
  the slice pipeline busy enough, so `scrub_saturated` does not show the
  starvation that the scrubber's 64-cycle rule removes; `make test-l2` does.
- After a write-back-all a dirty sector that meets a new double-bit error
  becomes clean without its poison bit, and a later read refetches the
  poisoned copy from memory. A read with errors in several sectors starts a
  correction for the lowest sector only.
- A second uncontained record that meets a full slice record queue while the
  first waits in the holding register is lost and counted in `ERR_OVERFLOW`.
  FATAL is raised when the first is delivered.
- `scrub_store_race` and `scrub_partial_race` count a race only when a
  scrub correction is counted while a store to its sector is in flight for
  the whole window in which the count can have been made (16 and 8 races),
  and the whole-line variant needs every line in slice 0. The scrub tests run
  on the two-SM model only.
- `make elab` reads every unit at its product parameters, and the top-level
  glue only through the two-SM wrapper. Yosys with `read_slang` makes a copy
  of every one of the 16 L1s and slices, and an elaboration of the 16-SM top
  with its hierarchy kept was stopped at 16.5 GB after 11 minutes in `proc`.
  The units cannot be read as black boxes because they have type parameters.
  Verilator lint and slang read the full top.
- `make synth` times the connections between units from each unit's port
  slacks before placement, without wires or high-fanout buffering. `make pnr`
  times a block's ports against the clock arrival at one of its own flops, so
  the skew between that flop and a neighbour's is not counted, and the RAM
  macros have liberty files of one corner only.
- The reset check of the gate-level netlists drives a directed sequence built
  from each block's port list, not from its protocol, and then random traffic,
  so data outputs are checked only while their valid is high or not at all. It
  samples the outputs in reset before the first clock edge, drives every input
  unknown in the last four cycles of reset, and adds a directed round as long
  as the block's largest table. A block with an ID table names the response
  that returns its IDs (`return:` in `syn/pnr/blocks.txt`), and the sequence
  then first issues requests until every ID is in use and returns one response
  per ID, so that every entry is written and read out (`rvm_mem_port_block`,
  64 read IDs, each entry read out on `rd_rsp`). A probe that removes one
  reset at a time (`make gates-probe`, Yosys netlists) catches 23 of 25 flops
  of `rvm_err_log_block` and, in `rvm_mem_port_block` before the ID round
  (steps changing at rising edges), 4 of 31 flops sampled over the whole block
  (the other 27 bits of the read-ID table) and 37 of 40 sampled outside the
  table. With the ID round it catches none of the 8 flops missed before that
  it was run on (5 of the table, 3 of the write response register), and the
  sampled flops of `rvm_err_log_block` are unchanged. Every flop missed is
  written in the cycle that makes it readable: a table entry when its ID is
  issued, behind the reset busy bit, the write response register with its
  valid, and `granted` of the error log with the ready that reads it. By the
  RTL, the reset of these flops cannot reach an output in any sequence, which
  has not been proved formally. The cell models have no delays.
  `write_entry_late` of `rvm_l2_tag_block` has no valid among the unit's
  outputs and is not checked, and `cmd_applied_index` of `rvm_l2_wbuf_block`
  is checked only with `cmd_applied_alloc`.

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
`elab` (Yosys), `coverage`, `formal`, `check-port-assertions` (planted
protocol faults against the port assertions, on the two-SM model) and
`mutants`, with parallelism taken from `nproc`. One test runs alone with `make run-top TEST=name CFG=full` (or
`small`). `make model` runs the Murphi models (it installs `rumur` with apt),
`make synth` maps and times every unit with the ASAP7 libraries of the
OpenROAD flow (one target per unit, so `make -j3 synth` maps three side by
side where memory allows), and `make pnr` takes the blocks of the two-SM build (units
whole where they are under 40,000 cells, otherwise at reduced sizes, listed
in `syn/pnr/blocks.txt`) through the OpenROAD flow from one
configuration and one SDC and then runs the gate-level checks on their
netlists (`make gates`). The blocks are laid out side by side, as many at a
time as the memory allows at about 7.5 GB a block and two cores each (three
on a machine of 8 cores and 24 GB), and the twelve blocks whose detailed route
needs more (`PNR_LARGE` in `syn/pnr.mk`) run one after another in one of
those lanes. `PNR_JOBS` and `PNR_CORES` override the choice. `make gates-probe` removes the reset of one flop at a
time in copies of a block's netlist and counts what the reset check catches,
and `make gates-unit`, part of `make gates`, builds a unit bench with a
reduced block's netlist in place. None of these is part of CI. The FP32 vectors are regenerated and
compared by `make check-fp32-vectors`, which needs the PyPI package
`softfloatpy`.

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with yices, Python 3 and, where installed, ccache. `make synth` also needs
OpenSTA (`sta`) and `$FLOW_HOME` of the OpenROAD flow scripts, and
`make pnr` the OpenROAD flow and Icarus Verilog.
