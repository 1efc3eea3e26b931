Mafra-VOQ microarchitecture
===========================

The block is a row of per-input tiles, one scheduler, one crossbar, a row of
per-output egress units, the group table and the register block. Units talk
through SystemVerilog interfaces in ``rtl/if``. Every constant named here is
in ``rtl/pkg/mv_pkg.sv``. The multicast virtual output queue and the MLNQF
policy follow "Design of an Input-queued ATM Switch supporting multicast and
Research on its Scheduling Policy", sections 3.1 and 3.2.

.. code-block:: text

   rx[i] --> mv_ingress --> mv_replicator --> mv_voq_mgr <--> mv_weight_gen
                 |   \            |  (group     |   ^  \
                 |    `-----------+-- table)    |   |   `--> voq_len, voq_key
                 v                v             v   |               |
            mv_cell_buffer   mv_admission   mv_cell_read            v
                 ^                              |             mv_scheduler
                 `------------------------------'                   |
                                                 mv_crossbar <------'
                                                      |
                                            mv_egress[j] --> tx[j]

Slot timing
-----------

``mv_slot_timer`` counts the phase of the slot (0 to S-1) and a 16-bit slot
count from the first cycle after reset. ``slot.slot_start`` is high in phase
0. Every per-slot operation runs at a fixed phase, so no memory is
arbitrated at run time.

.. list-table::
   :header-rows: 1

   * - phase
     - name
     - operation
   * - 0
     - ``PhMatch``
     - scheduler presents the committing engine's matched pairs
   * - 1
     - ``PhBind``
     - tiles bind the class and head cell, return extension candidates;
       replicator issues the slot's enqueue (``PhEnqueue``)
   * - 2
     - ``PhCommit``
     - scheduler presents the final commit bitmaps and crossbar sources
   * - 3
     - ``PhDequeue``, ``PhSnapshot``
     - tiles dequeue the committed cell; a new engine takes its snapshot
   * - (3+1+b) mod S
     - ``read_phase(b)``
     - cell buffer bank b is read for the cell committed in the last slot

Control signals on the links below are sampled only in the cycle of their
phase, or, for pulses, when valid is high.

Tile links
----------

``mv_alloc_if`` (ingress to admission). The ingress raises ``req`` for one
cycle with the class after it has checked a header. ``rsp_valid`` follows
exactly ``AllocLatency`` (2) cycles later with ``rsp_ok`` and the pointer.
At most one request is made per S cycles. For a cell whose first beat is
accepted in cycle a, ``req`` is high in cycle a + 2 and ``rsp_valid`` in
cycle a + 4.

The same link carries the discard of an admitted cell found malformed after
its header (byte qualifier, line error, early end or late end).
``discard_valid`` is high for one cycle with the cell's pointer and class in
cycle max(t + 2, a + 5), where t is the cycle in which the last beat is
accepted. The ingress judges the discard in the cycle after the later of the
last beat and the answer, from its beat register and the cell's record, and
registers it. Discards are at least four cycles apart, also in the large
build, because the next cell's first beat follows the last beat and comes S
cycles or more after the first beat.

``mv_group_lookup_if`` (ingress to group table, one lane per input). A
multicast header raises ``req[i]`` for one cycle with the group. The bitmap
returns with ``rsp_valid[i]`` within ``GroupLookupMaxLatency`` (S) cycles.

``mv_cbuf_if`` (ingress and cell read to the cell buffer). The buffer has S
single-port banks, bank b holding beat b of every cell, C words deep. A read
of bank b happens only in phase ``read_phase(b)``, so the ingress never
writes bank b in that phase. Read data returns one cycle after the read.

``mv_enq_req_if`` (ingress to replicator). One pulse per finished
well-formed cell, 8 cycles after its last beat. Pulses are therefore at
least S cycles apart. The pulse carries ``EnqAdmit`` with the pointer, class
and destination bitmap of an admitted cell, or ``EnqDrop`` with class and
bitmap of a cell that admission refused. A malformed cell sends nothing.

``mv_voq_enq_if``, ``mv_refcnt_if``, ``mv_arrival_if`` (replicator out). A
request is handled in the first ``PhEnqueue`` cycle after its pulse, so a
cell is queued in the first slot that starts at least 8 cycles after its
last beat. The bitmap is masked by ``out_active`` in that same cycle. An
admitted cell with a non-empty masked bitmap is appended to every output's
list (``voq_enq``), its reference count is initialised to the popcount
(``refcnt.init``), and an arrival is reported to the weight generator. An
admitted cell with an empty masked bitmap goes to ``refcnt.release``. An
``EnqDrop`` is reported as a dropped arrival with its masked bitmap.

``mv_refcnt_if`` (to admission). ``dec`` comes from the queue manager in
``PhDequeue`` with the popcount of the commit bitmap. ``flush`` comes from
the queue manager's flush walk and removes one copy. It is raised at most
once per slot, in any phase, and may meet a ``dec`` or an ``init`` of the
same or another cell in one cycle. A count that reaches zero and every
release return the pointer to the free list no earlier than S cycles later,
after the cell read of the same slot has finished.

``mv_weight_if`` (queue manager and weight generator). The queue manager
exports the exact length of every class queue and a one-cycle pulse per
class queue whose head changed (a dequeue, or an append to an empty queue).
The weight generator exports a 19-bit key per class queue.

``mv_read_if`` (queue manager to cell read). Valid in ``PhDequeue`` with the
committed pointer.

``mv_ecc_link_if`` (queue manager to admission). Next-pointer error reports,
the tile's fence state and the injection request for the next-pointer
memory. ``sbe_count`` is the number of words corrected in one cycle, over all
banks, two cycles after the reads.

``mv_flush_if`` (flush controller, tiles and egress units). ``flushing[j]``
is high from the cycle after output j leaves service until the cycle after
its flush is done. ``tile_busy[i][j]`` is high while tile i holds a copy for
output j and is not fenced. ``egress_busy[j]`` is high while egress j holds
or receives any cell other than the presented one, or still owes a discard
report. ``done[j]`` pulses once when the flush of output j completes.

Admission and buffer manager
----------------------------

The free list hands out fresh pointers from a counter until every pointer has
been used once and then pops a FIFO of recycled pointers held in a 1R1W RAM
with SECDED. The reference counts are a 1R1W RAM of 6-bit counts with
SECDED, written once at enqueue and read-modify-written for every decrement.
The class of every cell is kept in a small RAM written at allocation and read
when the cell is freed.

Class counts
~~~~~~~~~~~~

Each class has two counters, ``net_q[c]`` for the cells charged to the
reserved minimum and the shared pool and ``head_q[c]`` for the cells charged
to the headroom, so ``use[c]`` of the specification is their sum. An
admitted cell raises one of them, as the decision chose. A freed cell, a
discarded cell and an admitted cell whose answer is withdrawn by the fence
lower ``head_q[c]`` while it is above zero and ``net_q[c]`` otherwise. Up to
three falls of one class in one cycle are split the same way. A discard
lowers the count of the class that the ingress sends, and ``used_q``, at the
end of the cycle in which ``discard_valid`` is high, so that the counts and
``BUF_USED`` leave the cell out from cycle max(t + 3, a + 6). It lowers
nothing on a fenced input. No configuration change touches these
counters, so no count can drift. ``BUF_USED`` is the total of admitted
cells not yet freed.

Limit pipeline
~~~~~~~~~~~~~~

The limits are computed from the counters in three registered stages, so a
decision uses the counts and the configuration of one cycle for every rule.
Requests are at least S cycles apart and S is at least 4, so every decision
sees the counts left by the previous allocation. A decision in cycle q uses
the counts of cycle q - 3, so it holds a discard made in cycle q - 4 or
earlier. The request of the next cell comes two cycles after its first beat
a', which gives the bound of the specification: a' >= t + 4 and a' >= a + 7.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - a
     - per class: ``net < RESERVED_MIN``, ``net + 1 < RESERVED_MIN``,
       ``head < HEADROOM``, the shared use ``max(0, net - RESERVED_MIN)``,
       the xon margin ``use + XON_HYST - RESERVED_MIN - 1`` and ``use <=
       floor(RESERVED_MIN / 2)``. The sum of the reserved minimums and of
       the headroom of the lossless classes.
   * - b
     - the shared sum ``S``, the pool ``P`` and, per class, the shared use,
       the shared use plus one and the xon margin scaled by alpha
   * - c
     - per class, the shared rule and the xon point against the free pool,
       the shared rule with one more shared cell, the decision registers and
       ``xoff``

No divider or multiplier is used. For integers v and F, ``64 x v < F x
2^ALPHA`` holds exactly when ``(64 x v) >> ALPHA < F``, so stage b shifts
``{v, 6'b0}`` right by ``ALPHA[c]``. The xon condition ``use <=
RESERVED_MIN + floor(F x 2^ALPHA / 64) - XON_HYST`` is ``64 x m - 1 < F x
2^ALPHA`` for the margin m above zero, so stage b shifts ``{m - 1, 6'h3F}``
the same way. Stage c then compares each scaled value v with the free pool
as ``v + S < P``, which also covers ``F = 0`` without forming F.

The decision in the request cycle is a class select of three registered
bits. A cell is admitted when the input is not fenced, the free list has a
pointer, and the reserved bit, the shared bit, or the headroom bit of a
lossless class is set. It is charged to the headroom when neither the
reserved nor the shared bit is set.

Flow control
~~~~~~~~~~~~

``xoff[c]`` is set when class c is lossless and reaches its limit, and
cleared when the xon condition holds and the limit is not reached. When both
hold in one cycle, the limit wins, because the next cell would be charged to
the headroom.

Stage b shows the counts of a decision three cycles later, which would take
three cycles off the reaction time that the headroom covers. The limit term
of the xoff register is therefore taken from stage b with the charge of the
decision in the same cycle added:

.. list-table::
   :header-rows: 1

   * - decision in the cycle
     - limit term of class c
   * - a cell of class c, not charged to the headroom, with ``net <
       RESERVED_MIN``
     - ``net + 1 >= RESERVED_MIN`` and the shared rule fails
   * - a cell of class c, not charged to the headroom, with ``net >=
       RESERVED_MIN``
     - the shared rule fails with one more shared cell of c and ``S + 1``
   * - a cell of another class d, not charged to the headroom, with
       ``net[d] >= RESERVED_MIN[d]``
     - ``net >= RESERVED_MIN`` and the shared rule fails with ``S + 1``
   * - otherwise
     - ``net >= RESERVED_MIN`` and the shared rule fails

The counts in the table are those of stage b, which hold every earlier
admission because requests are at least S cycles apart, and every free up to
three cycles before the decision. The xoff register thus follows an
admission in the next cycle. For the three cycles in which stage b does not yet hold
the admitted cell, the xon condition of each class the cell touched (its own
class, and every class when it raised ``S``) is ignored, so that a stale
count cannot lower ``xoff`` just after it rose. A free reaches the xoff
register through the stages, four cycles after the class count falls.

A refused request of a lossless class, whatever the reason,
gives a one-cycle ``stats.lossless_drop`` pulse with the refused answer.

A configuration applied at a slot start reaches the decision registers
three cycles later. A decision in the first three cycles of that slot uses
the previous set in full.

Reference counts and the flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The count pipeline has four stages: RAM read, SECDED decode, merge with the
writes still in flight, and encode and write. It takes one operation per
cycle. ``init`` and ``dec`` never meet, because they have their own phases.
A ``flush`` that meets either of them waits in a one-entry hold and enters
the pipeline in the next cycle without an ``init`` or ``dec``, which comes
within one cycle since the two phases are not adjacent. A service decrement
and a flush decrement of one cell therefore both apply in turn, the second
one reads the first one's result through the merge, and only the operation
that reaches zero frees the cell. Every decrement reads and decodes its
word. A correction is reported unless the word was replaced by a write
still in flight, so at most one correction per cycle comes from the counts.

Frees from the count pipeline, releases and discards enter an eight-entry
queue (``mv_admission_release``), which takes up to three pointers per
cycle, in the order count free, release, discard, and sends one per cycle
to the class RAM lookup. The lookup lowers the class count of a free or a
release. A discard entry is marked as counted, skips the lookup read and
lowers nothing there. Every entry then waits S cycles before its push to
the free list, after the cell read of the freeing slot has finished and
after the ingress has written the last beat of a discarded cell. A slot
brings at most one release, one service free and one flush free, and
discards come at least four cycles apart, so in the large build the queue
takes at most as many pointers per slot as it sends.

A discarded pointer is pushed no sooner than S + 2 cycles after its
discard, popped no sooner than the cycle after, and answered to the
ingress two cycles after the pop. The ingress writes the last beat of a
cell no later than seven cycles after it is accepted, so the last write of
the discarded cell comes at least S cycles before the pointer is handed
out again. ``mv_admission_checker`` asserts the push bound
(``a_discard_push_margin``), and ``mv_ingress_checker`` asserts at every
granted answer that no record with beats still to write holds the pointer
and that the last write to it is S or more cycles old
(``a_reuse_after_writes``).

Errors and the fence
~~~~~~~~~~~~~~~~~~~~

A double-bit error in any of the tile's three protected memories raises the
fence: allocation answers are refused, no pointer is pushed to the free list
again, and ``sched.fenced[i]`` removes the input from scheduling. From the
cycle after the fence the xoff register of each class copies its lossless
bit from stage b instead of following the frozen counts.
``err.sbe_count[i]`` carries the corrections of the cycle per memory, the
next-pointer count coming from the queue manager.

The double-bit errors of a cycle are registered once and reported in the
next cycle on four fields of ``mv_err_if``:

.. list-table::
   :header-rows: 1

   * - field
     - type
     - meaning
   * - ``dbe[i]``
     - ``port_mask_t``
     - some memory of input i found a double-bit error
   * - ``dbe_mask[i]``
     - ``mem_mask_t``
     - one bit per memory (``MemFreeList``, ``MemRefCount``, ``MemNextPtr``)
       that found one
   * - ``dbe_mem[i]``
     - ``mem_id_t``
     - first set bit of ``dbe_mask[i]``, the free list ahead of the reference
       counts ahead of the next pointers
   * - ``dbe_addr[i]``
     - ``ptr_t``
     - address of the error in ``dbe_mem[i]``

``dbe_mask[i]`` is nonzero exactly when ``dbe[i]`` is high.
``mv_csr`` takes ``dbe``, ``dbe_mem`` and ``dbe_addr`` for ``FENCED``,
``ECC_FIRST`` and the interrupt, and ``mv_stats`` counts every set bit of
``dbe_mask`` in the uncorrectable set. ``mv_admission_checker`` asserts
both rules.

The checker ``mv_admission_checker`` keeps the free set, every pointer after
reset, clears a pointer when it is popped and sets it when it is pushed. It
asserts that a popped pointer is free, that no pointer is pushed while it is
free (a double free), and that no pointer is freed, released or discarded
twice before its push.

Queue manager
-------------

Each input has one next-pointer bank per output, C words of pointer plus
SECDED, indexed by the cell pointer. A cell is in at most one list of each
output, so the pointer names its node in every list. Each class queue keeps
its first two pointers, its tail and its length in flops. A dequeue takes the
head from the cache and refills the second entry with one bank read. Lists
of up to two cells never read the bank.

Each copy of a dequeue is judged for the input-side congestion mark in
``PhDequeue``, from the length of its class queue before the removal, the
random number of its output and the admission limit bit of its class, and
the result is registered as ``read.mark``. The limit bits come from
admission through ``mv_limit_if`` one cycle late (``xoff`` for a lossless
class, the failed shared-pool test for a lossy one). ``mv_mark_rng`` holds
the tile's 521-bit generator and gives each output its 16 bits of the slot
through ``mv_mark_rand_if``. The compare is one subtraction and one
comparison per output behind the class multiplexer, all from registers,
and it is off the bind and commit paths. The walk never marks.

In ``PhBind`` the queue manager of a matched input picks the class among the
exactly non-empty classes of the matched VOQ by the class keys, takes its
head pointer P and raises ``ext_cand[i][j]`` for every other output whose
queue of the same class has P at its head. In ``PhDequeue`` it removes P from
every list in the commit bitmap, sends the decrement and the read, and
updates the lengths, which are visible from the next ``PhMatch``.

The class order is registered in ``PhCommit`` as two parts per output: the
age bit of every class key, and the pairwise comparison of the keys below the
age bit. In ``PhDequeue`` the best class of every output is formed from them
over the occupancy after the dequeue, and it is ready for the bind of the
next slot. The class dequeued on an output of the commit bitmap has its age
bit cleared in that choice. Its key was sampled before the dequeue and still
carries the override of the cell that left, while the lane clears the bit one
cycle after the head change reaches it, which is before the next ``PhCommit``
in every build. Every term of the choice comes from registers in the tile,
so nothing is added to the paths that start at ``match_out`` or
``commit_bitmap``. ``mv_voq_checker`` recomputes the bound class from the
keys sampled in ``PhCommit`` and asserts it.

While an output is flushed its banks see neither enqueues, because the
replicator masks the destination set with ``cfg.out_active`` in
``PhEnqueue``, nor dequeues, because the scheduler drops the output from
every commit. The flush walk uses ``PhCommit``, which is free on every bank
and in the reference-count pipeline. In the cycle before, the tile chooses
the lowest flushing output that still has a copy, and its lowest non-empty
class, and registers that class's head pointer. Only the walk moves the head
of a flushing output, so the pointer is still the head in ``PhCommit``. There
the tile removes it exactly as a dequeue would, through the head cache and,
for lists of four or more, one bank read of the next pointer with the SECDED
check. It raises ``refcnt.flush_valid`` with the pointer, pulses
``head_change`` and, one cycle later, reports the copy on ``stats.flushed``
with ``flush_count`` 1. The walk and the service decrement of one cell can
fall in the same slot, the walk one cycle earlier, and the reference-count
pipeline applies them in turn.

The walk removes one copy per slot per tile, shared by all outputs that the
tile is flushing, because the reference-count pipeline takes one flush
decrement per slot. A tile holding n copies for flushing outputs therefore
clears them in n slots. ``flush.tile_busy[i][j]`` is the tile's VOQ length
for output j being non-zero, so it falls in the cycle after the decrement of
the last copy has been issued.

Walk reads are checked like refill reads. A corrected word is counted. On a
double-bit error the second entry is left as it was, the error is reported
with its address and the tile freezes at once, ahead of the fence from
admission. A frozen tile (fenced, or with a double-bit error found) does not
walk and keeps ``tile_busy`` low. For every output it is flushing it reports
what is left, one class per cycle, as ``stats.flushed`` with ``flush_count``
equal to the class length, and clears that class length, and the VOQ length
with it. Buffers and reference counts are not touched. The lengths of a
frozen tile are zero after such a report, so a later flush of the same
output reports nothing again, and the fenced input stays out of service.

Weight generator
----------------

The class key is 19 bits: bit 18 is the age override, bits 17:15 the class
tier, and bits 14:0 the base-2 logarithm of (length + drop backlog) divided
by max(rate, floor), in 5.10 fixed point, saturating. The architecture's
14-bit weight is bits 18:5; the five further fraction bits below it keep
inputs whose normalised lengths differ by less than 1/32 of an octave from
tying. The VOQ key is the largest class key among the non-empty classes, and
zero for an empty VOQ.

Scheduler
---------

The scheduler runs L engines in flight. An engine starts in every slot with a
snapshot in phase ``PhSnapshot`` of cycle T0, runs three request, grant and
accept iterations through one shared two-stage grant pipeline and one shared
two-stage accept pipeline, and commits in ``PhMatch`` of slot s+L. Commits
happen in start order, one per slot, and the commit of a slot comes before
that slot's snapshot. The following rules are exact, so that a model can
reproduce every matching from the values the scheduler sampled.

State shared by the engines:

* ``pend[i][j]``, the number of engines holding a reservation on VOQ (i, j);
* ``pend_out[j]``, the number of engines holding a reservation on output j;
* ``credit[j]``, free egress cells of output j, reset to E, decremented at
  every commit that sends a cell to j and incremented by every
  ``credit_return[j]`` pulse;
* ``gp[j]``, the grant pointer of output j, and ``ap[i]``, the accept
  pointer of input i, both reset to 0;
* ``hold[i][j]``, set while the grant arbiters ignore the age bit of VOQ
  (i, j), reset to 0.

Snapshot at T0. Let ``committed[i][j]`` be the commit bitmaps of the current
slot (zero when there was no commit). Output j is available when it is
enabled and ``credit[j] > pend_out[j]``. The engine requests (i, j) when
input i is not fenced, output j is available and
``voq_len[i][j] - committed[i][j] > pend[i][j]``. It increments ``pend`` for
every request and ``pend_out`` for every available output with at least one
request.

Iteration r (0, 1, 2):

* grant, keys sampled at T0+1+5r: every unmatched output j picks, among the
  unmatched inputs that request it, the input with the largest
  ``{voq_key[i][j], i >= gp[j]}``, ties to the lower index. Bit 18 of the
  key is taken as zero where ``hold[i][j]`` is set. The grant of output j
  carries a claim bit, which is bit 18 of the winning key as ranked;
* accept, keys sampled at T0+3+5r: every unmatched input picks, among the
  outputs that granted it, the output with the largest
  ``{voq_key[i][j], j >= ap[i]}``, ties to the lower index. Bit 18 of the
  key is taken as zero unless the grant of output j carries its claim bit
  and ``hold[i][j]`` is clear in the accept cycle;
* update at T0+5+5r: the accepted pairs are matched. For every output j
  matched to input i, the engine drops its reservations on (i', j) for every
  other input i' it requested. In iteration 0 only, ``gp[j] = (i+1) mod N``
  and ``ap[i] = (j+1) mod N`` for every accepted pair.

Age hold. A grant stage issued in cycle G claims the one pair (i, j) that it
grants with the claim bit set, and the claim is known with the grant result
in cycle G+2. A request that loses the grant is not claimed and keeps its
bit 18 in the next grant stage. ``hold[i][j]`` is set in cycle X+1 when, in
cycle X:

* a grant result of cycle X or X-1 grants (i, j) with its claim bit;
* an engine that has not committed holds (i, j) matched, including the pairs
  accepted in an update in cycle X;
* (i, j) is set in the ``commit_bitmap`` of one of the last two ``PhCommit``
  cycles before X.

Otherwise it is cleared. A claim lasts until the accept of its grant is
known, a match until its commit, and a commit until the head change of the
served cell has cleared the override in the class key. An aged key so wins
one grant for its head cell instead of one in every engine in flight.

A grant stage issued in G+1 or G+2 cannot see the claim of the stage issued
in G, so both can grant (i, j) by bit 18 and both carry the claim bit. The
accept rule resolves this. The later stage finds ``hold[i][j]`` set by the
earlier claim in its accept cycle and ranks (i, j) without bit 18, so only
the first engine to claim a head cell accepts it on its age. The same rule
keeps the cells behind an aged head from winning an input on its age in the
engines that only granted the pair on tier and length.

Every value is taken as it stands at the start of the cycle that samples
it, so a ``credit_return`` pulse or a counter change in cycle X is first
seen in cycle X+1. A grant or accept stage reads ``gp`` and ``ap`` the same
way. Engines never issue to one pipeline in the same
cycle, because 5 is prime to S. In the large build the iteration-0 grant of
the next engine falls in the update cycle of the engine before it, so it
sees the grant pointers before that update, and an input that wins a tie can
win it again in the next engine.

Commit in slot s+L:

* ``PhMatch``: ``match_valid[i]`` and ``match_out[i]`` for every matched
  pair whose input is not fenced and whose output is still enabled, both
  taken in the ``PhMatch`` cycle. No commit is made in slots 0 to L-1;
* ``PhBind``: the tiles return ``ext_cand``. The class of each matched VOQ
  is ordered by the class keys sampled in ``PhCommit`` of the slot before,
  over the classes that are non-empty after that slot's dequeue, without the
  age bit of the class that the dequeue took from the same VOQ. The
  scheduler registers the extension inputs named below;
* ``PhCommit``: every output j that was enabled in ``PhBind`` and is not
  matched in this commit, with ``credit[j] > pend_out[j] - own_out[j]``, is
  given to the first input i, in rotating order from ``slot_count mod N``,
  with ``match_valid[i]``, ``ext_cand[i][j]``, no other engine in flight
  holding (i, j) matched, and ``voq_len[i][j] > pend[i][j] - own[i][j]``,
  where ``own`` is the committing engine's own reservation. The matches of
  the other engines are those that stand at the start of ``PhCommit``,
  including the accepts of an update in ``PhBind``. Lengths, reservations
  and credits are those of the ``PhCommit`` cycle, and an output counts as
  matched only through a pair presented in ``PhMatch``, so the output of a
  pair dropped for a fenced input can still be extended. The scheduler presents ``commit_valid[i]``
  equal to ``match_valid[i]``, ``commit_bitmap[i]`` (the matched output and
  every extension) and the crossbar source of every served output,
  decrements ``credit`` for every served output and drops every reservation
  the committing engine still holds.

The extension takes its free outputs, its candidates, the pairs held by the
other engines and its rotating start (the inputs at or after
``slot_count mod N``) from registers loaded in ``PhBind``, so that its
arbiters start from registers and ``slot_count`` does not reach
``commit_bitmap`` within a cycle. ``cfg.out_active`` changes only at the
edges into phases 0 and 1 (see the flush controller below) and
``slot_count`` only at the edge into phase 0, so ``PhBind`` and ``PhCommit``
see the same values. ``mv_sched_checker`` asserts both.

A VOQ that two engines hold matched is bound by each commit in turn. When
the two commits fall in consecutive slots, the class keys of the second bind
are from the first commit's ``PhCommit`` cycle, before the dequeue, so an
aged head served by the first commit would still carry its override. The
queue manager clears that age bit in its own choice (see the queue manager
above), so the cell behind the aged head is bound by tier and normalised
length. Reading the keys of the second bind's own ``PhBind`` cycle instead
would put the class order, the head compare and ``ext_cand`` in one cycle
across the tile link.

Cell read, crossbar and egress
------------------------------

The cell read captures the committed pointer in ``PhDequeue`` and reads bank
b at the cycle after plus b. Beat b leaves the cell read one cycle later on
``xbar.in_data``. The crossbar captures ``src`` in ``PhCommit`` and applies it
to the S beats that start three cycles later, through two register stages,
so that an egress unit receives beat b of a committed cell in cycle
``PhDequeue + 4 + b`` with ``first`` and ``last`` marking beats 0 and S-1.

An egress unit writes arriving beats into a 1R1W buffer of E cells, keeps one
FIFO of cell slots per class and transmits by strict priority between tiers
and deficit round robin within a tier. It pulses ``credit_return`` when the
last beat of a cell is accepted on the transmit port.

The cell read sends the input-side marks of a cell on ``xbar.in_mark`` with
its first beat, and each crossbar slice delivers bit j of its source's marks
as ``cells.mark[j]`` with ``first``. The egress keeps that mark with the
cell's buffer slot. A register per class counts the cells held as the
specification defines them, and the per-tier sums go by fixed tiers so that
the tier fields stay off the picker's path. Each first beat waiting in the
output stage has CE and its check bytes rewritten every cycle by that
cycle's decision, so a copy leaves with the decision of the cycle before it
is presented and nothing lies between the output register and the pins.
``stats.marked`` pulses with ``stats.served`` for a copy whose CE the egress
set.

The picker in ``u_drr`` offers a choice every cycle without changing its
state, so the choice follows every cell that reaches a class list. The
reader takes the offered cell when it is idle, when it reads the last beat
of the current cell, or when it drops a cell. The taken cell is only
chosen. It stays at the head of its class list and its beats are read into
the output stage behind the presented cell. In the cycle in which its first
beat is on ``tx_tvalid`` it is committed: it leaves its class list and the
picker charges its class (deficit, open turn and turn position) for it.
The remaining deficit is worked out when the cell is taken and written at
the commit, so a quantum applied in between cannot take it below zero.

If the offered class differs from the class of the chosen cell in a cycle
before the commit, the chosen cell is dropped in that cycle: its beats leave
the output stage, a beat in flight from the buffer is not written, and the
reader takes the new choice. While a cell is chosen the picker state does
not move, so the offered class changes only when a class starts to wait,
on a configuration copy or on a flush. A copy that changes a quantum but not
the offered class keeps the chosen cell and the remainder worked out at its
take. A cell taken while the reader is idle or drops a cell has its first
beat read in the same cycle, from the head slot of the offered class. The
room in the output stage is counted after the drop, so that read is not
held back by beats that leave in the same cycle. A cell queued in cycle t
(its last beat written in t) is therefore offered in t + 1, read in t + 1
and on ``tx_tvalid`` from t + 3.

The read address is selected by the drop alone, without the fit tests of
the picker, and the buffer read enable is raised while a cell is chosen or
the output stage has room before the drop. A read can therefore be wasted,
but every beat that is kept was read (``a_read_enabled``). This keeps the
paths to the macro pins within the cycle (Egress in ``doc/synthesis.rst``).

The chosen cell is kept, although the offered class changed, in a cycle
in which the last beat of the presented cell is accepted while the chosen
first beat is in the output stage or in flight. A new choice read then would reach
``tx_tvalid`` one cycle after the chosen cell and leave a gap, so the chosen
cell is presented in the next cycle instead. A higher-tier cell queued in
cycle t thus either drops the chosen cell in t + 1 and follows the
presented cell without a gap, or lets the chosen cell be presented by
t + 2. Both meet the arrival lead K = 3 of the Transmit section, and the
same holds for a copy of new class tiers, counted from its first cycle.
``make test-egress`` sweeps the arrival of a class 7 cell across the end of
a presented class 0 cell, with a chosen class 0 cell behind it, on a port
that restarts and then stays ready, and sweeps the copy of swapped tiers
across the same point. It checks the tier order and the absence of gaps at
every offset. ``mv_egress_checker`` tracks every queued cell with the
cycles since its last beat arrived and asserts both rules
(``a_back_to_back``, ``a_tier_order``). A chosen cell is never read to its
end before it is committed, because the output stage is shorter than a
cell (``a_chosen_not_read_out``).

Whole rounds of the top tier in which no class reaches its head cell are
added in one step, up to 128 rounds at a time. The picker steps only while
the reader is idle or reads the last beat of a committed cell, so no step
is taken on a partial view of the cells that will be held when the choice
is made. A dropped cell leaves the reader idle, and the steps start in the
next cycle. Because a chosen cell is never read to its end, this enable is
formed from registers alone and stays off the path of the drop
(``a_picker_due``). While a top-tier class waits and the picker is enabled, a
cell is offered within 15 enabled cycles after the set of waiting classes
last changed: at most seven steps add rounds, at most seven turns pass
classes whose head cell does not fit yet, and the next turn offers. The
bound holds for every quantum from 1 to 4095 bytes and is checked by
``a_pick_bound`` in ``mv_egress_drr_checker`` (``make test-egress`` runs
rounds with quanta of 1 to 3 bytes). Quanta of at least the payload length
make every offer valid without a step, so cells leave back to back on a
ready port. Smaller quanta can leave gaps between cells, because the steps
start only when the cell is due.

Beats leave the buffer through a three-entry output stage that reads ahead
of ``tx_tready``. A cell is presented from the first cycle in which its first
beat is on ``tx_tvalid`` until its last beat is accepted.

While ``flush.flushing[Index]`` is high:

* ``tx_tvalid`` is raised only for beats of the presented cell, which keeps
  its credit until its last beat is accepted, however long ``tx_tready``
  stays low;
* every beat of another cell is removed from the output stage, and a
  chosen cell is dropped as on a changed choice;
* the picker is stopped and its deficits, open turns and turn positions
  return to their reset values, and the class lists lose one cell per
  cycle, lowest class first;
* a cell whose last beat arrives from the crossbar is dropped instead of
  queued.

Every dropped cell frees its buffer slot at once and is counted in a
per-class pending count. One pending cell per cycle is reported on
``stats.discarded`` with its class, together with its ``credit_return``
pulse, except in a cycle in which a served cell returns its credit.
``flush.egress_busy`` stays high while a cell arrives, a class list or a
chosen cell is held, the output stage holds a beat of a cell other than the
presented one, or a discard is pending. The
presented cell alone never holds it up, so the flush completes on a stalled
port, and the next cell starts after the presented one has ended.

Flush controller
----------------

``mv_flush_ctrl`` drives ``cfg.out_active``, the active enables with every
output being flushed held off. An output that leaves service starts its
flush in the same cycle, at a slot start, and ``flush.flushing`` rises one
cycle later. The flush finishes at a slot start that is at least
``FlushSettleSlots`` (4) slot starts after the one at which it began, once
every tile and the egress unit were idle for the output in the cycle before.
``flushing`` then falls one cycle later, so ``cfg.out_active`` returns in
phase 1 of that slot, and ``done`` pulses once.

Register block
--------------

``mv_csr`` decodes APB, holds the shadow and active configuration, the
interrupt state and the error records, drives group-table writes and reads,
and raises ``err.inject_valid`` for one cycle per ``ERR_INJECT`` write. A
register access is decoded in the access cycle and answered from
``StDone`` in the next one. ``GROUP_DATA`` accesses and ``STAT_LOW`` reads
pass through a wait state (``StGroupWait``, ``StGroupRead``,
``StStatRead``) first.

The refusals are decided in the access cycle from the write data and the
shadow registers. A write with ``DRR_QUANTUM`` field 0, or a ``CTRL`` write
with ``APPLY`` set while a class is marked in the shadow ``LOSSLESS`` with a
shadow ``RESERVED_MIN`` of 0, returns ``pslverr`` and writes nothing, so a
``STAT_CLEAR`` in the same refused write is not started either. While
``apply_pending_q`` is set, a ``LOSSLESS`` or ``RESERVED_MIN`` write is refused
the same way when the marks and minimums it would leave break that rule.

``INT_STATUS`` takes its five events straight from the interfaces:
``err.dbe``, any nonzero ``err.sbe_count``, ``stats.malformed``,
``stats.lossless_drop`` and ``flush.done``, each OR-reduced over the ports.
The next status is ``(status & ~clear) | event``, so an event beats a W1C
clear in the same cycle. ``irq`` is a flop loaded with the next status ANDed
with the next enable, so it equals ``|(INT_STATUS & INT_ENABLE)`` in every
cycle and reaches the pin without a gate on ``rst_n``. It is therefore low
from the first clock edge at which ``rst_n`` is low, and holds its earlier
value until that edge.

``ECC_CORRECTED`` adds the ``err.sbe_count`` values of each input in one
register stage and the per-input sums in a second, and the saturating 32-bit
add takes a third. A corrected word is in the register three cycles after
it is reported.

Statistics counters
~~~~~~~~~~~~~~~~~~~

``mv_stats`` holds the nine counter sets of the specification in banks of
``mv_stats_bank``. A bank is a 1R1W memory (``mv_ram_1r1w``) of up to 32
counters of 48 bits and one accumulator per counter in flops. Every event
input is registered once, decoded to an increment per counter, and added to
that counter's accumulator in the next cycle, so every source can report in
every cycle without a stall.

.. list-table::
   :header-rows: 1

   * - sets
     - counter index
     - bank and entry
     - increment per cycle
   * - 0, 1, 4, 5, 8 (accepted, dropped, served, discarded, marked)
     - port x 8 + class
     - index / 32, index mod 32
     - 0 or 1
   * - 2 (flushed)
     - port x 8 + class
     - index / 32, index mod 32
     - ``flush_count``, up to 2^LenWidth - 1
   * - 3 (malformed)
     - port
     - one bank of N entries
     - 0 or 1
   * - 6 (corrected)
     - port
     - bank = memory, entry = port
     - ``sbe_count``, up to 2^SbeCountWidth - 1
   * - 7 (uncorrectable)
     - port
     - bank = memory, entry = port
     - 0 or 1, bit m of ``err.dbe_mask`` for memory m

The accepted and dropped sets share ``stats.in_class``, and a flushed
report adds ``flush_count`` copies of class ``flush_class``. N x 8 is a
multiple of 32 in every build, so the class-indexed sets fill whole banks.

A drain sequencer shared by every bank visits entry p in cycle p of a
32-cycle round. The visit reads the counter word and empties the
accumulator into a register in stage 0 (an increment arriving in that cycle
stays in the accumulator), adds the two in stage 1 and writes the sum back
in stage 2. Each entry is visited exactly once per round, so the write-back
of entry p lands 30 cycles before its next read and no bypass is needed.
An accumulator therefore holds at most 32 cycles of increments, which sets
its width.

.. list-table::
   :header-rows: 1

   * - item
     - large
     - small
   * - drain round
     - 32 cycles (8 slots)
     - 32 cycles (4 slots)
   * - banks (class sets, malformed, memory sets)
     - 48 + 1 + 6 = 55
     - 12 + 1 + 6 = 19
   * - counters
     - 1,760
     - 440
   * - counter memory
     - 84,480 bits, 1,536 bits per bank
     - 21,120 bits
   * - one-bit sources: largest content, width
     - 32, 6 bits (limit 63)
     - 32, 6 bits (limit 63)
   * - flushed: largest content, width
     - 32 x 4,095 = 131,040, 17 bits (limit 131,071)
     - 32 x 2,047 = 65,504, 16 bits (limit 65,535)
   * - corrected: largest content, width
     - 32 x 63 = 2,016, 11 bits (limit 2,047)
     - 32 x 15 = 480, 9 bits (limit 511)
   * - accumulator flops
     - 13,856
     - 3,352

The largest contents assume an event of the largest size in every cycle,
which is more than any source can produce (arrival-side events come at most
once per slot), so no accumulator can overflow in either build. Banks stay
below the 4,096-bit limit for flop arrays. A read never touches a counter
memory, so reads never take a drain cycle.

A ``STAT_LOW`` read registers the bank and entry of the selection and waits
for the drain to write that entry back. It takes the sum from stage 2 of
the selected bank, which holds every event reported up to 4 cycles before
that write, and returns the low word while ``STAT_HIGH`` latches the high
word from the same sum. The wait is at most one round, and ``pready`` rises
at most 35 cycles after the access phase starts (``test-egress`` measures 35
in the large build). A selection without a counter answers zero in the next
cycle.

``CTRL.STAT_CLEAR`` sets a pending flag, and the next round from entry 0 is
a sweep that writes zero instead of the sum and discards the accumulator
contents. Increments that arrive after an entry's visit in the sweep are
counted. The clear reads as running from the write until the last
write-back of the sweep, at most 68 cycles. The first round after reset is
a sweep too, since no memory content is assumed, and it is not shown as a
clear.
