Test plan
=========

The top-level testbench drives ``rvm_mss`` through class models of the SMs, the
AXI4 memory and the APB4 host, and checks every response against the
transaction-level reference model. Each test is one line of
``dv/tests/cases/top_tests.txt``: its name, the configuration (``small`` for
two SMs, two slices and one port, ``full`` for the 16-SM build), a fixed seed
and optional plusargs. Every test starts from random initial state with the
assertions of the RTL enabled.

Features and corner cases are tied to tests and to cover points. A cover point
is a ``cover property`` in ``dv/coverage/rvm_cover_bind.sv``. The file binds
one checker module to ``rvm_mss`` and one to each unit boundary named below,
and a cover point is named ``module.label`` after that module and the
property label.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - test
     - seed
     - stimulus
   * - ``first_access``
     - 101
     - an access from every SM in the first cycle after reset
   * - ``csr_regs``
     - 102
     - reset values and accesses of the registers, reserved offsets
   * - ``single_access``
     - 103
     - one store and the loads of it from every SM
   * - ``coalescing``
     - 104
     - lane patterns stored and read back by one warp
   * - ``checker_errors``
     - 105
     - lanes that fail each request check, and their error records
   * - ``fence_open``
     - 106
     - a request of a warp behind its own open fence
   * - ``shared_banks``
     - 107
     - shared-memory stores and loads of every size with bank conflicts
   * - ``carve_traffic``
     - 108
     - every carve-out value, changed while traffic runs
   * - ``byte_mask``
     - 109
     - byte-masked stores to sectors resident in the L1
   * - ``mp_wg``, ``mp_dev``
     - 110, 111
     - message passing at workgroup and device scope
   * - ``mp_dev_flag_in_flight``, ``mp_wg_flag_in_flight``
     - 112, 113
     - message passing with the flag load already in flight
   * - ``sb_wg``, ``sb_dev``
     - 114, 115
     - store buffering at workgroup and device scope
   * - ``fill_race``
     - 116
     - a store, an acquire and an atomic racing an L1 fill
   * - ``write_order``
     - 117
     - write-throughs of one line completed out of order by memory
   * - ``partial_uncached``
     - 118
     - a partial uncached store, then a load miss before its write response
   * - ``fill_error``
     - 119
     - a failed beat of a fill merged from several requests
   * - ``write_error``
     - 120
     - write errors that are retried, persistent on a write-through and
       persistent on a write-back
   * - ``sys_acquire_fill``
     - 121
     - a system acquire racing a system-shared L2 fill and a host write
   * - ``atomics``
     - 122
     - every atomic operation at 32 and 64 bits, FP32 add vectors
   * - ``reset_mid``
     - 123
     - a reset with requests outstanding, then traffic again
   * - ``release_latency``
     - 124
     - device-scope releases behind stores, timed against the target
   * - ``random``, ``random_seed2``, ``random_seed3``
     - 11, 12, 13
     - random traffic of both SMs with backpressure on every port
   * - ``random_atomics``
     - 14
     - random traffic with 10% atomics
   * - ``random_faults``
     - 15
     - random traffic with malformed requests and AXI error and poison
       responses
   * - ``random_faults_full``, ``random_faults_mixed``
     - 16, 17
     - the fault mix of the requirements: 2% malformed requests, bit flips on
       L2 data reads (single, or single and double) and AXI errors
   * - ``ecc_single``, ``ecc_double``
     - 130, 131
     - single-bit and double-bit flips on L2 data reads
   * - ``l1_parity``
     - 132
     - bit flips on L1 shared-memory reads
   * - ``atomic_lock``
     - 133
     - a lock taken and released with atomics by several warps
   * - ``atomic_victim``
     - 134
     - atomics and stores to more lines than one L2 set holds
   * - ``fill_race_atomic``
     - 135
     - an atomic meeting a fill of its line in flight for another warp
   * - ``hot_atomics``
     - 151
     - 32 warps of each SM add one in every lane to one 64-bit word. Every old
       value from the start count to the start plus the lane count must come
       back once, and the stream must take at most one cycle per lane plus 2,000
   * - ``release_burst``
     - 140
     - every warp of one SM releases in one window while load data streams on
       its port, then a release while another warp's line request cannot leave
       the L1. The worst release latency is printed and must be at most 12
   * - ``l1_parity_order``
     - 141
     - loads that meet an L1 data parity error, each followed at once by a
       store of the same warp to the same bytes. The load returns the older
       value
   * - ``l1_waiters``
     - 142
     - eight loads on each sector of one missing L1 line and a ninth on one
       sector
   * - ``l2_waiters``
     - 143
     - stores and loads of both SMs meeting one L2 miss while reads are held
   * - ``l2_waiters_all_sms``
     - 149, 218 (full)
     - every SM reads one line of a cold slice while reads are held, with a
       line load and DEV loads of its own, more requests than one L2 miss
       holds as waiters. Every lane is compared with memory
   * - ``port_sector_limit``
     - 144
     - full-line misses of both SMs with slow memory, until the port holds its
       read sector limit
   * - ``err_storm``, ``err_storm_ecc``
     - 145, 146
     - malformed requests on every SM, AXI read errors and poison, and in
       ``err_storm_ecc`` also single-bit flips on L2 data reads, with the
       record queue left full. Records read plus ``ERR_OVERFLOW`` must equal
       the records the testbench caused (ECC records are not counted by the
       testbench, so ``err_storm_ecc`` checks only bounds)
   * - ``sys_acquire_stale``
     - 147
     - a system acquire while another warp of the SM refills its L1 from a
       stale system-shared L2 line
   * - ``wbuf_poison_forward``
     - 148
     - a load of a line whose poisoned dirty sector waits in the write-back
       buffer
   * - ``wbuf_churn``
     - 160
     - sixteen warps store their own words, add to a counter in each line and
       load whole lines of two L2 sets that hold 24 lines each, while write
       responses take 300 to 800 cycles and AW is held for 2,500 cycles. At
       least one request must meet a write of its line in flight. Every line is
       read after a DEV acquire from both SMs, the counters' old values must
       each come back once, and memory must match every byte after a
       write-back-all
   * - ``wbuf_forward``
     - 161
     - a dirty line pushed into the write-back buffer while its write waits for
       AW (even rounds) or for B (odd rounds), then loaded by both SMs, stored
       in part, added to twice and loaded back to back. Every load value and
       old value is exact, and memory must match after a write-back-all
   * - ``l1_load_store``
     - 162
     - back-to-back loads and stores of one resident L1 line from one warp and
       two warps, with loads alone and stores alone as references. A load and
       store pair must take at most 1.5 cycles more at the SM port than a store
       alone, and every load returns the value that program order gives
   * - ``l1_waiters_ten``
     - 163
     - eight loads on sector 0 of a missing L1 line, one on each other sector,
       then 2, 8 and 9 more on sector 0 while reads are held. The fill flits
       into the L1 must number four plus one per further eight sector-0
       waiters, and a later WG load of the line must hit
   * - ``l1_parity_stores``
     - 164
     - loads that read the L1 banks under parity flips, each followed by five
       stores of the same warp to the same bytes. Every load returns the value
       from before its stores
   * - ``hot_atomics_all_sms``
     - 220 (full)
     - ``hot_atomics`` with 16 warps of each of the 16 SMs
   * - ``perf_l2_hit``, ``perf_stream``
     - 201, 202
     - L2-hit and streaming bandwidth in the full configuration
   * - ``release_burst``, ``random``, ``random_faults``, ``random_atomics``,
       ``mp_dev``, ``sb_dev``, ``atomics`` (full)
     - 203, 211 to 216
     - the tests above, run again in the full configuration. Each random
       program there gets the two-SM run's operation count times two divided
       by the SM count, so the total work stays that of the two-SM run and is
       spread over 16 SMs, 16 slices and 8 ports. The shared counter of
       ``atomics`` shrinks the same way, because one word takes one lane
       operation per cycle and the full stream would exceed the watchdog
   * - ``maint_wb_all`` (full)
     - 219
     - the write back all test in the full configuration. The slow misses
       that keep slice 0 busy keep the two-SM run's total, spread over the 16
       SMs, because one slice takes them all
   * - ``random_hash1`` (full)
     - 217
     - random traffic in the full configuration after a write-back-all that
       makes slice hash 1 active (plusarg ``+rvm_hash_select=1``, which any
       test accepts)
   * - ``maint_wb_all``
     - 301
     - write back all while stores wait behind a slice kept busy by slow
       misses: memory against every store accepted before the command, the
       port hold, busy, done, the done interrupt and a rejected second command
   * - ``maint_inv_fill``
     - 302
     - invalidate all while a fill with waiters from every SM is in flight,
       then new memory bytes that the next load must fetch
   * - ``maint_inv_range``
     - 303
     - invalidate range over absent, clean, dirty and partly valid lines with
       traffic running: write-backs and misses inside the range only, and an
       empty range
   * - ``maint_wb_error``
     - 304
     - write-backs of a sweep answered with DECERR once and three times:
       records, ``MAINT_STATUS.ERRORS`` and ``FATAL``
   * - ``hash_change``
     - 305
     - three slice hash changes under traffic through write back all and
       invalidate all, invalidate range with a change pending, every written
       byte read back and compared in memory
   * - ``sys_atomics``
     - 306
     - atomics of every operation and scope to system-shared lines: old value,
       memory and AXI write response before the answer, W strobes only on the
       atomic's word, and a counter from every SM after system releases. A
       write back all then writes none of these lines. A write-through that
       fails once is retried with one record, and one that fails three times
       keeps the old value and status, reports ``RVM_ERR_WRITE`` at the next
       SYS release and leaves memory unchanged, while the L2 keeps the new
       value until a SYS acquire
   * - ``sys_atomic_overtake``
     - 320
     - with write responses delayed by 500 to 600 cycles, a system-shared
       atomic whose write is out and then eight adds from another SM to a
       present line of the same slice. Every add must return a distinct count
       before the system-shared atomic is answered, and that one must still
       return after its write response with memory updated
   * - ``scrub_single``, ``scrub_double``
     - 307, 308
     - patrol scrubber with no traffic and a flip on every L2 data read: a
       record for every resident sector within one pass, the scrub counters,
       and for double flips the dropped clean sectors and ``UNCORRECTABLE``
   * - ``scrub_traffic``
     - 309
     - scrubber under random traffic with single and double flips, ECC
       counters against the records read
   * - ``scrub_store_race``
     - 315
     - partial stores of 32 warps to a few dirty lines of each slice through
       a whole scrub pass, a single flip on every L2 data read. Memory after
       a write back all must hold every store, and the corrected counters
       must match the records
   * - ``scrub_dirty_double``
     - 316
     - double flips on every L2 data read of dirty lines that only the
       scrubber reads: one ``ECC_DOUBLE`` per sector, no record for later
       loads, which get ``RVM_ERR_DATA``, and a write back all with WUSER on
       every beat, one ``POISON_WRITE`` and one ``MAINT_STATUS.ERRORS`` count
       per line
   * - ``scrub_tag_single``, ``scrub_tag_double``
     - 317, 318
     - flips on L2 tag reads found by the scrubber alone, with clean and (for
       single flips) dirty lines resident. Tag records of a slice, the scrub
       counters against the records, no ``FATAL``, then every line read back
       and compared in memory after a write back all
   * - ``tag_merge_drop``
     - 319
     - 48 rounds of a partial store merging into a valid sector while eight
       loads of other lines of the set read the tag row, with a double flip
       on every tag read. The store's own DEV load must return it, unless an
       ``UNCONTAINED`` tag record of the slice was made in the round (no line
       is dirty when a round starts)
   * - ``event_counters``
     - 310
     - counters against the testbench's own counts (cold and repeated L1
       loads, L2 misses and hits, AXI beats at the ports, one operation), with
       freeze and clear
   * - ``irq_sources``
     - 311
     - status, enable, irq and write-one-to-clear of ``RECORD``,
       ``OVERFLOW``, ``FATAL`` and ``MAINT``
   * - ``reset_mid_sweep``, ``reset_mid_hash``, ``reset_mid_scrub``
     - 312 to 314
     - reset during an invalidate all, a hash change and a scrub under
       traffic, then an access in the first cycle after reset and the
       register reset values

Unit testbenches
~~~~~~~~~~~~~~~~

Two benches under ``dv/csr`` and one under ``dv/err_log`` check the control
blocks alone, three seeds each, with the RTL assertions enabled. Their expected values come from models in the
bench, written from this specification.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - target
     - stimulus and checks
   * - ``test-errq``
     - ``rvm_l2_errq`` with four and with seven sources under phases of
       heavy, toggling and light backpressure. The last two sources ignore
       room, and the others stop within three cycles of losing it. Every record delivered must be the
       next one of its source, the output may change only after an empty or
       accepted cycle, ``rec_room`` must match the bench's queue fill, and
       ``dropped`` must equal the records that met a full queue and could not
       take the urgent register. An uncontained record that meets a full queue
       with that register empty must be the next record shown. The bench also
       requires that queues filled, records were dropped, uncontained records
       passed a full queue and every source delivered records.
   * - ``test-csr``
     - ``rvm_csr`` and ``rvm_maint`` at 16 SMs against L1 and slice models
       with random drain delays, sweep lengths and write-back errors. It checks
       access rules and reset values of the new registers, the hold, one sweep
       start after every L1 drained, the sweep command, ``BUSY``, ``DONE``,
       ``ERRORS``, the hash switch and ``MAINT`` interrupt for 12 operations,
       all 15 counters under random events with freeze and clear against the
       cycle rule of the specification, and ``ERR_OVERFLOW`` and ``OVERFLOW``
       for source drops.
   * - ``test-err-log``
     - ``rvm_err_log`` with 32 sources under random, heavy-backpressure and
       sparse traffic. Every record must arrive once, unchanged and in its
       source's order, and ``lost`` must equal the source drops of three
       cycles before. One source alone must deliver 1,000 records within
       1,006 cycles, and all sources together 3,200 records within 3,206
       cycles.

The slice bench under ``dv/l2`` (``test-l2``, three seeds) runs one
``rvm_l2_slice`` at product size against a reference image of every line and a
memory model with random latency, and checks every fill, acknowledgment,
atomic old value and error record. Its write-back buffer phase covers the
commands that the buffer applies a cycle late. It sends a load right behind an
uncached store of its line and right behind the eviction of its line, misses
that evict dirty lines in consecutive passes, write-throughs in a row to one
line, and uncached stores in a row at a write latency of two cycles. Each case
fails unless its pass met a command still waiting in the buffer.

Features
--------

The tests column names tests whose coverage data hit at least one of the
listed cover points in the run under `Results`_. The random tests hit most
points as well and are named only where a point relies on them. A point that
no test hit is marked as missed.

.. list-table::
   :header-rows: 1
   :widths: 28 26 46

   * - feature
     - tests
     - cover points
   * - loads, stores and coalescing into sector and byte masks
     - ``single_access``, ``coalescing``, ``byte_mask``
     - ``rvm_cover_mss.cov_load``, ``cov_store``, ``cov_rsp_multi_beat``,
       ``cov_two_sms_same_cycle``
   * - request checks and lane errors
     - ``checker_errors``, ``fence_open``, ``random_faults``
     - ``rvm_cover_mss.cov_err_aperture``, ``cov_err_misalign``,
       ``cov_err_atomic``, ``cov_err_shared``, ``cov_err_malformed``,
       ``rvm_cover_coalescer.cov_fence_malformed``
   * - shared memory
     - ``shared_banks``, ``carve_traffic``
     - ``rvm_cover_mss.cov_shared_load``, ``cov_shared_store``
   * - policies and system-shared pages
     - ``write_order``, ``write_error``, ``single_access``, ``mp_dev``
     - ``rvm_cover_mss.cov_stream_load``, ``cov_uncached_load``,
       ``cov_sys_shared_store``
   * - L1 miss handling
     - ``mp_dev``, ``sb_wg``, ``reset_mid``, and ``l1_waiters`` for
       ``cov_l1_waiters_full``
     - ``rvm_cover_l1_mshr.cov_l1_mshr_full``, ``cov_l1_waiters_full``,
       ``cov_l1_two_fills``
   * - fences, releases and acquires
     - ``fence_open``, ``mp_wg``, ``mp_dev``, ``sb_wg``, ``sys_acquire_fill``
     - ``rvm_cover_mss.cov_fence``,
       ``rvm_cover_l1_scope.cov_release_waits_writes``,
       ``cov_acquire_waits_load``, ``cov_sys_acquire_active``,
       ``cov_fence_rsp_wg``, ``cov_fence_rsp_dev``, ``cov_fence_rsp_sys``,
       ``cov_fence_rsp_together``,
       ``rvm_cover_coalescer.cov_fence_passes_line``
   * - crossbar credit flow
     - ``atomics``, ``mp_dev``, ``random``
     - ``rvm_cover_l1_sender.cov_credit_exhausted``
   * - L2 tag pipeline and replay queue
     - ``atomics``, ``write_order``, ``random``
     - ``rvm_cover_l2_replay.cov_replay_not_empty``, ``cov_replay_full``,
       ``rvm_cover_l2_slice.cov_l2_replay_pass``
   * - L2 miss handling and write-back buffer
     - ``partial_uncached``, ``write_order``, ``random``, ``l2_waiters_all_sms``
     - ``rvm_cover_l2_mshr.cov_l2_mshr_full``, ``cov_l2_waiters_full``,
       ``rvm_cover_l2_slice.cov_l2_miss_mshr_full``, ``cov_read_wbuf_hit``,
       ``rvm_cover_l2_wbuf.cov_wbuf_full``, ``cov_wbuf_hit``
   * - atomics
     - ``atomics``, ``atomic_lock``, ``atomic_victim``, ``random_atomics``
     - ``rvm_cover_mss.cov_atomic`` and ``cov_amo_add`` to ``cov_amo_fadd``
       (one per operation), ``rvm_cover_l2_atomic.cov_amo_forward_same_word``,
       ``rvm_cover_l2_slice.cov_atomic_mshr_hit``
   * - memory port
     - ``write_order``, ``random``, and ``port_sector_limit`` for
       ``cov_port_sector_limit``
     - ``rvm_cover_mss.cov_axi_ar_stall``, ``cov_axi_aw_stall``,
       ``cov_axi_w_stall``, ``rvm_cover_mem_port.cov_port_sector_limit``,
       ``cov_port_read_ids_busy``
   * - ECC on the L2 data
     - ``ecc_single``, ``ecc_double``
     - ``rvm_cover_l2_slice.cov_ecc_single_corrected``,
       ``cov_ecc_double_read``
   * - error containment on AXI errors and poison
     - ``fill_error``, ``write_error``, ``ecc_double``, ``random_faults``
     - ``rvm_cover_mss.cov_axi_r_slverr``, ``cov_axi_r_decerr``,
       ``cov_axi_r_poison``, ``cov_axi_b_error``, ``cov_err_data``,
       ``cov_err_write``, ``rvm_cover_l1_mshr.cov_l1_fill_error``,
       ``rvm_cover_l1_scope.cov_fence_rsp_write_error``
   * - registers, error-record queue and interrupt
     - ``csr_regs``, ``write_error``, ``carve_traffic``, ``random_faults``
     - ``rvm_cover_mss.cov_apb_write``, ``cov_apb_read``,
       ``cov_apb_slverr``, ``cov_irq``,
       ``rvm_cover_csr.cov_err_queue_overflow``
   * - backpressure on the SM ports
     - ``fence_open``, ``single_access``, ``random``
     - ``rvm_cover_mss.cov_req_stall``, ``cov_rsp_stall``
   * - reset
     - ``first_access``, ``reset_mid``
     - ``rvm_cover_mss.cov_reset_under_traffic``, ``cov_req_after_reset``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - case
     - tests
     - cover point
   * - an invalidate-all, or an acquire, while a fill is in flight
     - ``maint_inv_fill``, ``sys_acquire_fill``, ``fill_race_atomic``,
       ``mp_dev``
     - ``rvm_cover_l1_mshr.cov_l1_invalidate_miss_open``,
       ``cov_l1_fill_after_invalidate``,
       ``rvm_cover_l2_mshr.cov_fill_after_sys_acquire``
   * - an atomic to a line in the write-back buffer
     - ``atomic_lock``, ``atomic_victim``, ``random_atomics``, ``wbuf_forward``,
       ``wbuf_churn``
     - ``rvm_cover_l2_slice.cov_atomic_wbuf_hit``
   * - a double-bit error on a dirty victim, written back with WUSER poison
     - ``ecc_double``, ``random_faults_mixed``
     - ``rvm_cover_l2_slice.cov_ecc_double_dirty_victim``,
       ``rvm_cover_mss.cov_axi_w_poison``
   * - a double-bit tag error between the read and the write of a partial
       store merging into a valid sector, the entry rebuilt with that sector
     - ``tag_merge_drop`` (once in its 48 rounds, seed 319)
     - ``rvm_cover_l2_slice.cov_lock_rebuild``
   * - a DECERR on a fill with waiters from several SMs
     - ``fill_error``
     - ``rvm_cover_l2_mshr.cov_fill_decerr_several_sms``,
       ``cov_fill_error_several_sms``
   * - a carve-out change requested under traffic
     - ``carve_traffic``, ``checker_errors``
     - ``rvm_cover_l1_scope.cov_carve_change_under_traffic``,
       ``cov_carve_applied``
   * - a partial store merged into an L2 miss whose fill fails
     - ``fill_error``, ``random_faults``
     - ``rvm_cover_l2_mshr.cov_fill_error_partial_write``
   * - a device or system acquire while the warp's own load is in flight
     - ``mp_dev``, ``sb_wg``, ``atomic_lock``
     - ``rvm_cover_l1_scope.cov_acquire_waits_load``
   * - many atomics to one word, one per cycle
     - ``atomics``, ``atomic_victim``
     - ``rvm_cover_l2_atomic.cov_amo_forward_same_word``
   * - all 32 MSHRs of an L1 or a slice busy
     - ``carve_traffic``, ``random``
     - ``rvm_cover_l1_mshr.cov_l1_mshr_full``,
       ``rvm_cover_l2_mshr.cov_l2_mshr_full``
   * - an L1 without crossbar credit while a flit waits
     - ``atomics``, ``mp_dev``, ``random``
     - ``rvm_cover_l1_sender.cov_credit_exhausted``
   * - a set-conflict replay queue that is not empty
     - ``atomics``, ``write_order``, ``random``
     - ``rvm_cover_l2_replay.cov_replay_not_empty``
   * - more error records than the 16-entry queue holds
     - ``carve_traffic``, ``random_faults``
     - ``rvm_cover_csr.cov_err_queue_overflow``
   * - a load hit that meets a data parity error, followed within zero to
       five cycles by a store to the same word
     - ``test-l1`` test 13, ``l1_parity``
     - none
   * - a store of the same warp in the cycle after each load of its line,
       256 pairs at no more than 2.5 cycles a pair, then again with a
       parity error under every fourth line so that refetches pass held
       stores
     - ``test-l1`` test 18
     - none
   * - twelve stores to another line while credits are slow, then four to
       six stores of the same warp right behind a load that fails its parity
       check, so that held and waiting flits fill the flit count while the
       refetch is owed
     - ``test-l1`` test 19
     - none
   * - a parity retry while every L1 MSHR is busy
     - ``test-l1`` test 14
     - ``rvm_cover_l1_mshr.cov_l1_mshr_full``
   * - eight waiters on each sector of one L1 miss, then a ninth and a tenth
       that share a new MSHR, and loads of every sector after the fills,
       which must hit because the sealed MSHR installed its line
     - ``test-l1`` test 15
     - ``rvm_cover_l1_mshr.cov_l1_waiters_full``
   * - a load of a line one stage, and two stages, behind the install that
       evicts it from its set
     - ``test-l1`` test 16, which fails if C does not see either tag write
     - none
   * - cache loads while the shared rows are zeroed after a carve-out
       change, then byte stores that complete shared words with bad parity
       before the change
     - ``test-l1`` test 17
     - none

Gate-level checks
-----------------

The blocks taken through layout are also simulated as netlists of ASAP7
cells. ``make gates`` runs two checks on each block of ``GATES_BLOCKS``, and
``make pnr`` runs them on the netlists it made, after synthesis
(``1_2_yosys.v``) and after routing (``6_final.v``). Without the layout flow,
``make gates`` maps the same block wrappers to the ASAP7 RVT cells with Yosys
(``syn/gates/synth.tcl``) and checks those netlists. The cells are simulated
with the platform's Verilog models of the RVT cells, and the RAM macros with
the models in ``rtl/asap7``.

The top-level check (``make gates-top``) builds the two-SM testbench once,
with every block of the list replaced by its netlist, and runs the tests of
those blocks with their list seeds. A shell module in ``syn/gates/shell`` takes
the unit's name and ports, refuses to elaborate at any parameters other than
those of the netlist, and packs its unpacked struct ports into the flat vectors
of the netlist. The netlist is copied beside the model, and a netlist whose
module carries the unit's own name is renamed to ``<unit>_block`` in the copy.

The reset check (``make gates-reset``) runs each netlist alone in Icarus
Verilog, with no initial value anywhere. ``rst_n`` is unknown for the first
half cycle, low for 8 rising edges of a 2,778 ps clock and then high for 64
cycles. Every valid input is held low, every ready input low for the first 32
cycles after reset and high for the rest, and every payload input unknown. A
control output that is unknown at any falling edge from the second cycle of
reset to the end of the run fails the check. Payload outputs are not checked,
nor is ``maint_op``, which carries the write data of a maintenance start.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - block
     - top-level tests
     - control outputs checked from reset
   * - ``rvm_err_log``
     - ``err_storm``
     - ``in_ready``, ``out_valid``
   * - ``rvm_csr``
     - ``csr_regs``, ``irq_sources``
     - ``pready``, ``pslverr``, ``irq``, ``mode_request``, ``maint_start``,
       ``hash_request``, ``err_ready``, and the register outputs
       ``carve_ways_shadow``, ``aperture_base_shadow``,
       ``aperture_limit_shadow``, ``maint_range_base``,
       ``maint_range_limit``, ``scrub_interval``
   * - ``rvm_mem_port``
     - ``random``, ``port_sector_limit``
     - ``rd_req_ready``, ``rd_rsp_valid``, ``wr_req_ready``,
       ``wr_data_ready``, ``wr_rsp_valid``, ``axi_aw_valid``,
       ``axi_w_valid``, ``axi_b_ready``, ``axi_ar_valid``, ``axi_r_ready``
   * - ``rvm_l2_atomic``
     - ``atomics``, ``random_atomics``
     - ``result_valid``, ``busy_valid``
   * - ``rvm_xbar``
     - ``random``
     - ``req_in_credit``, ``req_out_valid``, ``rsp_in_credit``,
       ``rsp_out_valid``, ``stall``
   * - ``rvm_l2_lock``
     - ``ecc_single``, ``atomic_lock``
     - ``line_hit``, ``held_ways``, ``free_valid``, ``pick_valid``,
       ``released``, ``idle``
   * - ``rvm_l2_replay``
     - ``write_order``
     - ``head_valid``, ``count``, ``lookup_hit``

The five blocks with a wrapper are the units at the two-SM parameters.
``rvm_l2_lock`` and ``rvm_l2_replay`` are laid out at their default
parameters, which the two-SM slice shares. A block whose netlist is missing
fails both checks, and the other blocks are still checked.

The figures below were measured on 2026-12-21 on a loaded machine. The
netlists of the layout flow came from ``make pnr`` runs of the same
source, and the blocks it had not yet routed were not checked at that stage.
The top-level models were compiled at ``-O0`` (``GATES_CFLAGS``), because the
testbench classes at ``-O2`` were stopped three times by the kernel for lack
of memory on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - netlists
     - check
     - result
   * - Yosys, all seven blocks
     - ``make gates-reset``
     - 7 of 7 pass
   * - ``1_2_yosys.v`` of ``rvm_err_log``, ``rvm_csr``, ``rvm_mem_port``
     - ``make gates-reset GATES_FROM=pnr GATES_STAGE=1_2_yosys``
     - 3 of 3 pass
   * - ``6_final.v`` of ``rvm_err_log``
     - ``make gates-reset GATES_FROM=pnr``
     - pass
   * - ``6_final.v`` of ``rvm_csr`` and ``rvm_mem_port``
     - ``make gates-reset GATES_FROM=pnr GATES_BLOCKS="rvm_csr rvm_mem_port"``
     - 2 of 2 pass
   * - ``6_final.v`` of ``rvm_err_log``
     - ``make gates-top GATES_FROM=pnr``
     - ``err_storm`` passes (151 s of simulation at ``-O0``)
   * - ``1_2_yosys.v`` of ``rvm_csr`` and ``rvm_mem_port`` in one model
     - ``make gates-top GATES_FROM=pnr GATES_STAGE=1_2_yosys``, one test
       each
     - ``csr_regs`` passes, ``random`` passes (543 s of simulation at
       ``-O0``)
   * - Yosys, ``rvm_err_log`` alone, earlier script
     - ``make gates-top``
     - ``err_storm`` passes
   * - Yosys, ``rvm_csr`` alone, earlier script
     - ``make gates-top``
     - ``csr_regs`` and ``irq_sources`` pass

The top-level tests of ``rvm_l2_atomic``, ``rvm_xbar``, ``rvm_l2_lock`` and
``rvm_l2_replay`` have not been run on any of their netlists, nor
``port_sector_limit`` and ``irq_sources`` on the netlists of the layout flow. A build with all seven Yosys netlists did not finish, because its
compiler was stopped each time by the kernel. ``rvm_l1``, ``rvm_l2_slice`` as a
whole, ``rvm_maint`` and the top-level glue have no netlist and so no
gate-level check.

Both checks were shown to fail on a scratch copy of the routed
``rvm_err_log`` netlist with one cell changed. With the reset pin of the flop
of bit 0 of the output buffer's fill count tied to its tie-high net, the reset
check reports ``out_valid`` unknown in reset. With the AO21 cell that drives
bit 63 of ``out_rec`` (bit 1 of the event type) replaced by an OA21 cell,
``err_storm`` fails, because 7 of the 16 records it reads carry event types
that the test did not cause.

Running the checks
------------------

``make check`` runs the steps below one after the other. Each step fills the
machine by itself with ``JOBS`` processes, which is taken from ``nproc``, so
the check never runs more than ``JOBS`` processes at once and needs no change
on a two-core machine. Every step runs even when an earlier one failed, and
the check fails when any step failed.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - step
     - contents
     - parallel work
   * - ``lint``, ``elab``
     - Verilator and slang on the full and the two-SM builds, Yosys
       elaboration
     - five single-threaded runs, ``JOBS`` at a time
   * - ``formal``
     - the proofs of the formal checks
     - ``JOBS`` proofs at a time
   * - ``formal-sva``
     - the concurrent forms of the proofs in Verilator, seeds 1 to 3
     - ``JOBS`` compile jobs
   * - ``test``
     - unit testbenches, then ``test-top`` (coverage model and 16-SM model,
       built one after the other, and the test list)
     - ``JOBS`` compile jobs, ``JOBS`` tests at a time
   * - ``coverage``
     - merge of the coverage files left by the two-SM tests of ``test-top``
     - one job
   * - ``mutants``
     - one repository copy per mutant, built and run against its test
     - ``JOBS`` mutants at a time, each built with one compile job

The unit testbench models are file targets, so a test target or a mutant
that builds first and tests afterwards compiles once. Builds compile through
ccache when it is installed, with the cache in ``build/ccache``, so the
mutant copies reuse the objects of every module they leave unchanged.

``.ci/run`` runs ``apt-get update`` and installs the distribution packages
that the check uses (make, g++, perl, python3, coreutils, git and ccache)
when it runs as root or through sudo, and otherwise fails if one is missing.
It sets ``HOME`` to ``/tmp`` when ``HOME`` is empty or not writable, checks
that the tools built from source (Verilator, slang, Yosys, SymbiYosys, yices)
are on the path, and runs ``make check``.

Coverage measurement
--------------------

The two-SM tests run once, on a model built with Verilator line and branch
coverage (``--coverage-line``) and cover points (``--coverage-user``), and
serve both ``make test-top`` and ``make coverage``. ``make test-top`` builds
this model and the 16-SM model one after the other, runs the list with as many
tests at a time as the machine has cores, the 16-SM tests first and the two-SM
tests longest first by the times of the previous run, and leaves a coverage
file per two-SM test. ``make coverage`` merges those files with
``verilator_coverage``. Alone, or when the model or the list is newer than the
last run, it runs the two-SM tests first through ``make test-top``. The
sources are copied to ``build/coverage/src`` before the build, so the
exclusions and the annotated sources refer to the text that was built. The
``full`` tests are not measured. Only ``rtl/`` is counted. Coverage of the
testbench is switched off in ``dv/coverage/rvm_coverage.vlt``. The data of a
failed test is not merged, and a failed test that is not a listed known
failure fails the target.

Verilator counts a line point for each block of statements and a branch point
for each arm of an ``if`` and of a conditional operator. A module built with
several parameter sets has one copy of its points per set. The copies of one
source point are merged, so a point counts as hit when any instance reached
it. The summary also prints the figure with the copies counted separately.

An exclusion in ``dv/coverage/exclusions.txt`` removes code that cannot be
reached by design, each with its reason: a default arm of a case that lists
every value of its state, assertion-only code, code that runs only at
elaboration, and features listed as not built. An entry names a file, a line
and the text on that line. An excluded point that a test reaches fails the
target, and an entry whose text is no longer found is reported and not
applied.

The target fails when line or branch coverage is below 90% or any cover point
is missed. It prints ``coverage: line X%, branch Y% (target 90%)`` followed by
the missed cover points. The tables and the list of missed points go to
``build/coverage/report.txt`` and ``build/coverage/uncovered.txt``, and the
annotated sources to ``build/coverage/annotated``.

Results
-------

The figures below were measured by ``make coverage`` at 04:18 UTC on
2026-12-21, within a ``.ci/run`` from a clean clone. The run took 153 s to
build and 141 s for the tests and merge on the eight-core machine.

Of the 73 small-configuration tests, 72 passed and were merged.
``l1_load_store`` failed on its rate check as a listed known failure, and its
data was left out.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - measured
     - target
   * - line coverage of ``rtl/``
     - 99.3% (855 of 861)
     - 90%
   * - branch coverage of ``rtl/``
     - 98.9% (1351 of 1366)
     - 90%
   * - line points, copies per parameter set counted apart, no exclusions
     - 96.8% (1074 of 1109)
     - none
   * - branch points, copies per parameter set counted apart, no exclusions
     - 97.9% (1666 of 1702)
     - none
   * - cover points hit
     - 87 of 87
     - 87 of 87
   * - excluded points
     - 11
     - none

Every cover point was hit. The sixteenth waiter on one L2 miss is reached by
``l2_waiters_all_sms``.

The 21 points that no test reached are listed in
``build/coverage/uncovered.txt`` by the run.

The exclusions applied in this run are:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - code
     - reason
   * - ``rvm_l2_wbuf``, default arm of the send state case
     - the case lists all five values of the state enum, and the register is
       reset and assigned only those values
   * - ``rvm_secded_enc`` and ``rvm_secded_dec``, the constant functions
       (10 points)
     - evaluated only at elaboration to build the parity masks
