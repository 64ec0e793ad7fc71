Ruvuma-MSS interface specification
==================================

Ruvuma-MSS is the memory subsystem of a GPU with ``CFG.num_sms`` streaming
multiprocessors (SMs). Each SM has its own L1 that also holds the SM's shared
memory. A crossbar connects the L1s to ``CFG.num_slices`` L2 slices, and every
two slices share one AXI4 memory port. An APB4 slave holds the mode, error and
interrupt registers. The whole subsystem runs on one clock and one reset.

The SM sees a scoped release-consistency memory model. The L1 is the point of
coherence at workgroup scope, the L2 at device scope and memory at system scope.
L1s are write-through and never snooped, so a device-scope acquire clears the
L1 and a device-scope release waits until the L2 has acknowledged every earlier
write of the warp. System scope works the same way one level down for lines that
requests mark as system-shared.

This document specifies everything that can be observed at the top-level ports
and registers of ``rvm_mss``.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - parameter
     - default
     - meaning
   * - ``CFG``
     - ``rvm_pkg::RVM_CFG_DEFAULT``
     - configuration struct ``rvm_cfg_t``, sizes every unit
   * - ``sm_req_t``
     - ``rvm_pkg::rvm_sm_req_t``
     - SM request struct
   * - ``sm_rsp_t``
     - ``rvm_pkg::rvm_sm_rsp_t``
     - SM response beat struct

The configuration fields that can be observed at the ports are these.

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 52

   * - field
     - default
     - small
     - effect at the ports
   * - ``num_sms``
     - 16
     - 2
     - number of SM request and response ports
   * - ``num_slices``
     - 16
     - 2
     - number of L2 slices, a power of two
   * - ``num_ports``
     - 8
     - 1
     - number of AXI4 ports, ``num_slices / 2``
   * - ``num_lanes``
     - 32
     - 32
     - lanes per request
   * - ``num_warps``
     - 48
     - 48
     - valid warp numbers are 0 to ``num_warps - 1``
   * - ``l1_ways``, ``l1_sets``
     - 4, 256
     - 4, 256
     - L1 array of ``l1_ways`` ways of ``l1_sets * 128`` bytes (32 KiB each)
   * - ``l2_sets``
     - 128
     - 128
     - sets per slice, also the length of the tag sweep after reset
   * - ``rd_sectors``
     - 160
     - 160
     - read sectors outstanding per AXI port
   * - ``rd_ids``
     - 64
     - 64
     - ARID values per AXI port
   * - ``wr_ids``
     - 32
     - 32
     - AWID values per AXI port (two slices of 16 write-back entries)
   * - ``err_queue_depth``
     - 16
     - 16
     - entries of the error-record queue

Ports
-----

Every port is synchronous to ``clk``. Arrays indexed by SM, port or slice use
the unpacked dimension, element 0 first.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - port
     - dir
     - type
     - description
   * - ``clk``
     - in
     - ``logic``
     - clock, 360 MHz
   * - ``rst_n``
     - in
     - ``logic``
     - asynchronous reset, active low
   * - ``sm_req_valid``
     - in
     - ``[num_sms]``
     - request valid per SM
   * - ``sm_req_ready``
     - out
     - ``[num_sms]``
     - request ready per SM
   * - ``sm_req``
     - in
     - ``sm_req_t [num_sms]``
     - request per SM
   * - ``sm_rsp_valid``
     - out
     - ``[num_sms]``
     - response beat valid per SM
   * - ``sm_rsp_ready``
     - in
     - ``[num_sms]``
     - response beat ready per SM
   * - ``sm_rsp``
     - out
     - ``sm_rsp_t [num_sms]``
     - response beat per SM
   * - ``axi_aw_valid``, ``axi_aw_ready``, ``axi_aw``
     - out, in, out
     - ``rvm_axi_aw_t [num_ports]``
     - AXI4 write address channel per port
   * - ``axi_w_valid``, ``axi_w_ready``, ``axi_w``
     - out, in, out
     - ``rvm_axi_w_t [num_ports]``
     - AXI4 write data channel per port
   * - ``axi_b_valid``, ``axi_b_ready``, ``axi_b``
     - in, out, in
     - ``rvm_axi_b_t [num_ports]``
     - AXI4 write response channel per port
   * - ``axi_ar_valid``, ``axi_ar_ready``, ``axi_ar``
     - out, in, out
     - ``rvm_axi_ar_t [num_ports]``
     - AXI4 read address channel per port
   * - ``axi_r_valid``, ``axi_r_ready``, ``axi_r``
     - in, out, in
     - ``rvm_axi_r_t [num_ports]``
     - AXI4 read data channel per port
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - ``logic``
     - APB4 select, enable and direction
   * - ``apb_paddr``
     - in
     - ``[11:0]``
     - APB4 byte address
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - ``[31:0]``, ``[3:0]``, ``[2:0]``
     - APB4 write data, strobes and protection (``apb_pprot`` is ignored)
   * - ``apb_pready``, ``apb_prdata``, ``apb_pslverr``
     - out
     - ``logic``, ``[31:0]``, ``logic``
     - APB4 ready, read data and error
   * - ``irq``
     - out
     - ``logic``
     - level interrupt, high while any enabled interrupt status bit is set

The AXI4 structs carry only the signals listed under `AXI4 master`_. The
integrator ties the other AXI4 signals (AxLOCK normal, AxCACHE, AxPROT, AxQOS,
AxREGION and the unused user fields) to the values the system needs.

SM request and response
-----------------------

A request is one warp instruction of 32 lanes. Each SM port carries requests
from every warp of that SM, and the SM may keep many requests of one warp
outstanding. The ports of different SMs are independent, and their requests are
ordered only as the memory model states. Every request gets exactly one
response, made of one or more beats.

Request fields
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - field
     - bits
     - meaning
   * - ``warp``
     - 6
     - issuing warp, 0 to ``num_warps - 1``
   * - ``tag``
     - 8
     - copied unchanged into every beat of the response
   * - ``op``
     - 3
     - ``RVM_OP_LOAD`` 0, ``RVM_OP_STORE`` 1, ``RVM_OP_ATOMIC`` 2,
       ``RVM_OP_FENCE`` 3, codes 4 to 7 reserved
   * - ``space``
     - 1
     - ``RVM_SPACE_GLOBAL`` 0, ``RVM_SPACE_SHARED`` 1
   * - ``size``
     - 2
     - access size of every lane: 1, 2, 4 or 8 bytes (codes 0 to 3)
   * - ``scope``
     - 2
     - ``RVM_SCOPE_WG`` 0, ``RVM_SCOPE_DEV`` 1, ``RVM_SCOPE_SYS`` 2, code 3
       reserved
   * - ``policy``
     - 2
     - ``RVM_POL_NORMAL`` 0, ``RVM_POL_STREAM`` 1, ``RVM_POL_UNCACHED`` 2,
       code 3 reserved
   * - ``sys_shared``
     - 1
     - the addressed lines belong to a system-shared page
   * - ``amo``
     - 4
     - atomic operation (see `Atomics`_), codes 11 to 15 reserved
   * - ``sem``
     - 2
     - fence semantics: ``RVM_SEM_ACQUIRE`` 0, ``RVM_SEM_RELEASE`` 1,
       ``RVM_SEM_ACQ_REL`` 2, code 3 reserved
   * - ``lane_mask``
     - 32
     - active lanes, bit *i* for lane *i*
   * - ``lane[i].addr``
     - 40
     - global byte address, or shared-memory byte offset in bits 16:0
   * - ``lane[i].data``
     - 64
     - store data or atomic operand, low ``size`` bytes used
   * - ``lane[i].compare``
     - 64
     - compare value of a compare-and-swap, low ``size`` bytes used

The fields used by each operation are these. A field that an operation does not
use is ignored, and so is every lane outside ``lane_mask``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - op
     - fields used
   * - load
     - ``warp``, ``tag``, ``space``, ``size``, ``scope``, ``policy``,
       ``sys_shared``, ``lane_mask``, ``addr``
   * - store
     - as a load, and ``data``
   * - atomic
     - as a load, and ``amo``, ``data``, ``compare``
   * - fence
     - ``warp``, ``tag``, ``scope``, ``sem``

Response fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - field
     - bits
     - meaning
   * - ``beat_valid``
     - 1
     - the fields from ``warp`` to ``lane_data`` carry a beat
   * - ``warp``
     - 6
     - ``warp`` of the request
   * - ``tag``
     - 8
     - ``tag`` of the request
   * - ``last``
     - 1
     - set on the final beat of the response and on no other
   * - ``status``
     - 4
     - request status, ``rvm_err_e``
   * - ``lane_mask``
     - 32
     - lanes answered by this beat
   * - ``lane_err[i]``
     - 4
     - error code of lane *i*, ``rvm_err_e``, ``RVM_ERR_NONE`` outside
       ``lane_mask``
   * - ``lane_data[i]``
     - 64
     - data of lane *i*, 0 outside ``lane_mask`` and for a store lane
   * - ``fence_done[w]``
     - 48
     - the open fence of warp *w* completes with this transfer
   * - ``fence_error[w]``
     - 48
     - status of that completion: set for ``RVM_ERR_WRITE``, clear for
       ``RVM_ERR_NONE``, 0 where ``fence_done`` is clear

A transfer carries a beat, a set of fence completions, or both, and
``sm_rsp_valid`` is high only when it carries at least one of them. Fence
completions travel in their own field so that any number of warps complete
together and never wait behind load data. The completion of an accepted fence
is never a beat. A fence rejected as malformed is answered by a beat, as every
other malformed request is, and never appears in ``fence_done``.

Handshake and beats
~~~~~~~~~~~~~~~~~~~

Both ports use a valid/ready handshake. A transfer takes place in a cycle in
which valid and ready are both high. Once valid is high, the sender holds it
and the payload unchanged until the transfer. The subsystem obeys this on
``sm_rsp`` and the SM must obey it on ``sm_req``. ``sm_req_ready`` may be low
in any cycle, and the SM may hold ``sm_rsp_ready`` low for any time. An SM
that holds its response port back can stall only its own request port. Every
other SM keeps being served, except during a maintenance operation, which waits
until every L1 has sent the requests it accepted. An L1 cannot do so while its
SM holds its responses back, so the operation, and the requests that every SM
presents meanwhile, wait until that SM takes its responses.

``sm_req_ready`` can depend on ``sm_req`` in the same cycle (its ``op`` and,
for a fence, the fields that make it malformed), because a fence is accepted
while line requests of other warps, or a malformed fence, are held up. The SM
must therefore not derive ``sm_req_valid`` or ``sm_req`` from
``sm_req_ready``. Once a malformed fence is accepted, the port takes no
request other than a well-formed fence until the malformed fence has entered
the L1 pipeline.

Fence completions that become ready while a transfer is stalled wait for the
next transfer, because the payload of a stalled transfer does not change.

The response rules are:

* The beats of one request answer disjoint sets of lanes, and together they
  answer exactly the request's ``lane_mask``. Every beat except the final one
  answers at least one lane.
* The final beat of a request, in time, carries ``last``. A request with an
  empty ``lane_mask`` and every malformed fence gets exactly one beat, with
  ``lane_mask`` 0. An accepted fence gets no beat.
* The beats of one request may arrive in any lane order, and beats of
  different requests may interleave. Responses to different requests, also of
  one warp, may return in any order, except that a device-scope or
  system-scope acquire is answered after the final beat of every earlier load
  and atomic of its warp.
* ``status`` is ``RVM_ERR_NONE`` on every beat of a load, store or atomic,
  except for a request rejected as malformed, whose single beat carries
  ``RVM_ERR_MALFORMED``. A fence's status is described under `Fences`_.
* The data of a lane with an error code is unspecified.

Lane errors
~~~~~~~~~~~

The L1 checks every request when it accepts it. A lane that fails a check is
answered with its error code, takes no further part, and never changes memory.
The other lanes proceed. Every request with at least one lane that failed a
check, and every malformed request, leaves exactly one error record (see
`Error records`_).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - code
     - condition
   * - ``RVM_ERR_MALFORMED`` 5
     - every lane, and the request status: reserved ``op``, reserved
       ``scope``, reserved ``policy`` on a load, store or atomic, reserved
       ``sem`` on a fence, ``warp`` not below ``num_warps``, or a request from
       a warp whose fence is still open
   * - ``RVM_ERR_ATOMIC`` 3
     - atomic to shared memory, atomic of size 1 or 2, ``FADD`` of size 8,
       reserved ``amo``
   * - ``RVM_ERR_MISALIGN`` 2
     - address not a multiple of the access size (any operation)
   * - ``RVM_ERR_SHARED`` 4
     - shared offset plus size past the shared window, or ``addr`` bits 39:17
       not zero
   * - ``RVM_ERR_APERTURE`` 1
     - first or last byte of a global access outside the aperture
   * - ``RVM_ERR_DATA`` 6
     - uncorrectable data: L2 double-bit ECC error, poisoned L2 sector, AXI
       SLVERR or DECERR or RUSER poison on the fill of the sector, L1
       shared-memory parity error
   * - ``RVM_ERR_WRITE`` 7
     - fence status only: the warp's sticky write error

When several checks fail on one lane, the code is the first in the order
MALFORMED, ATOMIC, MISALIGN, then SHARED or APERTURE (these two never meet,
because they apply to different spaces). ``RVM_ERR_DATA`` is found after the
checks and only on lanes that passed them.

Loads and stores
~~~~~~~~~~~~~~~~

A load lane returns its ``size`` bytes zero-extended in the low bytes of
``lane_data``. A store lane writes the low ``size`` bytes of ``lane.data``.
When two lanes of one store write the same byte, the higher-numbered lane
wins. Lanes of one load that read the same byte read the same value.

A store is answered once all of its line requests have left the L1, which is
before the L2 has performed it. Errors that the L2 or memory report for a store
set the warp's sticky write error, which the warp sees as the status of its
next device-scope or system-scope release.

Where a global access is performed depends on its scope and policy.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - access
     - L1
     - L2
   * - load, scope WG, policy NORMAL
     - hit, or allocate on a miss
     - hit, or allocate on a miss (most recent)
   * - load, scope WG, policy STREAM
     - hit, or allocate as next victim
     - hit, or allocate as least recent
   * - load, scope DEV or SYS, or policy UNCACHED
     - neither hit nor allocate
     - as the policy, UNCACHED hits but never allocates
   * - load, scope SYS, ``sys_shared`` 1
     - neither hit nor allocate
     - memory, merged with the subsystem's own writes still in flight, the L2
       line neither allocated nor updated
   * - store
     - update resident sectors under the byte mask, never allocate
     - as the policy, ``sys_shared`` lines also written to memory
   * - atomic
     - bypass, invalidate a resident sector it touches
     - performed in the L2

The scope of a store does not change where it is performed. Every store
reaches the L2, and a store to a system-shared line also reaches memory before
it is acknowledged. A line of a system-shared page is never dirty in the L2.

A load that misses in the L2 while every way of its set is held by a pending
miss, a read-modify-write or an atomic is read from memory without allocating.

Atomics
~~~~~~~

Atomics are performed in the L2 whatever their scope. Each lane returns the old
value of its word. Lanes of one request that address the same word are
performed in lane order, lowest first, each returning the value left by the one
before. Lanes of other requests to the word may be performed between them. An
atomic to a system-shared line is performed in the L2 and written through to
memory, whatever its scope, so it is atomic only among the SMs. Its response
returns after the AXI write response, because the response is also the
acknowledgment that a release waits for.

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

   * - code
     - ``amo``
     - sizes
     - new value
   * - 0
     - ``RVM_AMO_ADD``
     - 4, 8
     - old + data, modulo 2^32 or 2^64
   * - 1, 2
     - ``RVM_AMO_SMIN``, ``SMAX``
     - 4, 8
     - signed minimum or maximum of old and data
   * - 3, 4
     - ``RVM_AMO_UMIN``, ``UMAX``
     - 4, 8
     - unsigned minimum or maximum of old and data
   * - 5, 6, 7
     - ``RVM_AMO_AND``, ``OR``, ``XOR``
     - 4, 8
     - bitwise operation of old and data
   * - 8
     - ``RVM_AMO_EXCH``
     - 4, 8
     - data
   * - 9
     - ``RVM_AMO_CAS``
     - 4, 8
     - data if old equals compare, otherwise old
   * - 10
     - ``RVM_AMO_FADD``
     - 4
     - IEEE 754 binary32 old + data, round to nearest even, subnormal inputs
       and results kept, every NaN result is 0x7FC00000

A 4-byte atomic returns the old value zero-extended to 64 bits. An atomic lane
answered with ``RVM_ERR_DATA`` leaves its word either unchanged or updated, and
a word of a poisoned sector stays poisoned.

Fences
~~~~~~

A fence orders the warp's memory accesses as described under `Memory model`_.
After a fence the warp must issue nothing until the fence's response has
returned. A fence is open from the cycle its request is accepted through the
cycle its response is transferred, and a request of the warp accepted in that
time is malformed on every lane. A fence waits in the L1 for the earlier
requests of its own warp to enter the L1 pipeline, but it passes requests of
other warps that are still waiting, so its response can overtake theirs. Every
completion step in the table below follows that wait.

.. list-table::
   :header-rows: 1
   :widths: 20 42 38

   * - fence
     - action
     - completes when
   * - release, WG
     - none
     - at once
   * - release, DEV or SYS
     - wait until every earlier store and atomic of the warp is acknowledged
       and every earlier load and atomic of the warp has returned its value
     - the warp has no write or read outstanding
   * - acquire, WG
     - none
     - at once
   * - acquire, DEV
     - wait until every earlier load and atomic of the warp has returned its
       value, then clear every L1 valid bit and close every L1 miss to
       merging and installing
     - the cycle after the clear
   * - acquire, SYS
     - wait as for DEV, then send a system invalidation to every slice, wait
       for every slice's acknowledgment, then clear the L1 as for DEV
     - the cycle after the clear
   * - acq_rel
     - the release, then the acquire, of the fence's scope
     - both done

A store or atomic is acknowledged once every later access to its line in the
L2 will see it. For a line of a system-shared page that is after the AXI write
response. An acquire that waited for the warp's earlier loads cannot be
overtaken by a flag load still in flight. The system acquire clears the L1
only after the last slice acknowledgment because another warp's miss may bring
a stale system-shared line into the L1 while the slices sweep.

Only one system invalidation per L1 is in flight to the slices. Further
system acquires of that SM wait and are served one system invalidation at a
time, in no set order among the warps.

A load or atomic has returned its value when its final beat is presented at the
SM response port. A DEV or SYS fence, a release too, completes in a later
transfer than the final beats of its warp's earlier loads and atomics. The
response to a device-scope or system-scope release comes at most 12 cycles
after the later of the last acknowledgment of the warp's writes reaching that
SM's L1 and the return of the warp's last earlier load or atomic, provided
``sm_rsp_ready`` is high. The bound holds however many warps of the SM complete
in the same cycle and whatever requests of other warps wait in the L1. A
release waits for earlier loads so that a load cannot return a value that
another SM wrote after it had synchronized with the release.

Fence status:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - status
     - when
   * - ``RVM_ERR_MALFORMED``
     - reserved ``scope`` or ``sem``, ``warp`` out of range, or an open fence
       of the same warp
   * - ``RVM_ERR_WRITE``
     - DEV or SYS release or acq_rel, and an acknowledgment with an error
       reached the warp since its previous DEV or SYS release, which this
       fence clears
   * - ``RVM_ERR_NONE``
     - otherwise

A WG release neither reports nor clears the sticky write error.

Memory model
------------

The model is stated per byte. Requests of one warp are in program order, the
order in which the SM port accepted them. A store lane writes bytes, a load
lane reads bytes, and an atomic lane reads and then writes the bytes of its
word in one step.

Ordering
~~~~~~~~

*Scope inclusion.* Workgroup scope contains the warps of one SM. Device and
system scope contain every warp of the subsystem.

*Same-address order.* Two accesses of one warp to a common byte take effect in
program order. This holds across loads, stores and atomics, across scopes and
policies, and within one request as stated for stores and atomics above.

*Fence instants.* A DEV or SYS fence takes effect at one instant between the
cycle it is accepted and the cycle its response is transferred. An acq_rel
fence has a release instant followed by an acquire instant. A WG fence takes
effect once the earlier requests of its warp have entered the L1 pipeline, so
WG fences of different warps of one SM may take effect in another order than
the one in which the SM port accepted them.

*Synchronization.* A release fence F of warp P synchronizes with an acquire
fence G of another warp Q when the smaller of the two fence scopes contains
both P and Q and either of these holds:

* A store or atomic W follows F in P's program order, a load or atomic R
  precedes G in Q's program order, and R returns the value written by W for
  the bytes it reads. R may also return the value of an atomic that follows W
  in the order of that byte's writes with only atomics between them.
* F takes effect before G. This holds whenever F's response was transferred
  before G was accepted. Of two acq_rel fences whose common scope contains both
  warps, one always synchronizes with the other.

An acq_rel fence acts as a release and an acquire.

*Happens-before* is the smallest transitive order that contains same-address
order, and that orders every access before F in P's program order before every
access after G in Q's program order whenever F synchronizes with G.

*Visibility on other SMs.* A WG release does not wait for the L2, and a DEV
or SYS release waits only for its own warp's accesses. An access X of warp P
is therefore *ordered before* an access Y when X happens before Y and, if Y
belongs to a warp on another SM and X or Y is a write, P issues a DEV or SYS
release F after X in program order from which a happens-before chain leads to
Y. For example, when warp A has observed a write of warp C on its own SM
through WG fences, a DEV release of A does not carry C's write to other SMs.
Between two accesses of one SM, ordered before is the same as happens before.

Values
~~~~~~

Each atomic and store lane to a byte is performed at one point in a single
order of the writes to that byte, and this order is consistent with ordered
before. An atomic returns the value of the write just before it in that
order, or the initial memory value.

A load is *synchronized* when every write of another warp to the bytes it reads
is ordered before it or after it. A synchronized load returns exactly the value
of the latest write ordered before it, or the initial memory value if there is
none.

Any other load is *racy*. A racy load may return, for each byte, any value in
its window. The window holds every write to that byte except the writes that
the load is ordered before and the writes that are ordered before another
write that is ordered before the load. The initial value is in the window when
no write is ordered before the load. Two racy loads, also of one warp, may
observe the writes to a byte in different orders. For example, a DEV-scope
load may return a newer value than a later WG-scope load of the same warp that
hits an older copy in the L1. A load may also return a store of another SM that
reached the slice after it, when both meet in one L2 miss, because the fill
answers every waiter with the merged bytes.

A program that synchronizes across SMs must use device or system scope on both
fences. A WG-scope flag load can keep hitting an old L1 copy, so a warp that
spins on a flag written by another SM should use a DEV-scope or SYS-scope load
or an atomic.

Shared memory follows the same rules, with the warps of one SM only. Its
accesses are ordered between warps by WG fences.

System scope and memory
~~~~~~~~~~~~~~~~~~~~~~~

The AXI memory behind the ports can be written and read by other agents. Only
lines of system-shared pages are coherent with them.

* A store to a system-shared line is written to memory before its
  acknowledgment, so a SYS-scope release makes every earlier such store of the
  warp visible in memory.
* An atomic to a system-shared line, of any scope, is performed in the L2 and
  its new value is written to memory under the byte mask of the words it
  changed. The atomic is answered after that write's final AXI response, so
  its old value returns only once memory holds the new one. It is atomic only
  among the SMs, because another agent can write memory between the L2 read
  and the write. The line stays clean in the L2.
* When that write fails three times, the atomic still returns its old values
  with their own status, and the failure reaches the warp as for a
  system-shared store: its next DEV or SYS release reports ``RVM_ERR_WRITE``.
  The L2 keeps the new value and memory keeps the old bytes until the next
  SYS acquire invalidates the line.
* A SYS-scope load of a system-shared line reads memory, merged with the
  subsystem's own writes to that line that are still in flight.
* A SYS-scope acquire invalidates every system-shared line in the L2 and
  clears the L1, so later loads of any scope read such lines from memory.
* Lines that are not system-shared are coherent among the SMs at the L2. Their
  stores reach memory only when the L2 evicts the line. Other agents must not
  write such lines in memory, because the L2 may hold an older copy.

``sys_shared`` is an attribute of the page. Every access to one 128 B line
must carry the same ``sys_shared`` value. If it does not, the values returned
for that line are unspecified. Other lines are not affected and every request
is still answered. ``policy`` only changes allocation and never a returned
value.

Shared memory and carve-out
---------------------------

The L1 array of an SM has ``l1_ways`` ways of 32 KiB. The carve-out gives the
first ``c`` ways to the cache and the rest to shared memory. ``c`` is the
``WAYS`` field of the SM's ``CARVE`` register.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``WAYS``
     - L1 cache
     - shared window
   * - 0
     - none, every global load is answered from the L2
     - 128 KiB
   * - 1
     - 32 KiB
     - 96 KiB
   * - 2
     - 64 KiB
     - 64 KiB
   * - 3
     - 96 KiB
     - 32 KiB
   * - 4 (reset)
     - 128 KiB
     - none, every shared access fails with ``RVM_ERR_SHARED``

A shared-memory lane addresses byte offset ``addr[16:0]`` of the SM's window.
The access must lie inside ``(l1_ways - c) * 32 KiB`` and ``addr[39:17]`` must
be zero. Shared memory has no atomics. Bank conflicts only cost time. The
contents of shared memory are unspecified after reset and after every apply on
that SM, also one that writes the unchanged value and one that only an aperture
write raised. A load lane that reads a 32-bit word with a byte not written
since then returns an unspecified value and may be answered with
``RVM_ERR_DATA`` (with a ``SHM_PARITY`` record), because the parity of such a
word is unspecified too. A load lane whose words were fully written since then
gets ``RVM_ERR_DATA`` only for a real parity error. A store lane to shared
memory is never answered with an error other than the request checks.

A write to ``CARVE_i`` changes the shadow and raises the apply request of SM
*i*. The L1 of SM *i* then stops accepting requests, waits until every request
it accepted has been answered and every write acknowledged, takes every shadow
value that applies to it (its ``WAYS`` and the aperture), clears its L1 valid
bits and accepts requests again. The change thus happens at one point in the
stream of requests accepted by SM *i*, at or after the write. Every request
accepted after ``CARVE_i.PENDING`` reads 0 uses the new value. Other SMs are
not held. Global data is not affected because the L1 holds no dirty data.

Aperture
--------

A global access is inside the aperture when its first and its last byte lie in
``[BASE * 4096, LIMIT * 4096 + 4095]``. The aperture is set in 4 KiB units by
``APERTURE_BASE`` and ``APERTURE_LIMIT``, and at reset it covers the whole
40-bit space. If ``BASE`` is above ``LIMIT`` every global access fails with
``RVM_ERR_APERTURE``. A write to either register raises the apply request of
every SM, and each SM changes to the new aperture at its own drain, as for the
carve-out.

Address mapping
---------------

A line address is ``line = addr[39:7]``. With ``s = log2(num_slices)`` and
``t = log2(l2_sets)``, hash 0 takes the slice as the low ``s`` bits of
``line[3:0] ^ line[s+t+3:s+t]``, and hash 1 also XORs ``line[s+t+7:s+t+4]``
and ``line[s+t+11:s+t+8]`` into it. At the default sizes the two hashes are:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - hash
     - slice
   * - 0
     - ``addr[10:7] ^ addr[21:18]``
   * - 1
     - ``addr[10:7] ^ addr[21:18] ^ addr[25:22] ^ addr[29:26]``

The active hash is ``HASH.ACTIVE``, 0 after reset. A new hash is made active
only by a maintenance operation (see `Maintenance`_). Slices ``2k`` and
``2k+1`` use AXI port ``k``. Every port addresses the same memory with the
untranslated byte address, and all traffic of one line appears on one port.

AXI4 master
-----------

Each port is an AXI4 master with a 256-bit data bus. Every burst covers 1 to 4
contiguous 32 B sectors of one line.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - signal
     - value
   * - AxADDR
     - line address times 128 plus first sector times 32
   * - AxLEN
     - beats minus 1, 0 to 3
   * - AxSIZE
     - 5 (32 bytes)
   * - AxBURST
     - 1 (INCR), no burst crosses a 128 B boundary
   * - ARID
     - 0 to ``rd_ids - 1``, unique among the reads outstanding on the port
   * - AWID
     - bit 4 is bit 0 of the slice number, bits 3:0 the write-back entry,
       higher bits 0, unique among the writes outstanding on the port
   * - WSTRB
     - bytes to write, a beat may have no strobe set
   * - WUSER (``w.user``)
     - 1 when the beat's sector is poisoned
   * - WLAST
     - set on the final beat of the burst
   * - RREADY, BREADY
     - high in every cycle outside reset

Reads:

* A read is issued only while the sectors of the port's outstanding reads plus
  its own beats stay within ``rd_sectors`` (160). A read is outstanding from
  its AR transfer until its RLAST beat.
* R beats may arrive in any order across IDs and must be in order within a
  burst. The memory sends R beats only for an ID with a read outstanding, and
  RLAST is set on beat ARLEN + 1 of the burst and on no other.
* RRESP SLVERR or DECERR, and RUSER 1, fail the sector of that beat only.
  The memory must not answer EXOKAY, because the subsystem issues no
  exclusive access.

Writes:

* At most ``wr_ids`` writes are outstanding per port. W beats follow the AW
  order, and W may lead, match or follow its AW as AXI4 allows.
* Two writes to one line are never outstanding together on the subsystem's
  ports. A write is outstanding from its AW transfer until its B transfer.
* The memory sends a B only for an AWID with a write outstanding, and it
  must not answer EXOKAY.
* A write answered with SLVERR or DECERR is issued again with the
  same address, data, strobes and poison, up to two more times. The retry may
  reuse the AWID.
* A read of a line may be issued while a write to the line is outstanding.
  The read's data for the bytes of that write is never used, so the memory may
  return either the old or the new bytes.

Every write toward memory passes through the write-back buffer of its slice,
which holds at most one write per line. A write-back of an evicted or
maintained line, the bytes of a failed fill and the write of a system-shared
atomic are closed when they enter the buffer. The write of a store
(system-shared, or uncached and missing in the L2) stays open, and a later
store to the line merges into it: its bytes join the write under their
strobes, a later byte replaces an earlier one, and its poison joins per sector
(a full-sector store clears it). A system-shared atomic to a present sector
of the line merges as well, with the bytes of the words it changes, and closes
the write. The write closes 16 cycles after the slice has performed the store
that opened it, or earlier, once four stores wait for its response.

A store or atomic that finds the line's write closed waits until the B of that
write and then opens a new write, and so does an atomic to a line that is not
system-shared. A closed write is sent in round-robin order among the closed
writes of its slice, so once it holds all its data at most 16 bursts of other
writes of the slice go ahead of its AW. Which of the two outcomes occurs near
the close is not specified, but memory receives exactly the stored bytes, with
the strobes of the stores and atomics the burst carries, in their order. The
stores of a burst are acknowledged after its final B, and an atomic it carries
is answered after them.

The subsystem expects the memory to keep one poison flag per 32 B sector. A
beat with WUSER 1 sets it. A beat with WUSER 0 and all 32 strobes set clears
it, and a beat with fewer strobes keeps it. A read beat of a poisoned sector
returns RUSER 1.

APB4 slave
----------

The APB4 slave has no wait states. ``apb_pready`` is low during reset and high
in every cycle from the first cycle after reset, so a transfer whose access
phase falls in the first cycle after reset completes in that cycle. A write
takes effect at the clock edge that completes the transfer. A read returns the
value the register held before that edge.

``apb_pslverr`` is set, and the transfer has no effect, for:

* an address that no register occupies, including absent registers,
* a write to a read-only register,
* a write with ``apb_pstrb`` other than 0xF,
* a write of a ``CARVE_i.WAYS`` value above ``l1_ways``.

``apb_paddr[1:0]`` is ignored. ``apb_prdata`` is 0 for a transfer with
``apb_pslverr`` and for every write.

The requester must follow the APB4 transfer sequence. ``apb_penable`` is high
only in the cycle after a setup phase (``apb_psel`` high, ``apb_penable`` low)
and in the cycles after an access phase that met ``apb_pready`` low.
``apb_psel`` and ``apb_penable`` stay high until ``apb_pready``, and
``apb_paddr``, ``apb_pwrite``, and for a write ``apb_pwdata`` and
``apb_pstrb``, keep their setup-phase values to the end of the access phase.

Register map
------------

Access types: RO read-only, RW read and write, W1C write 1 to clear, RC read
has a side effect, WC any write clears. Bits not listed read 0 and ignore
writes.

.. list-table::
   :header-rows: 1
   :widths: 14 22 10 54

   * - offset
     - register
     - access
     - description
   * - 0x000
     - ``ID``
     - RO
     - identity
   * - 0x004
     - ``VERSION``
     - RO
     - register map version
   * - 0x008
     - ``CONFIG``
     - RO
     - configuration
   * - 0x010
     - ``APERTURE_BASE``
     - RW
     - aperture base shadow
   * - 0x014
     - ``APERTURE_LIMIT``
     - RW
     - aperture limit shadow
   * - 0x018
     - ``HASH``
     - RW
     - slice hash shadow and active hash
   * - 0x01C
     - ``MODE_PENDING``
     - RO
     - apply request per SM
   * - 0x040 + 4i
     - ``CARVE_i``
     - RW
     - carve-out shadow of SM *i*, for *i* below ``num_sms``
   * - 0x080
     - ``ERR_STATUS``
     - RO
     - error-record queue fill
   * - 0x084
     - ``ERR_OVERFLOW``
     - WC
     - records dropped
   * - 0x088
     - ``ERR_INFO``
     - RO
     - head record, type and source
   * - 0x08C
     - ``ERR_ADDR_LO``
     - RO
     - head record, address bits 31:0
   * - 0x090
     - ``ERR_ADDR_HI``
     - RO, RC
     - head record, address bits 39:32 and syndrome, read removes the record
   * - 0x0A0
     - ``IRQ_STATUS``
     - W1C
     - interrupt status
   * - 0x0A4
     - ``IRQ_ENABLE``
     - RW
     - interrupt enable
   * - 0x100
     - ``MAINT_CMD``
     - RW
     - maintenance operation, a write starts it
   * - 0x104
     - ``MAINT_STATUS``
     - RO
     - maintenance busy, done and error count
   * - 0x108
     - ``MAINT_RANGE_BASE``
     - RW
     - first line of invalidate range, address bits 31:7
   * - 0x10C
     - ``MAINT_RANGE_LIMIT``
     - RW
     - last line of invalidate range, address bits 31:7
   * - 0x110
     - ``SCRUB_INTERVAL``
     - RW
     - cycles between the starts of two patrol scrub passes
   * - 0x114
     - ``MAINT_RANGE_HI``
     - RW
     - address bits 39:32 of the range base and limit
   * - 0x1F0
     - ``COUNTER_CTRL``
     - RW
     - event counter freeze and clear
   * - 0x200 + 8n
     - ``COUNTER_n_LO``
     - RO
     - event counter *n*, bits 31:0, for *n* from 0 to 14
   * - 0x204 + 8n
     - ``COUNTER_n_HI``
     - RO
     - event counter *n*, bits 47:32 as captured by the last ``COUNTER_LO``
       read

Identity
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 14 54

   * - field
     - bits
     - reset
     - description
   * - ``ID.VALUE``
     - 31:0
     - 0x52564D53
     - ASCII "RVMS"
   * - ``VERSION.MAJOR``
     - 23:16
     - 0
     -
   * - ``VERSION.MINOR``
     - 15:8
     - 1
     -
   * - ``VERSION.PATCH``
     - 7:0
     - 0
     -
   * - ``CONFIG.NUM_SMS``
     - 7:0
     - ``num_sms``
     -
   * - ``CONFIG.NUM_SLICES``
     - 15:8
     - ``num_slices``
     -
   * - ``CONFIG.NUM_PORTS``
     - 23:16
     - ``num_ports``
     -
   * - ``CONFIG.ERR_DEPTH``
     - 31:24
     - ``err_queue_depth``
     -

Modes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 14 44

   * - field
     - bits
     - access
     - reset
     - description
   * - ``APERTURE_BASE.BASE``
     - 27:0
     - RW
     - 0
     - address bits 39:12 of the first byte, a write raises every apply
       request
   * - ``APERTURE_LIMIT.LIMIT``
     - 27:0
     - RW
     - 0x0FFFFFFF
     - address bits 39:12 of the last byte, a write raises every apply
       request
   * - ``HASH.SELECT``
     - 0
     - RW
     - 0
     - slice hash that the next write-back-all or invalidate-all makes
       active
   * - ``HASH.ACTIVE``
     - 8
     - RO
     - 0
     - slice hash in use
   * - ``MODE_PENDING.SM``
     - ``num_sms-1``:0
     - RO
     - 0
     - bit *i* is ``CARVE_i.PENDING``
   * - ``CARVE_i.WAYS``
     - 2:0
     - RW
     - 4
     - L1 cache ways of SM *i*, 0 to ``l1_ways``, a write raises the apply
       request of SM *i*
   * - ``CARVE_i.PENDING``
     - 8
     - RO
     - 0
     - the apply request of SM *i* is raised and the L1 has not yet applied

Reads of ``APERTURE_BASE``, ``APERTURE_LIMIT`` and ``CARVE_i.WAYS`` return the
shadow. An apply request is raised by the write and cleared when the L1
applies. A write in the same cycle as an apply keeps the request raised, so the
new value is applied at the following drain. Several writes before one apply
lead to one apply of the latest values.

Error-record queue
~~~~~~~~~~~~~~~~~~

The queue holds ``err_queue_depth`` records in arrival order. A record that
arrives while the queue holds ``err_queue_depth`` records is dropped and
counted in ``ERR_OVERFLOW``. A read of ``ERR_ADDR_HI`` in the same cycle does
not make room for it. A record that an L1 or a slice cannot buffer on its way
to the queue is counted in ``ERR_OVERFLOW`` as well, so every error event ends
either as a record in the queue or as exactly one count. Several drops in one
cycle add together. A write that clears ``ERR_OVERFLOW`` leaves the count at
the number of records dropped in the cycle of the write. Software reads
``ERR_INFO``, ``ERR_ADDR_LO`` and then ``ERR_ADDR_HI``, which removes the
record. While the queue is empty the three record registers read 0 and a read
of ``ERR_ADDR_HI`` removes nothing.

.. list-table::
   :header-rows: 1
   :widths: 26 10 8 10 46

   * - field
     - bits
     - access
     - reset
     - description
   * - ``ERR_STATUS.COUNT``
     - 7:0
     - RO
     - 0
     - records in the queue
   * - ``ERR_OVERFLOW.COUNT``
     - 15:0
     - WC
     - 0
     - records dropped at the queue or at a source, saturates at 0xFFFF,
       any write clears
   * - ``ERR_INFO.EVENT``
     - 3:0
     - RO
     - 0
     - ``rvm_event_e``
   * - ``ERR_INFO.UNIT``
     - 5:4
     - RO
     - 0
     - ``rvm_unit_e``
   * - ``ERR_INFO.INDEX``
     - 11:8
     - RO
     - 0
     - SM or slice number
   * - ``ERR_INFO.WARP``
     - 21:16
     - RO
     - 0
     - warp, when ``WARP_VALID``
   * - ``ERR_INFO.WARP_VALID``
     - 22
     - RO
     - 0
     -
   * - ``ERR_INFO.UNCONTAINED``
     - 23
     - RO
     - 0
     - data may have been lost without an error to any warp
   * - ``ERR_INFO.VALID``
     - 31
     - RO
     - 0
     - the queue holds a record
   * - ``ERR_ADDR_LO.ADDR``
     - 31:0
     - RO
     - 0
     - address bits 31:0
   * - ``ERR_ADDR_HI.ADDR``
     - 7:0
     - RC
     - 0
     - address bits 39:32
   * - ``ERR_ADDR_HI.SYNDROME``
     - 15:8
     - RC
     - 0
     - syndrome

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 8 56

   * - field
     - bit
     - status
     - enable
     - set when
   * - ``RECORD``
     - 0
     - W1C
     - RW, 0
     - a record enters the queue
   * - ``OVERFLOW``
     - 1
     - W1C
     - RW, 0
     - a record is dropped, at the queue or at a source
   * - ``FATAL``
     - 2
     - W1C
     - RW, 0
     - a record with ``UNCONTAINED`` set, or of event ``LOST_WRITE``,
       arrives, whether it is queued or dropped
   * - ``MAINT``
     - 3
     - W1C
     - RW, 0
     - a maintenance operation completes
   * - ``UNCORRECTABLE``
     - 4
     - W1C
     - RW, 0
     - an ``ECC_DOUBLE`` or ``TAG_DOUBLE`` record arrives at the queue, or
       a slice counts an uncorrectable ECC error (counters 7 and 14)

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. A status bit and
``irq`` are set in the cycle after the record arrives or the operation
completes, and within four cycles of a slice's event for ``UNCORRECTABLE``.
When a bit is set and cleared in the same cycle, it stays set. To avoid missing
a record, software clears ``RECORD`` before it empties the queue.

Maintenance
~~~~~~~~~~~

A maintenance operation acts on the L2 of every slice and is ordered behind
every SM request accepted before it. Three operations are defined.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - ``OP``
     - operation
     - effect on the lines in scope
   * - 0
     - ``WB_ALL``
     - every dirty sector is written to memory and becomes clean, lines stay
       valid
   * - 1
     - ``INV_ALL``
     - every dirty sector is written to memory, then every line is
       invalidated
   * - 2
     - ``INV_RANGE``
     - as ``INV_ALL``, for the lines from ``MAINT_RANGE_BASE`` to
       ``MAINT_RANGE_LIMIT`` inclusive

A write of ``MAINT_CMD`` starts an operation and sets ``MAINT_STATUS.BUSY``
and clears ``DONE`` and ``ERRORS`` at the edge that completes the transfer.
The operation then runs in this order:

#. Every L1 stops accepting SM requests. The hold takes effect within three
   cycles of the write, and requests accepted before it are part of the
   traffic the operation is ordered behind.
#. Each L1 sends every request it accepted into the crossbar and waits until
   the write count of every warp is zero, so every store and atomic accepted
   before the hold has been acknowledged by its slice. Loads may still be in
   flight.
#. When every L1 has drained, every slice starts its sweep. A slice finishes
   the misses it holds, takes no new request from the crossbar while it
   sweeps, writes back the dirty sectors in scope and, for an invalidating
   operation, invalidates the lines in scope. A slice finishes when every
   write-back of its sweep has its AXI write response.
#. When no slice is sweeping, a pending hash change is applied and the L1s
   accept requests again. ``BUSY`` clears and ``DONE`` and
   ``IRQ_STATUS.MAINT`` are set in the same cycle, and counter 11 counts the
   operation.

SM requests presented during an operation wait at their port and are served
after it. Load responses of loads accepted before the hold may be returned
while the operation runs. An operation does not change the contents of an L1.
Software that needs an SM to see memory written behind the subsystem's back
still uses a device- or system-scope acquire in that SM.

When ``DONE`` is set, memory holds every byte written by a store or atomic that
the SMs had issued before the hold, for every line in scope, and after
``INV_ALL`` or ``INV_RANGE`` the next access to such a line misses in the L2.
A write-back that fails three times is handled as any other lost write (a
``LOST_WRITE`` record and ``FATAL``), and a write-back of a poisoned sector
sets WUSER and makes a ``POISON_WRITE`` record as usual. Each such write-back
of the operation also adds 1 to ``MAINT_STATUS.ERRORS``.

Each slice walks its sets and ways in order, one way per cycle when the
write-back buffer has room, so an operation takes at least ``l2_sets *
l2_ways`` cycles (2,048 at the default sizes) after the L1s have drained, plus
the write-backs. A line in scope that is valid and dirty is written back whole
(every dirty sector in one burst). A poisoned sector is written back with WUSER
set and stays poisoned in a line that stays valid.

A write of ``MAINT_CMD`` while ``BUSY`` is set, or with ``OP`` 3, is answered
with ``apb_pslverr`` and has no effect. The range registers and ``HASH.SELECT``
are sampled when an operation starts and may be written while it runs. A range
whose base is above its limit holds no line, and the operation then holds and
drains as usual and changes nothing in the L2.

Slice hash change
   The slice hash can only change while no line is cached under the old hash.
   When a ``WB_ALL`` or ``INV_ALL`` starts with ``HASH.SELECT`` different from
   ``HASH.ACTIVE``, it sweeps with invalidation (so ``WB_ALL`` acts as
   ``INV_ALL``), and ``HASH.ACTIVE`` takes the value of ``HASH.SELECT`` before
   the L1s accept requests again. Invalidation is needed also because a load
   that was still in the crossbar when the sweep started may allocate its line
   in the slice of the old hash afterwards. That copy is clean and never
   accessed under the new hash, and the next hash change invalidates it.
   ``INV_RANGE`` never changes the hash.

.. list-table::
   :header-rows: 1
   :widths: 28 10 8 12 42

   * - field
     - bits
     - access
     - reset
     - description
   * - ``MAINT_CMD.OP``
     - 1:0
     - RW
     - 0
     - operation, a write starts it, a read returns the last one started
   * - ``MAINT_STATUS.BUSY``
     - 0
     - RO
     - 0
     - an operation is running
   * - ``MAINT_STATUS.DONE``
     - 1
     - RO
     - 0
     - the last operation has completed, cleared when the next one starts
   * - ``MAINT_STATUS.ERRORS``
     - 31:16
     - RO
     - 0
     - failed or poisoned write-backs of the current or last operation,
       saturates at 0xFFFF
   * - ``MAINT_RANGE_BASE.ADDR``
     - 31:7
     - RW
     - 0
     - address bits 31:7 of the first line
   * - ``MAINT_RANGE_LIMIT.ADDR``
     - 31:7
     - RW
     - 0
     - address bits 31:7 of the last line
   * - ``MAINT_RANGE_HI.BASE``
     - 7:0
     - RW
     - 0
     - address bits 39:32 of the first line
   * - ``MAINT_RANGE_HI.LIMIT``
     - 15:8
     - RW
     - 0
     - address bits 39:32 of the last line

Patrol scrubber
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 10 8 12 42

   * - field
     - bits
     - access
     - reset
     - description
   * - ``SCRUB_INTERVAL.CYCLES``
     - 15:0
     - RW
     - 0
     - cycles from the start of one scrub pass of each slice to the start of
       the next, 0 stops the scrubber

The value reaches every slice in the cycle after the write. It sets the time
between the starts of two passes rather than between two reads, so that it
gives the period in which every sector is read, as long as a pass fits in it.

A scrub pass of a slice reads every sector of every way of every set once, in
order of set, way and sector. Each read is a pass of the slice pipeline, and a
read falls due four cycles after the previous one was issued. A due read is
issued in a cycle in which no request, replay, fill, correction or sweep wants
the pipeline. Once it has waited 64 cycles it is urgent, and it takes the next
cycle in which the pipeline accepts a pass, ahead of corrections, fills,
replays and new requests. A pass reads the tag entries of its set, so the tags
are scrubbed as well, and reads the data of its sector only when that sector is
valid.

A scrub pass of a slice therefore takes at least ``16 * l2_sets * l2_ways``
cycles (32,768 for the default configuration) and, under any load, at most
``292 * l2_sets * l2_ways`` cycles (598,016). The upper bound allows each of
the ``4 * l2_sets * l2_ways`` reads 4 cycles of spacing, 64 cycles of waiting
and 5 cycles in which atomics issued before the read became urgent stop the
pipeline. It does not count the time for which maintenance operations and
system-invalidation sweeps pause the scrubber, the re-read of a sector whose
line is under a correction, a partial write or an atomic, the re-read of a
sector whose correction found no free sector lock, or cycles in which
the pipeline stops because the slice's error records are not yet taken by the
error-record queue. While a pass runs in a saturated slice it takes one
pipeline slot in 68 cycles. When a pass lasts longer than
``SCRUB_INTERVAL.CYCLES`` the next one starts when it ends. The first pass
starts ``SCRUB_INTERVAL.CYCLES`` cycles after a nonzero value is written.
Writing 0 abandons the pass in progress, and a later nonzero value starts
again at the first set. Scrub passes pause while a maintenance operation or a
system invalidation sweep runs in the slice.

A sector that the scrubber finds with an error is handled as a read by a
request would handle it, with no warp to answer. The error starts a correction,
which takes a sector lock that holds back younger accesses of the line and
reads the sector again. A single-bit error is then corrected and the sector
written back. A double-bit error invalidates a clean sector and sets the poison
bit of a dirty one. If a write has replaced the sector in between, nothing is
written. One sector lock is kept for corrections. A correction that finds no
free lock is dropped, and the scrubber reads the sector again once a lock is
free, which logs and counts the error again. A sector already poisoned is not
reported again. Tag errors are corrected, or the way is invalidated, as for any
other pass. Every error leaves the record of the table in `Error records`_,
with ``WARP_VALID`` 0, and is counted in ``SCRUB_CORRECTED`` or
``SCRUB_UNCORRECTABLE`` instead of ``ECC_CORRECTED`` or ``ECC_UNCORRECTABLE``.
``SCRUB_PASS`` counts a slice's pass when its last sector has been read. A
sector whose line is under a correction, a partial write or an atomic when the
scrubber reaches it is read again once that is done.

Event counters
~~~~~~~~~~~~~~

Each counter is 48 bits wide, starts at 0 and wraps from 0xFFFF_FFFF_FFFF to
0. It adds the events of every SM, slice or port that occur in one cycle.

A line request is the set of lanes of one request that address one 128 B line
and passed the checks. Counters 0 and 1 count a line request once, at its first
lookup, and only while the L1 has at least one cache way. Stores, atomics, DEV-
and SYS-scope loads, uncached loads, shared-memory requests, fills and the
lookup of a parity refetch are not counted. An error counter counts a record
when the source makes it, whether the record then reaches the queue or is
counted in ``ERR_OVERFLOW``. Counters 6 and 13 together therefore equal the
``ECC_SINGLE`` and ``TAG_SINGLE`` records made, whatever read met the error
(request, write-back, atomic or sweep).

Counters 2 and 3 count a request flit at its first lookup in a slice. That is
one per load line request that the L1 sends, one per sector of a store, and one
per line request of one or two atomic lanes. System invalidations are not
counted.

.. list-table::
   :header-rows: 1
   :widths: 6 26 68

   * - n
     - counter
     - counts
   * - 0
     - ``L1_HIT``
     - line requests of WG-scope loads of normal or streaming policy that hit
       in an L1 cache
   * - 1
     - ``L1_MISS``
     - line requests of such loads that missed
   * - 2
     - ``L2_HIT``
     - requests whose first lookup in an L2 slice found every sector they
       need valid, whether or not they then waited in the replay queue
   * - 3
     - ``L2_MISS``
     - other requests, counted at their first lookup, so a request that waits
       for a fill counts once
   * - 4
     - ``AXI_READ_BEATS``
     - R transfers on every AXI port
   * - 5
     - ``AXI_WRITE_BEATS``
     - W transfers on every AXI port
   * - 6
     - ``ECC_CORRECTED``
     - ``ECC_SINGLE`` and ``TAG_SINGLE`` records made outside the scrubber
   * - 7
     - ``ECC_UNCORRECTABLE``
     - ``ECC_DOUBLE`` and ``TAG_DOUBLE`` records made outside the scrubber
   * - 8
     - ``L1_PARITY``
     - ``L1_PARITY`` and ``SHM_PARITY`` records made
   * - 9
     - ``L2_REPLAY``
     - requests that entered an L2 replay queue
   * - 10
     - ``XBAR_STALL``
     - cycles in which a request-network input buffer of the crossbar holds
       a flit at the head of a queue, or directly behind a head granted in the
       cycle before, and is granted nothing, whether or not its slice has a
       credit. A flit granted in the cycle before is not counted, so a cycle
       whose only flit was granted in the cycle before is not a stall cycle.
   * - 11
     - ``MAINT_DONE``
     - maintenance operations completed
   * - 12
     - ``SCRUB_PASS``
     - scrub passes, every slice counted
   * - 13
     - ``SCRUB_CORRECTED``
     - ``ECC_SINGLE`` and ``TAG_SINGLE`` records made by the scrubber
   * - 14
     - ``SCRUB_UNCORRECTABLE``
     - ``ECC_DOUBLE`` and ``TAG_DOUBLE`` records made by the scrubber

An event reaches its counter after a fixed delay. A read of a counter in cycle
*c* returns the events of every cycle up to *c* - 3, where the cycle of an
event is the cycle in which its unit raises it (for the AXI beats, the cycle of
the transfer). ``COUNTER_n_LO`` returns bits 31:0 and captures bits 47:32 of
the same counter, which every ``COUNTER_n_HI`` then returns until the next
``COUNTER_n_LO`` read, so a LO and HI pair read in that order is consistent.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 10 50

   * - field
     - bits
     - access
     - reset
     - description
   * - ``COUNTER_CTRL.FREEZE``
     - 0
     - RW
     - 0
     - counters hold their values and events are not counted
   * - ``COUNTER_CTRL.CLEAR``
     - 1
     - RW
     - 0
     - writing 1 sets every counter to 0, reads 0
   * - ``COUNTER_n_LO.VALUE``
     - 31:0
     - RO
     - 0
     - counter bits 31:0
   * - ``COUNTER_n_HI.VALUE``
     - 15:0
     - RO
     - 0
     - counter bits 47:32 captured by the last ``COUNTER_n_LO`` read

A write of ``COUNTER_CTRL`` in cycle *w* takes effect for the events of cycle
*w* - 1 and later. With ``CLEAR`` the counters are 0 at the end of cycle *w*
and count from the events of cycle *w* - 1 on. With ``FREEZE`` set the events
of cycle *w* - 1 and later are not counted until a write that clears
``FREEZE``, and the events of the cycle before that write are counted again.

Error records
-------------

Records from every L1 and slice reach the queue one per cycle, taken from the
sources in turn. A record is lost only at a full queue or at a full buffer of
its source (the two-entry parity record buffer of an L1, the per-source record
queues of a slice), and every such loss is counted in ``ERR_OVERFLOW``. Records
of different sources arrive in any order, and records of one source in the
order the source made them. The sources of an L1 are its request checks and its
parity checks. The sources of a slice are its tag records, the data records of
each sector, its fill records and its write records, so records of one slice
may arrive in another order than the one in which the slice made them. The
exception is an ``UNCONTAINED`` record that finds its record queue in the slice
full. It is held in a one-record register of the slice and delivered ahead of
every queued record of that slice, and it is lost and counted only when that
register is still occupied, so ``FATAL`` is raised for it whatever the load of
ordinary records. A line address is the byte address of the line's first byte,
and a sector address that of the sector's first byte. L1 records have ``UNIT``
``RVM_UNIT_L1`` and the SM number in ``INDEX``. Slice records have ``UNIT``
``RVM_UNIT_SLICE``, the slice number in ``INDEX`` and ``WARP_VALID`` 0.

.. list-table::
   :header-rows: 1
   :widths: 22 36 26 16

   * - ``EVENT``
     - one record for
     - address
     - syndrome
   * - ``MALFORMED`` 0
     - each request with a lane that failed a check, or malformed (warp
       valid)
     - ``addr`` of the lowest failed lane, 0 for a fence or an empty
       ``lane_mask``
     - its lane error code
   * - ``L1_PARITY`` 1
     - each L1 tag or data parity error (warp valid unless a fill met it)
     - line address
     - location, not checked
   * - ``SHM_PARITY`` 2
     - each shared-memory request that read a word with a parity error (warp
       valid)
     - not checked
     - location, not checked
   * - ``ECC_SINGLE`` 3
     - each sector read with a corrected data error
     - sector address
     - nonzero
   * - ``ECC_DOUBLE`` 4
     - each sector read with an uncorrectable data error
     - sector address
     - nonzero
   * - ``TAG_SINGLE`` 5
     - each tag read with a corrected entry and no uncorrectable one (the
       lowest such way)
     - set * ``l2_ways`` + way
     - nonzero
   * - ``TAG_DOUBLE`` 6
     - each tag read with an uncorrectable entry (the lowest such way),
       ``UNCONTAINED``
     - set * ``l2_ways`` + way
     - nonzero
   * - ``AXI_READ`` 7
     - each R beat with SLVERR or DECERR
     - sector address
     - not checked
   * - ``POISON_READ`` 8
     - each R beat with RUSER 1 and RRESP OKAY
     - sector address
     - 0
   * - ``AXI_WRITE`` 9
     - each B with an error, except the third for a write no warp waits for
     - AWADDR of the burst
     - attempt, 1 to 3
   * - ``LOST_WRITE`` 10
     - a write no warp waits for that failed three times, ``UNCONTAINED``
     - AWADDR of the burst
     - 3
   * - ``POISON_WRITE`` 11
     - each write burst with WUSER set on a beat
     - AWADDR of the burst
     - 0

A read of a sector that is already poisoned answers ``RVM_ERR_DATA`` without a
new record. The ECC syndrome values belong to the SECDED code and are only
checked to be nonzero.

Error containment
-----------------

An error costs only the requests that meet it. It never changes data that
another warp reads without an error, except where the record is marked
``UNCONTAINED``, and it never stops a request from being answered.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - event
     - the warp that met it
     - everything else
   * - malformed request
     - every lane ``RVM_ERR_MALFORMED``, status MALFORMED, no effect
     - ``MALFORMED`` record
   * - lane check failed
     - that lane's code, other lanes proceed
     - ``MALFORMED`` record
   * - L1 cache parity error
     - none, the access is served from the L2
     - line invalidated in the L1, record
   * - L1 shared-memory parity error
     - ``RVM_ERR_DATA`` on the lanes that read the word
     - record
   * - AXI SLVERR or DECERR on a fill beat
     - ``RVM_ERR_DATA`` on every lane waiting on that sector, from any SM
     - sector not installed, bytes merged into the miss still written to
       memory, record
   * - RUSER poison on a fill beat
     - as for SLVERR
     - as for SLVERR
   * - single-bit ECC error in L2 data
     - none, corrected data
     - corrected sector written back, record
   * - double-bit ECC error in a clean L2 sector
     - ``RVM_ERR_DATA`` on the lanes that read the sector
     - sector invalidated, record
   * - double-bit ECC error in a dirty L2 sector
     - ``RVM_ERR_DATA`` on the lanes that read the sector
     - sector poisoned, record, written back with WUSER and a
       ``POISON_WRITE`` record
   * - double-bit ECC error found by a partial store, dirty sector
     - ``RVM_ERR_WRITE`` on its next DEV or SYS release
     - bytes merged, sector poisoned, record
   * - double-bit ECC error found by a partial store, clean sector
     - none
     - record, sector read again from memory with the store's bytes merged
       over it, because memory still holds a good copy of a clean sector
   * - load or atomic of a poisoned sector
     - ``RVM_ERR_DATA`` on its lanes
     - sector stays poisoned
   * - partial store to a poisoned sector
     - ``RVM_ERR_WRITE`` on its next DEV or SYS release
     - bytes merged, sector stays poisoned
   * - full-sector store to a poisoned sector
     - none
     - poison cleared
   * - single-bit tag ECC error
     - none
     - corrected, record
   * - double-bit tag ECC error
     - none, the access proceeds as a miss
     - way invalidated, record, ``UNCONTAINED`` and ``FATAL``, because the
       dirty bits are part of the damaged entry and the way must be taken as
       having held written data. A store already acknowledged and waiting to
       be written into that way (a partial store merging into a valid
       sector, or a full-sector store whose new way still holds the victim)
       is still performed, and the way then holds only the sectors of such
       stores.
   * - first or second AXI write error
     - none
     - write issued again, record
   * - third AXI write error, system-shared store or atomic
     - ``RVM_ERR_WRITE`` on its next DEV or SYS release, for the warp of every
       store and atomic that the burst carries, each of which is acknowledged
       with the error
     - record, memory keeps the old bytes
   * - third AXI write error, any other write
     - none, no warp waits for it
     - ``LOST_WRITE`` record, ``FATAL``

Poison follows a sector wherever its data goes. The tag entry, every
write-back buffer entry and every L2 miss line buffer hold one poison bit per
sector. Forwarding from the write-back buffer into a miss copies the bit,
waiters on a poisoned sector get ``RVM_ERR_DATA``, and installing the sector
restores the bit in the tag. Only a full-sector store from an SM clears it.

Reset
-----

The subsystem has one clock and one reset domain. ``rst_n`` is asserted
asynchronously. Its release is synchronized by two flops on ``clk``, so the
logic leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises.
The cycle after that edge is the first cycle after reset.

During reset every valid and ready output is low: ``sm_req_ready``,
``sm_rsp_valid``, ``axi_aw_valid``, ``axi_w_valid``, ``axi_ar_valid``,
``axi_r_ready``, ``axi_b_ready`` and ``apb_pready``. ``irq`` and
``apb_pslverr`` are low as well. In the first cycle after reset
``sm_req_ready``, ``sm_rsp_valid``, ``axi_aw_valid``, ``axi_w_valid``,
``axi_ar_valid`` and ``irq`` are still low.

A reset in mid-traffic discards every request, response and AXI transaction in
flight, the contents of every L1, the contents of the L2 including dirty data
not yet written to memory, the error queue, and every register (they return to
their reset values). Memory is not changed by the reset itself. The SMs and the
AXI slaves must be reset with the subsystem, and no response to a transaction
from before the reset may be presented after it.

After reset, the APB port accepts a transfer in the first cycle. The AXI ports
are idle. Each slice sweeps its ``l2_sets`` tag sets to invalid, and every
``sm_req_ready`` stays low until every slice has finished, at most
``2 * l2_sets`` cycles (256 at the default) after the first cycle after reset.
The modes start at their register reset values with no apply pending.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case
     - outcome
   * - one warp, one address, any operations
     - performed in program order
   * - message passing: data store, DEV release, flag store against flag
       load, DEV acquire, data load, on two SMs
     - once the flag load returns the flag, the data load returns the data
   * - store buffering: store, acq_rel, load on two warps, the common fence
       scope containing both
     - at least one load returns the other warp's store. Without fences, or
       with WG fences on two SMs, both loads may return the old values
   * - load buffering: load, DEV release, store against load, DEV acquire,
       store, on two SMs
     - when the second warp's load returns the first warp's store, the first
       warp's load does not return the second warp's store
   * - chain through a WG observer: warp C stores Y, WG release, stores F1.
       Warp A of the same SM reads F1, WG acquire, DEV release, stores F2.
       Warp B of another SM reads F2, DEV acquire, loads Y
     - B may return the value of Y from before C's store, because only a DEV
       or SYS release of C carries C's store to other SMs
   * - two warps, one address, not synchronized
     - order is free. The writes to each byte take one order in the L2, loads
       return a value in their window, atomics return exact predecessors
   * - two stores of one warp to one line
     - performed in program order byte by byte, each byte reaches the L2 once,
       for a system-shared line the second write merges into the first before
       its AW or is issued after the first one's B
   * - store to a system-shared line whose earlier write is about to send its
       AW (the store reaches the slice before, with or after the AW handshake)
     - the store merges only into a write that has not closed, and a write
       closes before its AW is presented. Otherwise the store goes out in a
       later burst, after the first one's B. Either way memory ends with the
       bytes of both stores in order, and each burst strobes exactly the bytes
       of the stores it carries
   * - store racing a load miss of another warp of the same SM
     - the load returns the old or the new value. The fill is not installed, so
       every load accepted at that SM after the store returns the stored value
       or a newer one
   * - store from another SM racing a load miss
     - the load returns the old or the new value, and the fill may be
       installed, so WG loads of that SM may return the old value until the
       line is evicted or an acquire clears the L1
   * - atomic racing an L1 fill of the same SM
     - loads that joined the miss before the atomic return the old or the new
       value, the fill is not installed
   * - atomic racing an L2 fill
     - the atomic waits for the fill and is performed on the filled data with
       every earlier write merged
   * - atomic to a line in the write-back buffer
     - performed on the buffered bytes, the old value is exact
   * - atomic and a plain store to one sector
     - both take effect, in L2 arrival order, neither is lost
   * - many atomics to one word
     - performed one after another in L2 arrival order, one lane per cycle
       whatever the number of lanes per request
   * - DEV acquire racing an L1 fill
     - the fill is not installed, and no load after the acquire joins it
   * - DEV or SYS acquire while the warp's own load is in flight
     - the acquire waits until that load has returned
   * - SYS acquire racing a system-shared L2 fill
     - the slice closes the miss to joining and installing before it
       acknowledges, so no later load sees its data
   * - SYS acquire racing other warps' L1 misses
     - the L1 is cleared after the last slice acknowledgment, so no stale
       system-shared line survives the acquire
   * - system-shared store, then a SYS-scope load ordered after it
     - the load returns the stored bytes, also before the AXI write response
   * - store racing a single-bit ECC correction of its sector
     - the store is kept. A store that the slice had already performed when
       the correction took its sector lock is written first, and the
       correction then finds no error and writes nothing. A later access to
       the sector waits for the lock's array write
   * - load miss racing a write of the line still in the write-back buffer
     - the load returns the buffered bytes, with their poison
   * - fill failure (SLVERR, DECERR or RUSER) with waiters from several SMs
     - every waiting lane of that sector gets ``RVM_ERR_DATA``, and exactly one
       record is made per failed R beat, by the slice. L1s make no record for
       a failed fill
   * - partial store merged into an L2 miss whose fill fails
     - the store's bytes are written to memory under their strobes and its
       acknowledgment carries no error, so the warp's next release does not
       report ``RVM_ERR_WRITE``. For a system-shared line the acknowledgment
       follows that write's response
   * - carve-out or aperture change under traffic
     - applied at one point of the SM's accepted requests, see
       `Shared memory and carve-out`_

Progress
--------

Every request is answered, and every crossbar credit, MSHR and AXI ID is freed,
provided each SM eventually accepts its response beats and each AXI slave
eventually accepts and answers every transfer.

The crossbar keeps flits from one L1 to one slice in order, which the ordering
rules of one SM rely on. It grants a flit within
``2**clog2(xbar_starve_limit) - 1 + xbar_buf_depth * inputs`` cycles (287 on
either network at the default sizes, 63 at two SMs and two slices), counted
from the first cycle in which the flit is at the head of its queue, or
directly behind a head granted in the cycle before, up to the cycle of its
grant. The flit leaves the crossbar three cycles after its grant. On the
request network only the cycles in which the flit's slice holds input buffer
space for it (the crossbar holds a credit of that slice that no granted flit
has spent) are counted, so a slice that stops taking flits delays only the
flits sent to it, and for as long as it holds them.
The two response ports of one L1 are separate crossbar outputs with no order
between them, which is not visible at the SM port.

Performance targets
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - conditions
   * - L2-hit load bandwidth at least 85% of 512 B per cycle
     - 16 SMs, fully coalesced loads, 2 MiB resident footprint, 20,000 cycles
   * - streaming read bandwidth at least 90% of the AXI read bandwidth
     - memory returns data after 144 cycles plus 0 to 32 random
   * - DEV release response within 12 cycles of the warp's last
       acknowledgment at its L1
     - ``sm_rsp_ready`` high
   * - one atomic lane per cycle to a single word
     - integer (32 and 64 bit), FP32 add and compare-and-swap, one or two
       lanes per request, a stream of n lanes ends within n plus 2,000 cycles
       of its first request, which covers the network and the first miss
   * - every request answered within 20,000 cycles
     - 2% malformed requests, 1e-4 bit flips per L2 data read, 1e-3 AXI error
       responses

Verification hooks
------------------

The simulation models of the RAM wrappers can invert read data on request, so
a testbench can inject ECC and parity errors without reaching into the design.
The hook is absent in synthesis. Four plusargs control it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - plusarg
     - effect
   * - ``+rvm_flip_width=W``
     - selects every RAM of width ``W``, one-port or 1R1W (288 for the L2 data
       banks, 34 for the L1 data banks, 104 for the L1 tags, 736 for the L2
       tags)
   * - ``+rvm_flip_single_ppm=N``
     - each read of a selected RAM inverts one random bit with probability
       ``N`` per million
   * - ``+rvm_flip_double_ppm=N``
     - each read inverts two random bits of one code word with probability
       ``N`` per million
   * - ``+rvm_flip_word=B``
     - code word size for double flips in bits, 64 unless given (46 for the
       L2 tags, whose 736-bit row holds 16 code words)

The stored contents are never changed, so an inverted bit is seen by one read
only. The probe nets ``l1_rsp_valid`` and ``l1_rsp`` of ``rvm_mss`` carry the
response flits into the L1s and may be observed by a testbench.
