Design rules
============

The behaviour at the ports rests on a few rules inside the L1, the slices and
the memory ports. They are collected here because each one closes a case in
which requests meet on one line, and the protocol models depend on them.

L1
--

Stages
   A pass goes through five stages. T reads the tag row of its set. C compares
   the tags with the pass's line, reads the set's valid bits, compares the
   MSHR lines and reads the MSHR waiter list and fill buffer, and registers
   all of it. H reads the replacement tree, decides hit, miss, merge or
   install, and makes every tag, valid, replacement and MSHR change. D
   accesses the data banks and R checks parity and hands the beat on. The
   compare and the decision are thus in different cycles, and neither the tag
   RAM's read time nor the select of one set's valid bits out of all sets is
   part of H.

   The admission control and the retry queue are the unit ``rvm_l1_admit``.
   The stage registers are units of their own, ``rvm_l1_pass_stage`` for T,
   C and H and ``rvm_l1_bank_stage`` for D and R. Each loads its pass when
   the stage before it is valid, and ``rvm_l1_pipe`` only connects these
   units to the tag, decision, hold, access and shared-memory units. A pass
   in T, C and H carries the line request without the shared-memory offsets
   and the upper half of the store data, which only the shared-memory unit
   reads, from the coalescer's request itself. D and R carry only the 91 bits
   of the pass that admission, the access unit and shared memory read, with
   the hit, the failed sectors and the bank plan, and a fill's line data
   travels in its bank plan. Admission and the access unit take the kind,
   retry and read-modify-write flags, warp and line of T, C and H from heads
   that ``rvm_l1_pipe`` wires, and the decision unit puts out only the kind,
   ID, sectors and width of a request flit, whose other fields the pipeline
   takes from the pass in H. The ports of each unit thus carry only what it
   reads, which sets the pin count of its layout block. The gating of the SM port, the decoding of the two
   response ports, the drained and idle flags and the queue of error records
   are the unit ``rvm_l1_ports``, so ``rvm_l1`` only connects its units.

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

Mode apply
   ``rvm_csr`` raises ``mode_request`` of an SM at the end of the access phase
   of an ``APERTURE_BASE``, ``APERTURE_LIMIT`` or ``CARVE_i`` write. The scope
   engine holds the port, waits one settle cycle and drains. It latches the
   carve-out and aperture shadows at the clock edge that ends the apply cycle,
   and ``mode_applied`` and the flash clear of the valid bits follow in the
   next cycle. An idle L1 thus applies three cycles after the write.
   ``rvm_csr`` clears the request on ``mode_applied`` unless a write for that
   SM lands in the same cycle or landed in the cycle before. A write in the
   apply cycle updates the shadow at the edge at which the L1 latches, so the
   L1 holds the older value and drains again. The scope engine ignores the
   request in the cycle of ``mode_applied``, in which it is still high from
   the apply it answers.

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
   Every tag, valid, replacement and MSHR change is made in H. The
   replacement tree is made of flip-flops read in H, so every pass sees the
   changes of all passes ahead of it.

   The valid bits are flip-flops as well, but they are read in C and
   registered for H. The register takes the bits as they will be after the
   cycle: a flash clear in that cycle (an acquire or a carve-out change)
   clears them, and otherwise a valid write of the same set by the pass in H
   replaces them. The pass in H is the only one that writes valid bits, so
   the pass in C cannot miss any other change. Such a write comes from an
   atomic, a parity retry, a tag with a parity error or an install one stage
   ahead of a pass of the same set. An assertion in ``rvm_l1_tags`` compares
   the registered bits with those of the set in every cycle in which H holds
   a tag pass.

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
   adjacent stages therefore make one miss and one merge. At most one MSHR is
   open for a line, so the open entry's index, requested sectors and full
   sectors are OR trees over the match flags rather than a priority search,
   and an assertion checks that the open matches are one-hot.

Install
   Fill sectors collect in the fill buffer. When every requested sector has
   arrived, one pass installs them and frees the MSHR.

Replacement
   An install whose line is resident in a way (a good tag and at least one
   valid sector) takes that way. Otherwise it takes the lowest cache way whose
   four sector valid bits are clear, and in a full set the way that a
   three-bit pseudo-LRU tree of the set names. Bit 0 selects ways 2 and 3 when
   set and ways 0 and 1 when clear, and the pair bit of that half (bit 2 for
   ways 2 and 3, bit 1 for ways 0 and 1) selects the odd way when set. With
   fewer than four cache ways the choice is folded into them: with one way it
   is way 0, with two ways the pair bit that bit 0 selects picks way 0 or 1,
   and with three ways a choice of way 3 becomes way 2.

   The tree changes on every install and on every load hit of a NORMAL
   request. Both point bit 0 and the pair bit away from the way used, except
   that an install of a STREAM miss points them at its way, so that it is the
   next victim unless another install or NORMAL hit of the set comes first.
   STREAM hits, stores, atomics, invalidations, fills that do not install, the
   flash clear of an acquire and a carve-out change leave the tree as it is,
   and reset clears it.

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
   T and H, so a refetch never passes an older write. The sender has an entry
   that only a retry may count on, because the flits held behind a failed load
   and the older flits that wait for credit can fill the others, and the held
   ones move on only after its refetch. The refetch is not installed, because
   a held write has already updated the resident line and the refetch reads
   the line from before it. No new line request is admitted while a retry
   waits, and a retry that waits for a free MSHR lets completed MSHRs replay,
   because only a replay frees one.

Parity records
   The access unit keeps the tag parity records found in H and the data and
   shared-memory parity records found in R in two queues of two entries. The
   records leave in the order in which they were made, and a data record
   leaves ahead of a tag record of the same cycle. A record that finds its
   queue full is dropped and counted in ``err_dropped``.

Flit budget
   The sender and the hold queue hold ten flits together. Line requests are
   admitted against nine of them, and the tenth is the retry's. A store, an
   atomic or a load that is already known to send a flit counts against six
   entries, so that a stream of loads, each followed by a store of its line,
   keeps enough flits in flight while each store is held for two cycles. A
   load in T, C or H sends a flit only if it misses in H, so it counts against
   the three entries above the six, one for each stage, and a store admitted
   behind a load hit does not wait for that load to leave H. A load is
   admitted while the flits in the queues and every pass between T and H that
   may still send one leave an entry of the nine free. A store or atomic is
   admitted while they leave one of the six free, not counting up to three
   loads that may still hit. Every pass between T and H that may send a flit
   therefore has an entry, and stores and atomics never hold more than six.

Atomic returns
   An atomic takes the lowest free return slot of the sender (``l1_amo_slots``)
   when its flit leaves, and gives it back when its beat is taken. Returned
   atomics are answered round robin from the slot after the last one answered,
   so a returned atomic waits for at most 31 others, although a freed slot
   takes the next atomic at once.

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

Coalescer units
   ``rvm_coalescer`` only connects its units. ``rvm_coalescer_ctrl`` holds
   the request checks, the skid register, the stage registers with the lane
   addresses, the line grouping, the error records and the output register
   and its spare without the line data. Eight ``rvm_coalescer_bytes``
   slices each hold one byte lane, that is one byte of every 64-bit word.
   A slice keeps that byte of every lane's data and compare value in the
   skid register and the first two stages, forms that byte of the store
   data, byte mask, atomic operands and shared store data from the second
   stage, and keeps it in the output register and its spare. Byte ``k`` of
   the slice of byte lane ``b`` is byte ``8*k + b`` of the line request's
   data, and bit ``k`` of its mask is bit ``8*k + b`` of the byte mask. The
   control unit drives the load of every stage register, so the slices move
   in the same cycle as the stages they belong to. A store of 1, 2 or 4
   bytes repeats its low bytes across the word, so each slice also reads
   the second-stage bytes of byte lanes 0, ``b & 1`` and ``b & 3``. The
   slices are identical and take ``b`` from an input that
   ``rvm_coalescer`` ties. The second stage takes the request's line from
   the lead address of the grouping rather than selecting it from the lane
   addresses, and from lane 0 when no lane is left.

Shared-memory units
   ``rvm_l1_shared`` only connects its units. ``rvm_l1_shared_ctrl`` holds
   the accepted request without its store data, the two conflict matrices
   and the pass selection, and keeps the parity flag of the read. Four
   ``rvm_l1_shared_lanes`` slices each serve eight lanes. A lane slice
   holds the store data of its lanes and forms their store words and byte
   enables, and it answers its lanes from every bank and keeps their result
   buffer. Four ``rvm_l1_shared_plan`` slices each plan eight banks from the
   store words of every lane and have no flops. Each slice takes its first
   bank or its lanes from the wiring, so the four of a kind are identical.
   The store data stays out of the control unit because its 2,048 bits in
   and the store words out would need more pins than the edge of the unit's
   core can take.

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

Both networks use the same ``rvm_xbar_net`` with one allocator. Allocation is
split from traversal. The allocator works in one cycle from registers only,
its grant is registered, and the queue pops the granted entry, the buffer
reads it and the credit count takes it in the next cycle. Below, A is the
allocation cycle, P the cycle after it and S the cycle after P. ``NUM_IN``,
``NUM_OUT`` and ``Depth`` (``xbar_buf_depth``) are the parameters of the
network, and ``AgeMax`` is ``2**clog2(xbar_starve_limit) - 1`` (31).
``rvm_xbar_voq`` holds the entries and the queue registers of one input,
``rvm_xbar_alloc`` the grant registers and one ``rvm_age_arb`` per output, and
``rvm_xbar_net`` the credit counts, the select register and the output
registers.

Registered state
   Every input buffer keeps, per entry: ``valid``, the destination as a binary
   index and as a one-hot vector of ``NUM_OUT`` bits, a saturating age of
   ``clog2(xbar_starve_limit)`` bits, ``is_head`` (the entry heads its queue),
   ``is_second`` (the entry follows the head of its queue), the link
   ``next_entry`` with ``has_next``, and the arrival order ``older``
   (``older[e][f]`` set means entry e arrived before entry f). Per queue (per
   output) it keeps ``busy`` and ``tail`` and four allocator
   registers: ``head_valid`` and ``head_age`` of the head, and ``second_valid``
   and ``second_age`` of the entry behind it. The network keeps, per input, the
   grant register: ``grant_valid``, ``grant_entry`` (one-hot over the entries)
   and ``grant_out`` (one-hot over the outputs). Per output it keeps
   ``grant_in`` (one-hot over the inputs, the same grants seen from the
   output), the select register ``select_in`` (``grant_in`` one cycle later),
   the round-robin pointer of its arbiter, and on the request network the
   credit count ``credit_count`` with the two flags ``credit_ge1`` and
   ``credit_ge2`` (count at least one, at least two). These are all the
   allocator reads, and none of them is written from a value that the allocator
   forms in the same cycle except the grant registers and the pointers.

Reset
   The control registers of the crossbar reset as follows. The buffer RAM and
   the output payload registers are not reset, because nothing reads them
   before a valid bit is set.

   .. list-table::
      :header-rows: 1
      :widths: 40 20 40

      * - Register
        - Held by
        - Reset value
      * - ``valid``, ``is_head``, ``is_second``, ``has_next``, ``older``
        - entry
        - 0
      * - ``busy``, ``head_valid``, ``second_valid``, ages
        - queue
        - 0
      * - ``grant_valid``, ``grant_entry``, ``grant_out``
        - input
        - 0
      * - ``grant_in``, ``select_in``, ``out_valid``, round-robin pointer
        - output
        - 0
      * - ``credit_count``
        - request output
        - ``l2_in_depth`` (8), the input buffer depth of the slice
      * - ``credit_ge1``, ``credit_ge2``
        - request output
        - 1

   ``grant_in`` and ``select_in`` act as valid bits of their own (their OR
   lowers the credit count and raises ``out_valid``), so both must reset with
   ``grant_valid``. A grant held at reset therefore spends no credit and sends
   no flit after reset. ``make test-xbar`` asserts reset in a cycle in which
   every request output and every response input holds a grant, and then
   checks that no flit leaves and that each stopped slice receives exactly
   ``l2_in_depth`` flits. The power-on reset of the testbench starts from
   random register values and is checked the same way.

Stages
   A flit presented in cycle p is written into the buffer at the end of p and
   appears in the registers as the head or second of its queue in p+1, which is
   its first possible A. In A the allocator forms the candidates, the offers,
   the acceptances and the grant, and registers the grant at the end of A. In P
   the grant registers drive: the queue pops ``grant_entry`` (one-hot), moves ``is_head``, ``is_second`` and the four queue registers,
   the buffer RAM reads the row ``grant_entry`` (its binary index is encoded in
   P from the one-hot register), the entry's ``valid`` falls at the end of P,
   and the credit count of every output with a ``grant_in`` bit falls by one.
   ``select_in <= grant_in`` at the end of P. In S the read data is at the RAM
   output, and every output register takes the AND-OR of the inputs' read data
   under ``select_in``, and ``out_valid`` is high in S+1. The input's credit
   goes back in S, registered from the read in P. The latency from presentation
   to the output is four cycles (p+1 is A, the flit is at the output in p+4).

Candidates and the mask of granted entries
   An entry granted in A is popped in P and gone from the registers in P+1, so
   it is in the registers during exactly one allocation (P) after its grant. In
   that allocation it is masked, and the entry behind it in its queue takes its
   place. The candidate of input i for output o in a cycle is therefore the
   second of queue o if ``grant_out[o]`` of input i is set, and the head of
   queue o otherwise; its valid bit and age are ``second_valid``/``second_age``
   or ``head_valid``/``head_age``, a 2-to-1 select on registers. In the entry
   domain the same candidate set is ``is_head & ~grant_entry``, plus
   ``is_second`` for the entry whose queue output has ``grant_out`` set.
   Because an input has at most one grant in flight and pops it in the next
   cycle, the mask is one entry per input and lasts one cycle, an entry is
   never granted twice, and a queue alone can be granted in every cycle (its
   head in A, its second in P, its third in P+1, which by then is the second of
   the new head).

Credits
   On the request network the allocator counts, for output o, ``credit_count[o]
   - grant_in_valid[o]`` credits, where ``grant_in_valid[o]`` is the OR of
   ``grant_in[o]``: a flit granted in the cycle before has spent its credit
   although the count takes it only at the end of P. An output is available
   when this is at least one, that is ``credit_ge2 | (credit_ge1 &
   ~grant_in_valid)``. At the end of every cycle ``credit_count <= credit_count
   - grant_in_valid + out_credit`` and both flags are registered from that next
   value, so a returned credit counts from the cycle after its return, and no
   credit is counted twice.

   A credit returning in the grant cycle: count 1, output o granted in A while
   ``out_credit[o]`` is high. In A the allocator saw one credit. At the end of
   A the count becomes 2 (the grant is not taken yet). In P the allocator sees
   2 minus the pending grant, one credit, and may grant o again. At the end of
   P the count becomes 2 - 1 = 1 (plus any credit returned in P), and in P+1
   the grant of P is pending, so o is available only if a credit returned in P.

   A head granted with the last credit: count 1, no grant pending, o granted in
   A. In P the allocator sees 1 - 1 = 0 and offers o to nobody, not even the
   second of the granted queue. At the end of P the count is 0, or 1 if a
   credit returned in P, in which case o is available again in P+1. The
   response network has no credits and every output is always available.

Age
   Every entry's age is 0 in the cycle after its write and goes up by one in
   every cycle, with or without credit, until it saturates at ``AgeMax``. The
   queue registers copy it: ``head_age`` and ``second_age`` go up with the same
   rule, and when a pop or an arrival changes the head or the second of a
   queue, the register takes the saturated increment of the new entry's age
   (the age that entry has in the next cycle), or 0 for an arrival written in
   that cycle. Ages are compared only between inputs, at an output: input j is
   older than input k at output o when the age of j's candidate for o is
   strictly larger, and equal ages are a tie. Within an input no age is
   compared: the input uses the arrival order ``older``, which is exact and
   never saturates.

Offer and accept
   The allocation is output-first, in two iterations within A. In the first
   iteration every output with a credit takes requests from every input that
   has a valid candidate for it, and offers itself to the oldest requester,
   ties going round-robin from its pointer (``rvm_age_arb``). An input with
   offers accepts the offer whose candidate entry arrived first, by ``older``,
   over the entries that the offering outputs name. The second iteration
   repeats this over the outputs that the first left without an accepted offer
   and the inputs that received no offer in the first (an input with an offer
   always accepts one), with the same ages, pointers and order. An output whose
   first offer went to a candidate of saturated age and was declined stays out
   of the second iteration and idles for the cycle, so that a waiting saturated
   head is never passed by a grant that moves no pointer (see Head wait). Both
   arbiters of an output read its one pointer, so ``rvm_age_arb`` is split into
   a combinational pick that takes the pointer as an input and the pointer
   register. An input is thus granted at most once in a cycle, because its
   buffer has one read port, and an output at most once, because it sends one
   flit. An output's pointer moves past the accepted input only when its
   first-iteration offer is accepted. The second iteration moves no pointer. It
   only fills a match the first left empty, so it cannot move a pointer past a
   waiting head.

   The second iteration does not wait for the first acceptance. Its requests
   are gated by ``offered1[i]`` (the OR of the first offers to input i), which
   comes straight from the first arbiters, so its arbiters run beside the first
   acceptance. Only its result is gated: an output takes its second offer if
   its first offer was not accepted and did not go to a saturated candidate
   (the OR over inputs of the first offer and the bit that the candidate's age
   is ``AgeMax``, formed beside the first acceptance). The acceptance works in
   the entry domain: ``offer_entry[e] = candidate[e] & OR_o(dest_onehot[e][o] &
   offer[o][i])``, ``accept[e] = offer_entry[e] & ~OR_f(offer_entry[f] &
   older[f][e])``. ``accept`` is the one-hot ``grant_entry``, and
   ``grant_out[o] = OR_e(accept[e] & dest_onehot[e][o])``.

Output select
   Each output register is written in S from the read data of the buffer RAMs:
   bit b of output o is the OR over inputs i of ``select_in[o][i] &
   read_flit[i][b]``, an AND-OR of ``NUM_IN`` terms under a one-hot select from
   a register, with no binary index and no decoder. ``select_in`` has at most
   one bit set, and ``out_valid`` in S+1 is its OR registered in S.

Pops and new heads
   The pop in P uses only ``grant_entry`` and the links, all registers, and the
   arrival of P (``in_valid``, ``in_dest``). The second becomes the head
   (``head_age <= sat(second_age + 1)``), and the entry behind the second, if
   any (``next_entry`` of the second), becomes the second, with the saturated
   increment of its entry age. An arrival in P joins the tail of its queue. It
   becomes the head when its queue is empty or its only flit is the one popped,
   and the second when its queue holds one flit that stays, or two of which the
   head is popped. The new head and second are in the registers in P+1, so the
   allocation of P+1 sees them without a bypass. The allocation of P itself
   already offered the second in place of the popped head.

Throughput
   On the response network an input sends in a cycle when some output accepts
   it. The queue heads change only through grants, so the allocation of every
   cycle sees the same candidates that an allocator of the same cycle with a
   combinational pop would see, with the popped head replaced by the second.
   The registered grant costs no cycle of any queue, and an input is granted in
   back-to-back cycles whether the grants come from one queue (head, then
   second) or from different queue entries. With 32 outputs and a 16-entry
   buffer an input holds candidates for about twelve outputs under uniform
   traffic, so two output-first iterations nearly saturate the response
   network. A single queue alone sends one flit per cycle. The request network
   at one slice needs as many credits as the credit loop is long (a grant in
   A, the flit at the slice in A+3, its credit counted from A+4), which the
   eight credits of a slice cover.

   ``make test-xbar`` measures the throughput over 8,000 cycles after 1,000
   cycles of warm-up, with every input offered a flit in every cycle for a
   uniformly random output and every slice taking a flit per cycle:

   .. list-table::
      :header-rows: 1

      * - Network
        - Flits per input per cycle
        - Target
      * - response, 16x32
        - 1.000
        - 0.9
      * - request, 16x16, eight credits per slice
        - 0.887
        - none
      * - response, 2x4
        - 1.000
        - 0.9
      * - request, 2x2
        - 0.977
        - none

Head wait
   A flit is a candidate from the first cycle in which it is the head of its
   queue, or the second of a queue whose head is granted in the cycle before.
   Counted cycles are those in which its output is available (above); on the
   response network every cycle counts. A flit is granted within ``AgeMax +
   Depth * NUM_IN`` counted cycles of becoming a candidate (287 at the default
   sizes on either network, 63 at two SMs and two slices).

   Derivation. Let F be the candidate of input i for output o. (1) F's age is 0
   or more when it becomes a candidate and rises in every cycle, so after at
   most ``AgeMax`` cycles, counted or not, no candidate is older than F at o,
   and from then on F requests o in every counted cycle. (2) In a cycle that
   does not count, no input requests o, so o's pointer keeps its value. (3) In
   a counted cycle o makes a first-iteration offer, to i or to a rival j that
   is tied with F and ahead of i in round-robin order from o's pointer. (4) An
   input j offered o accepts an entry that arrived no later than its candidate
   Fj for o, because it accepts by arrival order and Fj is among its offers,
   and every accepted entry leaves. At most ``Depth - 1`` entries of j arrived
   before Fj, so j is offered o in at most ``Depth`` counted cycles before it
   accepts Fj, however these cycles are spread and whatever happens in between,
   provided Fj stays j's candidate for o. (5) Fj stays until o grants it, and
   while F waits o grants only through a first offer: its first offer goes
   every counted cycle to a saturated candidate (F's or a tied rival's), and an
   output whose declined first offer went to a saturated candidate takes no
   second offer. So o sends only when its first offer is accepted, and then its
   pointer moves past the receiver j, which stays behind i until the pointer
   passes i. Hence at most ``NUM_IN - 1`` rivals hold o's offer ahead of F, for
   at most ``Depth`` counted cycles each, and by (4) for i itself F is accepted
   within ``Depth`` counted cycles of o's offers to i. The sum is ``AgeMax +
   Depth * NUM_IN`` (the grant falls in the last counted cycle, one below it).
   The argument does not depend on the output's credit history, because an
   input's acceptance uses arrival order and keeps no pointer. The bound is
   checked by ``make test-xbar`` in every phase and by a bounded formal run at
   2x4 on the response network. The longest counted waits that
   ``make test-xbar`` measured over all its phases are 40 cycles on the request
   network and 42 on the response network at 16 inputs, and 8 and 11 at two.

Timing
   The longest path of the allocator starts and ends at registers: the 2-to-1
   age select of the candidate, the strict age compares and their tie terms at
   an output, the first arbiter, ``offered1``, the second arbiter, the gate by
   the first acceptance (which runs beside the second arbiter: entry offer,
   arrival-order accept, output accepted), the second entry offer and accept,
   and the grant registers. The link logic, the RAM read address and the
   credit count are in P and start from the grant registers. The crossbar's
   worst path in ``make synth`` is a grant-to-grant path of this allocator
   (Synthesis).

Cost
   Each output compares the candidate ages of all input pairs (120 five-bit
   compares per output, 32 outputs on the response network and 16 on the
   request network), and each entry holds a one-hot destination and
   ``is_second``, each queue four registers. Each output selects its flit by
   an AND-OR over the one-hot grants, which is smaller than a 16-to-1
   multiplexer on a binary index.

Stall output
   ``stall`` of the request network reports the allocation of the cycle before:
   it is the OR over inputs of a registered "had a candidate in A" and not
   ``grant_valid``, formed in P from registers, so the grant reaches no counter
   in A.

L2 slice
--------

Stages
   A pass goes through four stages. The issue stage chooses one pass and
   reads the tag row of its set. The arbiter takes, in this order, a lock
   pass, an install, a system invalidation sweep pass, a maintenance pass, a
   replay, a new request from the input queue and a scrub read. An urgent
   scrub read goes ahead of all of them (see Patrol scrubber), and the issue
   cycle of an atomic result is open only to an atomic that follows its owner
   (see Atomic result slot). Replays and new requests are held while the
   miss handler's stager has waited long for its read (see Miss path, Stage)
   and after an urgent scrub read has found its way held (see Patrol
   scrubber).
   The update stage compares the tag entries as
   read, looks up the MSHRs, the write-back buffer, the replay queue, the
   locks and the atomic pipeline, chooses the victim and decides (see
   Decision modules). The data stage reads or writes the sectors of the pass
   in the data array. The result stage checks the ECC of the sectors read,
   merges a partial store, starts a correction, and hands the data to the
   responder, the atomic unit or the write-back buffer. The tag row and the
   pseudo-LRU tree of the set are written one cycle after the update stage
   (see Replacement state and tag writes).

Line order
   Requests to one line are processed in arrival order. A request that finds an
   older request to its line in the replay queue, in an MSHR, in the atomic
   pipeline or in the lock table (a partial store or an ECC correction that has
   not yet reached the array), waits behind it. There are two exceptions. An atomic to a present
   sector follows an earlier atomic of its line into the atomic pipeline and
   takes the forwarded result, so that one word sees one lane operation per
   cycle. A partial store to a valid sector joins the lock of an earlier
   partial store to its sector while no older request to the line waits in the
   replay queue, or takes a lock of its own beside the locks of partial stores
   to other sectors (see Partial stores to one line). A line
   with an operation in the atomic pipeline is never chosen as a victim.

Replay wake-up
   The replay queue retries its head when something it may wait for is freed:
   an MSHR, a write-back buffer entry, a lock or an install pass, and also when
   the replay ahead of it has left the queue or when an atomic leaves the line
   window of the update stage, six cycles after its own update. A timer
   retries the head after 63 cycles without such an event. An entry issued
   right behind the head (see Replay rate) needs no wake-up.

   A head that goes back while no MSHR, write-back buffer entry or lock is
   free keeps the next free entry of that kind for itself until it leaves the
   queue. A new request in the update stage meanwhile finds no free entry of
   that kind and replays, because the request issued in the cycle of a release
   reaches the update stage one cycle ahead of the woken head and would take
   the entry, and a stream of requests timed to the releases could keep the
   head waiting without bound. The kinds kept add up over the head's passes,
   because a head that needs two kinds (a miss with a dirty victim needs an
   MSHR and a write-back buffer entry) finds only one of them free at the pass
   after either release. Lock passes, installs and replays can still take a
   free entry.

Replay rate
   The queue keeps its payload in a RAM that is read one cycle ahead. An issue
   reads the entry behind the one issued, and while the head is in the update
   stage the entry behind the head is offered. That entry issues at once when
   it and the head are atomics of one line and it is not system-shared, so a
   queue of atomics to one word drains at one per cycle. Any other entry waits
   until the head has left and issues two cycles after it. A head that stays
   is read again and can retry three cycles after its previous issue at the
   earliest.

   An entry issued behind the head reaches the update stage when the head's
   outcome is known. If the head has stayed in the queue, the entry is
   squashed: the update stage sees no pass (the tag set is still written back
   unchanged), the entry is not popped, and it is read again behind the head,
   so two entries of the queue never swap. Only the head can pop.

   The queue also keeps the line of every entry in flip-flops for the
   line-order check, with its sector and the mark of a failed fill (see Miss
   path, Atomic misses). Because the push is decided late in the update stage,
   the free slot at the tail takes the line, sector and mark of every pass, and
   the occupied slots follow from the head and the fill level.

Partial stores to one line
   A partial store to a valid sector takes a lock, reads the sector in the
   data stage, merges its bytes into it in the result stage and writes the
   sector back by a lock pass. The update stage takes a lock only while two
   entries are free, because the last free entry is kept for corrections
   (see Corrections), and a store that finds one or none free waits in the
   replay queue. The lock is offered to the issue stage in the
   result cycle of its read, because the merged sector is written at that
   clock edge, so the lock pass can be in the update stage three cycles after
   the store.

   A later partial store to the same sector joins the lock while the lock is
   taken, reading or waiting to be picked, unless an older request to the line
   waits in the replay queue. The store is acknowledged and writes its bytes
   into the lock's sector one cycle after its update stage. Those bytes are
   newer than the merge of the first store and win where both land at one
   clock edge, and a lock picked in the store's update cycle takes them
   through a bypass into its pass. The acknowledgment takes the lock's poison
   bit in the result stage, which the first store's read has set by then, so
   a store that joins a poisoned sector gets ``RVM_ERR_WRITE`` as if it had
   read the sector itself. Full-sector and system-shared stores, corrections
   and the lock of a full-sector store into a new way take no merges.

   A fresh double-bit error in a clean sector is treated differently, because
   memory holds a good copy. The lock is marked for a refill instead of
   poison, and the store and the stores that join it are acknowledged without
   an error. The lock keeps the OR of their byte masks. Its pass invalidates
   the sector and allocates an MSHR for the line as a partial write miss of
   the sector with the lock's bytes, so that the fill is merged under them and
   the sector is installed dirty. The pass retries while the line has an MSHR
   or a write-back buffer entry or no MSHR is free. Such a lock is then not
   offered again until an MSHR, a write-back buffer entry or an install pass
   is released, or for at most 32 cycles, because its retries would otherwise
   take every issue slot from the install it waits for. A system-shared store has
   already written its bytes through the write-back buffer, so the pass of its
   lock only invalidates the sector. Whether the sector was clean is taken
   from the tag when the lock is allocated, and it cannot change while the
   lock is held, because every other write to the sector waits for the lock.

   A partial store to another sector of the line takes a lock of its own when
   its sector is valid, it is not system-shared, two locks are free and every
   lock of the line belongs to a partial store to a valid sector. Otherwise it
   waits in the replay queue, so a correction lock holds back every store of
   its line. Each sector has at most one lock, and reads, atomics and
   full-sector stores of the line wait for every lock. A correction of another
   sector takes its lock beside the store locks (see Corrections). If an
   uncorrectable tag error drops the line in between, the first
   lock pass rebuilds the entry with its own sector (see Acknowledged writes
   in a sector lock), and the pass of a store lock then writes its sector into
   that entry, although the sector is not valid there, and marks it valid and
   dirty.

   ``make test-l2`` (same-line store phase) sends 64 partial stores back to
   back to one sector of a resident line and 64 to its four sectors in turn,
   and fails if either burst takes more than 2 cycles per store plus 16
   cycles. It also checks reads and full-sector stores between the stores and
   a store that joins a poisoned sector. The atomic behind lock phase sends two
   atomics right behind a partial store or a correction of their sector, and
   the load behind lock phase sends an exact load of a sector behind a partial
   store's lock and then two partial stores to the same bytes. They fail unless
   every atomic returns the reference model's old value and every load returns
   exactly the data of the stores sent before it, and unless an atomic met a
   lock of its line and a store met an open lock while a load of its line
   waited. The correction refill phase makes the
   read of a partial store find a fresh double-bit error in a clean sector,
   with two stores joining its lock, and fails unless every store is
   acknowledged without an error, a later load returns memory's bytes merged
   with the stores and a write-back of every line sends no poisoned beat. The
   lock drop phase holds the lock passes of one or two partial stores behind
   atomic bubbles, so that the first lock pass reads the tag row unforwarded,
   and drops the line with a double flip on that read; the rebuilt entry must
   hold every locked sector. Assertions in ``rvm_l2_lock`` and
   ``rvm_l2_decide`` check that a merge lands only on the pending write of a
   store lock of its own way and sector, before that lock's pass has read its
   data or through the bypass, that the acknowledgment reads the poison after
   the first store's merge, that no sector has two locks, that a lock is
   taken beside others only by a partial store, and that a store lock poisons
   only a sector that was dirty or poisoned before its read.

Corrections
   A load, atomic or scrub read whose result finds a single-bit error, or a
   double-bit error in a sector that is not yet poisoned, starts a correction
   of the lowest such sector. The correction carries no data. It is a partial
   write with an empty byte mask that the slice issues to itself, and it takes
   a lock in ``rvm_l2_lock`` at the end of the read's result cycle. Passes
   that reach the update stage from the next cycle on see the lock, so
   younger reads, atomics and stores of the line wait behind it in arrival
   order, and the victim choice and the scrubber skip its way. Passes that
   were already past the update stage are older than the correction and
   reach the array before it reads the sector.

   The first lock pass reads the sector again. It retries while the line has
   an operation in the atomic pipeline, and it ends without a read when the
   line has left its way. If the read finds no error, the lock is released
   and nothing is written, so a write that reached the sector after the read
   that found the error is kept. A single-bit error is corrected in the
   result stage and written back by a second lock pass. If the read finds a
   double-bit error, the second pass poisons a dirty sector or invalidates a
   clean one and writes no data. A sector made dirty only by an atomic whose
   result was not written counts as clean (see Atomic unit). The read logs a
   double-bit error unless the read that started the correction had logged
   one, and counts it as a scrub error when a scrub read started the
   correction.

   A correction takes no lock when its sector already has one or gets one in
   the update stage in the same cycle, because that lock reads the sector
   after the read that found the error and rewrites or drops it. Two
   corrections of one sector therefore make one pass. A correction takes the
   highest free entry and the update stage the lowest. Because the update
   stage leaves the last free entry alone, the two never meet, and a
   correction finds a lock unless other corrections hold the kept entry. A
   correction that finds no free entry is dropped, because its record is
   already logged and the next read of the sector finds the error again.
   The correction of an atomic that carries the sector's clean mark is the
   exception. It is kept until it takes a lock (see Atomic unit), and in the
   cycles in which it is offered again the correction of a load in the
   result stage is dropped. Corrections reach the lock table through
   ``rvm_l2_amo_path``, which chooses between the two. Corrections never
   hold the issue stage.

   ``make test-l2`` (correction race phase) makes a load of a dirty sector
   with a fresh double-bit error meet a full-sector store to it one and two
   passes behind, and fails unless a later load returns the store without an
   error and a write-back of every line sends no poisoned beat. The
   correction keep phase starts single-bit corrections while a partial store
   takes a lock in the result cycle, while a store holds a lock of the same
   line and while refill locks (see Partial stores to one line) that wait for
   misses fill the table. It fails unless every corrected record has its
   correction pass and the next read of the sector finds no error.

   Further phases of ``make test-l2`` fail unless every load and atomic
   returns the reference model's data and status and every expected record,
   and no other, is logged:

   * scrub store race: a scrub read finds a single- or double-bit error in a
     dirty sector while a full-sector store to it is sent zero to seven cycles
     after the scrub read before. It also fails unless the store met the
     correction in the data stage and in the update stage.
   * atomic correction: a load finds a single-bit error and two atomics of
     the sector follow it. It also fails unless an atomic result is written
     while the correction waits.
   * double correction: two loads find the same single-bit error, and exactly
     one correction pass must follow.
   * evicted correction: a streaming load of the least recently used line of
     a full set finds an error and a miss right behind it evicts the line. It
     also fails unless a correction pass finds its line gone.
   * full lock table: seven refill locks and a correction fill the table when
     a second load finds an error. It also fails unless a hit sent behind it
     is answered within 200 cycles while the stores still wait, and the next
     load of the sector corrects it.
   * second flip: a second bit of the word flips between the load that found
     a single-bit error and its correction's read. The double-bit record must
     be logged, a clean sector refetched and a dirty one read as poisoned.
   * scrub full table: partial stores hold seven locks while the scrubber
     finds a single-bit error. A load of the sector sent while they still
     hold their locks must find no error.

   Assertions in ``rvm_l2_lock`` check that a correction never writes a
   sector that any write reached after its own read, that it writes only
   after a read without a double-bit error, and that it takes a free entry.

Atomic unit
   The atomic unit keeps no sector beyond its read, execute and write pipeline,
   and writes every result without poison back to the array. An atomic reads
   its sector in the data stage and enters the unit in the result stage. The
   unit takes the sector instead from the newest older op on the same set, way
   and sector that is still in its execute, result or delay register or was
   written in the two cycles before, which is every op presented up to five cycles
   earlier. An FP32 add takes its operand straight from the adder when the op
   ahead wrote the same word, so the loop is the adder and one 2:1
   multiplexer. The cycle after a two-lane atomic is closed to atomics,
   because the unit executes its second lane then.

   A result is poisoned when its read found a double-bit error, when the tag
   entry marks the sector poisoned, or when the result it was taken from was
   poisoned. Such a result is not written (``result_valid`` of
   ``rvm_l2_amo_path`` stays low while the unit still answers and frees its
   slot), and its lanes are answered with ``RVM_ERR_DATA``. The array then
   keeps the faulty codeword, so the correction that the read started finds
   the double-bit error again. An atomic to a line that is not system-shared
   has already marked its sector dirty in the update stage, before its read
   was checked. The pass therefore carries the sector's dirty bit from before
   the atomic (``clean`` of the stage). When the read found a double-bit
   error, the correction lock takes this mark from the result stage, and its
   fix pass invalidates a sector that was clean before the atomic (valid,
   dirty and poison cleared) although the tag entry shows it dirty. A sector
   that was dirty before the atomic is poisoned. A load that found the same
   error one or two cycles before the atomic may already hold the correction
   lock, which then takes the atomic's mark. After a single-bit error the
   result is written, so the mark is not taken. A sector of a system-shared
   line stays clean and is invalidated as well.

   A correction with the clean mark that finds no free lock is not dropped,
   because the dirty bit would then stay. ``rvm_l2_amo_path`` keeps up to
   four such corrections and offers the oldest to the lock table in every
   cycle without an atomic or a scrub read in the result stage, until the
   table takes it as a new lock or joins it to a correction lock of the
   sector. A load's correction in the result stage in that cycle is dropped.
   Scrub reads are at least three cycles apart, so they cannot hold the
   waiting correction off, and the scrubber's own drop check stays as it
   was. Only the valid bits and pointers of the waiting corrections take the
   lock table's late drop signal. While a correction waits, its line
   counts as busy in the atomic path's line and way lookups, so loads,
   stores, lock passes, evictions and scrub reads of the line wait, and no
   atomic is admitted. Only atomics already issued can then add a
   correction, one each, which bounds the count at four.

   A system-shared atomic whose result is poisoned and whose sector was clean
   does not write the result into its write-back buffer entry, because
   memory holds the good copy (``through_drop`` instead of
   ``through_valid``). The entry takes out of its mask the bytes of the
   atomic's sector that no earlier store of the entry wrote, which it keeps
   from the atomic's command, and stops waiting for the atomic's data. Its
   burst then carries only the stores' bytes, or one beat without a strobe,
   and memory keeps its copy of the atomic's words. The write response, the
   stores' acknowledgments and the atomic's response follow as for any
   such entry. The poisoned result of a dirty sector goes to the entry with
   its poison bit, as a write-back of the sector would.

   No access reaches the sector between the atomic and the fix pass. Stores
   and evictions of the line wait while the atomic is in the unit, then while
   its correction waits, and then behind the correction lock, and an atomic
   right behind takes the poisoned result from the unit and is not written
   either. An atomic that arrives after the correction lock waits, finds the
   sector invalid and is performed on a copy fetched from memory. Assertions
   check this for the four cycles after the atomic's result stage (in
   ``rvm_l2_slice``, accesses other than atomics), while the correction
   waits (in ``rvm_l2_amo_path``, every access) and from the correction's
   read to its write (in ``rvm_l2_lock``). The data stage in the atomic's
   result cycle, and the cycles from the lock's allocation to its read, are
   argued from the lookups and not asserted.

   ``make test-l2`` (atomic error phase) sends 64-bit add, 32-bit exclusive or,
   FP32 add and 64-bit compare-and-swap atomics to clean, dirty and
   system-shared sectors with a double-bit error in a word that they do not
   change, in some rounds with two more atomics right behind, and atomics to a
   poisoned sector. It fails unless every atomic is answered with
   ``RVM_ERR_DATA`` and a later load finds a dirty sector poisoned. A clean
   sector, system-shared or not, must be read again from memory and return
   the reference model's bytes without an error. The line is then pushed out
   of its set by loads of one other line per way, and no beat of that sector
   may be written with the poison bit. An atomic that follows and reaches a
   clean sector after it was invalidated may be answered without an error. The
   old value of such an atomic, and one answered with a data error, may be the
   word in any state of the reference model since the atomics were sent. The
   phase also fails unless an atomic took its sector from the unit, a
   system-shared result was left out of its write and a clean sector was read
   again and pushed out. Four further rounds send a load of a clean sector
   with a double-bit error one pass ahead of an atomic to it, so that the
   load's correction already holds the lock. They fail unless the sector is
   then read again from memory without an error and at least one of their
   atomics read the sector itself and was answered with ``RVM_ERR_DATA``.

   The containment phase of ``make test-l2`` sends a system-shared atomic to
   a clean sector with a double-bit error, once alone and once right behind a
   full-sector store to another sector of the line, whose open write it
   joins. It fails unless the atomic is answered with ``RVM_ERR_DATA``, no
   beat of the line carries poison and no ``POISON_WRITE`` record is made,
   memory holds the store's bytes as the reference model does, and a later
   load reads the sector from memory without an error. It then fills the
   lock table with seven refill locks and a load's correction and sends an
   atomic to a clean sector with a double-bit error right behind that load,
   so that the atomic's correction finds no free lock. Loads of one other
   line per way then push the line out. The phase fails if a beat of the
   line carries poison, if a later load does not return the reference
   model's bytes from memory without an error, or if the atomic's correction
   never met the full table.

Atomic result slot
   The result of an atomic is written in the data stage of the pass issued
   five cycles after it (the bubble). That slot is open only to an atomic that
   follows its owner, which the issue stage recognizes by the owner's line and
   sector, registered at the owner's update stage. System-shared atomics never
   take it.

   An atomic whose sector entered the atomic unit in one of the five update
   stages before its own does not read the array, because the older op is
   still within reach of the forwarding. It leaves its data stage to the
   result, and its poison comes from the older result and the tag entry. An
   atomic admitted into a bubble either replays for another hazard or is such
   a follower, because its owner entered the unit five update stages before it
   and holds its line. An atomic that did not enter the unit (it replayed or
   was squashed) gives its slot back one cycle after its update stage. A stream of atomics to one word thus issues
   one per cycle whatever its lane count, each in the slot of the result five
   ahead, and ``make test-l2`` (hot word phase) measures 400 single-lane
   atomics in 411 cycles for 64-bit add, 32-bit add, FP32 add and
   compare-and-swap each.

   Such a stream leaves no issue cycle to the other passes, so the issue
   stage counts the bubble cycles in which a lock pass, an install, a sweep
   or maintenance pass, or a woken replay that does not follow, waits. After
   32 of them it holds the following atomics, new and replayed, until a cycle
   without a bubble. The atomics already issued make at most five more
   bubbles, so the waiting pass takes a cycle within 37 bubble cycles, after
   which the stream goes on. An assertion in ``rvm_l2_issue`` checks that
   bound, and ``make test-l2`` (atomic stream phase) sends a load miss and
   1,500 single-lane atomics to one word right behind it, and fails unless
   the miss's install waits at most 37 cycles.

   The unit admits an atomic while fewer than sixteen are counted from issue
   to response, which covers the eight cycles from issue to the response
   queue at one per cycle and the wait for the response network.

Replacement state and tag writes
   The pseudo-LRU tree of each set (15 bits at 16 ways) is kept in flip-flops
   of ``rvm_l2_tag``, apart from the tag RAM. A hit moves the tree away from
   its way, a normal allocation does the same, and a streaming allocation
   turns the tree toward its way. Hits of streaming and uncached requests
   leave the tree unchanged.

   The tree is read in the update stage. The tree that the update stage
   decides is held in a pending register and written into its set at the end
   of the next cycle, so the decision reaches 15 flip-flops and not the
   flip-flops of every set. The pending register takes the tree that the pass
   read when it writes none. The set compare of the pass behind is made in
   the cycle of its tag read and registered, and a pass whose set equals the
   set of the pass ahead takes the pending register instead of the array.

   The tag RAM is written only when a pass changes an entry of its set (tag,
   valid, dirty, poison or system-shared bit), or when the read of the set
   found an error (see Tag ECC). A hit that changes only the tree writes
   nothing to the RAM. The compare is made in the cycle after the update
   stage, between the new entries and the entries the update stage was given,
   and the write follows in the same cycle.

   An assertion in ``rvm_l2_tag`` compares the tree of every pass with a copy
   that is written in the update stage itself. ``make test-l2`` (tree behind
   phase) sends two misses to a full set of dirty lines in consecutive cycles,
   four times, and fails unless the victims written back are those of a
   reference tree and the second miss met the pending tree of the first.

Tag ECC
   The compare and the decision use the tag entries as they are read from
   the RAM. The SECDED syndromes of the 16 ways are computed beside them and
   are never corrected into the decision. A pass that reads a nonzero syndrome
   in any way of its set changes nothing: no entry, tree, command or data
   stage access. It logs one tag record, for the lowest way with a
   double-bit error or, if there is none, the lowest way with a single-bit
   error, and its tag write carries the corrected set instead of its own, with
   every way that has a double-bit error invalidated. The record of a
   double-bit error is always marked uncontained and raises the interrupt,
   because the dirty bits read from the damaged entry cannot tell a dirty way
   from a clean one.

   The voided pass is decided again on the corrected set. The pass right
   behind it on the same set already takes the corrected entries through the
   tag unit's forward. The voided pass itself comes back through its source,
   which offers it again as after any other retry:

   .. list-table::
      :header-rows: 1
      :widths: 25 75

      * - pass
        - retried by
      * - request
        - the replay queue, like a hazard replay (a replayed head stays at
          the head)
      * - lock pass
        - the lock table, which offers the lock again
      * - install
        - the miss handler, as an install retry
      * - maintenance pass
        - the maintenance walk, which rewinds to the way of the pass
      * - system invalidation sweep
        - ``rvm_l2_sweep``, which rewinds its walk to the set of the pass and
          takes a finish only once every set has been issued again
      * - scrub read
        - the scrubber, as for a held way

   A pass is not held in the update stage, because the atomic result slot
   and the replay entry issued behind the head are placed by the issue cycle,
   and a hold would move the passes behind against them. A fill, sweep step
   or lock pass therefore never takes a replay slot for a tag error, but a
   voided request does enter the replay queue, and the repair copy below
   keeps a stuck bit from filling it.

   A stuck bit would void every pass that reads its set from the RAM. The tag
   unit therefore keeps a repair copy of the last set that was written back
   after an error, updated by every later write of that set, and a read of
   that set takes the copy when no forward applies. The copy is dropped when
   its set reads clean from the RAM again, so a transient fault frees it at
   the next read and a new fault in the set is found then. A set with a
   lasting fault costs one voided pass each time the copy moves to it, and
   never stops. The copy holds one set, so two sets with lasting faults that
   are used in turn void passes in turn.

   Assertions in ``rvm_l2_decide`` check that a voided pass changes nothing
   and always has a retry, and in ``rvm_l2_tag`` that forwarded and repaired
   entries carry no error flag. ``make test-l2`` (stuck tag bit phase) holds
   a tag bit of one way at one under 900 loads, stores and atomics to 24
   lines of the set, a system invalidation, a maintenance write-back of every
   line and scrub reads, and moves the repair copy away between rounds and
   before each sweep. It fails if a request is not answered or answered
   wrongly, unless reads were served by the copy, or unless a request, a
   system invalidation sweep pass, a maintenance pass and a scrub read were
   each voided at least once.

Update stage timing
   Several inputs of the update stage are prepared a cycle early so that its
   path starts at registers and ends at registers:

   * The update stage only registers the new entries of every pass, and the
     tag unit decides whether they differ, encodes them and writes them one
     cycle later (see Replacement state and tag writes).
   * A pass reads a set that can miss two updates: the one written in the
     cycle of its read and the one made by the pass just ahead of it. The tag
     unit forwards both, the younger first, with no error flags. Every pass is
     forwarded, whether its set is written or not, so the set compares for
     this choice are made in the cycle of the read and registered.
   * The staged install of the miss handler (line, way, valid, dirty and
     poison masks, failed bytes) is registered in ``rvm_l2_update`` when the
     install pass is issued. The miss handler keeps it unchanged during the
     install, except
     that a system invalidation in the issue cycle closes a system-shared
     entry to installing, which the register takes into account.
   * The outcome of an install pass (done or retry) reaches the miss handler
     through a register, a cycle after the update stage (Miss path, Stage).
   * The line of a lock pass is registered at issue from the lock table, as
     the staged install is, so the line lookups of the update stage start at
     registers and not at the lock table's select by the lock index. A picked
     lock is in use and keeps its line until its pass is done.
   * The miss handler compares the sets of its pending misses with a copy of
     the update stage's set in a register of its own, because ``t_set`` drives
     many units and reached that compare late. Both registers take the
     arbiter's set in every cycle.
   * The hit, miss and replay events leave the slice through a register of
     ``rvm_l2_events``.
   * The lock table and the atomic path compare the sets of their entries
     with the issued set a cycle early and keep one match bit per entry, so
     their held ways are formed from registers. An entry written in the
     issue cycle is compared with the value it takes. The decision compares
     with a copy of ``t_set`` that ``rvm_l2_update`` holds. Assertions in
     both units check every match bit and the held ways against the direct
     compare with the update stage's set, and ``make formal`` proves the
     atomic path's (``early_set``).
   * The victim is chosen as a one-hot vector, and its dirty mask, line and
     buffer match are selected by AND-OR, because the held ways arrive late.
     Whether the victim is dirty and may be evicted is formed per way and
     selected in the same way. A maintenance pass takes its way, line and
     buffer match from its way register and not from the victim choice. It
     decodes the register and compares its range in every way before the
     select.
   * The tag compare gives a one-hot hit vector. The hit way, its valid and
     poison masks and the present sector are selected from it by AND-OR, and
     are zero without a hit. Whether any sector of a request hits or misses
     is formed per way from the sector masks and selected in the same way.
     The lock and install passes take the line compare of their way from the
     same compares.
   * A request allocates a way only on a miss, where every hit field is
     zero. The allocation and the new entry are therefore taken from a second
     copy of the request decision with its hit inputs tied to zero, so the
     write of the new entry does not wait for the compare. The new tree is
     selected by the hit alone, because the tag unit takes it only with its
     write flag.
   * The miss entry's index and way, the bytes and poison forwarded from the
     write-back buffer and the write data of a lock pass are formed without
     the decision. Their readers use them only with the command or pass
     valid.
   * ``rvm_l2_drain`` counts a write-back buffer entry as busy when the
     buffer applies its allocation, and a new MSHR one cycle after its
     allocation.
     The drain and write checks of the maintenance sweep include that
     cycle.
   * The write-back buffer registers the command of the update stage and
     applies it to its entry one cycle later (see Write-back buffer command).
     The miss handler's counts and masks, a new lock, the replay queue's tail
     and fill, the atomic unit's slot counts and the system-shared flag of a
     set do the same (see Late commands).
   * An allocation always takes the first free MSHR, so the fields of a new
     entry are selected by the free index of the lookup and not by the
     command's index, and the data stage register takes every pass without
     an enable. Only the late valid reaches those registers. The same holds
     for the write-back buffer's busy and error bits of a new entry and for
     the merge registers of both line buffers.
   * Each of the 32 data array banks gates the row and the write flag with
     its own enable. A shared row would reach the 64 macro address pins from
     one gate of the result multiplexer in ``rvm_l2_result``, which synthesis
     does not buffer because the pins lie in other modules.
   * The line of every way is looked up in the write-back buffer while the
     victim is chosen, and the victim's result is then selected by the victim,
     so the buffer compare does not follow the victim choice.

   The update stage compares the tag entries as read, looks up the MSHRs, the
   write-back buffer, the replay queue and the locks, chooses the victim and
   decides in one cycle. The tag syndromes only void a failing pass at the
   end of the decision (see Tag ECC).

Decision modules
   ``rvm_l2_decide`` computes what every pass kind needs (the hit way, the
   victim and whether it may be evicted, the line of every way and the tree
   after a hit) and a base decision that changes nothing. One module per pass
   kind starts from the base and decides its own kind, and ``rvm_l2_decide``
   takes the decision of the kind in the update stage. It then adds the new
   way of an allocation and the eviction of a dirty victim and voids a pass
   with a tag error. A pass kind that replays a pass changes no entry, tree or
   command, so a replayed pass needs no clear of its own. The decision is one
   packed struct (``decision_t`` of ``rvm_l2_pkg``).

   .. list-table::
      :header-rows: 1
      :widths: 30 70

      * - module
        - decides
      * - ``rvm_l2_decide_request``
        - loads, stores, atomics and system invalidations
      * - ``rvm_l2_decide_lock``
        - lock passes of partial stores and corrections, and refills
      * - ``rvm_l2_decide_install``
        - installs of finished misses
      * - ``rvm_l2_decide_sweep``
        - maintenance passes and system invalidation sweep passes
      * - ``rvm_l2_decide_scrub``
        - scrub reads

Slice units
   ``rvm_l2_slice`` only connects its units. Besides the arrays, the issue
   arbiter, the decision, the lock table, the atomic path, the replay queue,
   the miss handler, the write-back buffer, the responder, the error record
   queue, the sweeps and the scrubber, four units hold the registers and the
   glue between them. No register lies between these units, so every signal
   has the timing that it would have in one module. The wide buses between
   them are the pass of the update stage (``t_next`` and
   its write data) into the result unit, the data array's read and write
   data, the staged install data for the write-back buffer's line write, and
   the tag entries as read for the error records.

   .. list-table::
      :header-rows: 1
      :widths: 25 75

      * - module
        - holds
      * - ``rvm_l2_update``
        - the copies of the update stage's set, the staged install, the line
          of the pass, the tag error, the system-shared flag of the set
          written, and the valid of every command, push and pop that the
          update stage gives another unit
      * - ``rvm_l2_result``
        - the data and result stage registers, the array access with the
          atomic result slot, the merge and check of a read, the correction
          request, the job status and the write-back buffer's line write
      * - ``rvm_l2_events``
        - the error records of the tag and data reads, the event counters
          and the issue holds from the record queue's room
      * - ``rvm_l2_drain``
        - the miss handler count and the write-back buffer's busy and error
          bits, from which the maintenance sweep's drain and write checks
          are formed, and the scrubber's hold during a sweep

   Assertions that read signals of more than one unit stay in the slice,
   under ``ifndef SYNTHESIS``. An assertion on the signals of one unit is
   in that unit.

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
     waiting command. A read miss therefore forwards the new bytes of a store
     into its MSHR, and a write or atomic merges when the entry is open and
     replays otherwise. An evicted or failed line is awaited (see Path to
     memory), so a read miss replays on it.
   * The free search skips an entry whose allocation waits, so two allocations
     in a row take different entries, and the per-way lookup that decides
     whether a dirty victim may be evicted also sees the waiting line.
   * An entry allocated by a store is open to merges. Its open state in the
     lookup counts the acknowledgment slot of a waiting merge, so merges may
     follow each other in consecutive cycles and never take a fifth slot.
   * The sender never picks an entry whose command waits. Once the command is
     applied, the entry waits two more cycles before it can be picked, so its
     first burst reads the line after the result stage has written it, and
     after the last merge has passed the line buffer's read-modify-write.
   * A write response, an acknowledgment or the release of a held entry never
     meets an entry whose command waits, because a command goes only to a free
     entry or to an open entry that has not been sent.

   An entry closes when its open time runs out or its acknowledgment slots
   are full, and a merge decided in the cycle of the close is still applied.
   Only a closed entry may be picked, and not while that merge waits, so the
   burst carries every merged byte. The mask and poison are captured one cycle
   before the AW and stay unchanged until the last beat.

   The command register takes every pass without an enable, because the
   valid is decided late, and its fields are used only with the valid.
   Assertions in ``rvm_l2_wbuf`` check each of these rules, that a waiting
   allocation is found by the line lookup and the victim lookup of the pass
   behind and is never offered to it as free, and that the bypassed mask and
   poison equal the entry after the command is applied.

   ``make test-l2`` checks the two hazards of a waiting allocation, and its
   write-back buffer window phase loads an evicted line whose dirty sector
   has a double-bit error one and two cycles after the eviction's pass. Both
   loads must report that sector as bad. The evict
   and read phase makes a miss evict a dirty line and sends a load or a
   partial store of that line in the next cycle, in six rounds, and fails if
   a later load returns other than the reference data or no lookup met the
   waiting entry. The eviction pair phase leaves one free entry, the others
   held by uncached stores whose write responses take 600 cycles, and sends
   two misses to a full set of dirty lines in consecutive cycles. The second
   finds no free entry and replays until a response frees one. It fails if
   the victims then read back differently from the reference or the second
   eviction never met the first's allocation of the last entry.

Late commands
   Besides the write-back buffer command and the tree (see Replacement state
   and tag writes), five results of the update decision are held in a register
   and applied at the end of the next cycle, when the next pass is in the
   update stage. Each unit shows the waiting result to its
   own lookups, so the pass right behind decides as if it had been applied.

   .. list-table::
      :header-rows: 1
      :widths: 22 39 39

      * - unit
        - applied one cycle late
        - seen by the pass behind
      * - ``rvm_l2_mshr_table``
        - the needed sectors, waiter count and reader sectors of the
          commanded entry
        - the waiter count and readers of the matched entry, which also give
          the address of its next waiter record
      * - ``rvm_l2_lock``
        - the state, line, way, sector and data of a new lock, and the bytes
          of a store that joins a lock
        - the line, way and merge lookups, and the free search, which skips
          the entry taken, and the lock pass through a bypass of the bytes
      * - ``rvm_l2_replay``
        - the tail and fill of a push (the entry and its line are written at
          once)
        - the occupied entries for the line-order check, the fill level for
          the issue stage's room check, and the next free entry
      * - ``rvm_l2_amo_path``
        - the slot, held-slot and bubble counts returned by an atomic that did
          not enter the unit
        - nothing, because the counts are high for that cycle only and admit
          fewer atomics
      * - ``rvm_l2_sweep``
        - the system-shared flag of the set, formed from the entries that
          the tag unit holds for the write of the set
        - the shortcut of a system invalidation, which counts a raised
          waiting flag as a present line

   A free MSHR holds its counts and masks at zero, because they are cleared
   when the entry is freed and not when it is allocated. An allocation
   therefore never shows the counts of an earlier entry in the cycle before its
   own are applied, and in particular its issuer never reads sectors that the
   earlier entry needed. An entry whose update waits is not offered to the
   picker, and an entry is staged and freed no earlier than the third cycle
   after its last merge, so these steps see the applied counts.

   The waiting system-shared flag can only add a present line. A flag that is
   cleared late shows a line that has already gone for one cycle, and a system
   invalidation then sweeps instead of answering at once. A pass with a tag
   error does not write the flag, because its entries are those of the faulty
   read, and the flag keeps its value. Assertions in each unit, and for the
   system-shared flag in ``rvm_l2_slice``, check that the entry a late result
   lands on is still in the state the decision saw, and ``make test-l2`` (late
   command phase) makes the pass right behind meet each waiting result and
   fails if one of them was never met.

System-shared atomics
   An atomic to a system-shared line takes a free write-back buffer entry in the
   update stage, or merges into the open entry of a store to the line, and
   replays when no entry is free or the line's entry is not open. The entry
   adds the byte mask of the changed words, closes, and waits for the data,
   which the atomic unit writes into the atomic's sector of the entry one cycle
   after its result, when the atomic bubble has emptied the result stage. The
   other sectors keep the stores' bytes. A result that is not written takes
   the atomic's bytes out of the entry instead (see Atomic unit). Until then
   a read that would copy the entry replays. The line is not marked dirty. After the final write response
   an entry with both sends the stores' acknowledgments first and is then held
   for the atomic's response.

   The response of such an atomic goes into a queue of its own, where it
   waits for the final write response while the responses of other atomics
   pass it. The two queues take turns when both have a response ready. The
   entry stays allocated until the response has been sent with the write's
   outcome. The queue holds eight responses in arrival order, so a response
   whose write has finished can still wait for an older one. A system-shared
   atomic is admitted only while fewer than eight are counted from their
   issue to their response, and once its result is queued it no longer holds
   one of the sixteen slots of the atomic unit. A system-shared atomic always
   reads the array. It never follows another into the unit, because the
   second finds the line in the write-back buffer and replays.

Patrol scrubber
   ``rvm_l2_scrub`` walks set, way and sector and asks for a pipeline pass at
   the lowest priority. A pass waits three cycles after the previous one has
   been issued, and a pass that reads the array also waits for the result
   cycle of that read, so that a correction started by the previous pass
   already holds its way when the next sector of that line is looked up. A
   sector whose way holds a lock or an atomic is looked up again, and so is a
   sector whose correction found no free lock, once a lock is free. That
   read logs the error again. A read that has
   been due for 64 cycles is urgent. The issue stage then withholds lock
   passes, installs, replays and new requests, so the read takes the next cycle
   with a ready pipeline. Maintenance and system-invalidation sweep passes
   need no such rule, because the scrubber is held while they run. A lock pass
   or install that loses the slot waits one cycle, as it does for a stopped
   pipeline. The wait count is kept over a hold, and the atomic bubble can still
   stop the pipeline for five cycles after the read became urgent. An urgent
   read that finds its way held keeps its count, so it is urgent again after
   its spacing, and replays and new requests are held until the scrubber
   moves on. An atomic issued in the read's update cycle would otherwise hold
   the way at every retry, and a stream of atomics to the way would keep the
   scrubber at that sector. A scrub read that
   finds an error starts the same correction as a request read. The scrub
   data operation is its own code, so the records it makes are counted by the
   scrub counters and not by the request ECC counters.

   The update stage's retry decision and the lock unit's decision to drop a
   correction both settle late in their cycle. A pass that reads no data
   therefore moves the scrubber on one cycle after its update, which is still
   before its successor falls due, and the next position is held ready in a
   register so that either decision only selects it.

Path to memory
   Every write toward memory passes through the write-back buffer. An entry
   allocated by a store (system-shared, or uncached and missing) stays open for
   16 update-stage cycles after the allocating pass, and a later store to the
   line that passes the update stage in that time merges into it. The entry
   then closes, or earlier when its four acknowledgment slots are full.
   Evictions, failed installs and system-shared atomics allocate closed
   entries. A write that meets a closed, sent or awaiting entry waits in the
   replay queue for the entry's write response, and atomics wait for every
   entry of their line. Closed entries are sent round robin from the entry
   after the last one sent. After its final write response an entry sends
   the acknowledgments of its stores, and entries with acknowledgments to
   send take turns round robin from the entry after the last one that sent
   all of its own. A miss that hits the buffer copies the buffered
   bytes, under their byte mask, into its MSHR line buffer. Fully buffered
   sectors are not read, partial ones are read and merged under the buffered
   bytes. Bytes merged after the forward's lookup are newer than the miss and
   are neither in its mask nor in the data it reads.

   The entry of an eviction or a failed install is awaiting from its
   allocation until the result stage writes its line, two cycles after the
   allocating pass. The line write also brings the poison of the eviction's
   read (the victim's poison bits and any double-bit error), so a miss that
   meets an awaiting entry replays instead of copying bytes without their
   poison.

Poison
   The tag entry, every write-back buffer entry and every MSHR line buffer keep
   one poison bit per sector. Forwarding copies it, waiters on a poisoned
   sector get a data error, installation restores the tag bit, and only a
   full-sector store from an SM clears it. A write-back sends it as WUSER.

System sweep
   A system invalidation invalidates every system-shared line and closes every
   pending system-shared MSHR to merging and installing. The shortcut that
   acknowledges at once when nothing is to be swept counts those MSHRs. The
   responder sends the acknowledgments owed to the SMs round robin, from the
   SM after the last one answered. A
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
   buffer entry has had a good response or its third error response.
   ``rvm_l2_drain`` keeps its own count of busy MSHRs and buffer entries,
   because neither unit reports that it is empty.

Miss path
---------

A read miss in the slice takes an MSHR in the update stage. The MSHR sends one
read per run of contiguous missing sectors to its memory port, and the fill
beats are written into its fill buffer by MSHR and sector. An entry whose
sectors have all arrived then passes three stages. Each stage holds one entry,
so up to three finished entries are answered at once.

``rvm_l2_mshr`` only connects four units. The entry table
(``rvm_l2_mshr_table``) holds the state of every entry, answers the lookups
of the update stage, applies the commands and issues the reads. The written
bytes (``rvm_l2_mshr_written``) keep the byte masks of every entry. The fill
unit (``rvm_l2_mshr_fill``) holds the picker, the stager and the walker
described below, with the fill buffer and the waiter lists, and the line
buffer (``rvm_l2_line_buffer``) takes the merged writes. The table shows the
fill unit the finished entries and, for the indices that the fill unit
holds in registers, the fields of the entry it works on. The fill unit
returns the pick, the installed mark and the freeing of an entry. These
connections add no register, so every cycle is as it was in one unit.
``make formal-equiv`` proves this at two and at four MSHRs against a copy of
the unit before the split (Formal checks, Equivalence of split units).

Allocation
   A miss always takes the first free entry. That entry takes the line, set
   and system-shared flag of every pass, whether the pass allocates or not,
   so the late allocation decision enables only the entry's valid bit and the
   fields that the decision itself chooses (way, install, forwarded poison).
   Nothing reads the fields of a free entry. The waiter count, needed sectors
   and readers of an entry are updated from the entry's own values, so the
   command index only enables them, and the waiter record address takes the
   count of the matched entry, which is the entry that every merge names.
   At most one entry that is not installed holds a line, so the lookup forms
   the matched index as the OR of the indices that hit, and an assertion in
   ``rvm_l2_mshr_table`` checks that no two hit.

Read issue
   The table chooses one read into its request register whenever the
   register is empty or the port takes the read it holds. It searches the
   entries round robin, from the entry after the last one chosen, for an
   entry that needs a sector it has not requested, and the read covers the
   first run of contiguous such sectors. Because a miss takes the first free
   entry, the low entries are freed and taken again all the time, and the
   round robin keeps the high entries from waiting behind them. Every other
   entry is chosen at most once ahead of a waiting entry, so its read is
   chosen within 32 reads that the port takes. The mask of the entries after
   the last one chosen is kept in flip-flops, so the search starts at
   registers as before.

   An assertion in ``rvm_l2_mshr_table`` checks that no waiting entry is
   passed over by 32 reads. ``make test-l2`` (stream phase) sends 2,500
   full-line streaming loads of new lines with the read port ready in one
   cycle of eight. It fails if an entry waits more than 256 cycles (32 reads
   of eight cycles) from the first cycle in which it needs a sector it has
   not requested until it has requested every one.

Pick
   The picker takes a finished entry, round robin over the entry index, and
   marks it owned, which closes it to merging. A merge accepted in the cycle of
   the pick reaches the merge buffer two cycles later, so the entry is not
   taken before the third cycle after the pick. If such a merge has added a
   sector that has not arrived, the entry is given back and waits for it. That
   check is registered and is one cycle old at the take, because the
   entry's needed sectors are fixed from the cycle after the pick and an
   arrival can only clear it. A sector that arrives in that cycle gives the
   entry back once more.

   An entry is not finished in the cycle after a command to it, because the
   command's waiter count and needed sectors are applied in that cycle.
   Stores that merge into an entry in every cycle, such as full-sector stores
   to the other sectors of a missing line, would therefore keep a complete
   entry from the picker for as long as they come. The table counts the
   cycles in which a complete entry (valid, not installed, not owned, no
   sector missing) is kept in this way. One count serves all entries. It
   follows the first kept entry until that entry is picked or is no longer
   complete, and it counts a cycle in which any entry is kept, since only the
   entry of the last command can be kept. After 16 such cycles the count
   joins the stager's wait on ``stage_urgent``, so the issue stage holds
   replays and new requests. The merges already issued end within three
   cycles, after which the followed entry is finished in every cycle until
   the picker takes it. The flag is the top bit of a count that stops at 16,
   so the hold gains one OR gate after a flip-flop. An assertion in
   ``rvm_l2_mshr_table`` checks that no entry is kept once the flag has been
   set for four cycles.

   ``make test-l2`` (kept stream phase) misses one sector of a line while the
   read port is stopped, sends 1,500 full-sector stores to the other three
   sectors back to back and opens the port after 64 cycles. It fails if the
   entry waits more than 35 cycles from the first cycle in which no sector is
   missing until it is installed (16 kept cycles, three cycles of merges in
   flight and 16 for the pick, its drain and the stager).

Written bytes
   The byte masks of written bytes are kept per entry in flip-flops. A
   command applies its bytes one cycle after its update stage, because the
   command is decided late in that stage and the masks of all entries are
   wide. A merge is accepted at the latest in the cycle of the pick, so the
   stager, which reads the masks from the fifth cycle after the pick, always
   sees every merge.

Stage
   The stager takes an entry from the picker, reads the fill and merge buffers
   in the next cycle, places the line with its written bytes in one of two line
   slots and requests the install pass. The read enables of the line RAMs come
   from the stager's registers, not from the take. A merge read of the line
   buffer has its banks first, so the stager's read waits for a cycle without
   one. Stores can merge into other entries in every cycle, so once the read
   has waited 16 cycles the issue stage holds replays and new requests until
   it is made, three cycles later at most. The slot of the last issued
   install stays selected after the pass, because the result stage of an
   install that writes back failed bytes reads the line two cycles after the
   update stage.

   The line, set, way and system flag of the staged entry, and whether it
   still installs, are copied into the stager's registers at the take, so the
   install request and the arbiter's choice of the pass's set start at
   registers. A system invalidation clears the copied install flag as it
   clears the entry's.

   The outcome of the install pass is registered before the stager acts on
   it, so no path runs from the update decision into the stager. The entry is
   therefore marked installed a cycle after its install pass. A pass to its
   line in that cycle finds the tag entry already written and the MSHR still
   matching. The entry is owned, so the pass takes no merge and does not
   allocate a second entry for the line, and it replays. A stager that has
   finished an entry closed by a system invalidation does not wait for the
   outcome. The next entry needs at least three cycles to reach its install
   state, so a late outcome never meets it. An entry spends five cycles in the
   stager at the least (take, read, load, install issue, outcome), as long as
   the walker needs for a line of one four-sector waiter.

   ``make test-l2`` (merge stream phase) reads one line from memory and then
   stops the read port, so that the misses of four more lines wait for their
   reads, and sends 1,500 full-sector stores to the other sectors of those
   lines back to back. It fails if the stager waits more than 19 cycles for a
   read.

Walk
   The walker reads the first waiter record in the cycle it takes the entry
   from the stager, the others up to four ahead, and sends one fill flit per
   cycle from its own slot. It frees the entry in the cycle the last flit is
   taken and can take the next entry in that cycle, so a line of one
   four-sector waiter takes five cycles.

Atomic misses
   An atomic to a missing sector takes an MSHR that installs the sector, but
   it is not a waiter of the entry, because it must be performed on the
   installed sector. It waits in the replay queue and is performed by the
   replay that finds the sector valid. An atomic that meets the miss of
   another request to its line waits in the same way.

   A sector whose fill beat has SLVERR, DECERR or RUSER poison is not
   installed, so such an atomic would find it missing again. The read error
   record of the beat (``AXI_READ`` or ``POISON_READ``) therefore also marks
   every replay queue entry of the beat's line and sector, and the pass that
   the update stage pushes in the cycle of the record. An atomic at the head
   of the queue whose mark is set and whose sector is still missing is
   answered with ``RVM_ERR_DATA`` by a response job of the result stage once
   no other hazard of its line holds it back. It opens no miss and does not
   enter the atomic unit, which gets its slot back as for a replayed atomic.
   A sector that has become valid in the meantime (by a full-sector store or
   a later fill) is used as usual. An atomic that reaches the queue after the
   record reads memory again, so a transient error costs only the atomics
   that waited for the failed beat. A load held behind such an atomic by line
   order is not a waiter of the failed miss and takes a miss of its own when
   it leaves the queue.

   ``make test-l2`` (fill error phase) sends two atomics from two SMs to a
   sector whose every beat fails with DECERR or RUSER poison, system-shared
   and not, in some rounds behind a load miss of that sector, and single
   atomics to sectors with one failed beat. It fails unless every such atomic
   is answered with ``RVM_ERR_DATA`` within 3,000 cycles after exactly one
   read of the line and one record, a later load returns the line unchanged
   and a later atomic to the sector is performed.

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
   ``make run-top TEST=perf_stream CFG=full`` measures 92.1% of the AXI read
   bandwidth of the eight ports.

Maintenance and hash change
---------------------------

``rvm_csr`` passes the start of an operation and its ``OP`` to ``rvm_maint``
from flops, one cycle after the APB transfer, so no path runs from the APB
inputs into the sequencer. ``BUSY`` is set at the transfer itself. The
sequencer takes the range registers and ``HASH.SELECT`` at the next edge, and
a later APB write completes two edges after the command at the earliest, so
it cannot change the command of the operation it follows. The hold rises in
the second cycle after the command, and an SM request can still be accepted in
the first.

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

Top level
---------

``rvm_mss`` only wires the units together. The AND of the slices'
initialization flags and the beat pulses of the AXI handshakes for the
counters are the unit ``rvm_mss_status``. Its assertions check the rules of
its own ports as the specification gives them (Ports, SM request and
response, AXI4 master, APB4 slave, Reset). They are written on the ports of
the top, so they hold for any unit behind them.

.. list-table:: Port assertions of ``rvm_mss``
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Rule checked
   * - SM request (input)
     - valid and the whole request held from a cycle with ``sm_req_valid`` high
       and ``sm_req_ready`` low to the next cycle
   * - SM response
     - valid and the whole response held while ``sm_rsp_ready`` is low, a
       transfer carries a beat or a fence completion, no ``fence_error`` bit
       without its ``fence_done`` bit
   * - AXI AW, W, AR
     - valid and payload held until ready
   * - AXI AR, AW
     - AxLEN 0 to 3, AxSIZE 5, INCR, sector-aligned address, no burst past its
       line
   * - AXI AR
     - ARID below ``rd_ids`` and not outstanding (AR transfer to RLAST), the
       sectors of the outstanding reads plus the new burst within
       ``rd_sectors``
   * - AXI AW
     - AWID bits above bit 4 zero, AWID not outstanding (AW transfer to B)
   * - AXI W
     - the beats of each W burst, in order, number AWLEN + 1 of the AW in the
       same position, whichever channel leads, at most four beats to a burst
   * - AXI R (input)
     - RID with a read outstanding, RLAST on beat ARLEN + 1 of the burst
       (beats counted per ID) and on no other, no EXOKAY
   * - AXI B (input)
     - BID with a write outstanding, no EXOKAY
   * - AXI R, B ready
     - high in every cycle outside reset
   * - APB (input)
     - ``apb_penable`` only with ``apb_psel`` and after a setup phase or a
       wait state, ``apb_paddr`` and ``apb_pwrite`` (and for a write
       ``apb_pwdata`` and ``apb_pstrb``) unchanged from the cycle before in an
       access phase, ``apb_psel`` and ``apb_penable`` held after a wait state
   * - APB
     - ``apb_pready`` high outside reset, ``apb_prdata`` 0 in the access phase
       of a write or of a transfer with ``apb_pslverr``
   * - Reset
     - ``sm_req_ready``, ``sm_rsp_valid``, ``axi_aw_valid``, ``axi_w_valid``,
       ``axi_ar_valid`` and ``irq`` low in reset and in the first cycle after,
       ``axi_r_ready``, ``axi_b_ready``, ``apb_pready`` and ``apb_pslverr``
       low in reset

Every hold check compares the port with a flop copy of the previous cycle
taken in ``always_ff``, not with ``$stable``. The check of the SM request
forms its result in a flop as well and asserts that flop, one cycle late. The
request and its ready are then both read at the clock edge by the flop, so
the check does not depend on how the simulator samples an input that the
testbench changes between edges. The W check keeps the AWLEN of every AW and
the beat count of every W burst in two queues of ``wr_ids`` entries with
free-running counts, and compares them once both sides have an entry, so a W
burst that leads its AW is compared when the AW arrives. A third assertion
fails if either side runs more than ``wr_ids`` bursts ahead, where the queues
would overflow. Only its W side can fire before another check. AW cannot
lead by more than ``wr_ids`` bursts without an AWID being reused, because no B
comes before its W burst, and the AWID check fires at that AW.

The R checks keep a beat count per ID next to the burst length, and the RLAST
check applies only to an ID with a read outstanding, so a stray beat fires the
ID check alone. RREADY and BREADY are high outside reset, so the R and B
checks are written on valid. A beat or B in reset, also in the cycle in which
``rst_n`` rises, is not checked, because the synchronized reset is still low
then. The APB checks compare with flop copies of the previous cycle that have
no reset. A transfer set up in the cycle in which ``rst_n`` rises has its
access phase in the last cycle of the synchronized reset, with
``apb_pready`` low, and the hold check must see that wait state at the first
edge after reset.

"In reset" means that the synchronized reset is low, and the first cycle after
reset is marked by a flop that this reset sets. The reset checks start at the
first clock edge of the simulation only when the synchronized reset has fallen
before it, and otherwise at the second. The testbench starts every flop at a
random value and lowers ``rst_n`` 1 ns after time zero. When the second flop of
``rvm_reset_sync`` starts at 0, ``rst_n_sync`` is already low, so lowering
``rst_n`` makes no falling edge on it. No flop with an asynchronous reset
takes its reset branch before the first rising clock edge at 5 ns, where the
check samples the random start values. They show on ``sm_rsp_valid``
(response state of the L1), the AXI valids (queue fill counts) and ``irq``
(status and enable). ``axi_r_ready``, ``axi_b_ready``, ``apb_pready`` and
``apb_pslverr`` are formed from the synchronized reset and stay low. In
silicon the reset acts on the level, so the outputs are low from the
assertion of ``rst_n``, and the design and the specification are not
changed.

``make test-port-assertions`` shows every assertion of the table firing. A
fault of an input is applied at the port by the testbench, and a fault of an
output is planted in a copy of the unit that drives it (``rvm_mem_port``,
``rvm_l1_ports``, ``rvm_l1_rsp`` or ``rvm_csr``). Each run must stop on the
broken rule's own assertion at the expected edge. One run sends a stray R beat
in the cycle in which ``rst_n`` rises and must pass. ``make check`` runs every
fault (``make check-port-assertions``), those of the inputs on the coverage
model and the planted ones on their own copy, built without optimization
because its runs are short.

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
     - 1024 x 42
     - 1R1W
     - 8 ``fakeregfile_128x64``
     - 1
     - 128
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
   * - L1
     - response queue (``rvm_l1_rsp``)
     - 4 x 2,331
     - 1R1W
     - 51 ``fakeregfile_32x46``
     - 1
     - 816
   * - L1
     - beat queue (``rvm_l1_access``)
     - 8 x 2,233
     - 1R1W
     - 49 ``fakeregfile_32x46``
     - 1
     - 784
   * - L1
     - hold queue (``rvm_l1_hold``)
     - 9 x 1,269
     - 1R1W
     - 28 ``fakeregfile_32x46``
     - 1
     - 448
   * - L1
     - flit queue (``rvm_l1_sender``)
     - 10 x 1,269
     - 1R1W
     - 28 ``fakeregfile_32x46``
     - 1
     - 448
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

The full configuration holds 7,216 macros: 3,072 one-port and 4,144 register
files.

The L1 queues (``rvm_l1_queue``) read the entry that will be the head in the
next cycle in every cycle, so a pop each cycle is sustained. An entry pushed in
the cycle in which its address is read would come back as the old word, so it
is taken from a bypass register for that one cycle. The sender's flit queue
writes its RAM one cycle after the push, from a stage register, so that the
push from the hit decision drives a few flops and not the write enables of
its 28 macros. Its fill count and head still change in the cycle after the
push, and a head read in the cycle of the push or of the RAM write is taken
from the stage register or from a second bypass register. The hold queue reads its
head in the same way and needs no bypass, because it never pops an entry in
the cycle after its push. The retry queue keeps only the fields that a retry
uses (its load's line, sectors, lanes, warp, scope, policy and response
table index), 8 entries of 86 bits, and stays in flip-flops.

Apart from the wrappers, the memories that Yosys infers in ``rvm_l1_pipe`` are
the retry queue (688 bits) and the two parity record queues (120 and 96 bits).
The largest register array left is the tags' sector valid bits, 4,096 bits at
256 sets. They cannot move into a RAM, because an acquire or a carve-out
change clears all of them in one cycle. The replacement tree holds 768 bits.
The layout flow's memory check (``SYNTH_MEMORY_MAX_BITS``, 4,096 bits) passes
on the whole ``rvm_l1_pipe`` in the flow's synthesis step.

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
and the logic is mapped to the RVT standard cells of the slow corner (SS).
OpenSTA then times the netlist without wires, so the figures are taken before
placement. The atomic unit is also reported alone, although it is part of the
slice, so that its FP32 forwarding loop can be read. The reset synchronizer
holds only the reset chain and is not reported. Each unit is a target of its
own (``synth-<unit>``), so ``make -j`` maps several side by side where memory
allows, and ``make synth-timing-<unit>`` times a mapped unit again.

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
   * - setup uncertainty
     - 277.8 ps (a tenth of the period), for wires and clock skew

Connections between units are timed from the port slacks of the units. The
timing script writes the worst slack of every data port bit of a unit and
every path from one of its inputs straight to an output. ``syn/report.py``
reads the port connections of ``rvm_mss`` and, for every route from a unit's
output through any number of such paths to a unit's input (or from and to a
port of the top), adds the slacks of its segments and takes away one
``period / 2 - uncertainty`` for each connection on the route, because each
unit's check charged the connection a quarter period and the uncertainty. The
few gates in the assigns of the top are charged 60 ps. A port bit that no cell
uses, or that a tie cell drives, has no path. The result is the slack of the
whole path from the launching to the capturing flop with one uncertainty, and
``make synth`` fails on a negative one, as on a negative slack inside a unit.
The check reads the port reports found in the build folder, whatever run made
them, and fails when a unit of the top has none.

Results
   The table gives the results of ``make synth`` on the released RTL.
   Every unit was mapped in one run at commit ``4addb98``. The area includes the macros. The path delay is the arrival time
   at the end point, so a path that starts at an input includes its 694.5 ps
   input delay.

   .. list-table:: Results of ``make synth``
      :header-rows: 1

      * - Unit
        - Cells
        - Area (µm²)
        - Macros
        - Worst slack (ps)
        - Failing end points
        - Path delay (ps)
        - Worst path
      * - ``rvm_err_log``
        - 5,114
        - 545
        - 0
        - 919.6
        - 0
        - 1,546
        - ``in_valid[22]`` to ``last_grant[3]``
      * - ``rvm_csr``
        - 12,109
        - 1,796
        - 0
        - 281.5
        - 0
        - 2,183
        - ``paddr[6]`` to ``u_counters/value[185]``
      * - ``rvm_maint``
        - 523
        - 78
        - 0
        - 1,459.3
        - 0
        - 1,006
        - ``errors[0]`` to ``errors[1]``
      * - ``rvm_mem_port``
        - 11,982
        - 1,808
        - 0
        - 1,147.3
        - 0
        - 1,319
        - ``rd_id_busy[61]`` to ``read_table[376]``
      * - ``rvm_xbar``
        - 660,518
        - 104,477
        - 240
        - 15.9
        - 0
        - 2,445
        - ``u_rsp_net/u_alloc/grant_in[81]`` to
          ``u_rsp_net/u_alloc/grant_in[133]``
      * - ``rvm_l2_atomic``
        - 19,501
        - 2,794
        - 0
        - 213.5
        - 0
        - 2,278
        - ``u_fadd.b[32]`` to ``r_result[236]``
      * - ``rvm_l2_slice``
        - 474,049
        - 173,601
        - 136
        - 29.5
        - 0
        - 2,460
        - ``u_issue/t_kind[2]`` to ``u_lock/allocate[2]``
      * - ``rvm_l1``
        - 838,992
        - 170,718
        - 300
        - 183.2
        - 0
        - 2,272
        - a bank macro's read data to ``u_pipe/u_access/u_beats/late``
      * - ``rvm_mss_status``
        - 21
        - 2
        - 0
        - 963.5
        - 0
        - 842
        - ``slice_init_done[9]`` to ``l2_ready``

   The connection check over the reports of the table, gathered in one folder
   (``syn/report.py``), times 74 connections between units and finds none
   negative. The tightest is ``rvm_mss_status.l2_ready`` into ``rvm_l1`` and
   on to ``sm_req_ready`` at 760 ps, then ``rvm_l2_slice.err_dropped`` to
   ``rvm_err_log`` at 810 ps, and the tightest through the crossbar is
   ``rvm_xbar.rsp_out`` to ``rvm_l1.net_rsp`` at 1,074 ps.

L1
   The worst path of ``rvm_l1`` runs from a bank macro's read data through the
   parity check of the bank read to the ``late`` flag of the beat queue. The
   following choices keep the longer paths around the hit decision short:

   * The set's valid bits are read in C and registered for H (L1,
     Forwarding).
   * The open MSHR's index and sectors are OR trees over the match flags
     rather than a priority search (L1, Forwarding).
   * The sender's flit queue writes its RAM from a stage register, so the push
     from the hit decision does not drive the write enables of its macros
     (RAMs).
   * An allocation in the response table sets only ``in_use``, because a
     released entry already has a zero count and a clear last-line flag. An
     assertion in ``rvm_l1_rsp`` checks that every free entry is in that
     state.

Crossbar
   The worst path of ``rvm_xbar`` runs inside the response network's
   allocator, from one grant register through the age compare, an output
   arbiter and both accept steps to another grant register (Crossbar,
   Timing).

L2 slice
   The worst path of ``rvm_l2_slice`` runs from the issue stage's pass kind
   through the update unit's choice of the pass's line, the write-back
   buffer's line lookup and the request decision into the lock table's
   allocation of a new sector lock. That choice of the line drives 58 loads.
   A pass that reads no data moves the scrubber on a cycle after its update,
   and the next position waits in a register, so neither the update stage's
   retry decision nor the lock table's drop of a correction reaches the
   scrubber's position in the same cycle (Patrol scrubber).

   The update stage is kept short by the choices described with the slice (L2
   slice, Update stage timing, Tag ECC, Write-back buffer command and Late
   commands). The lock table and the atomic path compare the sets of their
   entries with the issued set a cycle early and keep one match bit per entry,
   so their held ways are formed from registers and do not wait for ``t_set``.
   The decision uses the tag entries as they are read, and their SECDED
   syndromes are computed beside the compare rather than corrected into it.
   The write-back buffer, the miss handler's counts, a new lock, the replay
   queue's tail and fill and the atomic unit's slot counts apply the
   decision's command a cycle later, so the decision makes no round trip
   through them in one cycle. Yosys merges registers of one module that take
   the same input, so a copy of ``t_set`` that is meant to split its load must
   sit in a module of its own.

FP32 atomics
   The FP32 forwarding loop of the atomic unit, from the adder base register
   ``x_fadd_base`` back to itself, takes 2,259 ps including setup, within its
   budget of 2.5 ns. The next base is chosen by one 2:1 select whose control
   comes from registers. Integer results are unpacked from the integer lane,
   never from the written word, which also carries the packed adder sum. The
   far path forms sum, sum+1 and sum+2 with three separate adders, the +2
   through one carry-save row. The close path (leading-zero count and
   normalizing shift) is the longest part of the loop.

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
script cannot parse stops the build. ``rvm_mss``, ``rvm_l1``, ``rvm_l1_pipe``,
``rvm_l2_slice``, ``rvm_l2_mshr``, ``rvm_coalescer`` and ``rvm_l1_shared`` hold
no logic of their own and only connect their units, so they have no block and
are named on the ``through-units`` line of ``blocks.txt``. Before the first
layout, ``block.py cover`` reads the instances in the RTL and fails if a module
below ``rvm_mss_small`` is neither inside a block nor on that line, if a module
in no block has an ``always_ff`` of its own outside its simulation checks (the
code under ``ifndef SYNTHESIS``), or if ``PNR_ALL`` in ``syn/pnr.mk`` and
``blocks.txt`` list different blocks.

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
the instance count, the most that ``repair_timing`` accepts, because hold
repair at the slow corner must cover the difference between the slow and the
fast tree on paths from inputs, and the register-file macros need 50 ps of
hold on their write data. ``rvm_l1_hold_block``, which is mostly such macros,
stopped at 4,913 buffers under a cap of three fifths.

A few blocks take settings of their own in ``syn/pnr/config.mk``. The blocks
whose ports outnumber the pin slots of one layer pair on a core sized from
their cells (for example ``rvm_l1_access_block``, ``rvm_l1_rsp_block`` and
``rvm_l1_decide_block``, with 8,943, 7,209 and 5,687 pins) place their pins
on M4 and M6 and on M5 and M7, and a block whose pins need a longer edge even
then takes a fixed square die (the L1 decision unit 100 µm, the admission
unit 55 µm and the bank stage 60 µm). The die is kept close to what the pins
need, because the memory of the detailed route grows with the die's area,
full or empty: with the whole pass on its ports, the admission unit filled
1% of a 320 µm die, and its detailed route grew past 17 GB. The crossbar
block runs at 30% utilization with the macro placer's boundary weight at zero
and a 4 µm halo, so that its register files are not pushed against the core
edge, where hold buffers found no room beside them. ``rvm_l1_mshr_block`` and
``rvm_l1_tags_block`` run at 30%, after detailed routes at 40% still had 4,609 violations in the second
iteration and 7,088 after the first. The tag unit is also placed at a density
of 0.45. At 30% and the default density of 0.60, global placement packed its
cells into about two thirds of the core, and its detailed route had 9,918
violations after the initial pass, while its global route had no overflow and
used 19% of M2. The layout at 0.45 has not been run.
``rvm_l1_sender_block`` pads every cell by one placement site on both sides.
Its global route has no overflow, and the violations of its detailed route
are end-of-line and spacing errors on M1 to M3 at cell pins, which the padding
spreads apart.
``rvm_l1_shared_plan_block``, a crossbar with no flop or macro, runs at 30%
with a placement density of 0.45. At 40% and the default density of 0.60, the
violations left in its detailed route all lay in one strip of about 3 by
15 µm and fell by about 15 an iteration. At 0.45 they fell to 515 in the
third iteration and the route finished.

The crossbar writes a flit into its queue's register files in the cycle in
which it arrives (Crossbar, Stages), so its flit inputs drive the macros'
write data with no flop between, and the macros need 50 ps of hold on that
pin. Hold repair therefore places nearly two of the library's hold cells on
every input bit, 2,223 of the 2,288 hold buffers of the clock-tree step. A
register in front of the write port does not remove them: with one, that step
placed 3,098 hold buffers, 2,101 between the inputs and the register and 939
between the register and the macros, besides the register's 1,296 flops. With
its pins on one layer pair, the 3,173 pins of the crossbar filled the left and
top edges at the full ten a micrometre over about 80 and 70 µm, with the input
and hold buffers gathered behind them. Its pins are therefore placed on M4 and
M6 and on M5 and M7 at least four tracks apart, at most about nine a
micrometre over both pairs, and its cells are padded by one site like the
sender's. Its global route then has no overflow and uses 20% of the routing
tracks (M3 32%). These figures come from the flow's steps up to global
routing, as ``make pnr-layout`` runs them. The detailed route with these
settings has not been run.

Timing repair keeps 10 ps of hold slack above the SDC's hold uncertainty,
because routing takes a few picoseconds off the fast corner's hold after the
last repair. ``rvm_l2_result_block`` and ``rvm_l2_update_block`` keep 20 ps,
and ``rvm_l2_tag_block`` and ``rvm_l1_sender_block`` 25 ps, after their routed
hold fell below zero with 10 ps. In the sender, extraction made the clock of a
flop 42 ps earlier than the global-route estimate and the clock of the
register file that it writes only 25 ps earlier, and the path lost 19.2 ps.
``rvm_l1_tags_block`` keeps 25 ps as well, because the write data of its
register files met hold by only 4.7 ps at global routing, behind a long leaf
clock net like that of the L2 tag unit. ``rvm_l2_decide_block`` has no flops,
so every path runs from an input to an output, and it keeps 50 ps of setup
slack in repair, after its routed WC setup ended 41 ps below the global-route
figure.
The register files of ``rvm_l1_hold_block``, ``rvm_l1_sender_block`` and
``rvm_l1_rsp_block`` (28, 28 and 55) are placed by ``syn/pnr/macros.tcl``
instead of the macro placer. In the hold queue at 20% utilization the macro
placer had packed them 8 µm apart, so that the hold buffers of their
write-data pins found no row near the pins, and a row of 4 µm left between two
of them missed the VSS strap on M5 (5.4 µm pitch), which left its fillers and
row ends unconnected (PSM-0069). The response unit's clock buffers had found
no room beside its macros at 40%. The register files now stand in columns,
8 µm from the core edge, and each pair of columns faces a channel with its pins.
The hold queue and the sender have six columns of four or five, with channels
of about 24 µm in the hold queue. The response unit's four 64x64 entry files
take a column of their own beside seven columns of its 51 queue files. The
register files of one column, and the backs of two neighbouring pairs, are
0.96 µm apart, which is too close for a row. Every row therefore lies in a
channel or beside the core edge and is long enough to cross the straps on M5.

The 64 RAM macros of ``rvm_l2_data_block`` are placed by
``syn/pnr/data_macros.tcl`` on a fixed die of 572 by 428 µm. The macro placer
had spread the eight ways of each sector around the edge of a 514 µm die, and
after the clock tree the read from a bank through the way select and the
decoder to ``read_data`` missed setup by 1,261 ps at WC, 1,768 ps of it in
buffers on long wires, with 473 ps of skew between the macros' clocks and
6,663 hold buffers. Each sector now takes one group of its eight data and
eight check macros around a 40 µm channel for its select and decoder, with
every pin edge facing the channel or a row strip 16 µm wide. Sectors 0 and 1
lie along the lower die edge and sectors 2 and 3 along the upper one. The
macros stay at least 8 µm apart for the power grid, and no row is made
between two stacked macros. This floorplan has not been run.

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
table. The sizes are set from the same RTL, through the configuration struct
or the unit's own parameter. The response unit is reduced in
``CFG.num_lanes``, which every product configuration sets to all 32 lanes, and
builds its lane crossbar for those lanes only. The coalescer and the
shared-memory unit map to 165,479 and 186,492 cells whole, even with their
lanes past 4 taken as inactive, because their lane and bank crossbars do not
shrink with the lane count. They are laid out as their units instead (see
Coalescer units and Shared-memory units under Design rules), each at the size
of the product, which the two-SM build shares. The crossbar slices are
identical instances, so the layout of one stands for its siblings. The units
map to the following cell counts in the flow's ``synth`` step, run alone on
the wrapper of each block with the configuration of ``make pnr``
(``syn/pnr/config.mk``):

.. list-table:: Coalescer and shared-memory units in the flow's synthesis
   :header-rows: 1

   * - Block
     - Instances
     - Cells
     - Port bits
   * - ``rvm_coalescer_ctrl_block``
     - 1
     - 36,028
     - 2,950
   * - ``rvm_coalescer_bytes_block``
     - 8
     - 18,168
     - 2,095
   * - ``rvm_l1_shared_ctrl_block``
     - 1
     - 18,840
     - 1,263
   * - ``rvm_l1_shared_plan_block``
     - 4
     - 22,493
     - 3,072
   * - ``rvm_l1_shared_lanes_block``
     - 4
     - 25,989
     - 2,768

The flow's pin placement (``3_2_place_iop``, run on from these syntheses)
places the pins of each of these blocks on the edge of a core sized at 40 %
utilization. The bank plan slice is the fullest, with 3,072 pins on 3,268
positions. A control unit of shared memory that also held the store data
had 5,487 pins for 4,404 positions.

The access unit is reduced to 64 sets, at which each of its 32 banks is one
RAM macro. Below 32 entries the fill and line arrays of the L2 MSHR unit and
the write-back buffer hold 4,096 bits or less and stay in flip-flops, so fewer
entries make these units larger. The write-back buffer is laid out with 2 of
its 16 entries. The MSHR unit, which mapped to 58,042 cells as one unit even
at 2 MSHRs, is laid out as its entry table, written bytes and fill unit at
the two-SM size of 32 MSHRs, beside the block of its line buffer. The L1
pipeline's stage registers hold 19,400 flip-flops together, 82,389 cells as
one unit, so the passes of T, C and H and the bank stages of D and R are
units of their own. The atomic path takes 8 of its 16 slots through its
``SLOTS`` parameter.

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
   * - ``rvm_coalescer_ctrl_block``
     - ``rvm_coalescer_ctrl``, ``rvm_fifo``
     - two-SM
   * - ``rvm_coalescer_bytes_block``
     - ``rvm_coalescer_bytes``
     - one of eight byte lanes
   * - ``rvm_l1_tags_block``
     - ``rvm_l1_tags``, ``rvm_sram_1r1w``
     - two-SM
   * - ``rvm_l1_decide_block``
     - ``rvm_l1_decide``
     - two-SM
   * - ``rvm_l1_hold_block``
     - ``rvm_l1_hold``, ``rvm_sram_1r1w``
     - two-SM, depth 9
   * - ``rvm_l1_access_block``
     - ``rvm_l1_access``, ``rvm_l1_banks``, ``rvm_l1_queue``, ``rvm_fifo``, ``rvm_sram_1p``, ``rvm_sram_1r1w``
     - 64 of 256 sets, beat queue depth 8
   * - ``rvm_l1_shared_ctrl_block``
     - ``rvm_l1_shared_ctrl``
     - two-SM
   * - ``rvm_l1_shared_plan_block``
     - ``rvm_l1_shared_plan``
     - 8 of 32 banks, one of four slices
   * - ``rvm_l1_shared_lanes_block``
     - ``rvm_l1_shared_lanes``
     - 8 of 32 lanes, one of four slices
   * - ``rvm_l1_mshr_block``
     - ``rvm_l1_mshr``, ``rvm_sram_1r1w``
     - 4 of 32 MSHRs
   * - ``rvm_l1_sender_block``
     - ``rvm_l1_sender``, ``rvm_l1_queue``, ``rvm_fifo``, ``rvm_sram_1r1w``
     - depth 10, 8 of 32 atomic slots
   * - ``rvm_l1_scope_block``
     - ``rvm_l1_scope``
     - two-SM, 48 warps
   * - ``rvm_l1_rsp_block``
     - ``rvm_l1_rsp``, ``rvm_l1_queue``, ``rvm_sram_1r1w``
     - 4 of 32 lanes
   * - ``rvm_l2_tag_block``
     - ``rvm_l2_tag``, ``rvm_secded_enc``, ``rvm_secded_dec``, ``rvm_sram_1r1w``
     - two-SM
   * - ``rvm_l2_data_block``
     - ``rvm_l2_data``, ``rvm_l2_ecc``, ``rvm_secded_enc``, ``rvm_secded_dec``, ``rvm_sram_1p``
     - two-SM
   * - ``rvm_l2_issue_block``
     - ``rvm_l2_issue``, ``rvm_fifo``
     - two-SM, 8 locks, 8 jobs
   * - ``rvm_l2_decide_block``
     - ``rvm_l2_decide``
     - two-SM, 8 locks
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
     - 8 of 16 slots
   * - ``rvm_l2_atomic_block``
     - ``rvm_l2_atomic``, ``rvm_l2_atomic_fadd``
     - two-SM, forwarding window 1
   * - ``rvm_l2_replay_block``
     - ``rvm_l2_replay``, ``rvm_sram_1r1w``
     - two-SM, 16 entries
   * - ``rvm_l2_line_buffer_block``
     - ``rvm_l2_line_buffer``, ``rvm_sram_1r1w``
     - 32 entries, as in the MSHR unit
   * - ``rvm_l2_wbuf_block``
     - ``rvm_l2_wbuf``, ``rvm_l2_line_buffer``, ``rvm_sram_1r1w``
     - 2 of 16 entries
   * - ``rvm_l2_rsp_block``
     - ``rvm_l2_rsp``, ``rvm_sram_1r1w``
     - 4 of 8 jobs
   * - ``rvm_l2_errq_block``
     - ``rvm_l2_errq``, ``rvm_fifo``
     - seven sources, depth 8
   * - ``rvm_l2_mshr_table_block``
     - ``rvm_l2_mshr_table``
     - two-SM, 32 MSHRs
   * - ``rvm_l2_mshr_written_block``
     - ``rvm_l2_mshr_written``
     - two-SM, 32 MSHRs
   * - ``rvm_l2_mshr_fill_block``
     - ``rvm_l2_mshr_fill``, ``rvm_fifo``, ``rvm_sram_1r1w``
     - two-SM, 32 MSHRs
   * - ``rvm_l1_admit_block``
     - ``rvm_l1_admit``, ``rvm_fifo``
     - two-SM, flit count 6 and 3 spare
   * - ``rvm_l1_pass_stage_block``
     - ``rvm_l1_pass_stage``
     - two-SM
   * - ``rvm_l1_bank_stage_block``
     - ``rvm_l1_bank_stage``
     - two-SM
   * - ``rvm_l1_ports_block``
     - ``rvm_l1_ports``, ``rvm_fifo``
     - two-SM
   * - ``rvm_mss_status_block``
     - ``rvm_mss_status``
     - two-SM
   * - ``rvm_l2_update_block``
     - ``rvm_l2_update``
     - two-SM, 8 locks
   * - ``rvm_l2_result_block``
     - ``rvm_l2_result``
     - two-SM, 8 locks
   * - ``rvm_l2_events_block``
     - ``rvm_l2_events``
     - two-SM
   * - ``rvm_l2_drain_block``
     - ``rvm_l2_drain``
     - two-SM

``rvm_mss`` has no block. It is the whole design, and its own logic (the
reset synchronizer instance, the gathering of ``l2_ready``, error sources and
event counters, and the wiring between units) is timed only with the units
around it. Paths that cross units, such as the failing slice path of
``make synth``, are not timed after layout.

``rvm_l2_decide`` has no flops, so it has no clock tree to take a port clock
from. The ports of its block are timed against the ideal clock, with the same
budgets as every other block, so a path from an input to an output has half
the period. Its tag entry and stage types come from ``rvm_l2_pkg``, sized by
the configuration, which lets the wrapper name them. Its 5,521 pins do not fit
on the edge of a core sized from its 15,640 cells at 40 % utilization, so its
die is set to 140 µm by 140 µm.

The bank plan slice of shared memory (``rvm_l1_shared_plan``) has no flops
either, and the ports of its block are timed in the same way.

``rvm_mss_status`` has no flops either and is timed in the same way. It is
three gates, and its block exists so that no logic of the top is left out of
layout.

The units that took the logic of the L1 pipeline, the L1, the top and the L2
MSHR unit map to the following cell counts in the flow's synthesis step
alone (``make -f $FLOW_HOME/Makefile ... PNR_BLOCK=<block> synth`` from the
wrapper of ``block.py wrapper``, as ``make pnr-layout`` runs it), counting
every cell, the RAM macros included.

.. list-table:: Synthesized size of the blocks of the split units
   :header-rows: 1

   * - Block
     - Cells
     - Flip-flops
     - Macros
   * - ``rvm_l2_mshr_table_block``
     - 22,857
     - 2,662
     - 0
   * - ``rvm_l2_mshr_written_block``
     - 36,134
     - 4,267
     - 0
   * - ``rvm_l2_mshr_fill_block``
     - 16,111
     - 2,348
     - 28
   * - ``rvm_l1_admit_block``
     - 6,278
     - 698
     - 0
   * - ``rvm_l1_pass_stage_block``
     - 5,421
     - 1,284
     - 0
   * - ``rvm_l1_bank_stage_block``
     - 6,895
     - 1,633
     - 0
   * - ``rvm_l1_ports_block``
     - 2,456
     - 273
     - 0
   * - ``rvm_mss_status_block``
     - 3
     - 0
     - 0

The four units of the slice's own logic were mapped for these counts by
``make gates-reset`` (the same wrapper, ``syn/gates/synth.tcl``, flattened),
the RAM macros included. Their counts in the flow's synthesis step were not
recorded.

.. list-table:: Mapped size of the slice's own units in ``make gates-reset``
   :header-rows: 1

   * - Block
     - Cells
     - Flip-flops
     - Macros
   * - ``rvm_l2_update_block``
     - 1,383
     - 186
     - 0
   * - ``rvm_l2_result_block``
     - 9,852
     - 1,618
     - 0
   * - ``rvm_l2_events_block``
     - 478
     - 17
     - 0
   * - ``rvm_l2_drain_block``
     - 299
     - 55
     - 0

.. list-table:: Timing constraints of ``make pnr``
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 2,778 ps (360 MHz), propagated after the clock tree is built
   * - port clock
     - ``clk`` at the clock pin of the first flop of the block, the ideal
       ``clk`` in a block without flops
   * - clock uncertainty, setup
     - 100 ps (jitter of the clock source, skew between the trees of two
       blocks, extraction)
   * - clock uncertainty, hold
     - 30 ps (skew between the trees of two blocks), repaired with 10 ps more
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

The table gives the results of ``make pnr`` for the first three blocks
routed with the constraints above before the clock uncertainty was added,
from ``make pnr-layout PNR_BLOCKS=<block>`` and ``syn/pnr/check.py``. The
README (Measured results) lists every block routed with the uncertainty for
the release. Slacks are the worst over all paths at each corner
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

``make pnr`` fails, because 30 of the 45 blocks of ``syn/pnr/blocks.txt``
are not routed with the clock uncertainty or miss the clock (README, Known
issues).

Gate-level checks
-----------------

The netlists of the blocks taken through layout are simulated with cell
models, and the RAM macros with the models in ``rtl/asap7``. ``make pnr`` runs
the checks after its layout runs, on the synthesized netlist
(``1_2_yosys.v``) and on the routed netlist (``6_final.v``) of every block of
``PNR_BLOCKS``, and ``make gates`` runs them on their own (``gates-cells``,
``gates-reset``, ``gates-top`` and ``gates-unit``). Without netlists from the
layout flow, ``make gates`` maps the same wrappers to the RVT cells of the
slow corner with Yosys, flattened as the layout flow maps them, and checks
those netlists.

Icarus Verilog runs the platform's Verilog models of the ASAP7 RVT cells.
Verilator runs the platform's models of the combinational cells and the models
in ``syn/gates/asap7_seq_cells.v`` for the 33 sequential cells (flops, latches,
clock gates and scan flops). Verilator 5.052 evaluates the table primitives of
the platform's sequential models as if they were combinational. In a shift
register of three ``DFFASRHQNx1_ASAP7_75t_R`` cells, the cell of every flop
with a reset in these netlists, the first clock edge after reset moves the
input through two stages, where Icarus moves it through one. The own models
are behavioural. Flops use non-blocking assignments, and latches and clock
gates are ``always_latch`` blocks, so that an open latch passes its input from
time zero whatever its start value. In the flop with asynchronous set and
reset, set wins when both are low, and releasing set while reset is held
resets the cell, as in the platform's model. Its stored value is written at a
clock edge, when reset falls and when the cell enters set without reset, and
the output takes set and reset from the pin levels. It keeps no record of
earlier pin values, because such a record starts random in Verilator and a
wrong start value would cost the first capture.

``make gates-cells`` compares the own models with the platform's in Icarus.
Every cell has one instance of the platform's model and five of the own
model, all on the same inputs. The inputs start at their declared values
without an edge, so no model has been woken before the first step, which is a
rising clock edge. One own copy starts unknown, and in the other four every
register of the model is set to a random value at time zero. The inputs then
change at random from a fixed seed (``GATES_CELL_SEED``, 1 by default) for
40,000 steps, and every own copy is compared with the platform's model after
every step. In most steps one input changes. In about one step in seven the
clock and ``RESETN`` or ``SETN`` change in the same time step, the clock first
or the other pin first. The second change waits behind ``#0``, so both models
take the two edges in the same order. Changes of two inputs in one step in no
set order are not made, because the platform's table primitives then depend
on the simulator's order of evaluation. A step at which the platform's output
is unknown is not compared. The check fails on any difference, on a cell of
the platform's model without an own model or with other ports, on a cell
compared at fewer than nine steps in ten and on a cell whose output changed
fewer than 200 times. ``make gates-top`` runs the comparison first and stops
when it fails.

Two checks are made on each block. The top-level check (``make gates-top``)
builds the two-SM testbench with every listed block's unit replaced by a
netlist and runs one top-level test per block (``GATES_TEST_<block>`` in
``syn/gates.mk``). The blocks are packed in list order into models of at most
``GATES_TOP_CELLS`` cells of netlists (250,000), built and run one after
another in ``GATES_TOP_DIR-1``, ``-2`` and so on, because Verilator took over
6 GB for one model with 520,000 cells. Each block's result is written to
``results.txt`` in its model's folder with the path of the netlist that the
test ran. The shell that stands in for the unit is written by
``syn/pnr/block.py`` from the unit's header and the block's line. It turns the
unpacked ports back into the flat vectors of the netlist, stops the
elaboration if any parameter that an instance can set differs from the value
that the netlist was mapped at, listed in the block's line or not, and prints
the name of each instance that took the netlist. A block passes only if its
test passes and the test's log names at least one such instance.

A block of the two-SM sizes stands in for its unit with the netlist under
check, the layout flow's or the Yosys mapping of the same wrapper. A block
laid out at reduced sizes cannot, so in the top-level model its unit is
replaced by a second netlist, which ``syn/gates/synth.tcl`` maps as
``GATES_FROM=yosys`` does from the block's line without the overrides that
reduce it (``GATES_REDUCED_BY_<block>`` in ``syn/gates.mk``, below), for
``GATES_FROM=pnr`` too. That test therefore checks the unit's RTL through the
Yosys mapping at the sizes of the two-SM build, and the netlist that was laid
out is checked by the reset check and, where a unit bench holds it, by
``make gates-unit``. A reduced block without an entry fails
``make gates-top``.

.. list-table:: Netlists of the reduced blocks in the top-level model
   :header-rows: 1

   * - Block
     - Overrides left out
     - Cells of the two-SM netlist (Yosys)
   * - ``rvm_l1_access_block``
     - ``CFG.l1_sets``
     - 32,713
   * - ``rvm_l1_mshr_block``
     - ``CFG.l1_mshrs``
     - 145,358
   * - ``rvm_l1_sender_block``
     - ``CFG.l1_amo_slots``
     - 41,719
   * - ``rvm_l1_rsp_block``
     - ``CFG.num_lanes``
     - 84,904
   * - ``rvm_l2_amo_path_block``
     - ``SLOTS``
     - 33,892
   * - ``rvm_l2_wbuf_block``
     - ``CFG.l2_wb_entries``
     - 133,181
   * - ``rvm_l2_rsp_block``
     - ``JOBS``
     - 38,838

The cell counts leave out the RAM macros. ``rvm_l2_line_buffer_block`` is
laid out at the MSHR unit's 32 entries, while the write-back buffer holds a
line buffer of 16. Its shell takes the block's netlist where the instance has
the block's size and a renamed copy of the unit's RTL, which ``block.py``
writes into the shell's file in the build folder, at any other size. The MSHR
units of a model then run the block's netlist and the write-back buffers the
RTL, or the mapping of their own two-SM netlist where it is in the same
model.

A block laid out at reduced sizes also runs the bench of the unit that holds it
(``make gates-unit``), where such a bench exists. ``block.py bench``
copies the bench with its ``CFG`` localparam replaced by the block's
configuration record, and Verilator builds the copy twice, once on the RTL and
once with the shell and the netlist in place of the unit, on the cell models of
``make gates-top``. The check fails unless the bench passes with the netlist.
The run on the RTL tells a bench that does not hold at the block's sizes apart
from a fault of the netlist. The L1 pipeline's bench (``dv/l1``) holds the
access unit, the MSHR unit and the sender. It takes the bank rows, the tag sets
and the shared-memory window from its configuration. Below eight MSHRs, test
19 sends more stores ahead of its failing load (eight less the MSHR count),
because its misses alone cannot then fill the sender up to the entry kept for
the refetch. With a netlist in place, the build defines
``RVM_GATES_L1_ACCESS``, ``RVM_GATES_L1_MSHR`` or ``RVM_GATES_L1_SENDER``, and
the bench leaves out the counts that read signals inside that unit (merge
writes, closes, and the sender's bypasses with their check) and prints that it
did so. The sender's fill is taken from its free count in every build. The
parity faults that the bench plants in the access unit's bank RAMs are flipped
in the netlist's macros by ``dv/l1/tb_l1_bank_flip.sv``, which is bound into
the bench, names the ``fakeram7_256x34`` macro of each bank and stops the run
unless one macro holds a whole bank, as at 64 sets. No bench holds
``rvm_l1_rsp``. The
slice sets the sizes of its atomic path and response unit itself, and the
slice's bench reads signals inside the write-back buffer, so the slice's
reduced blocks have no simulation with their netlist in place.

The reset check (``make gates-reset``) simulates each netlist alone in Icarus
Verilog from unknown state. Its testbench is written from the netlist's ports,
after ``block.py`` has checked that they are the unit's ports by name and
direction. The clock period is 2,778 ps. ``rst_n`` is unknown for the first
half period and then low, first with the clock stopped and then for 12 rising
edges, and the inputs go through these phases:

.. list-table:: Phases of the reset check
   :header-rows: 1

   * - Phase
     - Cycles
     - Inputs
     - Outputs
   * - reset, clock stopped
     - none
     - idle
     - sampled once before the first clock edge
   * - reset
     - 8
     - idle
     - checked
   * - reset
     - 4
     - every input unknown
     - not checked
   * - idle
     - 32
     - every input low, those listed as data in ``blocks.txt`` unknown
     - checked
   * - directed
     - see below
     - the directed sequence, data inputs zero
     - checked
   * - idle
     - 32
     - as before
     - checked
   * - traffic
     - 64
     - random values from a fixed seed on every input
     - checked
   * - idle
     - 32
     - as before
     - checked

The sample before the first clock edge shows an output driven by a flop
without reset, which the first clock edge in reset would otherwise load from
the idle inputs. The unknown inputs in the last cycles of reset reach a flop
without reset that loads from an input in every cycle, so the block leaves
reset with that flop unknown. A flop with reset ignores them. Outputs are not
checked in those cycles, because an output may follow an input
combinationally.

The directed sequence works on the inputs that are not data, in the order of
the unit's ports, and data inputs are zero throughout. It has a short round
and a round as long as the block's largest table (``F`` below). ``F`` is the
largest of the unit's size parameters (names containing ``DEPTH``,
``ENTRIES``, ``SLOTS``, ``LOCKS``, ``JOBS`` or ``SOURCES``) and of the entry
counts of the configuration record that the unit's source reads (fields ending
in ``_ids``, ``_mshrs``, ``_entries``, ``_depth``, ``_slots``, ``_waiters``,
``_credits``, ``_sets`` or ``_ways``), at least 8 and at most 256. ``fill:N``
in the block's line sets it where these do not give the table.

.. list-table:: Parts of the directed sequence
   :header-rows: 1

   * - Part
     - Cycles
     - Inputs
   * - write, only for a block with ``write:`` in its line
     - ``2**w`` per named RAM with a ``w``-bit address
     - the RAM's write enable and data all ones, its address counting
       through every value, every other input low
   * - pulses
     - 4 per input
     - each input all ones alone for 2 cycles and low for 2
   * - fill
     - 8, then ``F``
     - every input all ones, so that each entry of a table is written
   * - counts
     - 4 per input, then ``F`` per input
     - each input low alone while the others hold the value 1, so that a
       count or an interval can run out
   * - read back
     - 4 per input, then ``F`` per input
     - each input low alone while the others are all ones, so that a queue
       whose pop is held fills up and what was written is read back
   * - index walk
     - ``2**k``
     - a count of ``k`` bits repeated over every input, where ``2**k`` is at
       least ``F`` and ``k`` at least 3, so that each field of up to ``k``
       bits takes every value

Fill, counts and read back run once with the short lengths and then once with
``F``. The short round comes first, so that a fault that shows after a short
burst is seen before the long round overwrites the flop. The inputs change at
falling edges, while the step of the sequence and the phase flags change at
rising edges, so that the testbench never reads a step in the cycle in which
it changes. A step that changes at the falling edge itself is read before or
after the change in no set order, and Icarus then repeats every other step and
skips the next.

Some units read a RAM without reset only where their protocol has written it
first. The fill unit of the L2 MSHRs (``rvm_l2_mshr_fill``) reads the waiter
records of an entry up to the count that the table keeps for it, and sends a
waiter only sectors that have arrived from memory or were written in full by
merges. The directed sequence breaks both rules. In the counts part of its
short round, entry 3 is handed to the walker with a waiter count of 1, while
the only waiter writes so far have gone to addresses 511 and 1, so the walker
reads record 48 unwritten and ``fill_valid`` and ``walk_finish`` are unknown
(traced on the Yosys netlist). With the waiter records written,
``fill_data`` is next unknown while ``fill_valid`` is high, from fill buffer
entries that no read response has written. Such a RAM is named in the block's
line as ``write:enable,address,data``, with an address of several inputs
given from high to low and joined by ``+``, and the directed sequence then
starts with the write part above, which writes every address with known data
before any other part runs. The ports are driven as the unit's protocol
allows, and no output is taken as data.

An output that is unknown at any check fails the check. A data output listed
in ``blocks.txt`` is checked only while its valid output is high (the output
named after ``@`` in the list, otherwise the output named like it with
``_valid`` or with its last word replaced by ``valid``, and none if ``@`` ends
the name), element by element where the valid has one bit per element, and
only until the random traffic starts, because that traffic pops empty queues
and so validates entries that were never written. An entry ``name[high:low]``
checks only those bits of the output, so that the control fields of a beat are
checked while the line words that it carries straight from a RAM read are not.
A data output without such a valid, and the bits of an output that no entry
names, are not checked, and the testbench prints them. The check also fails if
no output changes in the directed phase or in the traffic. The directed
sequence comes before the traffic, because random traffic can overwrite a
flop without reset before it is read. Its read-back part makes a unit whose
outputs all come from a RAM (``rvm_l2_data``) show known data. Neither phase
follows the port protocols, so a failure is read against them before it is
taken as a fault of the block.

The reset probe (``make gates-probe``, ``syn/gates/reset_probe.py``) measures
what the reset check catches. It maps the block as ``make gates-reset`` does,
once as it is and once for each probed flop, with the asynchronous reset of
that one flop bit removed in Yosys after the generic synthesis, so that the
flop is mapped as a flop without reset. These netlists are deliberate test
faults and are written to the probe's build folder only. Each runs the
block's reset testbench, and a fault counts as caught when the check fails.
``GATES_PROBE_ONLY`` keeps the flops whose names match a regular expression,
and ``GATES_PROBE_SAMPLE`` (31 by default, 0 for all) spreads that many over
them in name order.

The probe was run on the Yosys netlists of two blocks. In
``rvm_err_log_block`` every flop with a reset was probed, and in
``rvm_mem_port_block`` 31 of its 893 flops with a reset, spread evenly in name
order (``make gates-probe``), and a second sample of 40
spread over the 125 flops outside the read ID table
(``GATES_PROBE_ONLY='^(?!u_unit\.read_table\[)' GATES_PROBE_SAMPLE=40``).
These runs were made while the steps of the directed sequence still changed at
falling edges. With steps at rising edges, ``make gates-probe
GATES_PROBE_BLOCKS=rvm_err_log_block GATES_PROBE_SAMPLE=0`` again catches 23
of 25, and misses the same two bits of ``granted``. The samples of
``rvm_mem_port_block`` have not been run again. The sample of
``rvm_l2_mshr_fill_block`` (``GATES_PROBE_SAMPLE=8``) was run with steps at
rising edges. Five of its flops drive an output and show in reset, and the
walker's ``head_sent``, the record queue's write pointer and the picker's
``pick_rotate`` show in the directed sequence after the write part.

.. list-table:: Results of the reset probe
   :header-rows: 1
   :widths: 25 15 60

   * - Block, flops probed
     - Caught
     - Flops missed
   * - ``rvm_err_log_block``, all 25
     - 23
     - ``granted`` (2 bits), which is written in the cycle that raises the
       ``in_ready`` bit of the granted source, so it is never read before it
       is written
   * - ``rvm_mem_port_block``, 31 in name order
     - 4
     - 27 bits of ``read_table``. An entry is written when its read is issued
       and is read only while its ID is busy, so no sequence reads it before
       it is written.
   * - ``rvm_mem_port_block``, 40 outside ``read_table``
     - 37
     - 3 bits of the B response register (``b_hold``, one of them named after
       the ``wr_rsp`` output that it drives), which is loaded in the cycle
       that sets its valid flop and is read only behind that flop
   * - ``rvm_l2_mshr_fill_block``, 8 of 98 in name order, with its
       ``write:`` RAMs
     - 8
     - none

Of the 23 flops of ``rvm_err_log_block``, 16 are caught only in reset. The
``in_ready`` and ``lost`` flops drive an output and show at the sample
before the first clock edge, and the ``dropped`` registers, which load
``in_dropped`` in every cycle, show through ``lost`` after the unknown inputs
of reset. On a copy of the testbench without the sample and the unknown
inputs, the probe catches 7 of the 25, as many as with the short directed
round alone.

A layout netlist is checked only if the wrapper that the flow laid out
(``GATES_PNR_WRAPPERS``, by default the ``wrappers`` folder beside the flow's
results) is the one that ``block.py`` writes from ``blocks.txt`` and the RTL
now, and only if the netlist is newer than that wrapper. Otherwise
``make gates-reset``, ``make gates-top`` and ``make gates-unit`` fail on the
block as laid out from other RTL or other sizes, or as left from an earlier
run, because ``make pnr-layout`` writes the wrapper at the start of each
block's run and a layout that stops keeps the netlists of its last complete
stages. A change inside a unit that leaves its header as it was is not seen by
either check. The shell of ``make gates-top``
compares the width of every port with the netlist's, and its parameter check
and this one end the simulation with ``$fatal`` at time zero, because the
model is built with ``-Wno-fatal``, which turns an elaboration error into a
warning. ``GATES_PNR_RESULTS`` points the checks at the results of a layout
run in another tree, which they only read.

The layout flow adds buffers on the inputs and outputs and on ``rst_n``, tie
cells, and the clock tree to the routed netlist, and these are simulated as
they are. The cell models carry no delays, so the checks show function and
reset behaviour, not timing.

The results below were measured on the layout runs of the two-SM blocks
(routed netlists ``6_final.v``) and, for the blocks whose layout had not
finished, on the flow's synthesized netlists (``1_2_yosys.v``) or on netlists
mapped by ``make gates`` with Yosys. Each top-level model
was built once with the netlists of a group of blocks in place, at ``-O0``
(``GATES_CFLAGS``), and its tests were run on that model.

.. list-table:: Results of the gate-level checks
   :header-rows: 1
   :widths: 40 30 30

   * - Netlists
     - Check
     - Result
   * - own models of the 33 sequential cells against the platform's
     - ``make gates-cells``, seeds 1, 7 and 12,345
     - no difference in 40,000 steps with five own copies per cell, of
       which 5,575 to 5,752 move the clock and ``RESETN`` or ``SETN``
       together
   * - ``6_final.v`` of ``rvm_err_log_block``, ``rvm_reset_sync_block``,
       ``rvm_maint_block`` in one model
     - ``make gates-top GATES_FROM=pnr``
     - 3 of 3 pass: ``err_storm`` (82 s of simulation), ``reset_mid``
       (85 s), ``maint_wb_all`` (9 s)
   * - Yosys, ``rvm_err_log_block``, ``rvm_reset_sync_block``,
       ``rvm_csr_block``, ``rvm_maint_block``, ``rvm_mem_port_block`` in one
       model
     - ``make gates-top``
     - 5 of 5 pass: ``err_storm``, ``reset_mid``, ``csr_regs``,
       ``maint_wb_all``, ``port_sector_limit``
   * - Yosys, ``rvm_l2_errq_block``, ``rvm_l2_scrub_block``,
       ``rvm_l2_replay_block``, ``rvm_l2_sweep_block``,
       ``rvm_l2_lock_block`` in one model
     - ``make gates-top``
     - 5 of 5 pass: ``ecc_double``, ``scrub_single``, ``write_order``,
       ``maint_inv_range``, ``atomic_lock``
   * - Yosys, every block of ``blocks.txt`` (30), with the sample before
       the first clock edge, the unknown inputs in reset and the long
       directed round, and with steps that changed at falling edges
     - ``make gates-reset``
     - 30 of 30 pass
   * - ``6_final.v`` of ``rvm_err_log_block``, ``rvm_reset_sync_block``,
       ``rvm_maint_block``, ``rvm_l2_scrub_block``, ``rvm_l2_sweep_block``,
       ``rvm_mss_status_block``, ``rvm_l2_atomic_block``, with steps at
       rising edges
     - ``make gates-reset GATES_FROM=pnr``
     - 7 of 7 pass
   * - ``6_final.v`` of ``rvm_l2_scrub_block``, ``rvm_l2_sweep_block``,
       ``rvm_mss_status_block`` in one model
     - ``make gates-top GATES_FROM=pnr``
     - 3 of 3 pass: ``scrub_single`` (55 s of simulation),
       ``maint_inv_range`` (19 s), ``event_counters`` (20 s), after a model
       build of 2 minutes
   * - ``6_final.v`` of ``rvm_l2_atomic_block``
     - ``make gates-top GATES_FROM=pnr``
     - ``random_atomics`` passes (about 3 minutes of simulation, after a
       model build of 3 minutes)
   * - ``1_2_yosys.v`` of the 14 blocks whose layout had passed synthesis
       (``rvm_err_log_block``, ``rvm_l1_access_block``, ``rvm_l1_admit_block``,
       ``rvm_l1_hold_block``, ``rvm_l1_ports_block``, ``rvm_l1_sender_block``,
       ``rvm_l2_line_buffer_block``, ``rvm_l2_lock_block``,
       ``rvm_l2_scrub_block``, ``rvm_l2_sweep_block``, ``rvm_maint_block``,
       ``rvm_mss_status_block``, ``rvm_reset_sync_block``, ``rvm_xbar_block``)
     - ``make gates-reset GATES_FROM=pnr GATES_STAGE=1_2_yosys``
     - 14 of 14 pass
   * - Yosys, the 27 blocks without a netlist from the flow this round, with
       steps at rising edges
     - ``make gates-reset``
     - 27 of 27 pass, ``rvm_l2_mshr_fill_block`` with its two ``write:``
       RAMs (8,140 directed cycles, of which 640 write the two RAMs). Two
       outputs that came with the slice's late update commands were unknown
       at the sample in reset until they were listed as data:
       ``cmd_applied_index`` of ``rvm_l2_wbuf_block``, under
       ``cmd_applied_alloc``, and ``write_entry_late`` of
       ``rvm_l2_tag_block``, which has no valid among the unit's outputs
       (the slice reads it only in the cycle after a write) and is not
       checked.
   * - Yosys, the seven reduced blocks and ``rvm_l2_line_buffer_block``,
       released RTL
     - ``make gates-reset``
     - 7 of 8 pass. ``rvm_l1_access_block`` fails as on the flow's netlist
       (README, Known issues), with ``retry_push``, ``err``, the beat
       outputs and the record outputs unknown after the R stage read
       unwritten bank rows.
   * - ``rvm_l1_access_block`` (flow's ``1_2_yosys.v``), ``rvm_l1_mshr_block``
       (Yosys) and ``rvm_l1_sender_block`` (flow's ``1_2_yosys.v``), each in
       the L1 pipeline's bench at its sizes
     - ``make gates-unit``
     - 3 of 3 pass with the netlist and on the RTL at the same sizes. The
       access unit's netlist saw 14 L1 and 22 shared-memory parity records
       and 45 retries, and at 4 MSHRs test 19 held the sender full for 133
       cycles while a refetch was owed. With the netlist, builds took 54 to
       79 s and runs 15 to 37 s.

The top-level tests of ``rvm_l1_scope_block``, ``rvm_xbar_block``,
``rvm_l2_tag_block``, ``rvm_l2_data_block`` and of the L1 pipeline's units
other than the pass stage have not been run on any netlist with the present
cell models. A model with the eight Yosys netlists of an earlier round was
stopped during its Verilator build, which had not finished after 50 minutes
on the shared machine. ``rvm_l2_issue_block``, ``rvm_l2_atomic_block``,
``rvm_l2_lock_block`` and the slice's own units routed so far ran their tests
with their routed netlists in place.

The two-SM netlists of the reduced blocks were mapped by ``make gates-top``
in 9 minutes for all seven on two jobs. A model with them and the line buffer
(520,000 cells of netlists) took over 6 GB in Verilator and was stopped,
which set ``GATES_TOP_CELLS``. The first of three models of 250,000 cells at
most (the write-back buffer, the line buffer and the access unit, 176,000
cells) was stopped twice for lack of memory on the machine, the second time
after 37 minutes in Verilator at 4.0 GB, before its C++ was compiled.

With the machine free, ``make gates-top GATES_FROM=yosys`` on
``rvm_l2_line_buffer_block``, ``rvm_l2_rsp_block`` and
``rvm_l2_amo_path_block`` (one model, 83,000 cells of netlists, 56 minutes in
all, 4.4 GB in its largest process) passed 3 of 3: ``partial_uncached`` with
the line buffer's own netlist in the MSHR units, and ``random`` and
``atomics`` with the two-SM netlists of the response unit and the atomic
path. The models of ``rvm_l1_sender_block``, ``rvm_l1_access_block``,
``rvm_l1_mshr_block``, ``rvm_l1_rsp_block`` and ``rvm_l2_wbuf_block`` have
not been built. A second run in the same folder with the sender and the
access unit found the first model's binary up to date and ran
``coalescing`` and ``l1_parity`` on it. Both tests passed, and both blocks
failed, because no instance printed their netlists. The folder is now
cleared when its source list changes, which has not been run.

The checks were shown to fail on copies in a results folder of their own,
read as layout results (``GATES_FROM=pnr`` with ``GATES_PNR_RESULTS``), which
held the Yosys netlists of ``rvm_l2_line_buffer_block``, ``rvm_l2_rsp_block``
and ``rvm_l1_sender_block`` beside their wrappers. As copied,
``make gates-reset GATES_FROM=pnr`` passes for the three. With the response
unit's netlist removed, ``make gates-missing`` reports it missing. With the
sender's wrapper written after its netlist, it reports the netlist older than
its wrapper. With the line buffer's ``read_data`` renamed in its netlist,
``block.py shell`` stops ``make gates-top`` on the ports before the model is
built.

A stuck-at-0 fault on ``read_data[17]`` of the line buffer's netlist copy
(the cell that drives it cut off and the output tied low) was not caught:
``partial_uncached`` passed with that netlist in the MSHR units. No failing
top-level test with a netlist in place has been shown.
