Design rules
============

The behaviour at the ports rests on a few rules inside the L1, the slices and
the memory ports. They are collected here because each one closes a case in
which requests meet on one line, and the protocol models depend on them.

L1
--

Misses
   An L1 MSHR is open when it carries no no-install mark and its epoch equals
   the L1 epoch. Only an open MSHR takes new waiters and only an open MSHR
   installs its line. A closed MSHR still answers its own waiters from the
   fill buffer. A line can therefore have one open and several closed MSHRs.
   An MSHR takes up to eight waiters per sector, so its waiter list, kept in
   RAM and replayed in arrival order, holds up to 32. A load that would be the
   ninth waiter of any of its sectors closes the open MSHR and allocates a new
   one, because H cannot stall.

Stores and atomics
   A store or atomic marks every MSHR of its line no-install, because their
   fills were read before the write reached the L2. A store updates the
   resident sectors under its byte mask and an atomic invalidates the sector it
   touches. A store that covers part of a 32-bit word reads the word in D,
   merges it in R and writes it in the next cycle, so the two slots behind it
   are left empty.

Bypassing loads
   A DEV-scope, SYS-scope or uncached load takes an MSHR that is closed from
   the start, so it never installs.

No stall in H
   The coalescer emits a line request only when the H stage can finish it
   without a stall: a request-output slot and, for a load, a free MSHR, counting
   the requests already in T and H. A stall in H on a full MSHR file would block
   the install pass that frees an MSHR.

Forwarding
   Every tag, valid and MSHR change is made in H. A younger request reads it
   through the one H-to-T forwarding path. Installs, store updates, atomic
   invalidations and the valid clear of an acquire all take this path, and the
   acquire is sequenced through T and H as an invalidate operation. The MSHR
   line compare is made in T, and an MSHR that the pass in H allocates is
   compared with that pass's line instead of its old one.

Install
   Fill sectors collect in the fill buffer. When every requested sector has
   arrived, one pass installs them and frees the MSHR.

Parity refetch
   A load hit learns of a data parity error only in R. It is then queued for a
   retry, which misses in H, invalidates the line and reads it from the L2.
   Stores and atomics are not admitted while a load hit of their line is
   between T and R, and no new line request is admitted while a retry waits,
   so the refetch reaches the L2 ahead of every later write to the line. A
   retry that waits for a free MSHR lets completed MSHRs replay, because only
   a replay frees one.

Counting
   The per-warp write counter is incremented when the coalescer emits a write
   or atomic flit, and fences pass the coalescer in order, so a release also
   covers writes still waiting for credits in the L1. The per-warp read counter
   is decremented when the final beat of a load or atomic is presented at the
   SM port.

Fences
   A DEV or SYS release waits for both counters of its warp to reach zero. A
   DEV or SYS acquire waits for the read counter before it invalidates. A SYS
   acquire clears the valid bits and moves the epoch only after the last slice
   acknowledgment.

L2 slice
--------

Line order
   Requests to one line are processed in arrival order. A request that finds an
   older request to its line in the replay queue, in an MSHR, in the atomic
   pipeline, or waiting for an ECC correction or a partial-write merge to reach
   the array, waits behind it. A line with an operation in the atomic pipeline
   is never chosen as a victim.

Atomic unit
   The atomic unit keeps no sector beyond its read, execute and write pipeline,
   and writes every result back to the array.

Path to memory
   Every write toward memory passes through the write-back buffer. A second
   write to a line merges into its entry before the AW, or waits in the replay
   queue for the entry's write response. A miss that hits the buffer copies the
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

Maintenance and hash change
---------------------------

Neither is built. When they are, they follow these rules.

Maintenance
   When an operation starts, new SM requests are held until every L1 has sent
   the requests it accepted and every warp write counter is zero. Only then do
   the slice sweeps start.

Hash change
   Every SM request port is held and the L1s and the crossbar are drained
   before the sweep. Ports and slice inputs are released only after every slice
   has finished and the active hash has switched.
