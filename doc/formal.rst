Formal checks
=============

The formal checks prove, at small sizes, the properties of the crossbar, the
memory port and their building blocks that random simulation reaches least
often: ordering, nothing lost or duplicated, credit and ID conservation, and
progress within a bound. Every unit is checked unmodified. A wrapper module
``rvm_<unit>_formal`` in ``dv/formal`` instantiates it with a small
configuration, drives its inputs from free signals, keeps the reference
counters and tagged items, and states each property twice:

* as a one-expression ``assert property`` under ``FORMAL``, which SymbiYosys
  proves (``make formal``), and
* as a concurrent SVA assertion otherwise, which Verilator checks on random
  stimulus (``make formal-sva``).

The wrappers never constrain the unit with assumptions apart from reset. A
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

Proofs
------

Run times were measured by ``make formal`` with all proofs in parallel on this
machine (8 cores). ``abc pdr`` proofs are unbounded. ``abc bmc3`` runs are
bounded and checked every cycle from reset up to the stated depth.

.. list-table::
   :header-rows: 1
   :widths: 14 14 44 12 10 6

   * - unit
     - size
     - property
     - engine, depth
     - result
     - time
   * - ``rvm_fifo``
     - depth 4, 2 bits
     - ``count`` equals pushes minus pops and stays within ``DEPTH``;
       ``pop_valid`` and ``push_ready`` follow it; every entry leaves in
       push order with its data, exactly once
     - pdr, unbounded
     - passed
     - 9 s
   * - ``rvm_fifo``
     - depth 3, 2 bits
     - as above, with pointer wrap at a depth that is not a power of two
     - pdr, unbounded
     - passed
     - 4 s
   * - ``rvm_age_arb``
     - 4 requesters
     - at most one grant, only to a requester, some grant whenever there is a
       request; no requester older than the winner; a requester that no rival
       is older than is passed over by fewer than ``N`` advancing grants
     - pdr, unbounded
     - passed
     - 4 s
   * - ``rvm_age_arb``
     - 3 requesters
     - as above
     - pdr, unbounded
     - passed
     - 4 s
   * - ``rvm_xbar_net``
     - 2x4, buffer depth 2, outputs always sink
     - per source and destination order; no flit lost, duplicated or sent to
       another output
     - pdr, unbounded
     - passed
     - 215 s
   * - ``rvm_xbar_net``
     - 2x4, buffer depth 2
     - input credits: never more than ``xbar_buf_depth`` at a source, no
       credit before its flit has left the buffer, every credit back once the
       source's flits have all left
     - pdr, unbounded
     - passed
     - 40 s
   * - ``rvm_xbar_net``
     - 2x4, buffer depth 2, starve limit 4
     - a flit at the head of its queue leaves within 7 cycles
       (starvation bound, see below)
     - bmc3, depth 22
     - passed
     - 22 s
   * - ``rvm_xbar_net``
     - 2x2, buffer depth 2, 2 output credits
     - per source and destination order, as for the 2x4 network
     - bmc3, depth 12
     - passed
     - 38 s
   * - ``rvm_xbar_net``
     - 2x2, buffer depth 2, 2 output credits
     - input credits as above; a flit leaves an output only while the slice
       has room for it
     - pdr, unbounded
     - passed
     - 117 s
   * - ``rvm_mem_port``
     - 4 read IDs, 6 sectors
     - every ARID is below ``rd_ids`` and not outstanding at the memory;
       ARLEN is at most 3
     - pdr, unbounded
     - passed
     - 7 s
   * - ``rvm_mem_port``
     - 2 read IDs, 6 sectors
     - the sectors of reads between their AR and their RLAST beat never
       exceed ``rd_sectors``
     - pdr, unbounded
     - passed
     - 78 s
   * - ``rvm_mem_port``
     - 2 read IDs, 6 sectors
     - every read response goes to the slice that asked; the tagged request
       gets exactly ``beats + 1`` responses with sectors ``first``,
       ``first + 1`` and so on; its last response is at the slice at most two
       cycles after the last R beat
     - pdr, unbounded
     - passed
     - 213 s
   * - ``rvm_mem_port``
     - 2 write-back entries per slice
     - W beats come in AW order, every beat of one burst from one slice, with
       WLAST exactly on beat ``len``
     - pdr, unbounded
     - passed
     - 202 s
   * - ``rvm_mem_port``
     - 2 write-back entries per slice
     - every W beat of a slice follows the previous one of that slice, none
       lost or repeated
     - pdr, unbounded
     - passed
     - 23 s
   * - ``rvm_mem_port``
     - 2 write-back entries per slice
     - every AWID is ``{slice, entry}`` and not outstanding at the memory
     - bmc3, depth 13
     - passed
     - 39 s
   * - ``rvm_mem_port``
     - 2 write-back entries per slice
     - a write response goes to the slice that owns the ID, for an entry that
       slice has outstanding
     - bmc3, depth 14
     - passed
     - 25 s
   * - ``rvm_maint``
     - 2 SMs, 2 slices
     - the sweep starts once per operation, two cycles after every L1 was
       drained under the hold, with the command of the operation; no slice
       sweeps outside the hold; the hash changes only under the hold while no
       slice sweeps; done comes after the sweep, with the hold down and the
       hash of the operation
     - pdr, unbounded
     - passed
     - 7 s (run alone)

The whole ``make formal`` run took 3 minutes 35 seconds while the machine
carried other jobs (load average about 28 on 8 cores). An earlier run at a
lower load took 96 seconds, so the times above can vary by a factor of two or
more. Every proof has a limit of 540 seconds, and a proof that reaches it
counts as failed.

The request-network order has an unbounded task of its own
(``req_2x2_d2_order_unbounded``, ``abc pdr``), run by ``make formal-long``. It
is not part of ``make formal`` because it takes longer than the whole
ten-minute budget. Run directly with ``sby``, it passed once in 976 seconds
under a similar load. ``make formal-long`` itself has not been run.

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

Simulation of the concurrent forms
----------------------------------

``make formal-sva`` builds ``rvm_formal_tb`` with Verilator and runs it once
per seed (1, 2 and 3). The testbench instantiates every wrapper at the sizes
of the proofs (the memory port with four read IDs) and drives the free inputs
from ``$urandom``. A run lasts 200,000 cycles, reset is applied for 3 cycles
every 400 cycles, and the traffic level is drawn again at every reset. The
concurrent assertions of the wrappers and the RTL's own assertions are active.
A run fails on the first assertion that fails, and also when a tagged item of
the FIFO, either network or the memory port, or a delayed winner of the
four-input arbiter, never reached the end of its check.

Limits
------

* ``rvm_xbar`` itself is not in the proofs. Its routing of ``dst`` and
  ``port`` to an output index is covered only by the crossbar testbench.
* Every network proof uses input buffers of depth 2. A fault that needs three
  or more flits in one buffer cannot appear at that size. For example, a
  write-head error that lets an arrival become the head of a busy queue when
  another queue empties passes both ``make formal-sva`` and the proofs at
  depth 2, because the freed entry is not yet writable in that cycle.
* The starvation bound and the request-network order in ``make formal`` are
  bounded proofs. A trace longer than the stated depth is not covered.
* The read budget is proved with two read IDs. With four, ``abc pdr`` did not
  finish within 40 minutes. The four-ID port is checked against the budget
  only by ``make formal-sva``.
* The memory-port checks are safety properties, apart from the delay from the
  last R beat to the last read response. An ID that is never freed, or a
  request that is never issued, would stall the port without failing a proof.
* A read ID that is freed early or twice is caught only when the port issues
  it again while the memory still has it outstanding.
* The memory model accepts W only after the burst's AW, which is a legal
  slave behaviour but not the only one.
* The read-routing proof uses two read IDs and the other read proof four. The
  write proofs allow two write-back entries per slice, so at most four write
  bursts are owed at once.
* A failing proof whose trace touches an unused FIFO row at depth 3 ends as
  ERROR rather than FAIL, because the witness conversion of ``abc pdr``
  crashes on that row. Both count as failed.
