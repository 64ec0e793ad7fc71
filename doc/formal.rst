Formal checks
=============

The formal checks prove, at small sizes, the properties of the crossbar, the
memory port and their building blocks that random simulation reaches least
often: ordering, nothing lost or duplicated, credit and ID conservation, and
progress within a bound. One more proof covers the forwarding of the L1 valid
bits into the register read in C. Every unit is checked unmodified. A wrapper module
``rvm_<unit>_formal`` in ``dv/formal`` instantiates it with a small
configuration, drives its inputs from free signals, keeps the reference
counters and tagged items, and states each property twice:

* as a one-expression ``assert property`` under ``FORMAL``, which SymbiYosys
  proves (``make formal``), and
* as a concurrent SVA assertion otherwise, which Verilator checks on random
  stimulus (``make formal-sva``).

Apart from reset, no wrapper constrains its unit with an assumption, except
that the atomic path's assumes the slice's relation between its two set
inputs. A
stimulus that the unit's contract forbids (a flit without a credit, a read
beat for an ID that is not outstanding) is masked off in the wrapper, so the
proofs and the simulation see the same legal environment. Reset is low in the
first cycle and free afterwards, so the proofs also cover a reset in the middle
of traffic. The RTL's own assertions are left out of the proofs
(``SYNTHESIS`` is defined there) and stay active in the simulation.

Technique
---------

Order and loss are checked with tagged items. A free input ``pick`` chooses
one item, or two for the crossbar, at any point of any trace, and the wrapper
sets a tag bit in its payload. Because the solver may pick any item, a property
proved for the tagged item holds for every item.

* FIFO: the wrapper records the number of entries ahead of the tagged push and
  counts pops. When that number reaches zero, the head must be valid and carry
  the tagged data.
* Crossbar: two tokens are sent from one input to one output, the second after
  the first. Each must leave exactly once, at its own output, and the second
  only after the first. The source index travels in the payload as well.
* Memory port: the tagged read request carries the tag in ``mshr[3]`` and in
  line bit 0, which appears as ARADDR bit 7, so the wrapper can follow it to
  the AXI read channel and back. Bit 4 of every ``mshr`` is the requesting
  slice. Every write beat carries its slice and a running count of that
  slice's beats in data bits 0 to 2.

The watched requester, source, destination and slice are free as well. They
are taken while reset is low and held afterwards.

Induction invariants
~~~~~~~~~~~~~~~~~~~~

The crossbar and memory-port read proofs run k-induction (``smtbmc yices``).
Their wrappers state, as further assertions, how the unit's own registers
relate to the reference counters, so that an induction step cannot start from
an unreachable state. Each invariant is proved together with the property it
supports, and it reads the unit's registers by hierarchical name, so a change
of the RTL that renames or restructures them must be followed in the wrapper.

* Crossbar queues (``queue_ok``): a head or second is a valid entry and never
  both, an entry is second exactly when a head links to it, a queue is busy
  exactly while it holds an entry, its head and second registers agree with
  the entries, its tail is a valid entry without successor, every entry that
  is not a head is linked from another entry, a successor is younger and in
  the same queue, the head is the oldest entry of its queue, the arrival order
  of valid entries is strict and no entry is older than itself, the one-hot
  destination of a valid entry matches its index, and every valid row holds
  its own source. The grant register names at most one entry, a head, and
  ``grant_out`` and ``grant_in`` both name that entry's output.
* Crossbar flits and credits (``count_ok``, ``out_count_ok``): the credits of
  a source, its valid entries and its credit in flight add up to
  ``xbar_buf_depth``, its undelivered flits are its valid entries plus its
  flits in the switch stage and at the outputs, a grant register is set
  exactly while one output names the input in ``grant_in``, and the switch
  stage (``select_in``) agrees with the buffer's credit in flight. Each
  output's credits add up to ``OUT_CREDITS`` over the counter, the switch and
  output stages and the slice, because a grant of the cycle before is not yet
  taken from the count. An output with a pending grant holds a count of at
  least one, and ``credit_ge1`` and ``credit_ge2`` follow the count.
* Crossbar allocator (``alloc_ok``): at most one input is named in each
  output's ``grant_in`` and ``select_in``.
* Crossbar tokens (``token_ok``, ``order_ok``): a tracked token is in exactly
  one place (a buffer row of the watched source, the switch stage or its
  output), only the watched pair carries marks, and the first token is ahead
  of the second.
* Memory-port reads (``read_ok``): every busy read ID is in exactly one of the
  AR queue, the memory or the hold register of its last beat, the ID table
  agrees with the memory's burst length and beat count, the admitted sectors
  equal the sum over busy IDs and stay within ``rd_sectors``, the queue
  pointers follow their fill levels, and each request carries its slice.
* Memory-port tag (``tag_state_ok``): the tagged read is in exactly one place
  while tracked, with the tracked first sector and length, and its delivered
  responses, its pending response and the ID table's beat count agree.

The crossbar invariants name the registers of the registered-grant
allocator (Crossbar in the microarchitecture), and none of them constrains
the ages, the pointers or the choice among candidates.

Proofs
------

``abc pdr`` and k-induction proofs are unbounded. ``abc bmc3`` runs are
bounded and checked every cycle from reset up to the stated depth. Every proof
has a limit of 540 seconds, and a proof that reaches it counts as failed.

The times below were measured by one ``make formal`` with ``FORMAL_JOBS=2``
while the machine (8 cores) carried other builds at a load average of 40 to
48. The wall time is what the limit applies to, and the cpu time is the
process time that SymbiYosys reports for the proof and its solvers. The
``rvm_xbar_net`` and ``rvm_age_arb`` rows come from a later ``make formal`` of
those seven proofs alone on the registered-grant allocator, also with
``FORMAL_JOBS=2``, at a load average of 36 to 40. The bounded starvation run is
the longest, at 315 s of its 540 s limit.

.. list-table::
   :header-rows: 1
   :widths: 13 15 13 37 12 5 5

   * - unit
     - task
     - size
     - property
     - engine, depth
     - wall
     - cpu
   * - ``rvm_fifo``
     - ``depth4``
     - depth 4, 2 bits
     - ``count`` equals pushes minus pops and stays within ``DEPTH``;
       ``pop_valid`` and ``push_ready`` follow it; every entry leaves in push
       order with its data, exactly once
     - pdr, unbounded
     - 20 s
     - 1 s
   * - ``rvm_fifo``
     - ``depth3``
     - depth 3, 2 bits
     - as above, with pointer wrap at a depth that is not a power of two
     - pdr, unbounded
     - 17 s
     - 1 s
   * - ``rvm_age_arb``
     - ``n4``
     - 4 requesters
     - at most one grant, only to a requester, some grant whenever there is a
       request; no requester older than the winner; a requester that no rival
       is older than is passed over by fewer than ``N`` advancing grants; the
       second pick, which reads the same pointer, obeys the first three
     - pdr, unbounded
     - 9 s
     - 0 s
   * - ``rvm_age_arb``
     - ``n3``
     - 3 requesters
     - as above
     - pdr, unbounded
     - 6 s
     - 0 s
   * - ``rvm_xbar_net``
     - ``rsp_2x4_d2_order``
     - 2x4, buffer depth 2, outputs always sink
     - per source and destination order; no flit lost, duplicated or sent to
       another output
     - k-induction, depth 6, unbounded
     - 33 s
     - 5 s
   * - ``rvm_xbar_net``
     - ``rsp_2x4_d2_credit``
     - 2x4, buffer depth 2
     - input credits: never more than ``xbar_buf_depth`` at a source, no credit
       before its flit has left the buffer, every credit back once the source's
       flits have all left
     - k-induction, depth 6, unbounded
     - 26 s
     - 4 s
   * - ``rvm_xbar_net``
     - ``rsp_2x4_d2_bound``
     - 2x4, buffer depth 2, starve limit 4
     - a flit at the head of its queue leaves within 7 cycles (starvation
       bound, see below)
     - bmc3, depth 22
     - 315 s
     - 48 s
   * - ``rvm_xbar_net``
     - ``req_2x2_d2_order``
     - 2x2, buffer depth 2, 2 output credits
     - per source and destination order, as for the 2x4 network
     - k-induction, depth 6, unbounded
     - 21 s
     - 3 s
   * - ``rvm_xbar_net``
     - ``req_2x2_d2_credit``
     - 2x2, buffer depth 2, 2 output credits
     - input credits as above; a flit leaves an output only while the slice has
       room for it
     - k-induction, depth 6, unbounded
     - 20 s
     - 3 s
   * - ``rvm_mem_port``
     - ``read_id``
     - 4 read IDs, 6 sectors
     - every ARID is below ``rd_ids`` and not outstanding at the memory; ARLEN
       is at most 3
     - pdr, unbounded
     - 38 s
     - 3 s
   * - ``rvm_mem_port``
     - ``read_budget``
     - 4 read IDs, 6 sectors
     - the sectors of reads between their AR and their RLAST beat never exceed
       ``rd_sectors``
     - k-induction, depth 8, unbounded
     - 52 s
     - 8 s
   * - ``rvm_mem_port``
     - ``read_route``
     - 4 read IDs, 6 sectors
     - every read response goes to the slice that asked; the tagged request
       gets exactly ``beats + 1`` responses with sectors ``first``, ``first +
       1`` and so on; its last response is at the slice at most two cycles
       after the last R beat
     - k-induction, depth 8, unbounded
     - 160 s
     - 18 s
   * - ``rvm_mem_port``
     - ``write_burst``
     - 2 write-back entries per slice
     - W beats come in AW order, every beat of one burst from one slice, with
       WLAST exactly on beat ``len``
     - k-induction, depth 8, unbounded
     - 138 s
     - 14 s
   * - ``rvm_mem_port``
     - ``write_data``
     - 2 write-back entries per slice
     - every W beat of a slice follows the previous one of that slice, none
       lost or repeated
     - pdr, unbounded
     - 44 s
     - 5 s
   * - ``rvm_mem_port``
     - ``write_id``
     - 2 write-back entries per slice
     - every AWID is ``{slice, entry}`` and not outstanding at the memory
     - bmc3, depth 13
     - 134 s
     - 11 s
   * - ``rvm_mem_port``
     - ``write_response``
     - 2 write-back entries per slice
     - a write response goes to the slice that owns the ID, for an entry that
       slice has outstanding
     - bmc3, depth 14
     - 72 s
     - 7 s
   * - ``rvm_maint``
     - ``sequence``
     - 2 SMs, 2 slices
     - the sweep starts once per operation, two cycles after every L1 was
       drained under the hold, with the command of the operation; no slice
       sweeps outside the hold; the hash changes only under the hold while no
       slice sweeps; done comes after the sweep, with the hold down and the
       hash of the operation
     - pdr, unbounded
     - 19 s
     - 1 s
   * - ``rvm_l1_tags``
     - ``sets4``
     - 4 sets, 4 ways
     - the sector valid bits that H sees for a pass compared in C equal a
       reference copy of the set's bits, which a flash clear or a carve-out
       change clears and the valid write of H replaces
     - pdr, unbounded
     - 2 s
     - 1 s
   * - ``rvm_l1_queue``
     - ``staged4``
     - depth 4, RAM written a cycle after the push
     - the count equals the pushes less the pops and stays within the depth;
       a tagged entry reaches the head with the data it was pushed with, after
       exactly the entries that were in the queue before it
     - pdr, unbounded
     - 5 s
     - 2 s
   * - ``rvm_l1_queue``
     - ``staged3``
     - depth 3, as ``staged4``
     - as ``staged4``
     - pdr, unbounded
     - 4 s
     - 1 s
   * - ``rvm_l1_queue``
     - ``direct4``
     - depth 4, RAM written at the push
     - as ``staged4``
     - pdr, unbounded
     - 4 s
     - 1 s
   * - ``rvm_l2_amo_path``
     - ``early_set``
     - 4 sets, 4 ways, 4 slots, 6 history entries, 4 waiting corrections
     - the early set compare of every valid history entry and waiting
       correction equals the compare of its set with ``lookup_set``, and
       ``held_ways`` equals the OR of the one-hot ways of the valid entries
       whose set is ``lookup_set``. ``lookup_set`` is assumed to equal the previous
       ``next_set`` whenever the previous cycle was out of reset, and
       ``rvm_l2_atomic`` is a black box with free outputs. The times are from
       ``make formal JOBS=2`` at a load average of about 5.
     - pdr, unbounded
     - 1 s
     - 0 s

The three ``rvm_l1_queue`` rows come from ``make formal
FORMAL_PROOFS="rvm_l1_queue:staged4 rvm_l1_queue:staged3 rvm_l1_queue:direct4"``
run alone. They have no twin in ``make formal-sva``, where the queue is
exercised by the L1 testbench instead. On a scratch copy whose head, read in
the cycle of its staged RAM write, came from the RAM instead of the second
bypass register, both staged proofs failed, and ``make test-l1`` stopped on
the queue's own head check. The ``rvm_l1_tags`` row comes from ``make formal FORMAL_PROOFS=rvm_l1_tags:sets4``
run alone. The whole run took 8 minutes 50 seconds and 2.0 cpu-minutes (121 s user and
system, ``/usr/bin/time``). The longest proof, the bounded starvation bound,
took 184 s of wall time at that load for 16 s of cpu. Within a ``make check`` at a load average of 35 to 44
(``JOBS=3``), the ``formal`` step took 138 s and its longest proof, the same
starvation bound, 74 s of wall time. Before the induction invariants,
``abc pdr`` took 489 s on ``write_burst`` and 541 s on ``rsp_2x4_d2_order`` at
a load of 30 to 40, against the same limit.

Unbounded ``abc pdr`` runs of the starvation bound, the write IDs and the
write responses were stopped undecided after 9 to 20 minutes, which is why
those three are bounded.

Starvation bound
----------------

The bound is checked on the first token. The wrapper counts the flits of the
same source and destination still ahead of it, and the token is at the head of
its queue from the later of two cycles: four cycles after it was presented
(the minimum latency) and the cycle after the previous flit of the same source
and destination left. The bound on the number of cycles it then waits for a
grant is ``(2^clog2(xbar_starve_limit) - 1) +
xbar_buf_depth * inputs``, which is 3 + 2 * 2 = 7 at the proved size. The
bound is proved only on a network whose outputs always sink. On the request
network it counts only the cycles in which the output holds a credit, and that
form is checked by ``make test-xbar`` and not by a proof.

Environment
-----------

The wrappers model the neighbours of each unit as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - environment
   * - ``rvm_fifo``
     - A refused push is held in simulation, as the FIFO's own check requires.
       The proofs allow any push.
   * - ``rvm_l1_queue``
     - Any push and any pop is allowed. A push into a full queue is refused.
   * - ``rvm_age_arb``
     - ``older`` is derived from free 2-bit waiting times, as in the
       crossbar allocator, so it is a strict order with ties.
   * - ``rvm_xbar_net``
     - Each source sends only with a credit. On the request network each
       slice holds at most ``OUT_CREDITS`` flits and returns one credit per
       flit at any later time.
   * - ``rvm_mem_port``
     - Slices hold a request until it is accepted, keep read bursts inside
       the line, use two write-back entries each and never reuse an entry
       before its write response. The memory accepts AR and AW at any time,
       accepts W only for a burst whose AW it has taken, returns R beats in
       any order across IDs but in order within one, and B only after the
       last W beat of the burst.
   * - ``rvm_maint``
     - One operation runs at a time and never with the reserved operation.
       An L1 reports drained only under the hold, and drained may fall
       again. A slice is busy from the cycle after
       ``sweep_start`` for one or more cycles and reports write-back errors
       only while busy.
   * - ``rvm_l1_tags``
     - The set of the pass in H is taken from the compared line whenever a
       pass moves from C, with or without a compare, as a shared pass does.
       Flash clears, carve-out changes and valid writes come at any time. In
       simulation, tag and valid writes are kept out of the shared ways, as
       the tags' own checks require.

Simulation of the concurrent forms
----------------------------------

``make formal-sva`` builds ``rvm_formal_tb`` with Verilator and runs it once
per seed (1, 2 and 3). The testbench instantiates every wrapper at the sizes
of the proofs (the memory port with four read IDs) and drives the free inputs
from ``$urandom``. A run lasts 200,000 cycles, reset is applied for 3 cycles
every 400 cycles, and the traffic level is drawn again at every reset. The
concurrent assertions of the wrappers and the RTL's own assertions are active.
The invariants of the k-induction proofs are checked there as concurrent
assertions too. A run fails on the first assertion that fails, and also when
a tagged item of the FIFO, either network or the memory port, or a delayed
winner of the four-input arbiter, never reached the end of its check, or when
no valid write of H was forwarded to the bits read in C.
``make formal-sva`` is a step of ``make check``.

Each concurrent form was shown to fail on a scratch copy of the RTL with one
planted fault. The copies were built with ``SYNTHESIS`` defined, so that the
RTL's own assertions were left out, and without the concurrent forms of the
induction invariants, so that only the property checks could fail. Each copy
ran seeds 1 to 3 and stopped at the first failure. The ``rvm_xbar_voq``,
``rvm_xbar_net``, ``rvm_xbar_alloc`` and ``rvm_age_arb`` rows were run on the
two-stage allocator that the registered-grant allocator replaced, and have not
been repeated on the new RTL.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - planted fault
     - first check that failed
   * - ``rvm_fifo``: the read pointer holds on a pop that meets a push
     - FIFO order and data (depth 3), with the memory-port checks switched to cover; with them on, the memory port's ARID check fails first, because its AR queue is that FIFO
   * - ``rvm_age_arb``: the older relation is reversed in the ranking
     - no requester older than the winner (four inputs)
   * - ``rvm_xbar_voq``: every arrival becomes a queue head
     - request-network order of the second token
   * - ``rvm_xbar_net``: outputs are always ready, ignoring their credit counters
     - request-network sink check (a flit only while the slice has room)
   * - ``rvm_xbar_voq``: the input credit returns at the pop instead of after the read
     - none in three seeds, see Limits
   * - ``rvm_mem_port``: a busy read ID 1 is issued again
     - ARID check
   * - ``rvm_mem_port``: the admission allows one sector over ``rd_sectors``
     - read-sector budget, four read IDs
   * - ``rvm_mem_port``: the response goes to the other slice
     - read routing (every response at the slice that asked)
   * - ``rvm_mem_port``: the response sector omits the beat count
     - tagged-request sectors (first, first + 1 and so on)
   * - ``rvm_mem_port``: WLAST on the first beat of every burst
     - W burst order and WLAST
   * - ``rvm_mem_port``: W data is taken from slice 0 for both slices
     - W burst order
   * - ``rvm_mem_port``: the slice bit of AWID is forced to 0
     - W burst order, which sees the wrong slice before the AWID check does
   * - ``rvm_mem_port``: a write response goes to the other slice
     - write-response check
   * - ``rvm_maint``: the hash may change while a slice still sweeps
     - hash change only while no slice sweeps
   * - ``rvm_l1_tags``: the valid write of H is not forwarded to the bits read in C
     - valid bits in H, seed 1 (built without ``SYNTHESIS``; the wrapper's check
       failed first). The proof fails too, and also on a copy whose flash
       clear is not forwarded.
   * - ``rvm_xbar_alloc``: the ranked heads are never loaded
     - starvation bound of the response network

Equivalent mutants
------------------

A mutant that no test can catch counts only when it is proved equivalent to
the design. ``dv/mutants/prove.py`` writes the mutated unit next to the
design's files, reads both sides with ``read_slang`` and runs one of three
checks on the unit alone.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - mode
     - check
     - rows
   * - default
     - eqy with its default matching, which pairs the registers of both sides
       by name and proves each partition between them with ``sby``
       (``smtbmc`` with yices, depth 2)
     - M26, M30
   * - ``--identical``
     - Yosys flattens and optimizes both sides, and the netlists must be the
       same apart from source locations
     - M20
   * - ``--sequential``
     - eqy with an ``sby`` strategy and ``abc pdr``, from the state that one
       cycle of reset leaves, with only the ports matched
     - M35

In the sequential mode each side runs ``async2sync``, ``dffunmap`` and
``sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w`` before eqy partitions it,
so every register carries its value after reset as its initial value.
Because no internal net is matched, each partition holds the registers of
both sides that its output depends on, and the strategy runs without
``xprop``, which would replace the initial values of the gate side with
arbitrary ones. ``abc pdr`` then proves the outputs equal in every cycle, for
every input sequence after that first cycle, with ``rst_n`` free. M35 presets
``all_drained`` of ``rvm_maint`` to 1 in reset. The flag is loaded from the
L1s in every cycle and read only in the drain state, at least two cycles after
a start, so the outputs never differ. The register matching of the default
mode compares the reset values themselves and cannot prove it. All nine
partitions of ``rvm_maint`` pass in about 11 s. The killed rows M31 and M34 of
the same unit fail the same run in the partition of ``errors``, M31 at step 2.

Equivalence of split units
--------------------------

``make formal-equiv`` proves that a unit split into smaller units behaves in
every cycle as the unit did before the split. A reference copy of the unit as
it was before the split, with every later change of its behaviour applied, is
kept in ``dv/formal`` under a name of its own (``rvm_l2_mshr_before``), and a
wrapper (``rvm_l2_mshr_equiv``) instantiates
either the copy or the present unit at a reduced size. eqy reads both sides
with ``read_slang`` and ``SYNTHESIS`` defined, flattens them and maps the RAM
models to registers.

Every register of the reference copy is paired with the register of the same
name in the unit that now holds it, and the wrapper's ports are paired with
each other. No other internal net is paired, because eqy cuts a net that has
two paired names on one side into two free inputs. One partition is made per
paired register or port, and each is proved with an ``sby`` strategy by
k-induction of depth 2. The pairs cover every register of both sides (compared
with the register lists of both netlists at both sizes), so the partitions together show
that every register and every output is computed alike from the same state,
and each register's reset value is part of its partition. Registers without
reset (RAM rows, data registers) are unknown on the reference side until they
are written, and with eqy's ``xprop`` an output bit is compared in every cycle
in which it does not depend on such an unknown value. The outputs are
therefore equal in every cycle after reset wherever the reference copy
defines them.

.. list-table::
   :header-rows: 1
   :widths: 20 22 18 16 24

   * - unit
     - reference copy
     - size
     - partitions
     - run
   * - ``rvm_l2_mshr`` (``rvm_l2_mshr_table``, ``rvm_l2_mshr_written``,
       ``rvm_l2_mshr_fill``)
     - ``rvm_l2_mshr_before``, from commit ``9b2afd9`` with the table's
       round-robin read issue, its lookup by the OR of the indices that hit
       and the stager's request hold applied
     - 2 MSHRs, 2 waiters, 2 sets, 2 ways (``rvm_l2_mshr_split``)
     - 150 of 150 proved
     - 331 s wall
   * - ``rvm_l2_mshr``, as above
     - as above
     - 4 MSHRs, 4 waiters, 2 sets, 2 ways (``rvm_l2_mshr_split4``)
     - 178 of 178 proved
     - 370 s wall

The slice never names an entry past the last one, so the wrapper drives
``cmd_index``, ``forward_index`` and ``rd_rsp.mshr`` with as many bits as
name an entry. A wider index would read past the entry arrays, where both
sides return unknown values. The two staged line slots (``line_data``) are
proved with bitwuzla, because yices did not finish them in 120 s. Every other
partition takes yices with a limit of 120 s. A partition that fails, times
out or ends undecided fails the target.

The first row is one ``make JOBS=2 formal-equiv FORMAL_EQUIV=rvm_l2_mshr_split``
and the second is taken from one ``make JOBS=2 formal-equiv``, which runs
both, on a machine shared with layout runs, simulations and a synthesis (load
average 13 to 28). Under the heavier load of that full run the ``line_data``
partition of the smaller proof did not finish within its 120 s, which fails
the target, so a run on a loaded machine may have to be repeated. About 70 s
of the smaller run is spent reading,
combining and partitioning the two sides, and its slowest partitions are
``line_data`` (about 120 s, most of it in the ``xprop`` step) and the line
buffer's ``last_data`` (about 70 s). At four to six minutes each run is too
long for ``make formal``, so ``make formal-equiv`` is a target of its own and
not a step of ``make check``.

On a scratch copy of ``rvm_l2_mshr_fill`` whose picker waited three cycles
instead of two before its take (``DrainCycles``), the run at two MSHRs failed
in 13 of its 147 partitions, those of the picker, the stager's registers and
``owned``.

Limits
------

* ``rvm_xbar`` itself is not in the proofs. Its routing of ``dst`` and
  ``port`` to an output index is covered only by the crossbar testbench.
* Every network proof uses input buffers of depth 2. A fault that needs three
  or more flits in one buffer cannot appear at that size. For example, a
  write-head error that lets an arrival become the head of a busy queue when
  another queue empties passes both ``make formal-sva`` and the proofs at
  depth 2, because the freed entry is not yet writable in that cycle.
* The starvation bound, the write IDs and the write responses are bounded
  proofs. A trace longer than the stated depth is not covered.
* The k-induction proofs rest on the invariants of the wrappers, which name
  registers of the RTL. A change of those registers makes the proofs fail
  until the invariants are restated, and never makes them pass unseen.
* The memory-port checks are safety properties, apart from the delay from the
  last R beat to the last read response. An ID that is never freed, or a
  request that is never issued, would stall the port without failing a proof.
* An input credit returned one cycle early (at the pop instead of after the
  buffer read) is not seen by the credit checks themselves, because the flit
  still counts as undelivered in that cycle. It breaks the count invariant
  (credits, valid entries and the credit in flight add up to
  ``xbar_buf_depth``), which the credit proofs and ``make formal-sva`` both
  check, so it fails there.
* A read ID that is freed early or twice is caught only when the port issues
  it again while the memory still has it outstanding.
* The memory model accepts W only after the burst's AW, which is a legal
  slave behaviour but not the only one.
* The read proofs use four read IDs and six sectors. The write proofs allow
  two write-back entries per slice, so at most four write bursts are owed at
  once.
* A failing proof whose trace touches an unused FIFO row at depth 3 ends as
  ERROR rather than FAIL, because the witness conversion of ``abc pdr``
  crashes on that row. Both count as failed.
* The sequential equivalence proof of a mutant starts from the register
  values that one cycle of reset leaves in Yosys. A unit whose reset takes
  more than one cycle to settle would need a longer reset sequence there.
* The split of the L2 MSHR unit is proved at two and at four MSHRs and
  waiters, with two sets and two ways. A difference that shows only with more
  entries, waiters, sets or ways is not covered.
* The move of the slice's own logic into ``rvm_l2_update``,
  ``rvm_l2_result``, ``rvm_l2_events`` and ``rvm_l2_drain`` has no
  equivalence proof. It rests on the simulation tests of the slice.
