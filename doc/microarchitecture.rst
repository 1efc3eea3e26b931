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
At most one request is made per S cycles.

``mv_group_lookup_if`` (ingress to group table, one lane per input). A
multicast header raises ``req[i]`` for one cycle with the group. The bitmap
returns with ``rsp_valid[i]`` within ``GroupLookupMaxLatency`` (S) cycles.

``mv_cbuf_if`` (ingress and cell read to the cell buffer). The buffer has S
single-port banks, bank b holding beat b of every cell, C words deep. A read
of bank b happens only in phase ``read_phase(b)``, so the ingress never
writes bank b in that phase. Read data returns one cycle after the read.

``mv_enq_req_if`` (ingress to replicator). One pulse per finished cell that
passed the header checks, at most one per S cycles: ``EnqAdmit`` with the
pointer, class and destination bitmap of a well-formed admitted cell,
``EnqDrop`` with class and bitmap of a well-formed cell that admission
refused, or ``EnqRelease`` with the pointer of an admitted cell found
malformed after its header. A malformed cell without a pointer sends nothing.

``mv_voq_enq_if``, ``mv_refcnt_if``, ``mv_arrival_if`` (replicator out). A
request received in slot t is handled in phase ``PhEnqueue`` of slot t+1.
The bitmap is masked by the active ``out_enable``. An admitted cell with a
non-empty masked bitmap is appended to every output's list (``voq_enq``), its
reference count is initialised to the popcount (``refcnt.init``), and an
arrival is reported to the weight generator. An admitted cell with an empty
bitmap and every ``EnqRelease`` go to ``refcnt.release``. An ``EnqDrop`` is
reported as a dropped arrival with its masked bitmap.

``mv_refcnt_if`` (to admission). ``dec`` comes from the queue manager in
``PhDequeue`` with the popcount of the commit bitmap. A count that reaches
zero and every release return the pointer to the free list no earlier than
S cycles later, after the cell read of the same slot has finished.

``mv_weight_if`` (queue manager and weight generator). The queue manager
exports the exact length of every class queue and a one-cycle pulse per
class queue whose head changed (a dequeue, or an append to an empty queue).
The weight generator exports a 19-bit key per class queue.

``mv_read_if`` (queue manager to cell read). Valid in ``PhDequeue`` with the
committed pointer.

``mv_ecc_link_if`` (queue manager to admission). Next-pointer error reports,
the tile's fence state and the injection request for the next-pointer
memory.

Admission and buffer manager
----------------------------

The free list hands out fresh pointers from a counter until every pointer has
been used once and then pops a FIFO of recycled pointers held in a 1R1W RAM
with SECDED. The reference counts are a 1R1W RAM of 6-bit counts with
SECDED, written once at enqueue and read-modify-written at dequeue. A class
counter per class tracks buffer use for admission and ``BUF_USED``. The class
of every cell is kept in a small RAM written at allocation and read when the
cell is freed.

A double-bit error in any of the tile's three protected memories raises the
fence: allocation answers are refused, no pointer is pushed to the free list
again, and ``sched.fenced[i]`` removes the input from scheduling.

Queue manager
-------------

Each input has one next-pointer bank per output, C words of pointer plus
SECDED, indexed by the cell pointer. A cell is in at most one list of each
output, so the pointer names its node in every list. Each class queue keeps
its first two pointers, its tail and its length in flops. A dequeue takes the
head from the cache and refills the second entry with one bank read. Lists
of up to two cells never read the bank.

In ``PhBind`` the queue manager of a matched input picks the class among the
exactly non-empty classes of the matched VOQ by the class keys, takes its
head pointer P and raises ``ext_cand[i][j]`` for every other output whose
queue of the same class has P at its head. In ``PhDequeue`` it removes P from
every list in the commit bitmap, sends the decrement and the read, and
updates the lengths, which are visible from the next ``PhMatch``.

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
  pointer of input i, both reset to 0.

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
  ``{voq_key[i][j], i >= gp[j]}``, ties to the lower index;
* accept, keys sampled at T0+3+5r: every unmatched input picks, among the
  outputs that granted it, the output with the largest
  ``{voq_key[i][j], j >= ap[i]}``, ties to the lower index;
* update at T0+5+5r: the accepted pairs are matched. For every output j
  matched to input i, the engine drops its reservations on (i', j) for every
  other input i' it requested. In iteration 0 only, ``gp[j] = (i+1) mod N``
  and ``ap[i] = (j+1) mod N`` for every accepted pair.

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
* ``PhBind``: the tiles return ``ext_cand``;
* ``PhCommit``: every enabled output j that is not matched in this commit,
  with ``credit[j] > pend_out[j] - own_out[j]``, is given to the first input
  i, in rotating order from ``slot_count mod N``, with ``match_valid[i]``,
  ``ext_cand[i][j]`` and ``voq_len[i][j] > pend[i][j] - own[i][j]``, where
  ``own`` is the committing engine's own reservation. Lengths, reservations
  and credits are those of the ``PhCommit`` cycle, and an output counts as
  matched only through a pair presented in ``PhMatch``, so the output of a
  pair dropped for a fenced input can still be extended. The scheduler presents
  ``commit_valid[i]`` equal to ``match_valid[i]``, ``commit_bitmap[i]`` (the
  matched output and every extension) and the
  crossbar source of every served output, decrements ``credit`` for every
  served output and drops every reservation the committing engine still
  holds.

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

Register block
--------------

``mv_csr`` decodes APB, holds the shadow and active configuration, the
interrupt state and the error records, drives group-table writes and reads,
and raises ``err.inject_valid`` for one cycle per ``ERR_INJECT`` write.
