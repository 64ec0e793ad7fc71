Protocol models
===============

The scope protocol is checked with two Murphi models before the L1 scope
engine is built. The message model follows every message between two L1s, two
L2 slices and the memory, and checks litmus outcomes at device and system
scope. The pipeline model follows one L1 cycle by cycle through its T, H, D
and R stages with its tag, valid, MSHR and fill-buffer state, and checks data,
write order at a release and progress. A third model, the slice pipeline
model, follows one L2 slice cycle by cycle with its tags, sector locks, replay
queue, MSHR and write-back buffer under ECC upsets, and checks that no
acknowledged write is lost, that reads return the write ordered before them,
that corrections never undo a newer write, that bytes read with an
uncorrectable error are never held without poison, that every request is
decided once and in order with the other requests to its line, however often
it is retried, and that every atomic is answered. All three are explored
exhaustively by rumur with deadlock detection in stuck mode, so a state in
which no rule can fire is an error unless the model has come to rest.

``make model`` generates each verifier with ``JOBS`` threads, compiles it
with ``-O2 -mcx16`` and runs it under a limit of 300 seconds. The target fails
when a verifier reports an error, a deadlock or a violated liveness property,
leaves a cover property unreached, or does not finish. It then checks that
each deliberately faulty variant listed below is caught. Model runs are not
part of CI.

Message model
-------------

The model holds two SMs with two warps each, two L2 slices and the memory.
Line X belongs to slice 0 and line Y to slice 1, and every line holds one
value of 0 or 1. Each warp runs a fixed litmus program and does not wait for
load or store responses, only for fences.

Each L1 holds a valid bit and a value per line, an epoch, two MSHRs with an
epoch, a no-install bit and up to two waiters each, and the state of its one
system acquire. Each warp holds its program counter, its open fence phase, an
outstanding-write counter and an outstanding-read counter. Each slice holds
its line with valid bit and value, two MSHRs with a closed bit, a merged write
and up to three waiters, and the system-invalidate requests not yet swept. A
host agent writes the memory directly.

The request network is a FIFO of two credits per SM and slice, which keeps
the order of one source and destination. The response network into each L1
is an unordered set of six reserved slots, because the two response ports of
an L1 do not keep order between each other. A response sent to a full set of
slots is an error, as is any message that its receiver does not expect (a
fill for an idle MSHR, an acknowledgment with no write outstanding, a second
or unrequested system-invalidate acknowledgment, a second system-invalidate
from one L1).

.. list-table:: Litmus programs
   :header-rows: 1
   :widths: 14 46 40

   * - program
     - warps
     - forbidden outcome
   * - MP, device
     - SM0: store X, device release, store Y. SM1 warp 0: device load Y,
       device acquire, workgroup load X. SM1 warp 1: workgroup load X
     - SM1 warp 0 sees Y new and X old
   * - MP, system
     - as MP, device, with system scope and system-shared lines
     - as above
   * - MP, host
     - host: memory X, then memory Y. SM0 warp 0: system load Y, system
       acquire, workgroup load X. SM0 warp 1: workgroup load X
     - SM0 warp 0 sees Y new and X old
   * - SB, device
     - SMi: store line i, device acq_rel, workgroup load of the other line
     - both loads old
   * - SB, system
     - as SB, device, with system scope and system-shared lines
     - both loads old
   * - LB, device
     - SMi: device load of line i, fence, store of the other line. SM0 uses a
       release and SM1 an acquire
     - both loads new

Each program starts once with cold caches and once with warm ones, in which
the L2 holds every line and the reading L1s hold old copies that an acquire
must remove. The forbidden outcomes are invariants checked as soon as both
loads have returned, so they also check that no warp reads a value older than
a release it synchronized with. At rest, every store must be visible at its
point of coherence. Cover properties confirm that the synchronized outcomes
(MP with new data, SB with both loads new) are reached.

Pipeline model
--------------

The model holds one L1 with one way, whose line can be taken once by a
second line of the set, two warps, two MSHRs with two waiters each, a request output queue of two entries, one request-network credit, and
a slice that serves requests in order and returns responses in any order. A
remote SM can store to the line at the L2 whenever no local write to it is on
its way there. Each warp issues up to two operations, chosen freely from
load, store, atomic, device acquire and device release, and three values are
written in all.

A clock rule moves every stage at once and takes one T-stage input: the
coalescer's next entry, the invalidation of a pending acquire, the install
pass of a filled MSHR, the install of the second line into the way, or a
bubble while the pipeline holds work. T reads the tag and valid bit in the
same cycle in which H updates them. C compares the tag, with the tag writes
of H up to its own cycle forwarded, and registers the result for H. H reads
the valid bit and makes every state change: hit or miss, MSHR allocation and
merge, store update, atomic invalidation, acquire clear with epoch increment,
and install. A load or store that hits a way holding the second line is an
error.
Loads and install passes carry their returned values through D and R, where
the warp's read counter drops.

A ghost value records the oldest value that a load may return: the last
local store or atomic that passed H, raised to the L2 value when an acquire
passes H. Every load hit and every waiter answered by a fill is checked
against it, as is the resident copy. A release that completes while a write
of its warp is still inside the L1 is an error. Cover properties confirm that
fills arrive for MSHRs closed by a write and for MSHRs of an older epoch,
that a sealed MSHR and the newer MSHR that replaced it wait for the line
together, that H uses a forwarded valid bit that differs from its T-stage
read, and that C compares with a tag written after its T-stage read.

Slice pipeline model
--------------------

The model holds one L2 slice at the smallest size at which requests collide:
one set of two ways with two sectors each, one value per sector, a lock table
of two entries of which entry 1 is kept for corrections, a replay queue of two
entries, one MSHR and one write-back buffer entry. At reset line 0 is resident
and clean in way 0 and line 1 in way 1, and sector 1 of line 1 is dirty and
newer than memory. The crossbar sends up to three requests, chosen freely from
reads and partial writes of either sector of line 0, full writes and atomics
of its sector 0, and evictions of either line, which stand for victim and
maintenance passes. Every write and atomic carries a new value, up to three in
all. Up to two upsets strike in any cycle, each adding one flipped bit to the
tag entry of way 0, to a data word of way 0 or to sector 0 of way 1. One
flipped bit in a word is correctable and two are not. The scrubber reads
sector 0 of way 1, at any time after reset.

A clock rule moves the tag read, update and data stages at once and takes one
input: a new request, the head of the replay queue, a lock pass, an install
pass, a correction, a scrub read or a bubble. Inputs that can be replayed are
taken only while the replay queue has room for them and for those ahead of
them.

The passes in the two stages ahead of a tag read forward their entries to it
without error flags, so only a pass that follows two empty stages reads the
syndromes of the set. A pass that reads one is voided. It changes nothing in
its update stage and leaves a bubble to the data stage, but the set is
written back corrected: a way with a single-bit tag error is corrected, and a
way with a double-bit error is invalidated, its dirty sectors counting as lost
with an interrupt. The stages behind do not hold, and the pass right behind
decides on the corrected set. The voided pass comes back through its source.
A request or a correction enters the replay queue at its tail, or stays at
the head when it was the head's replay. A lock pass is offered again by its
lock, an install is retried by the MSHR, and a scrub read is issued again by
the scrubber. The set written back after an error is held as the repair copy,
which a later tag read takes in place of a set with a syndrome. A read that
finds the set clean drops the copy, and while the set has a fault the copy can
move to another set at any time.

The update stage sees every tag write ahead of it. It makes the line-order
check over the replay queue, the MSHR and the lock table, takes and joins
locks, allocates the MSHR, forwards write-back buffer bytes into it, evicts
and installs. Its pseudo-LRU write and write-back buffer command are held in a
register and applied at the end of the next cycle, and the pass behind sees
both as if they were applied. A miss to a line whose eviction is registered
replays, and an eviction that finds the entry taken by a registered command
replays. An eviction's entry holds the line's values from its command on, but
a sector whose word has a double-bit error holds a garbage value, and the
poison of that read reaches the entry with the line write of the result stage,
at the end of the cycle after the command was applied. Until then the entry is
awaiting, and a miss to its line replays. The data stage reads and writes the
array and checks ECC, answers reads and atomics, and executes an atomic as one
read, execute and write step. It also makes the first read of a lock and
writes a lock back in its lock pass. A read or scrub read that finds a
single-bit error, or a double-bit error in a sector that is not poisoned,
places a correction in a one-entry input, and the correction is dropped when
that input is full. The fill of the MSHR reads memory at any time, and the
write response of the buffer entry writes memory (poison included) at any time
after its line has been written.

An atomic whose read finds poison or a double-bit error is answered with a
data error and not performed. Its sector keeps the faulty word and is left
dirty, as the update stage marks it, and a fresh double-bit error starts a
correction that carries the dirty bit from before the atomic. A correction of
the sector that is already waiting or on its way through the pipeline takes
that clean mark as well.

A partial write to a valid sector takes lock entry 0 and is acknowledged in
its update stage. Its first pass reads the sector, and a double-bit error or
poison there poisons the lock. Its lock pass writes the sector back, dirty.
A later partial write to the sector joins the lock while the lock pass has not
been issued, the line has no pending miss and no older request to the line
waits in the replay queue. A correction is a partial write with an empty byte
mask and takes any free entry, the kept one first. Its first pass reads the
sector and decides what its lock pass does: write the corrected word back
after a single-bit error, apply the double-bit rule after a double-bit error
(poison a dirty sector, invalidate a clean one), or nothing when no error is
left. A correction that finds its sector under a store lock, or under a
correction lock that has not yet read, joins it and adds nothing, because that
lock rewrites or re-reads the sector. A correction that finds no free lock is
dropped, and a scrub read whose correction is dropped is issued again. The
lock pass of a correction with the clean mark invalidates the sector instead
of poisoning it.

Reads, atomics, full writes and evictions wait for every lock of their line.
Requests to a line with a pending miss wait in the replay queue, so an MSHR
never has waiters or writes merged after its allocation. A write miss places
its value in the MSHR line buffer and is acknowledged there. A read or atomic
miss allocates the MSHR and replays until the install pass has written the
line. A fill that reads a poisoned sector in memory fails for that sector,
which the install leaves missing, and it marks the reads and atomics of the
sector that wait in the replay queue. A marked read at the head of the queue
stands for a waiter of the miss and is answered with a data error. A marked
atomic at the head whose sector is still missing is answered with a data
error and not performed, and opens no new miss. The replay of the head does
not wait for the entries behind it, which are younger.

.. list-table:: Checks of the slice pipeline model
   :header-rows: 1
   :widths: 34 66

   * - check
     - condition
   * - acknowledged writes
     - In every state, the newest acknowledged write of every sector is the
       value that the next access would find, looking in a store lock, the
       array, the MSHR line buffer, the registered buffer command, the buffer
       entry and memory in that order. Copies further down the order, such as
       forwarded bytes still held in the buffer, are allowed.
   * - reads and atomics
     - Each returns the newest write that reached the slice before it, or an
       error response when that write's data met an uncorrectable error.
   * - poison
     - A poisoned sector holds data that met an uncorrectable error.
   * - poisoned copies
     - The garbage value read from a word with a double-bit error is held
       only with poison, or with a double-bit error, in the array, the MSHR
       line buffer and fill, the registered buffer command, the buffer entry
       (where poison on its way with the line write counts) and memory.
   * - corrections
     - A lock pass of a correction never writes a value older than the sector
       holds.
   * - scrubber
     - Once the slice is at rest, a single-bit error that the scrubber found
       has been corrected or overwritten.
   * - locks
     - No sector has two locks.
   * - request order
     - No request is decided twice or while an older request to its line
       is still undecided.
   * - retries
     - Every request that has arrived is either decided or waits in exactly
       one place: the input, the tag read or update stage, or the replay
       queue. A replay in the pipeline is the issued head of the queue, and
       a push never finds the queue full.
   * - progress
     - No state other than rest is without an enabled rule.
   * - atomics answered
     - From every state, a state can be reached in which no atomic waits in
       the input, the tag read or update stage or the replay queue (a
       liveness property).

Writes lost with a double-bit tag error in a dirty way, which the slice
reports as uncontained, are exempt from the acknowledged write and read
checks. An acknowledged write whose data met a double-bit error may also be
found as a poisoned garbage value. Cover properties confirm that a miss sees
an eviction registered by the pass ahead, that an eviction counts the entry
taken by a registered command, that a partial write joins a lock, that a
correction is dropped for lack of a lock, that a correction finds no error
left, that a request is voided both as a new request and as the head of the
replay queue, that a lock pass, an install and a scrub read are voided, that
the pass behind a voided pass takes the corrected set, that a tag read takes
the repair copy over a syndrome, that a voided request is decided again on
corrected tag bits, that a miss waits for the line of an applied eviction,
that an atomic leaves a sector with an uncorrectable error unwritten, that a
correction on its way takes the clean mark of an atomic, that an atomic finds
the fill of its sector failed, and that an install whose every fill failed
leaves its way empty.

Results
-------

.. list-table:: Results of ``make model``
   :header-rows: 1
   :widths: 24 18 18 14 26

   * - model
     - states
     - rules fired
     - time
     - result
   * - message model
     - 18,739
     - 53,844
     - 1 s
     - no error, no deadlock
   * - pipeline model
     - 10,652,902
     - 34,620,615
     - 66 s
     - no error, no deadlock
   * - slice pipeline model
     - 4,363,187
     - 13,660,110
     - 151 s
     - no error, no deadlock, liveness holds

Times are those the verifiers report. The figures come from ``make JOBS=2
model``, so each verifier ran two threads on a machine of eight cores that
layout runs and other jobs kept at a load of 11 to 17. The slice pipeline
model's time includes its final liveness pass. Every faulty variant finished
within 300 s, the slowest in 207 s, and the whole target took 37 minutes.
Before the atomic and write-back buffer rules and the liveness property were
added, the same target reported 3,962,694 states and 12,544,159 rules in
125 s for the slice pipeline model and 90 s for the pipeline model, with the
search links packed. An earlier run with eight verifier threads on two cores
(``taskset -c 0,1``) took 437 s and 321 s, over the limit. Generating and
compiling each verifier takes about 40 seconds. The message model was also
run by hand with one constant changed, outside ``make model``, and found no
error with one request credit (18,507 states) and with one L2 MSHR per slice
(17,537 states).

Faulty variants
---------------

These are deliberate test bugs. ``make model`` applies each one to a copy of
the model in the build folder by setting one constant to 0, and passes only
if the copy reports an error. Faulty copies keep exploring after an error, so
the last column lists every property that ``make model`` saw fail. Faulty
copies of the L1 and slice pipeline models also report deadlocks, which are
states whose every successor fails a check. Faulty copies of the slice
pipeline model print the failed property without its trace. Rumur checks a
liveness property only when exploration has found no other error, so a
variant caught by another check is not checked for liveness, and a liveness
failure is reported once.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - constant
     - fault
     - caught by
   * - ``ACQ_WAITS_READS``
     - an acquire does not wait for the warp's loads
     - MP (device, system and host) and LB
   * - ``REL_WAITS_READS``
     - a release does not wait for the warp's loads
     - LB
   * - ``SYS_CLEAR_AFTER_ACKS``
     - a system acquire clears the L1 when it sends its invalidations
     - MP, host
   * - ``SWEEP_CLOSES_MSHRS``
     - the sweep leaves pending system-shared L2 misses open and acknowledges
       at once when no line is valid
     - MP, host
   * - ``STORE_CLOSES_MSHR``
     - a store or atomic leaves the line's MSHR open
     - resident copy, fill waiters
   * - ``EPOCH_CHECK``
     - merge and install ignore the MSHR epoch
     - resident copy, fill waiters
   * - ``FORWARD_H``
     - H uses the valid bit read in T
     - resident copy, load hit
   * - ``FORWARD_C``
     - C compares the tag read in T, without the tag writes of H
     - resident copy, load hit and store update of a way holding another line
   * - ``COUNT_AT_EMIT``
     - the write counter counts a write when it leaves the L1
     - release check
   * - ``WBUF_CMD_FORWARD``
     - the next pass does not see a registered write-back buffer command in
       its buffer lookup and free count
     - acknowledged writes
   * - ``LOCK_IN_ORDER``
     - the lock table is left out of the line-order check, so an atomic
       passes a lock of its sector, while reads and full writes still wait
       for locks
     - reads and atomics, error responses, acknowledged writes, corrections
   * - ``MERGE_IN_ORDER``
     - a partial write joins a lock while an older request to its line waits
       in the replay queue
     - request order
   * - ``DED_WRITES_NOTHING``
     - a correction whose read finds a double-bit error writes a wrong word
       with fresh check bits and no poison
     - poisoned copies
   * - ``KEEP_CORRECTION_LOCK``
     - no lock entry is kept for corrections, and the scrubber moves on when
       its correction is dropped
     - scrubber
   * - ``CLEAN_WRITES_NOTHING``
     - a correction whose read finds no error left still does what it was
       started for, so one started by a double-bit error poisons or
       invalidates a sector that a newer write has replaced
     - poison, acknowledged writes
   * - ``VOID_KEEPS_HEAD``
     - a voided replay of the head is pushed to the tail of the replay queue
       as if it were new, while the head stays
     - retries (request places, replay head, queue overflow) and progress
   * - ``WBUF_AWAITS_LINE``
     - a miss copies the entry of an eviction before the line write has
       brought the poison of the eviction's read
     - poisoned copies
   * - ``AMO_ERROR_WRITES_NOTHING``
     - an atomic whose read finds a double-bit error or poison writes the
       result it computed from the garbage value, with fresh check bits
     - poisoned copies
   * - ``FILL_FAIL_ANSWERS_AMO``
     - an atomic whose sector's fill failed opens a new miss instead of being
       answered
     - atomics answered

Rules the models rely on
------------------------

The protocol that both models implement, and that the design must follow, is:

* Each warp counts its outstanding reads, one per line read request or atomic
  flit that the coalescer emits, down when the value reaches the response
  path. A device or system acquire starts its invalidation only when the
  count is zero.
* A device or system release completes only when the warp has no write and
  no read outstanding. A load still in flight when a release completes can
  return a store that the release orders after it.
* A system acquire sends its invalidation to every slice, and clears the L1
  valid bits and increments the epoch only after the last slice
  acknowledgment, just before its response.
* An L1 MSHR is open when it has no no-install mark and carries the L1's
  current epoch. Only an open MSHR installs. A load that finds the open MSHR
  of its line full seals it and allocates a new one, and only an open MSHR
  that is not sealed takes new waiters. A closed one still answers its
  waiters.
* A store or atomic marks every MSHR of its line no-install. An atomic also
  invalidates the resident line, and a store updates it.
* A device-scope or system-scope load takes an MSHR that is closed from the
  start, so it is never joined and never installed.
* The coalescer emits a line request only when H can finish it without a
  stall, that is, when the request output queue and, for a load, the MSHRs
  have room for it and for the requests in T, C and H. An H stall would hold
  back the install pass that frees an MSHR.
* The coalescer counts a write when it emits it, and a fence passes the
  coalescer in order.
* An acquire clears the valid bits and increments the epoch in H. An
  operation reads the valid bits in C with the clear and the change of the
  operation then in H applied, so in H it sees that clear, an install, a
  store update and an atomic invalidation of every operation ahead of it. The
  tag compare in C sees every tag write of H up to its own cycle.
* A slice sweep invalidates every system-shared line and closes every pending
  system-shared MSHR to joining and installing. A slice acknowledges at once
  only when it holds neither.
* An L2 MSHR answers every waiter, older or younger, with the bytes of the
  writes merged into it.
* A system-scope load of a system-shared line reads memory and leaves the L2
  line as it is.

The slice pipeline model relies on these rules of the slice:

* The lock table is part of the line-order check. Reads, atomics, full writes
  and evictions wait for every lock of their line, and the victim choice
  skips a way that holds a lock.
* A partial write joins the lock of its sector only while that lock's pass
  has not been issued and no older request to the line waits in the replay
  queue. It never joins a correction lock.
* Store locks use every entry but the kept one. A correction takes any free
  entry and is dropped when none is free. A correction whose sector holds a
  store lock, or a correction lock that has not yet read the sector, joins it
  and changes nothing.
* A correction writes nothing when its read finds no error, whether it was
  started by a single-bit or a double-bit error. A correction whose read
  finds a double-bit error poisons a dirty sector or invalidates a clean one
  and writes no data.
* The scrubber issues its read again when the correction it started is
  dropped, and looks up a sector again when its way holds a lock.
* A registered write-back buffer command counts in the next pass's buffer
  lookup and free count. A miss to a line whose eviction is registered
  replays, and a miss to a line held in the buffer copies its sectors into
  the MSHR line buffer.
* The lock pass of a store whose line was dropped by a double-bit tag error
  rebuilds the tag entry with only its own sector, valid and dirty.
* A pass that reads a tag syndrome changes nothing but the set it writes back
  corrected, and comes back through its source: a request through the replay
  queue, where a replayed head stays at the head, a lock pass through its
  lock, an install through the miss handler and a scrub read through the
  scrubber.
* A new request is taken only while the replay queue has room for it and for
  every new request ahead of it in the pipeline, so a voided request always
  finds room.
* The replay of the head leaves the replay queue out of its line-order check,
  because every other entry is younger.
* The entry of an eviction is awaiting until the result stage writes its line
  with the poison of the eviction's read, two cycles after the command, and a
  miss that meets an awaiting entry replays.
* An atomic whose read finds poison or a double-bit error does not write its
  result and is answered with ``RVM_ERR_DATA``. Its correction, or one of the
  sector that is already under way, takes the sector's dirty bit from before
  the atomic, and the lock pass invalidates a sector that was clean then and
  poisons one that was dirty.
* A fill beat that fails marks the waiting replay queue entries of its line
  and sector. An atomic at the head whose mark is set and whose sector is
  still missing is answered with ``RVM_ERR_DATA``, without being performed or
  opening a new miss.

What the models leave out
-------------------------

In the message and L1 pipeline models, lines have one sector and one value,
so byte masks, partial writes and out-of-order sectors in the fill buffer are
not modeled. There is no
replacement or eviction in the L1 or the L2, no write-back buffer (a
write-through reaches memory in the same step as the L2 update), no replay
queue beyond holding a slice input until it can proceed, and no crossbar
arbitration or starvation bound. Atomics appear only in the pipeline model,
as exchanges. Errors, parity, poison, shared memory, carve-out changes,
maintenance operations, uncached and streaming policies and SM response
backpressure are left out. The pipeline model is cut to two operations per warp, because with three it
reaches about 55 million states and runs close to the five-minute limit.
Only one warp per SM issues system acquires, so
queued system acquires are not exercised. The pipeline model has a single
set with one way, and the second line takes that way at most once and is
never read, so replacement among several ways is not exercised. The
12-cycle release bound is not checked. The message model asserts that
responses are reserved but contains no variant that fails to reserve them.

The slice pipeline model has one set. With two lines in two ways a miss always
finds an invalid way, so the pseudo-LRU choice among valid ways and victim
evictions on allocation are not exercised, and evictions are requests of their
own. A value stands for the bytes of a sector, so a partial write replaces the
whole value and byte masks are not modeled. Requests to a line with a pending
miss wait in the replay queue instead of merging into the MSHR, so MSHR
waiters and the order among them are not checked. The atomic unit is a single
step in the data stage, so forwarding between atomics, the result slot and the
atomic bubble are absent. The replay queue issues only its head, in any cycle,
without wake-up events or the timer. System-shared lines, write-through,
uncached and streaming policies, system-invalidation and maintenance sweeps
with their flags, AXI errors and write retries, the staged install and the
scrubber's interval and urgency are left out. Only evictions allocate
write-back buffer entries, so the entries of failed installs and
system-shared atomics are absent. A fill fails only on poison that a
write-back has left in memory, which lasts until the sector is written again,
so SLVERR, DECERR and transient faults are not modeled. A failed fill under
bytes merged by a partial write is installed poisoned instead of being
written back, and a partial write whose read meets a double-bit error in a
clean sector poisons it instead of refilling it. The fill marks the entries
that are in the replay queue when it reads memory, whereas the slice also
marks the pass pushed in the cycle of the record, so in the model a request
pushed after that read opens a miss of its own. A marked read at the head of
the queue stands for a waiter of the failed miss. In the slice a read held
behind an atomic by line order is not a waiter and opens a miss of its own,
which fails again on a lasting fault. An atomic that finds a single-bit error
writes its result and starts no correction, whereas in the slice its
correction finds no error left. A correction takes its lock in its own
update stage, after which no atomic of the line reaches the data stage, so
the clean mark is taken only by a correction that waits or is on its way, not
by a held lock as in the slice. No check tells a clean sector that is
poisoned from one that is invalidated, because reads of either meet the
checks, so a fault in the clean mark would not be caught. A pass with a tag
syndrome is voided and retried from its source as in the slice, with these
limits. Upsets are transient, so a stuck tag bit is not modeled, and the
repair copy is exercised only by a fault that strikes after the copy was
taken. Whether the copy keeps a stuck bit from voiding passes without end is
not checked, and the liveness property covers atomics only. A pass that writes
the set does not clear a flipped tag bit in the model, so a fault stays until
a voided pass corrects it or the way empties, and the copy is dropped by any
read that finds the set clean, forwarded or not. The specification does not
say whether a lock whose pass was voided takes joins again, and the model lets
it. The model's correction pass and evictions are retried through the replay
queue, whereas the slice retries a correction's lock pass from the lock table
and a maintenance pass from its walk. System invalidation sweep passes and the
entry issued behind the replay head, with its squash, are absent. A correction
enters the pipeline as a pass of its own and takes its lock in the update
stage, whereas the slice takes the lock at the end of the result cycle of the
read that found the error. Only line 0 is read and written, only the tag entry
of way 0 is upset, and the scrubber reads one sector. The model is cut to
three requests and two upsets because it already reaches about 4.4 million
states at these bounds.
