Design rules
============

The behaviour at the ports rests on a few rules inside the L1, the slices and
the memory ports. They are collected here because each one closes a case in
which requests meet on one line, and the protocol models depend on them.

L1
--

Stages
   A pass goes through five stages. T reads the tag row of its set. C compares
   the tags with the pass's line, compares the MSHR lines and reads the MSHR
   waiter list and fill buffer, and registers all of it. H reads the set's
   valid bits, decides hit, miss, merge or install, and makes every tag,
   valid, replacement and MSHR change. D accesses the data banks and R checks
   parity and hands the beat on. The compare and the decision are thus in
   different cycles, and the tag RAM's read time is not part of H.

Misses
   An L1 MSHR is open when it carries no no-install mark and its epoch equals
   the L1 epoch. Only an open MSHR installs its line, and only an open MSHR
   that is not sealed takes new waiters. A closed MSHR still answers its own
   waiters from the fill buffer. An MSHR takes up to eight waiters per
   sector, so its waiter list, kept in RAM and replayed in arrival order,
   holds up to 32. A load that would be the ninth waiter of any of its
   sectors seals the open MSHR and allocates a new open one, because H cannot
   stall. Later loads join the new MSHR. A line therefore has at most one open
   MSHR that takes waiters, and it can have sealed MSHRs that still install
   and closed ones that do not.

   The fill of a sealed MSHR can install after the newer fill of the MSHR
   that replaced it, and so put back an older copy. Only racy loads can see
   that, because a store or atomic of the L1 closes every MSHR of its line and
   an acquire closes every MSHR by the epoch.

Stores and atomics
   A store or atomic marks every MSHR of its line no-install, because their
   fills were read before the write reached the L2. A store updates the
   resident sectors under its byte mask and an atomic invalidates the sector it
   touches. A store that covers part of a 32-bit word reads the word in D,
   merges it in R and writes it in the next cycle, so the two slots behind it
   are left empty.

Carve-out sweep
   After a carve-out change the L1 writes zero with good parity into every
   row of the shared ways, one row in each cycle in which neither D nor a
   merge write uses the banks. A partial store into a word with random parity
   would otherwise poison the bytes it writes. Cache passes use only the cache
   ways and go on during the sweep. Shared passes wait for its end, and while
   one waits no pass is admitted, so from then on the sweep writes a row in
   every cycle once the passes ahead have left D.

Bypassing loads
   A DEV-scope, SYS-scope or uncached load takes an MSHR that is closed from
   the start, so it never installs.

No stall in H
   The coalescer emits a line request only when the H stage can finish it
   without a stall: a request-output slot and, for a load, a free MSHR, counting
   the requests already in T, C and H. A stall in H on a full MSHR file would
   block the install pass that frees an MSHR. Admission also counts the
   passes in the five stages and the beats queued against the eight entries
   of the beat queue, so a beat never finds the queue full. Seven entries
   would be enough to admit a stream of hits every cycle.

Forwarding
   Every tag, valid, replacement and MSHR change is made in H. The valid bits
   and the replacement tree are flip-flops read in H, so every pass sees the
   changes of all passes ahead of it. An invalidation one stage ahead (an
   atomic, a parity retry, a tag with a parity error or the flash clear of an
   acquire) changes only valid bits and needs no forwarding.

   The tag row is read in T and compared in C, so it can miss two tag writes
   of the same set: the write made by the pass that was in H during the read,
   which C takes from a register, and the write made by the pass in H in the
   same cycle, which C takes directly. A tag write carries the whole row, so
   the newer write replaces the row read. The case that needs both is an
   install that evicts a line one or two stages ahead of a load of that line.
   Without the forwarding the load would hit the way that now holds the other
   line.

   The MSHR unit registers its line compare for H, so it compares the line of
   the pass in C, and an MSHR that the pass in H allocates is compared with
   that pass's line instead of its old one. Two loads of one missing line in
   adjacent stages therefore make one miss and one merge.

Install
   Fill sectors collect in the fill buffer. When every requested sector has
   arrived, one pass installs them and frees the MSHR.

Parity refetch
   A load hit learns of a data parity error only in R. It is then queued for a
   retry, which enters at T like any pass, misses in H, invalidates the line
   and reads it from the L2 into an MSHR of its own that is closed from the
   start. The refetch must reach the L2 ahead of every later write to the line,
   yet a store or atomic may enter T in the cycle after the load and is decided
   in H before the load is checked. Such a write is held. A store or atomic
   decided while a load hit of its line is in D or R, or while a failed load
   still waits for its refetch, goes into a hold queue in front of the sender,
   and every later flit queues behind it. A held flit moves on once the refetch
   of every load that failed up to one cycle after its decision has gone to the
   sender, because a load in D is checked one cycle later. The refetch itself
   goes straight to the sender, past the held flits. A retry is admitted only
   when no held flit older than its load is left and no other retry is between
   T and H, so a refetch never passes an older write. Line requests are
   admitted against six entries, counted over the sender and the hold queue
   together, so that a stream of loads, each followed by a store of its line,
   keeps enough flits in flight while each store is held for two cycles. The
   sender has a seventh entry that only a retry may count on, because the flits
   held behind a failed load and the older flits that wait for credit can fill
   the other six, and the held ones move on only after its refetch. The refetch
   is not installed, because a held write has already updated the resident line
   and the refetch reads the line from before it. No new line request is
   admitted while a retry waits, and a retry that waits for a free MSHR lets
   completed MSHRs replay, because only a replay frees one.

Counting
   The per-warp write counter is incremented when the coalescer emits a write
   or atomic line request, so a release also covers writes still waiting for
   credits in the L1. The per-warp read counter is decremented when the final
   beat of a load or atomic is presented at the SM port.

Fence intake
   A well-formed fence goes from the SM port to the scope engine in the cycle
   it is accepted, past line requests of other warps that wait in the
   coalescer. The engine keeps it queued while the coalescer's registered
   ``unsent`` mask shows a request of the same warp that was accepted before
   the fence and is not yet emitted. The mask falls one cycle after the
   request is counted, so a fence never passes an uncounted request of its own
   warp. Requests accepted while the warp's fence is open are malformed and are
   left out of the mask. A WG fence completes when it leaves the queue.

Coalescer port
   Line requests pass a one-entry skid register in front of the first stage,
   so ``sm_req_ready`` depends on the skid register and on ``sm_req`` but not
   on the pipeline's admission. A well-formed fence is accepted while the skid
   register holds a line request or a malformed fence waits, and goes to the
   scope engine in that cycle. The output register has a spare
   register behind it, and the stage before moves only into a free spare, so
   no stage of the coalescer waits on the admission in the same cycle. A
   malformed fence waits in a register of its own, takes its table entry when
   it enters the first stage, and leaves as an error beat with the request's
   error record. The port accepts nothing but well-formed fences while it
   waits, to keep the record order. A malformed fence is ordered like any
   other request of its warp, so a later fence of that warp waits until the
   error beat has left the coalescer.

Fences
   A DEV or SYS release waits for both counters of its warp to reach zero. A
   DEV or SYS acquire waits for the read counter before it invalidates, and it
   completes one cycle after the clear. A SYS acquire clears the valid bits and
   moves the epoch only after the last slice acknowledgment.

Fence completions
   Every warp whose fence is done is offered on the next SM response transfer
   as a bit of ``fence_done``, on the beat at the head of the response queue
   or alone. A stalled transfer keeps its beat and mask, and completions that
   arrive meanwhile go with the following transfer. The fence closes when the
   transfer that carries its bit takes place. From the last acknowledgment the
   counter update, the release point and the offer take one cycle each.

Crossbar
--------

Allocation
   Both networks allocate in two stages. The select stage ranks the eligible
   queue heads of every input by arrival and registers the oldest five with
   their outputs. A head is eligible when its output holds a credit. The
   grant stage works from these registers in the next cycle. It drops a
   ranked head that has left or whose output has lost its credit, and it adds
   at most one head that has come up since the ranking (the next flit of a
   queue granted in the cycle before, or an arrival at an empty queue) after
   the ranked ones, so that one queue alone can still send a flit every
   cycle. A head whose output regains a credit is ranked one cycle later.

   The ranking splits the outputs into two passes. An output that the oldest
   ranked head of some input names belongs to the first pass, and every other
   output to the second. Each input offers its oldest live head of each pass,
   and every output grants its oldest offer, ties going round-robin. An input
   takes the age of its oldest ranked head. At the second-pass outputs the
   inputs without a first-pass offer go first, and an input that alone names
   its first-pass output stays out of the second pass. An input granted in
   both passes keeps the grant of its older head, and the other output stays
   idle for the cycle. Every output belongs to exactly one pass, and every
   offer and age comes from a register, so the grant path holds one arbiter
   and no ranking.

   The head granted in a cycle leaves the registered ranks at the end of that
   cycle and the later ranks move up, so the next grant stage sees the ranking
   of the heads that remain. The first-pass outputs, and whether two inputs
   name one of them, are taken after this correction.

Head wait
   On the request network the wait bound of the specification counts only
   the cycles in which the flit's output holds a credit. A slice that
   returns no credit holds the flits sent to it for as long as it likes, so
   no bound in plain cycles exists there. While the output of a head has no
   credit, no input offers that output, so its arbiters and their
   round-robin pointers keep their state, the heads that arrived before it at
   its own input can only leave, and its age and those of its rivals go on
   saturating. The cycles with a credit then follow the same argument as a
   network whose outputs always sink. This is an argument and not a proof.
   The bound is checked by a bounded formal run at 2x4 on the response
   network and by ``make test-xbar`` in every phase, where the
   testbench models the credit count of every slice output from the flits it
   receives and the credits it returns.

Timing
   The crossbar misses the clock by 437 ps in ``make synth``, against 720 ps
   for the one-cycle allocator that it replaces. The failing paths run
   through the grant stage of the response network: the head that is new
   to the grant stage (its destination is read from the queue state in that
   cycle), its pass, the second-pass arbiter, the choice between the two
   grants of an input, and the pop, which ends in the queue's link of an
   arrival to a queue whose last flit leaves in the same cycle.

Stall output
   ``stall`` of the request network is registered and reports the allocation
   of the cycle before, so the late grants do not reach the event counters in
   the same cycle.

L2 slice
--------

Line order
   Requests to one line are processed in arrival order. A request that finds an
   older request to its line in the replay queue, in an MSHR, in the atomic
   pipeline, or waiting for an ECC correction or a partial-write merge to reach
   the array, waits behind it. The one exception is an atomic to a present
   sector, which follows an earlier atomic of its line into the atomic pipeline
   and takes the forwarded result, so that one word sees one lane operation per
   cycle. A line with an operation in the atomic pipeline is never chosen as a
   victim.

Replay wake-up
   The replay queue retries its head when something it may wait for is freed:
   an MSHR, a write-back buffer entry, a lock or an install pass, and also when
   the replay ahead of it has left the queue or when an atomic leaves the line
   window of the update stage, six cycles after its own update. A timer
   retries the head after 63 cycles without such an event.

Replay rate
   The queue keeps its payload in a RAM read at the head. While the head is
   in the update stage the RAM reads the entry behind it, so when the head
   leaves, the next entry issues two cycles after it. A head that stays is
   read again and can retry three cycles after its previous issue at the
   earliest. A queue of two-lane atomics to one word thus
   drains at one lane per cycle. The cycle between two such replays is closed
   to atomics, so new atomics wait in the input queue meanwhile instead of
   passing the pipeline once only to be queued. The queue also keeps the line
   of every entry in flip-flops for the line-order check. Because the push is
   decided late in the update stage, the free slot at the tail takes the line
   of every pass, and the occupied slots follow from the head and the fill
   level.

Atomic unit
   The atomic unit keeps no sector beyond its read, execute and write pipeline,
   and writes every result back to the array.

Update stage timing
   Several inputs of the update stage are prepared a cycle early so that its
   path starts at registers and ends at registers:

   * Every pass writes its set back, changed or not. The update stage only
     registers the new entries, and the tag unit encodes and writes them one
     cycle later.
   * A pass reads a set that can miss two updates: the one written in the
     cycle of its read and the one made by the pass just ahead of it. The tag
     unit forwards both, the younger first, with no error flags. Because every
     pass writes, the set compares for this choice are made in the cycle of
     the read and registered.
   * The staged install of the miss handler (line, way, valid, dirty and
     poison masks, failed bytes) is registered when the install pass is
     issued. The miss handler keeps it unchanged during the install, except
     that a system invalidation in the issue cycle closes a system-shared
     entry to installing, which the register takes into account.
   * The hit, miss and replay events leave the slice through a register.
   * The write-back buffer registers the command of the update stage and
     applies it to its entry one cycle later (see Write-back buffer command).
   * The line of every way is looked up in the write-back buffer while the
     victim is chosen, and the victim's result is then selected by the victim,
     so the buffer compare does not follow the victim choice.

   The update stage still checks the tag code, compares, looks up the MSHRs,
   the write-back buffer, the replay queue and the locks, chooses the victim
   and decides in one cycle.

Write-back buffer command
   A command from the update stage (an allocation, a write merge, an
   acknowledgment slot) waits one cycle in a register of the write-back buffer
   and is applied to its entry at the end of the next cycle, when the next pass
   is in the update stage. The line data is not delayed. A merge still enters
   the line buffer in the cycle of its decision, and the result stage writes an
   evicted or failed line two cycles after it. The buffer shows the waiting
   command to every reader through a bypass, which covers the following
   hazards:

   * A pass to the line of an entry that the pass ahead has just allocated
     finds the entry, with the line, byte mask, poison and atomic flag of the
     waiting command. A read miss therefore forwards the new bytes into its
     MSHR, and a write or atomic replays.
   * The free search skips an entry whose allocation waits, so two allocations
     in a row take different entries, and the per-way lookup that decides
     whether a dirty victim may be evicted also sees the waiting line.
   * Every command queues its entry for sending, so an entry with a waiting
     command is not open, and no second command can reach it in the next
     cycle.
   * The sender never picks an entry whose command waits. Once the command is
     applied, the entry waits two more cycles before it can be picked, so its
     first burst reads the line after the result stage has written it.
   * A write response, an acknowledgment or the release of a held entry never
     meets an entry whose command waits, because a command goes only to a free
     entry or to an open entry that has not been sent.

   Assertions in ``rvm_l2_wbuf`` check each of these rules, and that the
   bypassed mask and poison equal the entry after the command is applied.

System-shared atomics
   An atomic to a system-shared line takes a free write-back buffer entry in the
   update stage, or replays when none is free or the line is already in the
   buffer. The entry holds the byte mask of the changed words and waits for its
   data, which the atomic unit writes one cycle after its result, when the
   atomic bubble has emptied the result stage. Until then a read that would
   copy the entry replays. The line is not marked dirty.

   The response of such an atomic goes into a queue of its own, where it
   waits for the final write response while the responses of other atomics
   pass it. The two queues take turns when both have a response ready. The
   entry stays allocated until the response has been sent with the write's
   outcome. The queue holds eight responses in arrival order, so a response
   whose write has finished can still wait for an older one. A system-shared
   atomic is admitted only while fewer than eight are counted from their
   issue to their response, and once its result is queued it no longer holds
   one of the eight slots of the atomic unit.

Patrol scrubber
   ``rvm_l2_scrub`` walks set, way and sector and asks for a pipeline pass at
   the lowest priority. A pass waits three cycles after the previous one has
   been issued, so that a correction started by the previous pass already
   holds its way when the next sector of that line is looked up, and a sector
   whose way holds a lock or an atomic is looked up again. A scrub read that
   finds an error starts the same correction as a request read. The scrub
   data operation is its own code, so the records it makes are counted by the
   scrub counters and not by the request ECC counters.

Path to memory
   Every write toward memory passes through the write-back buffer. A second
   write to a line in the buffer waits in the replay queue for the entry's
   write response. The merge into an open entry before its AW is never taken,
   because every command queues its entry for sending, and a queued or sent
   entry is not open. A miss that hits the buffer copies the
   buffered bytes, under their byte mask, into its MSHR line buffer. Fully
   buffered sectors are not read, partial ones are read and merged under the
   buffered bytes.

Poison
   The tag entry, every write-back buffer entry and every MSHR line buffer keep
   one poison bit per sector. Forwarding copies it, waiters on a poisoned
   sector get a data error, installation restores the tag bit, and only a
   full-sector store from an SM clears it. A write-back sends it as WUSER.

System sweep
   A system invalidation invalidates every system-shared line and closes every
   pending system-shared MSHR to merging and installing. The shortcut that
   acknowledges at once when nothing is to be swept counts those MSHRs. A
   SYS-scope load of a system-shared line reads memory and neither allocates
   nor updates the L2 line.

Write retry
   A write answered with an error is issued again from its buffer entry up to
   two more times, and forwarding from the entry continues meanwhile.

Fill into a present line
   A miss that installs into a way already holding its line takes buffered
   bytes only for the sectors not valid in that way. The valid sectors are newer
   than the buffer, and an install would otherwise write the older bytes over a
   store that reached the array while the fill was outstanding.

Acknowledged writes in a sector lock
   A partial store that merges into a valid sector, and a full-sector store
   whose new way still holds a dirty victim, are acknowledged before the lock
   pass writes the array. If an uncorrectable tag error has dropped the entry
   in between, the lock pass rebuilds the entry with only its own sector valid
   and dirty, so the acknowledged bytes are kept.

Maintenance sweep
   ``rvm_l2_sweep`` holds the slice input from the cycle after
   ``sweep_start``. It waits until the replay queue, the MSHRs, the locks, the
   atomic pipeline and the tag pipeline are empty, then issues one maintenance
   pass per set and way through the normal tag pipeline. A pass writes a dirty
   way in scope back through the eviction path and clears its dirty bits, or
   invalidates it. A pass that finds the write-back buffer full, or the line
   already in it, rewinds the walk to its own way, and the passes issued after
   it are repeated without effect. ``sweep_busy`` falls when every write-back
   buffer entry has had a good response or its third error response. The slice
   keeps its own count of busy MSHRs and buffer entries, because neither unit
   reports that it is empty.

Miss path
---------

A read miss in the slice takes an MSHR in the update stage. The MSHR sends one
read per run of contiguous missing sectors to its memory port, and the fill
beats are written into its fill buffer by MSHR and sector. An entry whose
sectors have all arrived then passes three stages. Each stage holds one entry,
so up to three finished entries are answered at once.

Pick
   The picker takes a finished entry, round robin over the entry index, and
   marks it owned, which closes it to merging. A merge accepted in the cycle of
   the pick reaches the merge buffer two cycles later, so the line is not read
   before the third cycle after the pick. If such a merge has added a sector
   that has not arrived, the entry is given back and waits for it. That check
   is registered and is one cycle old when the line is read, because the
   entry's needed sectors are fixed from the cycle after the pick and an
   arrival can only clear it. A sector that arrives in that cycle gives the
   entry back once more.

Written bytes
   The byte masks of written bytes are kept per entry in flip-flops. A
   command applies its bytes one cycle after its update stage, because the
   command is decided late in that stage and the masks of all entries are
   wide. A merge is accepted at the latest in the cycle of the pick, so the
   stager, which reads the masks from the fourth cycle after the pick, always
   sees every merge.

Stage
   The stager reads the fill and merge buffers, places the line with its
   written bytes in one of two line slots and requests the install pass. The slot of the last issued install stays
   selected after the pass, because the result stage of an install that writes
   back failed bytes reads the line two cycles after the update stage.

Walk
   The walker reads the first waiter record in the cycle it takes the entry
   from the stager, the others up to four ahead, and sends one fill flit per
   cycle from its own slot. It frees the entry in the cycle the last flit is
   taken and can take the next entry in that cycle, so a line of one
   four-sector waiter takes five cycles.

No allocation in a held set
   A read miss whose set has every way held by a pending miss, a lock or an
   atomic takes an MSHR that does not install, as an uncached read does, rather
   than waiting in the replay queue for a way. Streaming warps whose bases
   differ by a multiple of 256 KiB (at 16 slices) read lines of one set index
   at the same time, which would otherwise hold a slice to 16 outstanding
   lines.

Read admission
   The memory port counts the sectors of a read from the cycle it is issued
   until the cycle after its RLAST beat. The memory counts the whole burst
   until RLAST, so a port that returned each sector at its own beat could
   admit a read that takes the memory over ``rd_sectors``. With 160 sectors a
   port keeps 40 line reads outstanding, which over a latency of 144 to 176
   cycles, plus the wait for the shared R channel, bounds streaming reads.
   ``make run-top TEST=perf_stream CFG=full`` measures 92.5% of the AXI read
   bandwidth of the eight ports.

Maintenance and hash change
---------------------------

``rvm_maint`` runs one operation at a time through seven states (idle, hold,
drain, start, settle, sweep, release). The hold and the sweep start are flops.
The AND of every ``drained`` and the OR of every ``sweep_busy`` are registered
before use, because they gather from every L1 and slice. The drain state is
entered one cycle after the hold rises, so the registered AND never reflects a
cycle without the hold. The settle state skips the cycle in which the
registered OR still shows the cycle of ``sweep_start``, before any slice is
busy.

The L1 side is built: ``maint_hold`` closes the SM port, and ``drained``
rises once the hold is up, the coalescer, pipeline and request sender are
empty and every warp write counter is zero. It then stays high until the hold
falls, because nothing new is sent under the hold, even while fills of loads
still outstanding pass through the pipeline.
The active hash is read by the request sender when a flit leaves, and the
sender is empty when ``drained`` rises, so a flit of a request accepted before
the hold is never routed with the new hash. Nothing in the L1 stores a slice
number for a request in flight, because fills and acknowledgments return by
identifier. The other parts follow these rules.

Maintenance
   When an operation starts, new SM requests are held until every L1 has sent
   the requests it accepted and every warp write counter is zero. Only then do
   the slice sweeps start. The command is latched at the start and held
   stable until the operation ends. An L1 may leave the drained state again
   after the barrier, when a fill or a parity refetch passes its pipeline.
   Such traffic comes from loads accepted before the hold, so the one cycle in
   which every L1 was drained is the ordering point.

Hash change
   The active hash switches at the end of the sweep state, one cycle before
   the hold drops, while no slice is busy. An operation that changes the hash
   sweeps with invalidation, so a clean line that a late load allocated under
   the old hash is removed by the next change.

Event counters
   The counters take three register stages: the raw increments, their
   per-counter sums, and the 48-bit add. Freeze and clear act on the last
   stage, which gives the cycle rule of the specification.

RAMs
----

Every array sits behind ``rvm_sram_1p`` (one port, no write mask) or
``rvm_sram_1r1w`` (one read and one write port, a read meeting a write to its
address returns the old word). Read data appears the cycle after the read and
is held until the next read. In synthesis an array of up to 4,096 bits stays in
flip-flops and a larger one is tiled from ASAP7 macros: ``fakeram7_*`` for one
port and ``fakeregfile_*`` for 1R1W. The wrapper picks, per array, the macro
type (or one type for the whole multiples of its width and a second for the
rest) with the smallest footprint including the 2 µm placement halo, and
selects the row of a deeper array from the high address bits. The macros are
used without their write mask. Simulation uses the behavioural arrays of the
wrappers, and ``make test-sram`` runs every array size below with its macro
tiling and behavioural macro models against a reference array.

Neither wrapper has byte enables. The L1 data array keeps one 32-bit word with
two parity bits per bank row, so a partial-word store is a read-modify-write in
the R stage. The L2 data array has one macro column per sector and way bank and
writes whole ECC-coded sectors, so a partial sector is merged before the write
(a sector read-modify-write). An access enables only the sectors it carries. The MSHR and write-back line buffers merge a sector
store by a read-modify-write in ``rvm_l2_line_buffer`` and write a forwarded or
fetched line whole.

.. list-table:: RAMs of the full configuration (16 SMs, 16 slices)
   :header-rows: 1

   * - Unit
     - Array
     - Depth x width
     - Ports
     - Implementation
     - Per unit
     - Total macros
   * - L1
     - data bank (``rvm_l1_banks``)
     - 1024 x 34
     - 1RW
     - 4 ``fakeram7_256x34``
     - 32 banks
     - 2,048
   * - L1
     - tags (``rvm_l1_tags``)
     - 256 x 104
     - 1R1W
     - 4 ``fakeregfile_128x64``
     - 1
     - 64
   * - L1
     - MSHR waiters
     - 256 x 42
     - 1R1W
     - 2 ``fakeregfile_128x64``
     - 1
     - 32
   * - L1
     - MSHR fill sectors
     - 16 x 256
     - 1R1W
     - flip-flops
     - 8
     - 0
   * - L1
     - response table (``rvm_l1_rsp``)
     - 64 x 243
     - 1R1W
     - 4 ``fakeregfile_64x64``
     - 1
     - 64
   * - crossbar
     - request VOQ buffer
     - 16 x 367
     - 1R1W
     - 8 ``fakeregfile_32x46``
     - 16 inputs
     - 128
   * - crossbar
     - response VOQ buffer
     - 16 x 281
     - 1R1W
     - 7 ``fakeregfile_32x46``
     - 16 inputs
     - 112
   * - L2 slice
     - data bank (``rvm_l2_data``)
     - 256 x 288
     - 1RW
     - ``fakeram7_256x256`` and ``fakeram7_256x32``
     - 32 banks
     - 1,024
   * - L2 slice
     - tags (``rvm_l2_tag``)
     - 128 x 736
     - 1R1W
     - 12 ``fakeregfile_128x64``
     - 1
     - 192
   * - L2 slice
     - replay queue
     - 16 x 367
     - 1R1W
     - 8 ``fakeregfile_32x46``
     - 1
     - 128
   * - L2 slice
     - MSHR merge buffer sectors
     - 32 x 256
     - 1R1W
     - 6 ``fakeregfile_32x46``
     - 4
     - 384
   * - L2 slice
     - MSHR fill sectors
     - 32 x 256
     - 1R1W
     - 6 ``fakeregfile_32x46``
     - 4
     - 384
   * - L2 slice
     - MSHR waiters
     - 512 x 14
     - 1R1W
     - 4 ``fakeregfile_128x64``
     - 1
     - 64
   * - L2 slice
     - write-back buffer sectors
     - 16 x 256
     - 1R1W
     - flip-flops
     - 4
     - 0
   * - L2 slice
     - response data sectors
     - 8 x 256
     - 1R1W
     - flip-flops
     - 4
     - 0

The full configuration holds 4,624 macros: 3,072 one-port and 1,552 register
files.

Synthesis
---------

``make synth`` maps every unit that ``rvm_mss`` instantiates, once each at the
parameters of the full configuration, and times it on its own. The units stay
separate, so a unit used 16 times is mapped once. Yosys reads the RTL with
``read_slang`` and ``SYNTHESIS`` defined and keeps the hierarchy below a unit's
top, one module per instance, so abc maps each submodule on its own. The FP32
adder is the exception: it is flattened into the atomic unit, so its
forwarding loop is mapped in one piece. The macro models are not read. The
ASAP7 macros are black boxes that take their timing from their liberty files,
and the logic is mapped to the RVT standard cells of the slow corner (SS). OpenSTA then times the netlist
without wires, so the figures are taken before placement. The atomic unit is
also reported alone, although it is part of the slice, so that its FP32
forwarding loop can be read. The reset synchronizer holds only the reset chain
and is not reported. The units are synthesized one after another. The largest
take 13 minutes at a peak of 1.4 GB (``rvm_l2_slice``), 16 minutes at 2.9 GB
(``rvm_l1``) and 21 minutes at 2.4 GB (``rvm_xbar``) on a loaded machine.

.. list-table:: Timing constraints of ``make synth``
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 2,778 ps (360 MHz)
   * - input delay, every input except ``clk`` and ``rst_n``
     - 694.5 ps (a quarter period)
   * - output delay, every output
     - 694.5 ps
   * - output load
     - 2 fF
   * - ``rst_n``
     - false path, because the reset tree is built in placement

The table gives the results of ``make synth``. The path delay is the arrival
time at the end point, so a path that starts at an input includes its 694.5 ps
input delay.

.. list-table:: Results of ``make synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Macros
     - Worst slack (ps)
     - Path delay (ps)
     - Worst path
   * - ``rvm_err_log``
     - 5,114
     - 545
     - 0
     - 1,197
     - 1,546
     - ``in_valid[22]`` to ``last_grant[3]``
   * - ``rvm_csr``
     - 12,050
     - 1,786
     - 0
     - 476
     - 2,267
     - ``paddr[5]`` to ``u_counters/value[382]``
   * - ``rvm_mem_port``
     - 11,481
     - 1,719
     - 0
     - 1,410
     - 1,334
     - ``rd_id_busy[62]`` to ``read_table[427]``
   * - ``rvm_xbar``
     - 782,940
     - 105,354
     - 240
     - -437
     - 3,180
     - ``u_rsp_net/g_in[12].u_voq/entry_dest[2]`` to ``u_rsp_net/g_in[0].u_voq/next_entry[60]``
   * - ``rvm_l2_atomic``
     - 19,501
     - 2,794
     - 0
     - 491
     - 2,278
     - ``u_fadd.b[32]`` to ``r_result[236]``
   * - ``rvm_l2_slice``
     - 432,197
     - 168,225
     - 136
     - -123
     - 2,851
     - ``u_issue/t_lock[0]`` to the read enable of ``u_mshr/u_merge``
   * - ``rvm_l1``
     - 1,039,073
     - 195,442
     - 144
     - 400
     - 2,366
     - ``u_coalescer/b_remaining[2]`` to ``u_rsp/count[265]``

The area includes the macros. ``rvm_l1`` meets the clock. Its figures were
taken with a hold queue of four entries and a sender of five, before both grew
to six and seven. The L1 grew by 187,312 cells over the previous figures. Of
the new count the retry queue takes 97,419 cells and the hold queue 25,351.
The retry queue holds the whole pass, which carries the line request with its
data, and because the hierarchy is kept the data bits that a retry clears are
not removed from it. ``rvm_l2_slice`` and
``rvm_xbar`` do not, and their failing paths are the following:

.. list-table:: Failing paths of ``make synth``
   :header-rows: 1

   * - Unit
     - Path
     - Slack (ps)
   * - ``rvm_l2_slice``
     - issue lock state, update decision, install pass, stager take, merge
       RAM read enable
     - -123
   * - ``rvm_xbar``
     - destination of a head new to the grant stage, choice of its pass,
       second-pass arbiter, choice between the two grants of an input, pop,
       and the link of an arrival to a queue whose last flit leaves
     - -437

In the slice every failing end point lies in the miss handler. The update
decision is complete at 1,099 ps, and the rest of the path is spent in the
miss handler, where the stager's take of an entry waits for the install pass
of the same cycle. An earlier netlist of this development round, before the
missing check of the picked entry was registered and the written bytes were
applied a cycle late, failed by 166 ps from the MSHR pick index. On that
netlist the worst end point outside the miss handler
(``u_sweep/set_has_sys``) met the clock by 26 ps, read from further OpenSTA
reports with the constraints of ``make synth``, because its end-point report
lists only the worst 20. The update decision and
the write-back buffer do not make a round trip in one cycle, because the
buffer applies the decision's command a cycle later (L2 slice, Write-back
buffer command).

The FP32 forwarding loop of the atomic unit, from the adder base register
``x_fadd_base`` back to itself, takes 2,259 ps including setup, within its
budget of 2.5 ns. The next base is chosen by one 2:1 select whose control comes
from registers. Integer results are unpacked from the integer lane, never from
the written word, which also carries the packed adder sum. The far path forms
sum, sum+1 and sum+2 with three separate adders, the +2 through one carry-save
row. The close path (leading-zero count and normalizing shift) is the longest
part of the loop.

Layout
------

``make pnr`` takes blocks of the two-SM build (``RVM_CFG_SMALL``) through the
stock OpenROAD flow on ASAP7, one after another, from one flow configuration
(``syn/pnr/config.mk``) and one SDC (``syn/pnr/constraint.sdc``). The flow
reads the RTL with its slang front end, maps it with Yosys (``-noabc``, so that
only the flow's own abc script maps the logic), flattens it, places the RAM
macros with a 2 µm halo, builds the clock tree, and routes on M2 to M7. Timing
repair runs at the slow corner (WC: SS libraries, 0.63 V, 100 °C) and the fast
corner (BC: FF libraries, 0.77 V, 25 °C) is timed beside it. The cells are the
RVT standard cells, and the macros are the platform's ``fakeram7_*`` and
``fakeregfile_*``, whose liberty files have one corner only.

Every block is one unit, listed in ``syn/pnr/blocks.txt`` with the parameters
that it has in the two-SM build, or with smaller ones where the unit is past
40,000 cells. ``syn/pnr/block.py`` writes the layout top of a block from that
line and from the unit's own header in ``rtl/``. The top has the unit's ports,
with each unpacked array port turned into a flat vector in which element ``i``
sits at ``[i*$bits(T) +: $bits(T)]``. The gate-level shell is written by the
same script from the same line, so the two cannot diverge, and a port that the
script cannot parse stops the build. ``rvm_l1`` and ``rvm_l2_slice`` are far
past 40,000 cells even at two SMs and are covered by their units.

After routing, ``syn/pnr/report.tcl`` reads the final database with the
parasitics extracted by OpenRCX and writes the figures of each block, and
``syn/pnr/check.py`` prints them. It fails on an unrouted net, a router DRC
violation, negative setup or hold slack at either corner, a port or end point
that is not timed, a block that did not finish, a missing report or an unparsed
line. The results lie in ``build/pnr/results/asap7/<block>/base``, with the
synthesized netlist in ``1_2_yosys.v`` and the routed one in ``6_final.v``.

The ports face neighbouring units of the same clock, whose flops hang on the
same clock tree. Every port delay is given relative to the clock pin of one
flop of the block (``-reference_pin``, the first flop that OpenSTA lists), so
the port clock is ideal before the clock tree is built and follows the
propagated tree at each corner after it. A neighbour's flop is thus assumed to
see the same clock arrival as that flop. The error of this assumption is
bounded by the skew of the block, the spread between the earliest and the
latest arrival at one corner, which the results give. The reset is timed like
any other input, by its recovery and removal checks, and there is no timing
exception. The resizer's cap on inserted buffers is raised from a fifth to
three fifths of the instances, because hold repair at the slow corner must
cover the difference between the slow and the fast tree on paths from inputs.

A port delay that does not bind leaves its paths out of every slack without an
error. After routing, OpenSTA's ``check_setup`` therefore lists inputs without
an input delay, outputs without an output delay, unconstrained end points,
flops without a clock and combinational loops (``6_check_setup.rpt``), and
``check.py`` fails on any entry. The former comparison of the earliest
fast-corner arrival with a fixed port clock latency has no counterpart. The
port clock is now an arrival inside the block at the same corner, so the two
can no longer disagree.

The blocks, in the order of ``PNR_BLOCKS``, and the units that each one
contains are the following. The RAM wrappers also contain
``rvm_sram_1p_array``, ``rvm_sram_1r1w_array`` and ``rvm_sram_fault``. The
units are taken at the sizes of the two-SM build except those past 40,000
cells whole in the flow's synthesis, which are marked ``reduced`` in the
table. ``rvm_coalescer`` (169,563 cells) is laid out with 12 of its 48 warps,
``rvm_l2_wbuf`` (152,240) with 4 of its 16 entries, ``rvm_l2_mshr`` (87,484)
with 8 of its 32 MSHRs and ``rvm_l2_rsp`` (48,717) with 4 of its 8 jobs.
``rvm_l1_mshr`` is laid out with 8 of its 32 MSHRs, at which it is still
52,150 cells. The sizes are set from the same RTL, through the configuration
struct or the unit's own parameter.

.. list-table:: Blocks of ``make pnr``
   :header-rows: 1

   * - Block
     - Units
     - Sizes
   * - ``rvm_err_log_block``
     - ``rvm_err_log``, ``rvm_fifo``
     - four sources (two SMs, two slices)
   * - ``rvm_reset_sync_block``
     - ``rvm_reset_sync``
     - two stages
   * - ``rvm_maint_block``
     - ``rvm_maint``
     - two-SM
   * - ``rvm_csr_block``
     - ``rvm_csr``, ``rvm_csr_counters``, ``rvm_fifo``
     - two-SM
   * - ``rvm_mem_port_block``
     - ``rvm_mem_port``, ``rvm_fifo``
     - two-SM
   * - ``rvm_xbar_block``
     - ``rvm_xbar``, ``rvm_xbar_net``, ``rvm_xbar_alloc``, ``rvm_xbar_voq``, ``rvm_age_arb``, ``rvm_sram_1r1w``
     - two-SM (2 by 2)
   * - ``rvm_coalescer_block``
     - ``rvm_coalescer``, ``rvm_fifo``
     - 12 of 48 warps
   * - ``rvm_l1_pipe_block``
     - ``rvm_l1_pipe``, ``rvm_l1_access``, ``rvm_l1_banks``, ``rvm_l1_decide``, ``rvm_l1_hold``, ``rvm_l1_shared``, ``rvm_l1_tags``, ``rvm_sram_1p``, ``rvm_sram_1r1w``
     - two-SM, sender depth 6
   * - ``rvm_l1_mshr_block``
     - ``rvm_l1_mshr``, ``rvm_sram_1r1w``
     - 8 of 32 MSHRs
   * - ``rvm_l1_sender_block``
     - ``rvm_l1_sender``, ``rvm_fifo``
     - two-SM, depth 7
   * - ``rvm_l1_scope_block``
     - ``rvm_l1_scope``
     - two-SM, 48 warps
   * - ``rvm_l1_rsp_block``
     - ``rvm_l1_rsp``, ``rvm_fifo``, ``rvm_sram_1r1w``
     - two-SM
   * - ``rvm_l2_tag_block``
     - ``rvm_l2_tag``, ``rvm_secded_enc``, ``rvm_secded_dec``, ``rvm_sram_1r1w``
     - two-SM
   * - ``rvm_l2_data_block``
     - ``rvm_l2_data``, ``rvm_l2_ecc``, ``rvm_secded_enc``, ``rvm_secded_dec``, ``rvm_sram_1p``
     - two-SM
   * - ``rvm_l2_issue_block``
     - ``rvm_l2_issue``, ``rvm_fifo``
     - two-SM, 8 locks, 8 jobs
   * - ``rvm_l2_sweep_block``
     - ``rvm_l2_sweep``
     - two-SM
   * - ``rvm_l2_scrub_block``
     - ``rvm_l2_scrub``
     - two-SM
   * - ``rvm_l2_lock_block``
     - ``rvm_l2_lock``
     - two-SM, 8 locks
   * - ``rvm_l2_amo_path_block``
     - ``rvm_l2_amo_path``, ``rvm_l2_atomic``, ``rvm_l2_atomic_fadd``, ``rvm_fifo``
     - two-SM
   * - ``rvm_l2_atomic_block``
     - ``rvm_l2_atomic``, ``rvm_l2_atomic_fadd``
     - two-SM, forwarding window 1
   * - ``rvm_l2_replay_block``
     - ``rvm_l2_replay``, ``rvm_sram_1r1w``
     - two-SM, 16 entries
   * - ``rvm_l2_mshr_block``
     - ``rvm_l2_mshr``, ``rvm_l2_line_buffer``, ``rvm_fifo``, ``rvm_sram_1r1w``
     - 8 of 32 MSHRs
   * - ``rvm_l2_wbuf_block``
     - ``rvm_l2_wbuf``, ``rvm_l2_line_buffer``
     - 4 of 16 entries
   * - ``rvm_l2_rsp_block``
     - ``rvm_l2_rsp``, ``rvm_sram_1r1w``
     - 4 of 8 jobs
   * - ``rvm_l2_errq_block``
     - ``rvm_l2_errq``, ``rvm_fifo``
     - seven sources, depth 8

Two modules of the two-SM build have no block. ``rvm_mss`` is the whole
design, and its own logic (the reset synchronizer instance, the gathering of
``l2_ready``, error sources and event counters, and the wiring between units)
is timed only with the units around it. ``rvm_l2_decide`` takes the slice's
own tag entry and stage types as type parameters, which a wrapper outside
``rvm_l2_slice`` cannot name without copying them. Paths that cross units,
such as the failing slice path of ``make synth``, are not timed after layout.

.. list-table:: Timing constraints of ``make pnr``
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 2,778 ps (360 MHz), propagated after the clock tree is built
   * - port clock
     - ``clk`` at the clock pin of the first flop of the block
   * - input delay, every input except ``clk``, maximum
     - 694.5 ps (a quarter period, for the neighbour's clock-to-output and logic)
   * - input delay, minimum
     - 0 ps (a neighbour's flop drives the port with no logic)
   * - output delay, every output, maximum
     - 694.5 ps (the receiver's logic and setup)
   * - output delay, minimum
     - -20 ps (the receiver's flop needs 20 ps of hold)
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 2 fF

The table gives the results of ``make pnr`` for every block that has been
routed with the constraints above, from ``make pnr-layout PNR_BLOCKS=<block>``
and ``syn/pnr/check.py``. Slacks are the worst over all paths at each corner
with the extracted parasitics, and the clock arrival is the earliest and the
latest at a flop at each corner. The cells exclude fill, tap and decap cells,
and the area is that of the cells. Every listed block has no unrouted net and
no port or end point left untimed.

.. list-table:: Results of ``make pnr``
   :header-rows: 1

   * - Block
     - Cells
     - Area (µm²)
     - Routed nets
     - DRC
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - WC clock (ps)
     - BC clock (ps)
   * - ``rvm_err_log_block``
     - 1,572
     - 179
     - 1,836
     - 0
     - 1,637.9
     - 17.3
     - 1,878.0
     - 4.7
     - 110.2 to 126.4
     - 52.4 to 60.1
   * - ``rvm_maint_block``
     - 705
     - 81
     - 776
     - 0
     - 1,651.3
     - 16.6
     - 1,881.5
     - 4.0
     - 85.7 to 95.0
     - 42.6 to 47.2
   * - ``rvm_reset_sync_block``
     - 13
     - 2
     - 15
     - 0
     - 1,939.2
     - 19.1
     - 2,018.4
     - 6.0
     - 59.7 to 61.1
     - 31.1 to 31.7

``make pnr`` fails, because the other 22 blocks have not been routed with
these constraints. ``rvm_l2_atomic_block``, ``rvm_l1_mshr_block`` and
``rvm_csr_block`` were still in the flow when the figures were taken, and the
remaining blocks had not been started. The earlier figures of
``rvm_csr_block`` and ``rvm_mem_port_block`` were taken with the former port
clock and no longer apply.

Gate-level checks
-----------------

The netlists of the blocks taken through layout are simulated with the
platform's Verilog models of the ASAP7 RVT cells, and the RAM macros with the
models in ``rtl/asap7``. ``make pnr`` runs the checks after its layout runs, on
the synthesized netlist (``1_2_yosys.v``) and on the routed netlist
(``6_final.v``) of every block of ``PNR_BLOCKS``, and ``make gates`` runs them
on their own. Without netlists from the layout flow, ``make gates`` maps the
same wrappers to the RVT cells of the slow corner with Yosys, flattened as the
layout flow maps them, and checks those netlists.

Two checks are made on each block. The top-level check (``make gates-top``)
builds the two-SM testbench with every listed block replaced by its netlist
and runs one top-level test per block (``GATES_TEST_<block>`` in
``syn/gates.mk``). The shell that stands in for the unit is written by
``syn/pnr/block.py`` from the unit's header and the block's line. It turns the
unpacked ports back into the flat vectors of the netlist and stops the
elaboration at any parameters other than those the netlist was mapped at. A
block laid out at reduced sizes cannot stand in for its unit in the two-SM
model, so ``make gates-top`` fails on it.

The reset check (``make gates-reset``) simulates each netlist alone in Icarus
Verilog from unknown state. Its testbench is written from the netlist's ports.
``rst_n`` is unknown for the first half cycle, low for 8 rising edges of a
2,778 ps clock and then high. The inputs idle for 32 cycles (every input low,
those listed as data in ``blocks.txt`` unknown), carry random values from a
fixed seed for 64 cycles, and idle again for 32 cycles. An output that is
unknown at any falling edge from the second cycle of reset to the end fails
the check, except the data outputs listed for the block in ``blocks.txt``. The
random traffic catches a flop without reset that matters only once requests
arrive. It does not follow the port protocols, so a failure is read against
them before it is taken as a fault of the block.

The layout flow adds buffers on the inputs and outputs and on ``rst_n``, tie
cells, and the clock tree to the routed netlist, and these are simulated as
they are. The cell models carry no delays, so the checks show function and
reset behaviour, not timing.

.. list-table:: Results of the gate-level checks
   :header-rows: 1

   * - Netlists
     - Check
     - Result
   * - ``1_2_yosys.v`` of ``rvm_err_log_block``, ``rvm_maint_block``,
       ``rvm_reset_sync_block``, ``rvm_csr_block``, ``rvm_l2_atomic_block``,
       ``rvm_l1_mshr_block``
     - ``make gates-reset GATES_FROM=pnr GATES_STAGE=1_2_yosys``
     - 6 of 6 pass
   * - ``6_final.v`` of ``rvm_err_log_block``, ``rvm_maint_block``,
       ``rvm_reset_sync_block``
     - ``make gates-reset GATES_FROM=pnr``
     - 3 of 3 pass
   * - ``1_2_yosys.v`` of ``rvm_err_log_block`` and ``rvm_l2_atomic_block``
     - ``make gates-top GATES_FROM=pnr GATES_STAGE=1_2_yosys``
     - fails: ``err_storm`` stopped at its 900 s limit, ``random_atomics``
       stopped on the crossbar's assertion of a response to an SM that does
       not exist

The top-level check is not valid as it stands. Verilator 5.052 does not
simulate the platform's flop with asynchronous set and reset
(``DFFASRHQNx1_ASAP7_75t_R``, the cell of every flop with a reset in these
netlists): in a shift register of three such flops it never captures, where
Icarus Verilog shifts correctly with the same models. The flops without
reset (``DFFHQx4_ASAP7_75t_R``, and ``DFFHQNx1_ASAP7_75t_R``) shift correctly
in Verilator. A lockstep run of the
synthesized ``rvm_l2_atomic_block`` beside its RTL in Verilator, with random
legal operations, differs from the first operation on, in ``busy_valid``,
whose flops have a reset. Both failures above follow from it, so they say
nothing about the netlists, and a top-level check of a netlist passes only
once the flops are simulated correctly (for example with behavioural models
of the sequential cells for Verilator). The reset check runs in Icarus and is
not affected.
