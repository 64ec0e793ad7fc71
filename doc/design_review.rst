Design review
=============

The plan of the subsystem was reviewed against the requirements before design
work. Each finding below comes with a failing case, and the plan was changed
before the RTL was written. The second group (R2) came from a review of the
changed plan, and row M-1 was found by the protocol models. Rows DR-1 to
DR-16 and R2-1 to R2-6 keep the ids of the plan's review (Design review of
the architecture plan). The last column names the test or run that covers
the case.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A load miss of warp A waits for its fill. An atomic of warp B to the
       line, or a device acquire of warp C, goes ahead. A later load then joins
       the old miss or hits its installed fill and returns a value from before
       the atomic or the release.
     - data corruption
     - A load joins only a miss that is open and carries the current L1 epoch.
       A store or atomic closes the line's miss and stops its installation,
       so one line can have one open and several closed misses.
     - ``make model`` variants ``STORE_CLOSES_MSHR`` and ``EPOCH_CHECK``, top-level tests ``fill_race`` and ``fill_race_atomic``, ``make test-l1`` test 12
   * - DR-2
     - The L2 atomic unit kept a modified sector outside its pipeline. A plain
       store to another word of the sector, or a lock release, was lost when
       the unit wrote the sector back, and the held line could be evicted.
     - data corruption, hang
     - The atomic unit holds nothing beyond a read, execute and write pipeline
       with forwarding. Lines in that pipeline take part in the same-line order
       and are never chosen as victims.
     - top-level tests ``atomic_lock`` and ``atomic_victim``, racing phase of ``make test-l2``
   * - DR-3
     - A store waits for credits inside the L1. The warp's device release sees
       a zero write count and completes, so the flag store overtakes the data.
     - data corruption
     - Writes are counted when the coalescer emits them, and a fence waits
       until no earlier request of its warp is left in the coalescer.
     - ``make model`` variant ``COUNT_AT_EMIT``, top-level test ``mp_dev`` with competing traffic to the same slice, ``make test-coalescer`` (runs ``pass43`` and the random seeds, after the change of R3-2)
   * - DR-4
     - Two write-throughs to one system-shared address leave with different
       AWIDs and complete in reverse order. A system-scope load after a
       write-through reads memory before the write has landed.
     - data corruption
     - Every write toward memory passes through the write-back buffer. A second
       write to a line merges into the entry before its AW or waits for its B,
       and reads merge the buffered bytes.
     - top-level test ``write_order``
   * - DR-5
     - An uncached partial store waits in the write-back buffer. A load miss
       takes the whole sector from the buffer and returns and installs bytes
       that were never written.
     - data corruption
     - Forwarding copies bytes under the byte mask into the miss line buffer.
       A partial sector is read from memory and merged under them.
     - top-level test ``partial_uncached``, ``make test-l2`` (order phase and
       memory fault phase, a load miss while a partial uncached store waits
       in the write-back buffer)
   * - DR-6
     - A system-shared fill is in flight in an L2 miss when a system acquire
       arrives. The sweep finds no valid line and acknowledges, then the old
       fill is installed and read.
     - data corruption
     - The sweep closes pending system-shared misses to joining and
       installing, and the early acknowledgment counts them.
     - ``make model`` variant ``SWEEP_CLOSES_MSHRS``, top-level test ``sys_acquire_fill``, ``make test-l2`` (system phase)
   * - DR-7
     - A dirty sector with a double-bit error is later written in part. The
       read-modify-write computes fresh ECC, the error is lost, and bad data is
       returned without an error.
     - silent corruption
     - A poison bit per sector, kept by partial writes and atomics, cleared
       only by a full-sector write, and sent as WUSER.
     - ``make test-l2`` (ECC phase and same-line store phase: partial stores to a
       dirty sector with a stored double-bit error are answered with
       ``RVM_ERR_WRITE`` and leave it poisoned until a full-sector store),
       top-level tests ``scrub_dirty_double`` (WUSER on every beat of the
       write-back of poisoned sectors) and ``ecc_double``, which reaches a
       poisoned sector only rarely at its flip rate
   * - DR-8
     - A double-bit error in the tag of a dirty line leads to a write-back to
       an address that cannot be trusted.
     - data corruption
     - The way is invalidated, the record is marked uncontained and the
       interrupt is raised.
     - ``make test-l2`` (ECC phase): a double-bit error in the tag of a dirty
       line must make an uncontained ``TAG_DOUBLE`` record, the next read
       must miss, and no eviction from the set may write anything.
       ``scrub_tag_double``: every ``TAG_DOUBLE`` record found by the
       scrubber must be uncontained, and ``IRQ_STATUS`` must show ``FATAL``
       afterwards.
   * - DR-9
     - A parity error in shared memory has no copy to refetch, yet the warp got
       no error.
     - silent corruption
     - The lanes that read the word get a data error.
     - top-level test ``l1_parity``
   * - DR-10
     - One poisoned beat of a fill gave every waiter of the line an error,
       also warps that never read that sector.
     - wrong attribution
     - Errors are tracked per beat, which is per sector.
     - top-level test ``fill_error``
   * - DR-11
     - One-pass separable allocation over a 16-by-16 response network
       saturates near 0.65 flit per output per cycle, below the 0.85 the
       L2-hit target needs.
     - target missed
     - Two response ports per L1 (a 16-by-32 network), 16-entry shared input
       buffers, and a 0.9 flit per input per cycle requirement measured by the
       crossbar testbench, with a second allocation pass if needed.
     - ``make test-xbar`` (1.000 flit per input per cycle on the 16-by-32
       response network), top-level test ``perf_l2_hit`` (full)
   * - DR-12
     - Each fill sector took its own L1 pipeline slot, so a line cost five
       slots and the L1 reached only 80% of its port.
     - target missed
     - Sectors collect in the fill buffer and one pass installs the line and
       frees the miss.
     - top-level test ``perf_l2_hit`` (full)
   * - DR-13
     - The FP32 add forwarding loop is estimated at 2.85 to 4.25 ns against a
       2.78 ns period.
     - timing failure
     - The forwarded word stays unpacked, the operand is unpacked one stage
       early, and a dual-path adder rounds by selection, within a 2.5 ns
       budget. Open until synthesis shows the path.
     - ``make synth`` (before placement, slow corner) times the loop at 2,259 ps including setup, within the 2.5 ns budget, after the integer results were unpacked from the integer lane instead of the adder sum and the far path built its three sums in separate adders; ``make test-atomic``
       checks the function only. ``make synth`` is not part of ``make check``.
   * - DR-14
     - The AXI write of a write-back fails and the data is only logged, so a
       later reader gets old memory data without an error.
     - silent corruption
     - A failed write is issued again from its buffer entry up to two more
       times, with forwarding meanwhile. After the third error a lost-data
       record with the address and the interrupt are raised.
     - top-level test ``write_error``, ``make test-l2`` (memory fault phase,
       write-backs that fail once and three times)
   * - DR-15
     - Two SMs and two slices at full size need about 410 macros and well over
       40,000 cells, so the planned layout run cannot finish.
     - flow infeasible
     - The configuration struct sizes lanes, L1 capacity and ways, L2 sets,
       misses and buffers, so ``make pnr`` builds reduced sizes stated in the
       README. ``make synth`` keeps the hierarchy at full size.
     - ``make pnr`` lays out the blocks of ``syn/pnr/blocks.txt`` at the
       sizes stated there and does not yet pass, and ``make synth`` maps
       every unit at full size. Neither is part of ``make check``.
   * - DR-16
     - Malformed requests were answered but left no record.
     - minor
     - They are logged.
     - top-level tests ``checker_errors`` and ``fence_open`` (records read from the queue)
   * - R2-1
     - An acquire completes while the warp's earlier flag load is still in
       flight, so the load's data is older than the acquire.
     - data corruption
     - A device or system acquire starts its invalidation only after every
       earlier load and atomic of the warp has returned its value.
     - ``make model`` variant ``ACQ_WAITS_READS``, top-level tests ``mp_dev_flag_in_flight`` and ``mp_wg_flag_in_flight``
   * - R2-2
     - A system acquire clears the L1 before the slices sweep, so another
       warp's miss brings a stale system-shared line back into the L1.
     - data corruption
     - The L1 clears its valid bits and moves its epoch after the last slice
       acknowledgment, just before the fence response.
     - ``make model`` variant ``SYS_CLEAR_AFTER_ACKS``, top-level test ``sys_acquire_stale``
   * - R2-3
     - A hash change leaves dirty lines in a slice that no longer owns them.
     - data corruption
     - For a hash change every SM request port is held and the L1s and
       crossbar are drained before the sweep. Ports and slice inputs are
       released only after every slice has finished and the hash has
       switched.
     - top-level tests ``hash_change`` and ``reset_mid_hash``, ``random_hash1`` in the full configuration
   * - R2-4
     - Forwarding from the write-back buffer drops the poison of a sector.
     - silent corruption
     - The write-back buffer and the miss line buffer keep a poison bit per
       sector. Forwarding copies it, waiters get a data error, installation
       restores it, and only a full-sector store from an SM clears it. A miss
       does not forward from an evicted line until the line and its poison
       have been written into the entry.
     - top-level test ``wbuf_poison_forward``, ``make test-l2`` (write-back
       buffer window phase)
   * - R2-5
     - An ECC correction is written back after a newer acknowledged store to
       the same sector and overwrites it.
     - data corruption
     - Pending corrections and partial-write merges are part of the line
       hazard check, and younger accesses to the sector wait until the array
       write is done.
     - top-level test ``ecc_single`` with stores under single-bit errors,
       ``make test-l2`` (scrub store race phase and atomic correction phase)
   * - R2-6
     - A maintenance operation completes before earlier stores have reached
       the L2.
     - data corruption
     - When an operation starts, new SM requests are held until every L1 has
       sent the requests it accepted and every write count is zero. Then the
       slice sweeps start.
     - top-level test ``maint_wb_all``, ``make test-csr``, proof ``rvm_maint:sequence`` in ``make formal``
   * - M-1
     - Found by the message model. A warp loads X, releases at device scope
       and stores Y, while another warp loads Y, acquires and stores X. The
       load of X waits in an L2 miss, the other warp's store of X merges into
       it, and both loads return the new values although the release orders
       the first load before the second store.
     - data corruption
     - A device or system release also waits until every earlier load and
       atomic of the warp has returned its value, and the 12-cycle bound
       counts from the later of the last acknowledgment and the last return.
     - ``make model`` variant ``REL_WAITS_READS``, top-level test
       ``release_latency`` (timing), ``make test-coalescer``

Third review
------------

The third group covers the changes of the full-size build: the release bound
at 16 SMs, the maintenance operations and hash change, and the faults that the
new top-level and unit tests found. Each case was worked through the changed
design, and the fix is in the RTL and in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-1
     - Ten or more warps of one SM reach a zero write count in the same
       cycle. Fence completions leave one per cycle, so the last release is
       answered more than 12 cycles after its acknowledgment.
     - target missed
     - Fence completions travel as a warp mask in their own field of the SM
       response, on top of any beat, so any number complete in one transfer.
     - top-level tests ``release_burst`` (both configurations) and
       ``release_latency``, ``make test-coalescer`` run ``burst44``
   * - R3-2
     - A release waits in the in-order coalescer behind another warp's line
       request that is stalled for credits, so it completes late.
     - target missed
     - A fence goes to the scope engine when the port accepts it and waits
       there only until no earlier request of its own warp is left in the
       coalescer.
     - ``make test-coalescer`` run ``pass43``, second phase of
       ``release_burst``
   * - R3-3
     - A hash change through a write-back-all leaves clean copies of lines in
       the slices of the old hash. After a later change back, a load hits such
       a copy and returns data older than a store made under the other hash.
     - data corruption
     - An operation that changes the hash sweeps with invalidation.
     - top-level test ``hash_change`` (three changes)
   * - R3-4
     - A load meets an L1 data parity error and is retried behind a younger
       store of its warp to the same bytes, so the load returns the store's
       value.
     - data corruption
     - A store or atomic waits while a load of its line is in T or H or a load
       hit of it is in D or R, and no line request is admitted while a retry
       waits.
     - top-level test ``l1_parity_order``, ``make test-l1`` cases 13 and 14
   * - R3-5
     - A load retry after a parity error holds the replay path while every
       MSHR is taken, and only a replay frees an MSHR, so the load is never
       answered.
     - hang
     - A retry that waits for an MSHR lets replays pass.
     - top-level test ``l1_parity``, ``make test-l1`` case 14
   * - R3-6
     - A double-bit tag error is found between the read and the write of a
       partial-write merge, and the way is dropped together with the
       acknowledged write.
     - data corruption
     - The acknowledged write waiting in the sector lock is performed when the
       tag entry is dropped.
     - ``make test-l2`` (read-modify-write tag phase)
   * - R3-7
     - A read miss into a present line copies buffered write-back bytes for
       sectors that are already valid, and the install writes them over newer
       data.
     - data corruption
     - Forwarding from the write-back buffer fills only the sectors that the
       miss reads.
     - ``make test-l2`` (present fill and pick merge phase): a load misses
       into a present line while a full uncached store of one of its
       sectors, which a newer store has since replaced in the array, waits
       in the write-back buffer, eight rounds. Exact loads must return the
       newer store, and every round must forward from an entry with bytes in
       a valid sector. Seed 2 of ``make test-l2`` first found the fault.
   * - R3-8
     - Error records are lost without a count when a source's buffer is full,
       when more than eight slice read errors wait, and when a POISON_WRITE
       record meets a write error record in the same cycle.
     - lost record
     - A record that a source cannot hold adds one to ``ERR_OVERFLOW``
       through the funnel, and the write-back buffer keeps the POISON_WRITE
       record pending.
     - top-level tests ``err_storm`` and ``err_storm_ecc``, ``make test-errq``,
       ``make test-csr``
   * - R3-9
     - A line read with double-bit errors in two sectors leaves one ECC_DOUBLE
       record.
     - lost record
     - One record per failing sector.
     - ``make test-l2`` (ECC phase, a read with double-bit errors in two
       sectors), top-level test ``wbuf_poison_forward``
   * - R3-10
     - A ninth waiter on one sector of an L1 miss cannot wait, because H does
       not stall.
     - lost install
     - The open miss is closed, so its line is not installed, and a new miss
       is allocated. Every waiter is answered.
     - ``make test-l1`` case 15, top-level test ``l1_waiters``

Fourth review
-------------

The fourth group covers the faults found while the scrubber, the write-through
of system-shared atomics, the new pipeline stages and the streaming fix were
built, and by the new top-level tests at 16 SMs.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R4-1
     - Sixteen SMs add to one 64-bit word. A replay queue head sent back
       behind an atomic of its line is retried only by the 64-cycle wake
       timer, and the next head is not woken when the one ahead leaves, so the
       word takes one flit per 64 cycles and warps of three SMs reach the
       20,000-cycle watchdog.
     - hang
     - The next head is woken when a replay leaves the queue and when an
       atomic leaves the six-cycle line window, and an atomic to a present
       sector follows an earlier one into the atomic unit, which forwards its
       result.
     - top-level tests ``atomics`` (full) and ``hot_atomics`` (small, listed
       for its rate), assertion on the wake-up in ``rvm_l2_issue``
   * - R4-2
     - Five atomics enter the atomic unit between the push and the pop of its
       write-through tag queue, which holds four, so the queue overflows.
     - lost write
     - The queue holds one entry for every slot of the unit.
     - top-level test ``atomic_lock``, FIFO assertion
   * - R4-3
     - A malformed fence is left out of its warp's unsent mask, so a later
       fence of that warp completes before the error beat leaves the
       coalescer.
     - ordering
     - A malformed fence is ordered like any request of its warp.
     - ``make test-coalescer`` seed 11
   * - R4-4
     - Streaming warps whose bases differ by a multiple of 256 KiB read lines
       of one set at the same time. Every way of the set is held by a pending
       install, so misses replay and a slice keeps only 16 lines in flight.
     - target missed
     - A read miss in a set whose every way is held reads memory without
       allocating, as an uncached read does.
     - top-level test ``perf_stream`` (full)
   * - R4-5
     - The slice answers finished misses one entry at a time, about one per
       18 cycles, which bounds streaming reads near 44%.
     - target missed
     - A three-stage responder (pick, stage, walk) answers up to three
       entries at once.
     - top-level test ``perf_stream`` (full), ``make test-l2``
   * - R4-6
     - The memory port frees a read's sectors one beat at a time, while the
       memory counts the whole burst until RLAST, so the port can admit reads
       beyond ``rd_sectors``.
     - protocol violation
     - The sectors of a read are held until its last beat.
     - proof ``rvm_mem_port:read_budget`` (four read IDs), ``make
       formal-sva``
   * - R4-7
     - A system-shared atomic whose write fails three times is answered with
       ``RVM_ERR_WRITE`` on its lanes, and the warp's next release reports no
       error.
     - lost error
     - The lanes keep their own status and the write error is held for the
       warp's next DEV or SYS release, as for a system-shared store.
     - top-level test ``sys_atomics``
   * - R4-8
     - With the tag update written one cycle after the update stage, an
       install captured at issue is performed although a system invalidation
       closed its entry in the issue cycle, so a stale system-shared line is
       installed.
     - stale data
     - The captured install is dropped when its entry is closed in the issue
       cycle.
     - ``make test-l2`` (stager phase, a system invalidation in the issue
       cycle of an install), assertion on the staged install
   * - R4-9
     - With a tag compare stage between the tag read and the hit decision, the
       read misses the tag writes of the two passes ahead of it, and a line
       can be resident in two ways.
     - data corruption
     - The compare stage takes the write of the pass that was in H during the
       read from a register and the write of the pass in H in the same cycle
       directly.
     - ``make test-l1`` case 16, ``make model`` variant ``FORWARD_C``

Fifth review
------------

The fifth group covers the faults found while the L1 let stores follow loads
of their line, the L2 update stage and miss handler were retimed, the replay
queue and the atomic response path were sped up for hot words, and the
crossbar allocator was split into two stages.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R5-1
     - A store or atomic that enters T in the cycle after a load hit of its
       line is decided before the load's parity check in R, so it can reach
       the L2 ahead of the load's refetch, and the refetch would install a
       line from before the store.
     - data corruption
     - The flit waits in a hold queue in front of the sender until the
       refetch of every load that failed up to one cycle after its decision
       has left. The refetch passes the held flits and is not installed.
     - ``make test-l1`` case 18, top-level test ``l1_parity_stores``
   * - R5-2
     - Stores held behind a failed load fill the sender's flit entries, and
       the load's refetch, which they wait for, finds no entry.
     - deadlock
     - The sender keeps one entry that only a retry may count on.
     - ``make test-l1`` case 19
   * - R5-3
     - Closing the open miss for a ninth waiter (R3-10) loses the install of
       its line.
     - lost install
     - A ninth waiter seals the open MSHR, which takes no more waiters but
       still installs, and allocates a new one.
     - ``make test-l1`` case 15, top-level test ``l1_waiters_ten``,
       ``make model`` (``rvm_l1_pipe``, whose cover property of a sealed MSHR
       beside a newer one must be reached)
   * - R5-4
     - With the write-back buffer applying the update stage's command a cycle
       later, the next pass can miss an entry that the pass ahead allocated,
       merged or released, and hit forwarding can copy bytes from before the
       command.
     - data corruption
     - The waiting command is bypassed into the buffer's lookups, free search
       and sender, and no write response, release or line write may meet an
       entry in the cycle its command is applied.
     - ``make test-l2`` (write-back buffer bypass phase), top-level tests
       ``wbuf_churn`` and ``wbuf_forward``
   * - R5-5
     - The replay queue reads the entry behind its head while the head is in
       the update stage. A head that stays in the queue would then be
       followed by the entry behind it.
     - ordering
     - A replay is issued only when the entry read ahead is the queue's head,
       so a head that stays is read again.
     - top-level tests ``hot_atomics``, ``atomics`` (full)
   * - R5-6
     - The response of a system-shared atomic waits at the head of the slice's
       atomic response queue for its AXI write, so atomics to other lines wait
       behind it.
     - throughput
     - Such responses wait in a queue of their own, admitted by a count of
       their own.
     - top-level test ``sys_atomic_overtake``
   * - R5-7
     - With the missing check of the picked L2 MSHR registered, a merge in
       the pick cycle could add a sector that the stager no longer reads.
     - data corruption
     - An entry owned by the stager takes no merge after its pick cycle, and
       arrivals only clear the check.
     - ``make test-l2`` (present fill and pick merge phase): a second load
       sent from four cycles before the fill beat's due cycle to one after,
       48 rounds. Exact loads must return memory's bytes, and every pass of
       six offsets must merge a sector that has not arrived in the cycle of
       the pick.
   * - R5-8
     - In the two-stage crossbar allocator a ranked head can leave its queue
       or lose its credit between the ranking and the grant.
     - lost or duplicated flit
     - The grant stage drops ranked heads that have left or lost their credit
       and adds the one head that is new since the ranking.
     - ``make test-xbar``, proofs ``rvm_xbar_net:req_2x2_d2_order``,
       ``req_2x2_d2_credit``, ``rsp_2x4_d2_order``, ``rsp_2x4_d2_credit`` and
       ``rsp_2x4_d2_bound`` in ``make formal``
   * - R5-9
     - A second write to a line in the write-back buffer never merges into
       its entry before the AW, because every update command marks the entry
       queued.
     - throughput
     - An entry allocated by a store stays open to merges for 16 cycles, and
       a system-shared atomic merges into it as well (R7-1 to R7-4).
     - ``make test-l2`` (write-back buffer merge phase), top-level tests
       ``write_order`` and ``sys_atomics``

Sixth review
------------

The sixth group covers the faults found while the L2 slice was retimed
again, so that the miss handler's stager acts only on registered install
outcomes and its own copies of the staged entry, and the update stage takes
its lock line and the set of its reservation compare from registers, and
while the tag unit stopped writing sets that a pass leaves unchanged.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R6-1
     - With the stager's take registered, the line RAMs are read in the
       cycle after the take. A merge accepted in the take cycle reads the
       line buffer in that cycle, and the buffer then ignores a whole-line
       read, so the stager would load a line that was never read.
     - data corruption
     - The stager waits in its read state until a cycle without a merge
       read, and loads only after a read that the buffer served.
     - ``make test-l2`` (stager phase), assertion in ``rvm_l2_mshr_fill``
   * - R6-2
     - With the install outcome registered, an entry is marked installed a
       cycle after its install pass. A pass to the line in that cycle finds
       the line in the tag and the MSHR still pending. A write merged there
       would never reach the array, and a read miss could open a second MSHR
       for the line.
     - data corruption
     - The entry is owned from its pick and takes no merge, and no MSHR is
       allocated for a line that still matches one, so the pass replays.
     - ``make test-l2`` (stager phase), assertions in ``rvm_l2_mshr_table`` and
       ``rvm_l2_decide``
   * - R6-3
     - A system invalidation in the issue cycle of an install closes the
       staged entry, and the stager finishes it without waiting for the
       outcome. The registered outcome then arrives while the stager is idle
       or holds the next entry, and could finish or retry that entry.
     - lost install
     - The outcome is used only in the install state, which the next entry
       reaches no earlier than three cycles after its take, and a retry is
       decided only for an install that is still enabled.
     - ``make test-l2`` (stager phase), assertions in ``rvm_l2_mshr_fill``
   * - R6-4
     - With a set written only when a pass changes it, a read that corrects
       a single-bit tag error and changes nothing would leave the faulty
       codeword in the RAM. The error is then counted again, and a second
       flip in the entry becomes uncorrectable.
     - lost line
     - A set whose read found a corrected or uncorrectable error is written
       back whether or not the pass changed it.
     - ``make test-l2`` (ECC phase, tag errors)
   * - R6-5
     - With the line of a lock pass taken at issue, a lock entry that
       changed between the issue and the update stage would have its pass
       work on another line.
     - data corruption
     - A picked lock is in use and keeps its line until its pass is done,
       and new locks are allocated only in free entries.
     - ``make test-l2`` (stager phase), assertion in ``rvm_l2_issue``
   * - R6-6
     - The stager copies the fields of its entry at the take. A copy that a
       system invalidation does not follow would install a closed
       system-shared entry, and a copy of the update stage's set in the miss
       handler that lagged ``t_set`` would hide the ways reserved in the set,
       so that the pass right behind a miss could choose the same way.
     - data corruption
     - The copied install flag is cleared with the entry's, an owned entry
       keeps its other fields, and the set copy takes the arbiter's set in
       every cycle, as ``t_set`` does.
     - ``make test-l2`` (stager phase), assertions in ``rvm_l2_mshr_table`` and
       ``rvm_l2_decide``
   * - R6-7
     - With the line, set and system flag of every pass written into the
       first free MSHR, a miss that allocated any other entry would keep a
       stale line.
     - data corruption
     - The update decision allocates only the first free entry, which both
       the decision and the miss handler assert.
     - ``make test-l2`` (every phase), assertions in ``rvm_l2_mshr_table`` and
       ``rvm_l2_decide``

Seventh review
--------------

The seventh group covers the faults found while the write-back buffer was given
its merge before the AW and the patrol scrubber a bound on its pass.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R7-1
     - A store to an open entry is decided in the cycle in which the entry
       closes. Its command is applied a cycle later, and its bytes reach the
       line buffer a cycle after that. A sender that took every closed entry
       would read the line and send the burst without the store, and
       acknowledge it after the B.
     - lost write
     - The sender takes no entry with a waiting command, and an entry waits
       two cycles after its last command. Assertions check that no burst read
       meets a merge of its entry and that the captured mask and poison do
       not change until the last beat.
     - ``make test-l2`` (write-back buffer merge phase, close race at 14 to 18
       cycles)
   * - R7-2
     - A store meets an entry whose AW is presented but not yet accepted. If
       it merged, its bytes would miss the burst, which was captured before
       the AW.
     - lost write
     - An entry is closed before it is picked, and a closed entry takes no
       merge. The store waits for the B and opens a new entry.
     - ``make test-l2`` (write-back buffer merge phase, store at the AW
       handshake, the cycle before and the cycle after)
   * - R7-3
     - Two stores merge into one entry in consecutive cycles. The second one's
       lookup does not count the acknowledgment slot of the first, still a
       waiting command, and a fifth acknowledgment overwrites the first slot.
     - lost acknowledgment
     - The open check of the lookup adds the slot of the waiting command.
     - ``make test-l2`` (write-back buffer merge phase, back-to-back stores to
       three lines)
   * - R7-4
     - A system-shared atomic merges into a store's entry. Its result is
       written to the line buffer as a whole line, which overwrites the
       store's bytes in the other sectors. At the write response the entry
       is held for the atomic and the stores are never acknowledged.
     - lost write, hang
     - The result writes only its own sector. After the B the entry sends
       its acknowledgments first and is then held until the atomic has been
       answered.
     - ``make test-l2`` (write-back buffer merge phase, atomic behind a store
       in the same and in another sector)
   * - R7-5
     - An entry that takes merges for as long as stores arrive never sends
       its AW, so the acknowledgments of its stores never return.
     - hang
     - An entry closes 16 cycles after its allocation, or earlier when its
       four acknowledgment slots are full.
     - assertion on the open time in ``rvm_l2_wbuf``, ``make test-l2``
   * - R7-6
     - A slice that issues a request or replay in every cycle never leaves a
       slot to the patrol scrubber, so a pass never ends and errors build up
       unseen.
     - lost protection
     - A scrub read that has been due for 64 cycles takes the next slot ahead
       of locks, installs, replays and new requests.
     - ``make test-l2`` (scrub progress phase), assertion in
       ``rvm_l2_issue``

Eighth review
-------------

The eighth group covers the faults found while the L1 flit budget was split
between loads and writes and the L1 queues of more than 4,096 bits were moved into
RAMs.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R8-1
     - A load counts against one of the six flit entries from T to H in case
       it misses. While stores to its line keep the entries full, each store
       waits for the load ahead of it to leave H, so a load and a store of one
       line take 5.3 cycles against 3.76 for a store alone.
     - throughput
     - Loads between T and H count against three entries of their own above
       the six, and stores and atomics do not count them.
     - top-level test ``l1_load_store`` (one warp and two warps), ``make
       test-l1`` test 18
   * - R8-2
     - Stores no longer count the loads between T and H, so three such loads
       can all miss after stores have taken the six entries, and their flits
       would overflow the sender.
     - lost flit
     - A load is admitted only while the flits in the queues and every pass
       between T and H that may send one leave one of nine entries free.
       ``rvm_l1_pipe`` asserts that every pass between T and H that may send
       a flit has an entry.
     - ``make test-l1`` test 20
   * - R8-3
     - With misses using the entries above six, held stores, older flits and
       misses can fill nine entries, and the refetch that the held stores
       wait for finds none (R5-2 again).
     - deadlock
     - The sender holds ten flits, and only a retry counts on the tenth.
     - ``make test-l1`` test 19, rounds 8 to 23
   * - R8-4
     - A queue in a RAM returns an entry in the cycle after its read, so the
       head of a queue that was empty, or of the hold queue one cycle after
       its push, would be the word from before the push.
     - data corruption
     - ``rvm_l1_queue`` reads its next head in every cycle and takes an entry
       pushed in the cycle of that read from a bypass register. The hold
       queue never pops an entry in the cycle after its push. Both assert
       that the popped entry equals a copy of the entry pushed.
     - proofs ``rvm_l1_queue:staged4``, ``staged3`` and ``direct4`` in ``make
       formal`` (the tracked entry reaches the head with its data, also when
       pushed into an empty queue), ``make test-l1`` tests 18 and 19 for the
       hold queue

Ninth review
------------

The ninth group lists the hazards of issuing single-lane atomics to one word
at one per cycle, which lets an atomic skip its array read, take the data
stage slot of an older atomic's result, and issue from the replay queue right
behind the head. They were found while that change was designed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R9-1
     - A pass issued five cycles after an atomic reads the array in the cycle
       that the atomic's result is written, so the write or the read is lost.
     - data corruption
     - That slot is open only to a non-system-shared atomic to the owner's
       line and sector, which always follows the owner into the unit and does
       not read the array. An atomic that does not enter the unit gives its
       slot back.
     - ``make test-l2`` (hot word phase), top-level tests ``hot_atomics`` and
       ``hot_atomics_all_sms``, assertions in ``rvm_l2_issue`` and
       ``rvm_l2_slice``
   * - R9-2
     - An atomic skips its array read because an older atomic of its sector
       was issued before it, but the older result has already left the unit's
       forwarding, so the atomic works on whatever the array output holds.
     - data corruption
     - An atomic skips its read only when its sector entered the unit in one
       of the five update stages before its own, which is the reach of the
       execute, result and delay registers and the two history entries.
     - ``make test-l2`` (hot word phase), assertion in ``rvm_l2_amo_path``
   * - R9-3
     - The replay entry behind the head issues while the head is in the
       update stage. The head stays in the queue, and the entry, an atomic of
       the same warp to the same word, is performed before it.
     - ordering
     - The entry is squashed in the update stage when the head did not pop.
       It has no effect, stays in the queue and is read again, and only the
       head can pop.
     - ``make test-l2`` (hot word phase, squashes counted), assertions in
       ``rvm_l2_replay`` and ``rvm_l2_slice``
   * - R9-4
     - An atomic that skipped its read sees in its result stage the array
       output of an earlier read of another line, whose double-bit error
       would poison the atomic's result.
     - false error
     - The array's error flags reach an atomic only when it has read the
       array. An atomic that skipped its read takes its poison from the older
       result and its tag entry.
     - ``make test-l2`` (hot word phase, a read with a double-bit error
       between two atomics of one word)
   * - R9-5
     - At one atomic per cycle, eight slots counted from issue to response
       admit about eight atomics in nine cycles.
     - throughput
     - The unit counts sixteen slots, and its response queue holds sixteen.
     - ``make test-l2`` (hot word phase, rate check)

Tenth review
------------

The tenth group covers the registered-grant allocator of the crossbar, worked
through its specification before any RTL was written. The cases were full
buffers with an arrival in a pop cycle, a credit returning in the grant and in
the pop cycle, a head granted with the last credit, a hotspot with and without
saturated ages, two flits of one input to one output, the single read port and
the second iteration, and reset in mid-traffic. The head-wait bound and its
derivation were recomputed. Only the reset case fails.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R10-1
     - The registered state of the allocator has no reset values, and
       ``grant_in`` and ``select_in`` act as valid bits of their own (their OR
       lowers the credit count and raises ``out_valid``) beside
       ``grant_valid``. With only ``grant_valid`` reset, a reset taken while
       slice output 3 holds a grant leaves ``grant_in[3]`` set in the first
       cycle after reset. The count of slice 3 falls by one at the end of
       that cycle, and ``select_in[3]`` raises ``out_valid`` two cycles
       later, so slice 3 takes a flit read from a buffer row that was not
       written since reset.
     - spurious request
     - The specification gives the reset values. ``grant_valid``,
       ``grant_entry``, ``grant_out``, ``grant_in``, ``select_in``,
       ``out_valid`` and the pointers reset to zero, and ``credit_count`` to
       the input buffer depth of the slice with ``credit_ge1`` and
       ``credit_ge2`` set.
     - ``make test-xbar``, phase "reset with every output granted": reset
       asserted in a cycle in which every request output and every response
       input holds a grant (an input is granted once in a cycle at most, so
       at most 16 of the 32 response outputs can hold one), and the power-on
       reset from random initial state. The scoreboards report any flit that
       leaves after reset, and every stopped slice must receive exactly
       ``l2_in_depth`` flits.

Eleventh review
---------------

The eleventh group covers the hazards of applying five more results of the
L2 update decision one cycle late (Late commands in the microarchitecture),
worked through before the change was tested. The cases were a pass to the same
line or entry in the next cycle, two allocations in a row, an allocation of an
entry freed just before, a full waiter list, and a system invalidation right
behind an install.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R11-1
     - A read joins a miss entry in the cycle after the entry took its first
       waiter. With the waiter count applied late, the second waiter record
       overwrites the first, whose read is never answered, and a full list
       takes a seventeenth waiter.
     - hang
     - The lookup adds the waiting command to the matched entry's count and
       readers, and the record address uses that sum.
     - ``make test-l2`` (late command phase), assertions in
       ``rvm_l2_mshr_table``
   * - R11-2
     - A new MSHR keeps the needed sectors of the entry's last use for one
       cycle. Its issuer reads those sectors too, and the install writes
       memory data over dirty sectors of a line that is present.
     - data corruption
     - Counts and masks are cleared when an entry is freed, so a free entry
       holds zeros and an allocation applies only its own.
     - ``make test-l2`` (late command phase, random phases), assertion in
       ``rvm_l2_mshr_table``
   * - R11-3
     - A partial write takes a lock, and a read of the line follows in the
       next cycle. With the lock written late, the read finds no lock, reads
       the old sector and is answered before the merge. Two locks taken in a
       row take the same entry.
     - data corruption
     - The waiting lock is part of the line and way lookups and is skipped by
       the free search.
     - ``make test-l2`` (late command phase), assertion in ``rvm_l2_lock``
   * - R11-4
     - A request goes to the replay queue, and the next request to the line
       passes the update stage in the next cycle. With the push counted late,
       the line-order check misses the entry and the younger request is
       served first, and a second push in that cycle writes the same slot.
     - ordering
     - The tail and fill used by every lookup and by the issue stage include
       the waiting push.
     - ``make test-l2`` (late command phase), assertion in ``rvm_l2_slice``
   * - R11-5
     - A system-shared line is installed, and a system invalidation is in
       the update stage in the next cycle. With the flag of the set written
       late, the invalidation finds no system-shared line, is answered at
       once, and the line stays.
     - stale data
     - A waiting raised flag counts as a present line.
     - ``make test-l2`` (late command phase), assertion in ``rvm_l2_slice``

Twelfth review
--------------

The twelfth group covers the change that lets back-to-back partial stores to
one resident line run faster: a read-modify-write lock picked in its result
cycle, a partial store joining the pending lock of its sector, and locks of
partial stores to other sectors of a line held side by side. The cases were
worked through the specification and confirmed in the RTL. They were not
simulated when found, and R12-1 to R12-3 have since been fixed and tested.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R12-1
     - Sector X of a resident line is dirty, and its stored codeword has a
       double-bit error. In cycle 0 a load of X hits in the update stage.
       In cycle 1 the load reads the array, and a full-sector store to X is
       in the update stage. The store finds no lock, atomic or replay entry
       of the line, so it sets dirty, clears poison, writes X in cycle 2 and
       is acknowledged. In cycle 2 the load's result stage finds the fresh
       error and starts a correction with the fix flag, which the lock table
       takes because the store took no lock. The fix lock is picked in
       cycle 3, and in cycle 4 its pass finds X dirty and sets its poison
       bit. The same happens with the store one cycle later (update stage
       in cycle 2) and with a scrub read instead of the load. Later loads of
       X get ``RVM_ERR_DATA`` although the full-sector store should have
       cleared the poison. A write-back then sends the store's bytes with
       WUSER and makes a ``POISON_WRITE`` record. The fault predates the
       change.
     - data corruption
     - Fixed in part, then replaced (thirteenth group). A correction entered the wait list of ``rvm_l2_lock`` (R12-2),
       and an array write to its set, way and sector in the data stage drops
       it, in its result cycle (the store one pass ahead) or while it waits
       (the store one pass behind, which passed the update stage before the
       entry was visible). The data stage's write is compared instead of the
       update stage's decision, which keeps the comparison off the update
       stage's timing.
     - ``make test-l2`` (correction race phase): a load of a dirty sector
       with a double flip and a full-sector store to it one and two passes
       behind, four rounds each. A later load must return the store with no
       error, and a write-back of every line must send no poisoned beat and
       make no ``POISON_WRITE`` record. The phase failed on the tree before
       the fix. Assertion in ``rvm_l2_lock`` that a correction lock never
       passes after a write to its sector. That assertion stopped the
       top-level test ``scrub_saturated_ecc`` (two-SM, seed 169), so a write
       could still reach the sector of a correction that had already become
       a lock. The wait list has since been replaced by corrections without
       data (R13-1 to R13-5), and the test passes. The variant with a scrub
       read is the scrub store race phase of ``make test-l2``, whose last 16
       rounds put a double flip in a dirty sector and a full-sector store in
       the data or update stage of the scrub correction.
   * - R12-2
     - A correction that the lock table cannot take is dropped, and nothing
       takes it later. ``correct_alloc`` needs no lock on the line, a free
       lock, and no lock allocation in the update stage for any line. In
       cycle 0 a scrub read of sector B of line M is in the update stage,
       and in cycle 2 its result stage finds a single-bit error. If a
       partial store to any line takes a lock in the update stage in cycle 2,
       or a partial store to another sector of M took one in cycle 1, or two
       lines hold four sector locks each so that the table is full, nothing
       is written back. The scrubber has already moved past B in cycle 0,
       and ``SCRUB_CORRECTED`` still counts the record. A dropped fix leaves
       a double-bit error in a dirty sector unpoisoned, so every later read
       makes another ``ECC_DOUBLE`` record. A dropped fix also leaves a clean
       sector with such an error valid, so the next load of another warp
       gets ``RVM_ERR_DATA`` where it would have been refilled from memory.
       Corrections found by request reads are dropped in the same way.
       Partial stores to one line says that corrections of the line "wait
       for every lock", which is not what the design does. The flip hooks
       invert one read only, so no data check in simulation can see a
       dropped single-bit correction. The drop predates the change, but
       sector locks let two hot lines fill the table.
     - lost correction
     - Fixed at first with a wait list of six entries, from which every
       correction became a lock when its line had no lock, the update stage
       took none and a lock was free, while the issue stage held new
       requests and replays. Corrections without data replaced the wait list
       (R13-5). A correction now takes a free lock at the end of its read's
       result cycle, and the update stage leaves one entry free for
       corrections (Corrections in the microarchitecture).
     - ``make test-l2`` (correction keep phase): single-bit errors found by
       loads whose result cycle meets a lock allocation and a lock of the
       same line, eight rounds each, and one whose correction meets a table
       that refill locks (R12-3) waiting for misses fill up to the entry kept
       for corrections. The phase fails unless the correction passes equal
       the corrected records and the next read of each sector finds no
       error. It failed on the tree before the fix. Assertion in
       ``rvm_l2_lock`` that a correction takes a free entry (it replaced the
       one on the full wait list). The phase uses load reads. A scrub read's
       correction beside partial stores that hold every lock they may take
       is the scrub full table phase (R13-5).
   * - R12-3
     - Sector X of a resident line is clean, and its stored codeword has a
       double-bit error. A partial store takes a lock in cycle 0 and reads X
       in cycle 1. In cycle 2 the result stage sets the lock's poison, and
       the store is answered with ``RVM_ERR_WRITE``. So is every store that
       joins the lock. The lock pass writes X valid, dirty and poisoned, and
       the eviction writes it to memory with WUSER over a copy that was
       good. Error containment says that a double-bit error in a clean
       sector invalidates the sector, and its row for a partial store is for
       a sector that is already poisoned. After this case every later load
       of X from any warp gets ``RVM_ERR_DATA`` until a full-sector store,
       and memory holds poison. Joined stores widen the case but do not
       cause it.
     - false poison
     - Fixed by the first choice. The lock keeps the OR of the byte masks of
       its store and the joined stores and takes from the tag at allocation
       whether the sector is clean. A fresh double-bit error in a clean
       sector marks the lock for a refill instead of poison, so the stores
       are acknowledged without an error. The lock pass invalidates the
       sector and allocates an MSHR for the line as a partial write miss with
       the lock's bytes, and retries while the line has an MSHR or a
       write-back buffer entry or none is free. A system-shared store's lock
       only invalidates the sector, because its bytes went through the
       write-back buffer.
     - ``make test-l2`` (correction refill phase): a double flip on the
       read-modify-write read of a clean sector and two joined stores, eight
       rounds. Every store must be acknowledged without an error, a later
       load must return memory's bytes merged with the stores, and after a
       write-back of every line memory must hold them with no poisoned beat.
       The phase failed on the tree before the fix. Assertion in
       ``rvm_l2_decide`` that a store lock poisons only a sector that was
       dirty or poisoned before its read.
   * - R12-4
     - The documents describe the change in ways that do not match it. (1)
       Error containment, the double-bit tag error row, says that the way
       "then holds only that sector". With locks on sectors A and B of a
       dropped line, the pass of A rebuilds the entry with A, and the pass
       of B writes B and marks it valid and dirty, so the way holds both.
       (2) Partial stores to one line lets "a partial store to another
       sector" take a lock beside others. The design needs that sector to
       be valid, the store to be partial and not system-shared, and a lock
       to be free, and replays the store otherwise. (3) The same section
       says the store lock's pass writes its sector "although the sector is
       not valid there" but does not say that the pass makes it valid and
       dirty. (4) The same section says that no test can drop a line while
       two of its sectors are locked, because forwarding hides the error.
       A lock pass with no pass of its set in the update stage in the two
       cycles before it reads the tag row unforwarded. This happens when
       the lock passes wait behind an atomic bubble or a stopped pipeline,
       and a double flip on that read then drops the way in the lock pass
       itself. (5) The text on corrections, as in R12-2.
     - documentation
     - The interface row reads "the way then holds only the sectors of such
       stores". The microarchitecture gives the conditions of a lock beside
       others, and says that the pass sets its sector valid and dirty. The
       sentence about the test is replaced by the test below.
     - ``make test-l2`` (lock drop phase): partial stores to two sectors,
       and to one, of a resident clean line, held back by atomic bubbles,
       with a double flip on the first lock pass's tag read of the line's
       way, eight rounds each. Every round must reach the rebuild (the
       signal of ``cov_lock_rebuild``) with every lock of the line held, and
       a load must return the stores and read only the other sectors from
       memory. ``tag_merge_drop`` and ``tag_merge_drop_two`` do not reach the
       case (README, Known issues).

Thirteenth review
-----------------

The thirteenth group covers the change of the slice that puts the tag SECDED
decoder beside the compare, registers the widely fanned-out decision outputs,
and makes a correction a partial write without data. A correction now takes
its sector's lock, reads the sector again under it and writes back only an
error that is still there, which replaces the wait list of R12-1 and R12-2:
the top-level test ``scrub_saturated_ecc``, which stopped on the lock table's
assertion under that wait list, passes. The cases were worked through the
changed specification. Each is a test of ``make test-l2``, and four of them
are also faulty variants of the slice pipeline model (``make model``,
``rvm_l2_pipe``), which catches each variant. Rows R13-1 to R13-5 are R3-1
to R3-5 of the plan's review of that change (Design review of the
architecture plan, Review of the slice change), renumbered because R3 names
the third group here.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R13-1
     - A dirty victim's write-back buffer command is registered in cycle n.
       A read of the victim line in cycle n+1 finds it neither in the tags
       nor in the buffer, reads memory and installs stale data. Two dirty
       evictions in cycles n and n+1 take the one free buffer entry.
     - data corruption
     - A registered buffer command counts in the next pass's buffer lookup
       and in its count of free entries, so a line whose eviction is
       registered counts as in eviction.
     - ``make test-l2`` (evict and read phase, eviction pair phase),
       ``make model`` variant ``WBUF_CMD_FORWARD``
   * - R13-2
     - An atomic to a sector that a correction or a partial store has locked
       is not ordered behind the lock, so one of the two writes is lost. A
       load that waits behind a lock is overtaken by its own warp's later
       partial store, which merges into the lock.
     - data corruption
     - The lock table joins the same-line order check. A partial store merges
       into a lock only while no older request to its line waits.
     - ``make test-l2`` (atomic behind lock phase, load behind lock phase),
       ``make model`` variants ``LOCK_IN_ORDER`` and ``MERGE_IN_ORDER``
   * - R13-3
     - A correction's second read finds a double-bit error and writes the
       wrong word back under fresh check bits, with no poison.
     - silent corruption
     - A correction whose second read finds a double-bit error applies the
       double-bit rule (poison a dirty sector, invalidate a clean one) and
       writes no data.
     - ``make test-l2`` (second flip phase), ``make model`` variant
       ``DED_WRITES_NOTHING``, assertion in ``rvm_l2_lock``
   * - R13-4
     - A stuck tag bit sends every pass of its set to the replay queue, which
       fills, and the slice stops.
     - hang
     - A pass that finds a tag syndrome changes nothing and writes the
       corrected set back. A one-set repair copy in ``rvm_l2_tag`` serves
       later reads of a set with a lasting fault, so a stuck bit never stops
       its set. The voided pass is retried through its own source (requests
       through the replay queue, sweep steps through a rewind of the sweep),
       instead of being decided again one cycle later under a hold, because
       the atomic result slot and the entry issued behind the replay head are
       timed by issue cycle.
     - ``make test-l2`` (stuck tag bit phase: traffic to the set, a system
       sweep, a maintenance sweep and scrub reads, each of whose pass kinds
       must be voided at least once)
   * - R13-5
     - Partial stores keep the lock table full, the scrubber's corrections
       are dropped, and a single-bit error stays until a second upset makes
       it uncorrectable.
     - lost correction
     - The update stage takes a lock only while two are free, so one entry
       is kept for corrections, and a scrub read whose correction found no
       free lock reads its sector again once one is free.
     - ``make test-l2`` (full lock table phase, scrub full table phase),
       ``make model`` variant ``KEEP_CORRECTION_LOCK``

Faults found at the ports
-------------------------

This group lists faults found after the thirteenth review by driving the ports
of the two-SM build against the specification. Each row has a test of the
project's own benches that fails on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 30 11 31 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P-1
     - An aperture write lands in the cycle in which an idle L1 applies an
       earlier mode write. The L1 latched the older shadows, ``rvm_csr``
       clears the request on ``mode_applied``, and the new limit is never
       applied although ``MODE_PENDING`` reads 0.
     - wrong result
     - A mode write in the cycle before ``mode_applied`` keeps the request,
       for the aperture registers and ``CARVE_i`` alike.
     - ``mode_write_apply``, ``make test-csr`` (mode phase), assertion in
       ``rvm_l1``
   * - P-2
     - An atomic's read meets a double-bit error. The atomic is answered
       ``RVM_ERR_DATA``, but its result, computed from the flipped word, is
       written back under fresh check bits, and a later load returns it
       without an error. An atomic that takes its data from that result does
       the same.
     - silent corruption
     - A result that carries poison is not written into the array, and a
       sector that was clean before the atomic is invalidated by the
       correction that the read starts.
     - ``amo_double_result``, ``make test-l2`` (atomic error phase)
   * - P-3
     - A load misses into a line that a dirty eviction has just put into the
       write-back buffer, in the two cycles before the eviction's read
       delivers the line and its poison. The load forwards the flipped bytes
       as good data, and the sector can be installed and written back without
       poison.
     - silent corruption
     - An eviction's or failed install's entry holds reads (they replay) until
       its line has been written into the buffer.
     - ``wbuf_poison_race``, ``make test-l2`` (write-back buffer window phase)
   * - P-4
     - An atomic to a sector whose fill fails (SLVERR, DECERR, RUSER poison)
       waits in the replay queue rather than as a waiter of the miss, finds
       the sector still missing and opens a new miss each time, so it is
       never answered while the error lasts.
     - hang
     - The fill's error record marks the queued requests of its sector, and
       a marked atomic is answered ``RVM_ERR_DATA`` without being performed
       or opening another miss.
     - ``amo_fill_fail``, ``make test-l2`` (fill error phase)
   * - P-5
     - A system-shared atomic whose read of a clean sector meets a double-bit
       error is not written into the array, but its write-through still goes
       to memory with WUSER, so memory's good copy is poisoned.
     - data loss
     - The result of a clean sector is not sent. The write-back buffer entry
       drops the atomic's bytes and keeps only those of earlier stores.
     - ``sys_amo_double_clean``, ``make test-l2`` (atomic containment phase)
   * - P-6
     - An atomic to a clean sector whose read meets a double-bit error marks
       the sector dirty, and its correction leaves it so when the second read
       finds no error or no lock is free. The sector is written back later,
       and poisoned in memory when a later read meets an error of its own.
     - data loss
     - A correction with the atomic's clean mark drops the sector whatever
       its second read finds, and the atomic path keeps such a correction
       until a lock takes it.
     - ``amo_double_locks``, ``make test-l2`` (atomic containment phase)
