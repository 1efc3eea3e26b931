Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each row below is a fault
they showed with a concrete failing case, the change made to the plan, and
the test or run that covers it. A second set of cases (S1 to S7) was found by
reading the plan and the requirements later, and a third set (L1 to L5) by
the same kind of review of changes made to the agreed design after that.
Where the covering test does not exist yet, or the feature it needs is not
built, the row says so.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - VOQ (3,5) holds one class-7 cell and four class-0 cells and two
       engines grant it. The second commit chose its class from lagging
       weights and dequeued the empty class-7 list, duplicating a cell and
       freeing a buffer twice.
     - high
     - The commit binds the class only among classes that are exactly
       non-empty after the previous slot's dequeues. Weights only order them.
     - ``test-voq`` (consecutive commits on a single-cell top class).
       The top-level directed case is not written yet.
   * - R2
     - 31 inputs offer 0.25, 0.5 and 1.0 cells per slot to one output. Every
       queue reaches its admission limit, the admitted rate equals the
       service rate and every share collapses to 1/31.
     - high
     - The length term adds a decaying per-queue drop backlog, and the rate
       counts offered arrivals, admitted or dropped.
     - ``share124_small``, ``share124_k12_small`` and
       ``target_share124_k12_large`` (worst input error 6.5%) pass, after an
       aged key was limited to one grant per head cell and the rate state
       widened to 24 bits. ``target_share124_large`` (k = 10) misses at
       22.8% and is listed.
   * - R3
     - A lone fanout-2 cell could not be extended to its second output
       because the next engine's snapshot had reserved the only cell of
       that VOQ.
     - high
     - The committing engine keeps its reservations until its commit and
       does not count them against the extension. The commit comes before
       the slot's snapshot.
     - Top-level lone fanout-2 test in ``test-top``; extension rules in
       ``test-sched``.
   * - R4
     - A tier-0 head cell under a saturating tier-7 class never won because
       age sat below tier in the key.
     - medium
     - The age override is key bit 18, above the tier, in the arbiter key
       and in the class choice.
     - ``test-weight`` checks the age bit. At the top level
       ``starvation_output_{small,large}`` and
       ``starvation_class_{small,large}``.
   * - R5
     - XOFF asserted at a moving dynamic limit. In-flight lossless cells
       lowered the limit and used up the headroom, so lossless cells were
       dropped.
     - high
     - A lossless cell arriving at or over the limit is charged to a
       headroom reserved outside the shared pool.
     - ``test-admission`` (headroom charge, alpha extremes, XOFF and XON
       edges, headroom overflow). Top level: ``flow_fanout8``,
       ``flow_lossy_lossless`` and ``target_lossless`` pass in both builds,
       with ``xoff`` high and no lossless cell lost.
       ``flow_reaction_max_small`` runs the flood with the line card at the
       longest reaction time that ``HEADROOM`` covers and ALPHA 15 on the
       lossless class. It lost 1,257 of 14,379 lossless cells until XON
       waited for an empty headroom (S7), and passes since, as does
       ``flow_reaction_alpha6_small``. ``flow_reaction_max_large`` lost
       99 of 14,258 lossless cells while ``xoff`` followed the admission
       within a slot, one per pause that started 33 cells. ``xoff`` now
       rises in the cycle after the admission that reaches the limit, and
       the case passes with none lost, as does ``flow_xoff_lone_large``,
       where the model checks that ``xoff`` is high three cycles after the
       first beat of the cell that reaches the limit.
   * - R6
     - Output 5 was re-enabled in mid-flush. Service and the flush walk took
       the same multicast head and the merged decrement freed a cell that
       output 9 still held.
     - high
     - Re-enabling takes effect only once the flush is done, and stays
       pending in the status until then.
     - ``flush_reenable_small`` in ``test-top`` and
       ``flush_reenable_large`` in ``test-top-large`` (listed in
       ``dv/known_issues.txt`` while they fail), and the walk and service of
       one cell in a slot in ``test-voq`` and ``test-admission``.
   * - R7
     - A multicast cell paused mid-reception while its output was disabled
       and flushed, then was appended to the disabled output's list,
       leaking a buffer.
     - high
     - The enabled-output mask is applied again in the enqueue slot, and the
       reference count comes from that bitmap.
     - ``test-weight`` (replicator masking), ``test-ingress`` (enqueue
       cycle, mask and reference count of every cell against the enables of
       its enqueue slot), and ``disable_mid_rx_small`` and
       ``flush_mask_enqueue_small`` in ``test-top``.
   * - R8
     - A double-bit error in a next pointer let a cell be freed,
       reallocated and sent twice while traffic went on.
     - high
     - An uncorrectable error fences the input tile until reset. It drops
       arrivals, leaves scheduling and pushes nothing to its free list.
     - ``test-admission`` (free list, reference count and next-pointer
       reports) and ``ecc_double_*_small`` in ``test-top`` (a double-bit
       error injected into each memory under traffic).
   * - R9
     - During a flush an input has more counter events per slot than one
       read-modify-write can absorb, so counts are lost.
     - medium
     - Counter memories are split by event source, each behind a short
       event accumulator.
     - ``test-egress`` (register testbench with every source firing every
       cycle) and ``counters_full_load_small`` in ``test-top``.
   * - R10
     - A single-cycle 32-way maximum of 19-bit keys needs about 3.9 ns
       against a 2.08 ns cycle, and the fallback engine count was sized
       wrong.
     - high
     - Two-stage arbiters shared by all engines. An iteration takes 5
       cycles and a matching 17, so the large build has 5 engines in flight
       and the small build 3.
     - ``make synth`` of the scheduler at full size (+384 ps register to
       register before placement, ``doc/synthesis.rst``), and
       ``test-sched`` at the final engine count.
   * - R11
     - Line-rate fanout-32 multicast gave each weight lane 13 events per
       slot against 3 cycles, and coalesced visits lost arrivals.
     - medium
     - A saturating pending-arrival count per queue is folded in at the next
       visit, and the queue manager marks every head change.
     - ``test-weight`` (line-rate broadcast, rates against an independent
       model after the lag bound).
   * - R12
     - The formal build (4 ports) got N/8 = 0 weight lanes.
     - low
     - ceil(N/8) lanes, each owning up to 8 outputs.
     - ``test-weight`` (formal build) and ``make elab`` on the formal build.

The reviewers also checked the head cache with same-slot enqueue and dequeue
on queues of one to three cells, the group lookup against the enqueue
deadline, the credit loop against 64 cells and the 16-bit timestamps against
the refresh period, and found no failing case.

Two points were left for the specification to settle. A cell already
presented on a stalled transmit port is sent whole during a flush, and flush
completion does not wait for it (doc/interface.rst, Output flush). An age
override stays set for as long as the same head cell stays, across
timestamp wrap.

Second set of cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Port down while a cell is half-sent on a stalled transmit port.
       Emptying the egress buffer drops ``tx_tvalid`` without a handshake,
       or waiting for the cell lets a dead link block the flush forever.
     - high
     - A presented cell is sent whole and keeps its credit until then. Other
       cells are discarded, and flush completion does not wait for the
       presented one.
     - ``test-egress`` (a flush with a cell stopped mid-transmit and with
       tready held low) and ``flush_tx_stalled_small`` in ``test-top``.
   * - S2
     - A frame ending early on its second beat followed at once by a good
       cell needs two allocations in one slot, and back-to-back short frames
       need more free-list pushes than scheduled.
     - high
     - After a first beat the next first beat is not accepted for S cycles,
       so headers and allocations stay at one per slot. Discards of admitted
       malformed cells come at least four cycles apart, and the free queue
       takes them beside the other frees.
     - Back-to-back short malformed frames in ``test-top``.
   * - S3
     - With 1/32-octave steps in the logarithm, inputs offering 0.2, 0.4 and
       0.8 cells per slot tie, and the light group gets about 23% too much.
     - high
     - The arbiter key carries five more fraction bits of the logarithm
       below the 14-bit weight (19-bit key).
     - ``target_share124_large`` and ``share124_small``.
   * - S4
     - A lossless class with hysteresis larger than its limit keeps XOFF
       asserted after draining to zero throughout a lossy flood.
     - medium
     - XON at the larger of the limit minus the hysteresis and half the
       reserved minimum, and every lossless class has a reserved minimum.
     - ``test-admission`` (a lossless class drained under a lossy flood)
       and ``flow_drain_xon_{small,large}``, which pass. The class is
       paused at ``BUF_USED`` 911 (small) and 1,821 (large) with
       ``XON_HYST`` 100 and ``xoff`` falls once it has drained.
   * - S5
     - A fenced input can never empty its lists for a flushed output, so
       the output can never be re-enabled.
     - medium
     - Fenced inputs are left out of the flush-done condition, and their
       queues stay out of service.
     - ``flush_fenced_small`` in ``test-top`` (listed in
       ``dv/known_issues.txt`` while it fails) and the fenced-tile walk in
       ``test-voq``.
   * - S6
     - 31 inputs at 0.04 cells per slot with Bernoulli arrivals, queues of
       250 to 330 cells. The rate estimate has about 11% noise at k = 10, and
       queues settle where length over estimated rate is equal, so every
       swing of an estimate moves length times its error between the
       inputs. The shares range from 0.026 to 0.041 against 1/31. Under the
       1:2:4 load every queue sits at its class limit, so the weight is the
       limit over the rate and the lightest group takes 0.73 of the output.
     - high
     - The length term is capped at 2^w slots of the queue's own rate
       (``RATE_CFG[8:4]``) before the drop backlog is added. Queues past the
       cap that drop nothing tie and share by the rotating pointers, and
       dropping queues are ordered by backlog over rate, which shares in
       proportion to the offered rates.
     - ``target_share31_large`` (worst error 0.4%, met),
       ``target_share124_large`` (34.9% at k = 10, not met),
       ``share124_small`` and ``share124_k12_small`` (7.2% and 5.7%, met)
       and the capped-key cases of ``test-weight``.
   * - S7
     - Lossless class at ALPHA 15 with the line card at the longest
       reaction time that ``HEADROOM`` covers. The free pool grows, the XON
       point rises with it and ``xoff`` falls while cells of the last pause
       are still charged to the headroom. The next pause then finds part of
       the headroom taken, and 1,257 of 14,379 lossless cells are lost
       (``flow_reaction_max_small``).
     - high
     - ``xoff`` falls only when the use is at or below the XON point and
       no cell of the class is charged to the headroom, so every pause
       starts with the whole headroom free.
     - ``test-admission`` (XON edges with the headroom charge) and
       ``flow_reaction_max_small`` and ``flow_reaction_alpha6_small`` in
       ``test-top``.

Review of later changes
-----------------------

Five changes were reviewed against the requirements and the design
documents, without the RTL: the age hold of the scheduler, the 24-bit rate
state, the registered free outputs of the fanout extension, the egress
choice at the due cell and the registered write of each group-table copy.
The cases were worked cycle by cycle from the rules of the microarchitecture
and checked against the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - Large build, output 0. Inputs 1 and 2 each hold an aged tier-0 head
       for output 0, input 2 with one more cell behind it, and input 5
       holds a tier-7 queue for output 0. The iteration-0 grant of one
       engine in cycle G claims (1, 0) and (2, 0) and grants input 1. In
       G+4 the iteration-0 grant of the next engine finds ``hold[2][0]``
       set by that claim, takes the age bit as zero and grants input 5.
       No matching has granted (2, 0) on its age or holds it matched, so
       the interface rule ranks it by age there and input 2 should win.
     - low
     - A grant stage claims only the pair that it grants. Each grant
       result carries the age bit that its winner was ranked by, and that
       bit, not the requests, sets ``hold`` from two cycles after the issue.
       A request that loses the grant keeps its age bit in the next grant
       stage. A stage issued one or two cycles later cannot see the claim
       and may grant the pair on its age too, and the accept rule of L2
       then keeps it from being accepted on that age.
     - ``age_claim`` in ``test-sched`` and ``age_claim_l1_{small,large}``
       in ``test-top`` and ``test-top-large``. The large cases of both
       failed before the fix.
   * - L2
     - Large build. Input 3 holds an aged tier-0 head with four cells
       behind it for output 5 and a long tier-7 queue for output 6, and no
       other input requests either output. One engine claims (3, 5) and
       input 3 accepts output 5. In each of the next four engines output 5
       grants input 3 on tier and length, because the hold is set, and
       output 6 grants it too. The accept takes the key of (3, 5) with bit
       18 until the head change of the served cell reaches it, so input 3
       accepts output 5 every time. Four cells behind the aged head leave
       on its age and output 6 stays idle in those engines. The interface
       rule has the other matchings rank (3, 5) by tier and length, which
       makes input 3 accept output 6.
     - medium
     - The grant result carries a claim bit per granted pair, and an
       accept stage takes bit 18 as zero for a granted pair that its own
       engine did not claim or whose ``hold`` is set in the accept cycle.
       The second condition is stronger than the first and covers two
       engines whose grant stages overlap, so that only the first engine
       to claim a head cell accepts it on its age.
     - ``age_accept`` in ``test-sched`` and ``age_accept_l2_{small,large}``
       in ``test-top`` and ``test-top-large``. All four failed before the
       fix.
   * - L3
     - Multicast cell P of class 2 at input 2 heads the class-2 queues for
       outputs 1 and 4 and has aged on output 4 only. Queue (2, 4) holds P
       and two cells behind it. Engine B claims (2, 4) and holds it
       matched. Engine A commits first with (2, 1) matched on weight,
       binds class 2 and extends P to output 4, because ``voq_len`` 3 is
       above ``pend`` 1. P leaves on both outputs, and in the next slot
       engine B serves the next cell of (2, 4) on the grant that the age
       of P won, ahead of a heavier queue of another input for output 4.
       The interface rule serves the cells behind an aged head by weight.
     - low
     - The extension does not give output j to input i while another
       engine in flight holds (i, j) matched at the start of ``PhCommit``.
       Those pairs are registered in ``PhBind`` with the other extension
       inputs. The aged head then leaves on that engine's grant, in a later
       slot on output j.
     - ``age_extend`` in ``test-sched``, which failed on both builds before
       the fix
   * - L4
     - Port with ``tx_tready`` held high and every ``DRR_QUANTUM`` at 256.
       The last beat of cell X is on ``tx_tvalid`` in cycle t+2, and the
       chosen class 0 cell Y has its first beat in the output stage for
       t+3. The last beat of a class 7 cell H reaches the buffer in cycle
       t. The offer changes in t+1 and Y is dropped in t+2, as the
       three-cycle rule requires. H is taken in t+2, and its first beat is
       read in t+2 at the earliest and is in flight in t+3, so
       ``tx_tvalid`` is low in t+3. The Transmit section promises cells
       back to back on a ready port while the quanta are at least the
       payload length.
     - low
     - The egress drops a chosen cell in the cycle in which the offered
       class changes, and reads the first beat of the new choice in that
       cycle, so H is read in t+1 and follows X in t+3. A chosen cell whose
       first beat is next on the bus when the last beat of X is accepted is
       kept and presented, because a new choice could not follow without a
       gap. The Transmit section states the back-to-back rule with the
       arrival lead K = 3, the tier rule unchanged.
     - ``run_tier_pass`` in ``test-egress`` with the ``a_back_to_back``
       assertion of the egress checker, and ``tier_arrival_ready_small``
       and ``tier_arrival_ready_large`` with the back-to-back check of the
       top-level model in every case. Each failed before the fix.
   * - L5
     - The active ``CLASS_TIER`` gives class 0 tier 7 and class 7 tier 0.
       A class 7 cell H has stood in the egress buffer for many cycles,
       and class 0 cell Y is chosen behind the presented cell X. An apply
       of the reset tiers is copied in cycle a, X ends in a and the first
       beat of Y is on ``tx_tvalid`` in a+1. The offer changes in a or
       a+1 and the drop would come one cycle later, after Y is committed,
       so Y leaves first. Under the new tiers H is the higher tier and
       reached the buffer long before, so the three-cycle rule requires it
       to leave first. No design can reorder a cell that is presented in
       the cycle of the copy, so the rule cannot hold as written.
     - low
     - The Transmit section states that a cell presented in the first
       cycle of a copy that changes ``CLASS_TIER`` or in the two cycles
       after it may be ordered by the old tiers, and the table of requests
       that meet has that row. The egress drops a chosen cell in the first
       cycle of the new tiers unless it is committed or kept for the next
       cycle, so it presents by the old tiers in the copy cycle and the one
       after it only. ``a_tier_order`` in the egress checker allows the old
       order in the same three cycles.
     - ``run_tier_copy`` in ``test-egress`` and ``tier_apply_ready_small``
       and ``tier_apply_ready_large``, which copy the tiers at every offset
       around a cell boundary on a ready port. Each failed before the fix.

The age hold was also worked through with one aged queue per output and
per input, which is the case that the starvation bound covers. There every
claim ends in a match, the hold is set in every grant cycle from the claim
through the update to the commit in both builds, and the override leaves
the VOQ key about four cycles after ``PhCommit``, long before the hold ends
2S + 1 cycles after it. The bound is therefore unchanged. The microarchitecture
forms the hold from the commits before cycle X and the scheduler model from
the last two commits at the end of the cycle, and the two differ only in
phase 3, where no grant stage runs in either build. A VOQ of one cell is
requested by one engine only, because of ``pend``, so two interleaved
matchings cannot both claim it. A disabled or flushed output ends every
match hold at the next commit, the head changes of the flush walk clear the
override, and reset clears the hold.

In the rate state a visit stops moving the 24-bit value only within
2^-25 / (1 - (1 - 2^-k)^n) of its target for a visit every n slots. That is
2^-10 at k = 15 with a visit in every slot and at most 8 units of 2^-16 at
k = 12, both inside the tolerance near one cell per slot. The rounded rate
saturates at 0xFFFF, and a zero rate still meets the floor. No fault was
found in the rate state.

Every change of ``cfg.out_active`` falls at the edge into phase 0 (an
apply, which also starts a flush) or into phase 1 (the end of a flush,
including a re-enable held pending). Reset restores it before the first
commit in slot L, and the fence does not touch it. The extension register
therefore always holds the enables of ``PhCommit``, and no fault was found
in that change.

In the egress a flush drops the chosen cell as on a changed choice, so the
cell is still in its class list and is discarded once from there with one
credit. A prefetch drop frees no buffer cell and returns no credit. A
quantum applied between the take and the commit cannot change the remaining
deficit, because no step runs while no cell is due. A chosen cell cannot be
read to its end before it is presented in any build, because S is larger
than the three-entry output stage.

The registered write of the group table only delays the bitmap that the
lookups and the register reads see. A cell whose first beat follows the
completed write reads the table at least two cycles later, and a register
read starts at least two cycles after the write completes, so both see the
new bitmap. Earlier cells can only see the old one more often, and the
sweep keeps its order and its length of G cycles. No fault was found in
this change.

One point is left for the specification. In the large build the head change
of a served cell reaches the weight lane in phase 0 and the override leaves
the class key in phase 1, which is the ``PhBind`` cycle of the next slot.
When two engines hold the same VOQ matched, the second bind finds the
override cleared only if it reads the class keys of that cycle, and the
documents do not say that it does. ``age_bind_voq_{small,large}`` send
five tier-0 cells into a VOQ that is busy with tier 6 and expect each to
leave on its own age. Both fail, in the large build and in the small one,
because every second cell behind an aged head leaves in the slot after it.
The specification now states the rule as built: the class of a cell sent in
slot s is chosen from the class weights of the commit cycle of slot s-1,
because reading the keys of the bind's own cycle would put the class order,
the head compare and the extension candidates in one cycle across the tile
link. The two cases were kept in the suite as listed known issues.

A later change keeps the link's timing and removes the exception. In the
bind that follows a commit of the same VOQ, the queue manager ranks the
class that commit served without its sampled age bit, because that class has
a new head whose wait starts at zero, and every other term of the choice
still comes from the keys of the commit cycle. ``age_bind_voq_{small,large}``
pass with it, and ``make synth-tile`` and ``make synth-crossing`` meet
timing (``doc/synthesis.rst``).

Review of the served-first visit
--------------------------------

The served-first visit of the weight lanes was reviewed against the
requirements, the class-queue weights document and the scheduling rules of
the interface specification and the microarchitecture, without the RTL or
the testbenches. The fix and covered-by columns give what was built and run
after the review.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - Large build, one weight lane in which every queue has pending
       arrivals, so phases 2 and 3 move the rotating position two queues
       per slot. A multicast cell leaves from two queues of the lane, A
       and B, in slot t. In phase 1 of slot t+1 the rotating position and
       the refresh pointer are one past A, so A is last in rotation order
       and phase 1 visits B. In every following slot the input sends one
       unicast cell from a queue of the lane that lies between the
       rotating position and A, and each of those head changes takes the
       next phase 1 ahead of A. A is then reached only by the rotation, 63
       queues on, in phase 3 of slot t+32, and its VOQ key shows the
       dequeue in slot t+36, 143 cycles after the head change instead of
       17. A unicast queue served in slots t and t+2 starts the same
       backlog, because its second head change outlasts the visit of the
       first and then competes with the next served queue. The weights
       document promises the dequeue in the key within a fixed number of
       cycles however many queues of the lane have events.
     - high
     - Phase 1 takes the waiting head change of the earliest slot, the
       rotating position breaking ties within a slot. A head change stops
       waiting once a visit in flight samples the class length after it,
       and its record stays for the rotation, which still restarts the
       head wait. The choice is formed in phase 0 as a maximum of the
       six-bit waits over the queues that will wait and not be in flight
       in phase 1, and registered, so phase 1 searches one registered mask
       (``mv_weight_lane``). The checker asserts that phase 1 takes an
       open head change whenever there is one, that no open head change
       waited longer, and that none waits beyond the visit bound. The
       weights document states the bound c + 16 + S x P cycles to the VOQ
       key with P other waiting queues of the lane, capped by the event
       lag. In the case as written A does not wait, because the last
       rotation visit before the head change was A itself, and that visit
       in flight samples the length after it. The backlog is real once A
       lies a few queues further behind the rotating position.
     - ``test_served_first_backlog`` in ``make test-weight``: four trials
       per build of a fanout-2 cell with one queue behind the rotating
       position, the second queue again two slots later and one unicast
       cell per slot ahead of the rotation, checking the class key of all
       13 served queues of a trial against the bound and the VOQ key one
       cycle after it. Before the fix the large build failed, 12 of 52
       late and the latest 36 cycles after its head change against a
       bound of 20. Since the fix it passes in both builds, with the latest
       class key 20 cycles after its head change in the large build, at
       its bound, and 18 cycles in the formal build, 3 under it.
   * - W2
     - Large build, every queue with pending arrivals. Phase 1 of slot t
       visits queue Q for its head change while the rotating position is
       at Q-4, and an arrival for Q follows in slot t. The rotation takes
       Q-4 to Q-1 in phases 2 and 3 of slots t and t+1, phase 1 of t+1
       goes to another head change, and the rotation reaches Q in phase 1
       of slot t+2, the cycle of the state write of that visit. The rules
       do not say whether the rotation passes over a queue in flight,
       waits for it or visits it again. Passing over it visits Q in phase
       2 of slot t+33 and changes its VOQ key in slot t+37, which meets the
       33-slot visit bound and the 37-slot event lag with no slack. A second
       visit reads the state before the first write and loses the arrivals
       that the first visit folded in, and waiting breaks the rule that a
       lane visits one queue per cycle.
     - medium
     - The RTL already passed over such a queue. The weights document now
       states that the refresh, the rotation and phase 1 pass over a queue
       from the cycle after its visit through its state write, eight
       cycles after it, that the rotation takes it on its next round, and
       that this pass is the reason for the added slot of the visit
       bound. No RTL change.
     - ``test_rotation_passes_in_flight`` in ``make test-weight``: 24
       cases per build with the arrival one and two slots after the phase
       1 visit and the rotating position 2 to 13 queues short of the
       queue, checking that no second visit comes while the first is in
       flight, the next visit within 33 slots, the VOQ key within 37
       slots and every state write against the recurrence. In the large
       build the rotation passed the queue with the arrival pending in 3
       cases, the latest visit came 76 cycles after the arrival and the
       latest VOQ key 23 slots after it. With S = 8 an arrival after a
       phase 1 visit meets its last cycle in flight, so the case cannot
       arise in the small and formal builds. Passes before and after the
       W1 fix.
   * - W3
     - The rules do not say in which cycle an arrival of slot t first
       reaches a visit, and give the effective slot e only for phase 0 and
       for the phases at or after ``PhEnqueue``. An arrival for queue Q is
       reported in the ``PhEnqueue`` cycle of slot t while the rotation
       visits Q in that cycle. The visit has e = t, but events are folded
       in at the next visit, so this one does not take the arrival and the
       stamp becomes t. At the next visit f = t gives m = e - t + 1 = n + 1,
       against the rule that m never exceeds n, which the checker asserts.
       The update itself is still exact with m = n + 1.
     - medium
     - Not a fault of the RTL. A visit captures the pending counts with
       the events of its own cycle and clears them, so a visit in the
       ``PhEnqueue`` cycle takes the arrival with e = t and m = 1. The
       weights document now states that a visit takes every event up to
       and including its own cycle, that arrivals reach the lane only in
       ``PhEnqueue``, and that e is the slot count from that phase on, so
       f never exceeds e. No RTL change.
     - ``test_visit_at_enqueue`` in ``make test-weight``: one arrival on a
       quiet queue with a visit of the queue in each phase of the
       arrival's slot (4 phases in the large build, 8 in the formal
       build), checking the arrivals taken (none in phase 0, one from
       ``PhEnqueue`` on), the stamp e, the span against the interval on
       every read and every state write against the recurrence. Passes
       before and after the W1 fix.
   * - W4
     - The served-queue measurement gives the class key changed at most
       17 cycles after the head change in the large build and 18 in the
       formal build, against bounds of 17 and 21. Those bounds are the VOQ
       key's, one cycle (five in the formal build) to the phase 1 visit and
       16 cycles to the VOQ key. The class key is written 14 cycles after
       the visit, which makes its bounds 15 and 19. The lag formula uses 14
       cycles where the scheduler sees the VOQ key after 16, which gives the
       same figures for S = 4 and S = 8.
     - low
     - The 17 and 21 cycles of ``test_served_first`` are class-key bounds
       for a head change presented in the ``PhDequeue`` cycle, one cycle
       ahead of the queue manager, with the next phase 1 two and six
       cycles away. With the queue manager's timing the class key holds
       its new value 16 and 20 cycles after the head change and the VOQ
       key 17 and 21 (the review's 15 and 19 count the cycle of the
       write). The weights document gives both keys and the cycles to
       phase 1 in a table and writes the lag formula with the 16 cycles
       to the VOQ key, which leaves 37, 14 and 9 slots and 69, 67 and 35
       slots unchanged.
     - ``test_served_first`` (latest class key 17 cycles in the large
       build and 18 in the formal build, bounds 17 and 21) and
       ``test_served_first_backlog``, which checks the class key and the
       VOQ key one cycle after it.
   * - W5
     - Formal build (S = 8, E = 32). The event lag was ceil(E/(S-2)) + 1 +
       ceil(16/S) = 9 slots, and the visit bound behind it 7, where the
       added slot is for a queue that the rotation passed while a visit of
       it was in flight. A drop reaches queue Q in phase 1 of slot t. The
       latest visit of Q that misses it is the refresh in phase 0 of slot
       t, which is in flight until phase 0 of slot t+1, so Q is a candidate
       from phase 1 of slot t+1 on. With phase 1 of every slot going to a
       head change the rotation has phases 2 to 7, six cycles a slot, and
       from any position it takes at most the other 31 queues before Q, so
       it visits Q by phase 3 of slot t+6 and the key shows the drop in
       slot t+8, not t+9. The small build has the same spare slot (14 against 13), and
       the large build none, because there the visit leaves flight in phase
       0 of slot t+2 (37). The bench and the checker accepted a lane one
       slot slower than the rules allow.
     - low
     - The weights document derives the visit bound from cycle 9 of the
       arrival's slot, floor(9/S) + ceil(E/(S-2)) - 1 slots, and gives event
       lags of 37, 13 and 8 slots. ``rtl/weight/mv_weight_lag_checker.sv``
       asserts the visit bound for every arrival, with the distance of the
       queue from the rotating position as its invariant, and the bench
       checks drops against the new lags. No RTL change.
     - ``make formal`` (``mv_weight.sby`` tasks ``prove``, ``prove_small``,
       ``prove_large``): k-induction to depth 12 proves the visit bound of
       6, 11 and 33 slots. In a copy of the lane that also gives phase 2 to a
       waiting head change, which leaves five rotation cycles a slot, the
       proof does not pass.
       ``test-weight`` runs the checker in every case and checks the
       scan-order and drop-behind cases against 8 slots in the formal build.

The lag figures were recomputed from the rules. ceil(E/(S-2)) + 1 +
ceil(14/S) gives 37, 14 and 9 slots and E + 1 + ceil(14/S) gives 69, 67 and
35 for the large, small and formal builds. The worst age case in the large
build, a visit in flight at the refresh just after the wait passes the
limit, puts the override in the VOQ key 69 slots later. With every queue of
a lane busy and one arrival per queue per slot, a pending count reaches at
most 34, and the six-bit slots of a first arrival and of a head change are
used within 34 slots. One queue served in every slot is visited in every
second or third slot, and each of its dequeues reaches the key within 17
cycles, because a visit in flight samples the class length after the
dequeue. A head change that meets the refresh of its queue in phase 0 is
left to a later visit, and the refresh writes its key without the override
and samples the length after the dequeue. A drop and a head change on one
queue in one cycle are both taken by the next visit. Drops behind the
rotating position wait for the rotation and stay within the event lag. The
head change itself clears the override of a served aged head, and a queue
whose head has aged has no head change to put it in phase 1, so the
starvation bound does not depend on the served-first visit. The capped keys
of the share targets do not change on a dequeue, and the backlog over the
rate that orders them does not depend on the order of visits, so no effect
on the equal and 1:2:4 shares was found.
W5 later lowered the event lags of the small and formal builds to 13 and 8
slots.

Review of the wait counter
--------------------------

Each waiting head change of a weight lane now counts its wait in slots at
the last phase of every slot, instead of subtracting its six-bit stamp from
the slot count, so the oldest-first choice of phase 1 starts from registers.
The change was reviewed against the class-queue weights document and the
requirements for the saturation of the count, reset, a head change in the
last phase of a slot, a wait ended by a visit in flight, the flush and the
equality of the choice with the stamp version. No fault was found, so it
adds no row. The count wraps at 64 as the stamp difference did, and a wait
ends within the visit bound, far short of that. The count is not reset, but
a wait starts only from an idle entry, and the waiting flags are reset. A
head change in the last phase of a slot starts the count at one, which is
the stamp difference in phase 0 of the next slot, where the choice is
formed. A visit in flight or a visit of the queue ends the wait as before,
and a flush of the queue manager reaches the lane as head changes in any
phase, which start the count in the same way. The checker keeps the stamp
and asserts that the count equals the stamp difference while the head
change waits, so the choice reads the same values as before. That
assertion passed every case of ``make test-weight`` in both builds, and a
proof of it by k-induction on the formal and large lanes, run for the
review and not kept in the repository, passed.


Review of congestion marking
----------------------------

Congestion marking was reviewed against the requirements and the plan
before its RTL, by one reviewer with the requirements and the whole plan.
The cases below were found. The reviewer also worked the header check of
ECT and CE cells at the ingress, the check constant on 10,000 random
headers, and the tile and crossbar cost of marking, and found no fault.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - Copies of class 2 to output 5 sit in the marking ramp while egress 5
       is stalled. The top-level model sees only the ports, so any dequeue
       cycle in a window of slots fits, and neither the length nor the
       random number at the dequeue is known. An exact mark check flags
       legal marks or passes wrong ones.
     - high
     - The top-level model bounds each copy's queue length from arrival
       and departure times and requires, forbids or allows each mark, and
       checks the marked fraction in the ramp against the programmed
       probability. The exact marks, random numbers included, are checked
       by the queue manager and egress testbenches.
     - ``test-voq`` predicts every input-side mark and ``test-egress``
       every output-side mark. ``mark_egress_stall_{small,large}``
       requires and forbids marks and checks the ramp fraction.
   * - M2
     - Class 3 is lossless and a lossy flood at ``ALPHA`` 15 shares its
       input. The free pool falls to a few cells and class 3 pauses far
       below any useful ``MARK_MIN``, so its flows are paused and never
       marked. Lossy classes likewise drop before they mark.
     - high
     - A copy is also marked while its input's class is at its admission
       limit (``xoff`` for a lossless class, the shared-pool test failing
       for a lossy one). Admission sends these bits to the queue manager.
     - ``mark_lossless_flood_{small,large}`` requires the paused class's
       copies to be marked. ``test-voq`` drives the limit bits alone.
   * - M3
     - A plain LFSR stepped once per slot gives R(s+1) = 2R(s) + b, and the
       windows of the outputs overlap. At a mark rate of 1/16 a mark is
       followed by a mark with probability 0.5, and the copies of one
       multicast cell are marked together.
     - medium
     - A 521-bit leap-forward generator (x^521 + x^32 + 1) advanced by 521
       positions every slot, each output taking its own 16 bits, stated
       bit for bit in the interface specification.
     - ``test-voq`` measures the mark-after-mark rate of one output and
       the pairwise rates of neighbouring outputs and of outputs two apart
       in one slot against independence, at a mark chance of 1/16.
   * - M4
     - The egress decides the mark in the presentation cycle from an
       occupancy that includes a same-cycle crossbar arrival, which puts a
       compare and the check XOR between live state and the transmit pins.
     - medium
     - The mark uses the registered occupancy of the cycle before the
       presentation, and the XOR is applied as the beat enters the output
       register.
     - ``make synth-egress`` with the port delays unchanged. The layout of
       the egress unit with marking has not been run.


Review of the malformed-cell discard
------------------------------------

The discard of an admitted cell found malformed, sent from the ingress to
the admission unit at the cell's end, was reviewed after its RTL by one
reviewer who had no part in it, with the interface specification and the
RTL of the ingress and the admission unit. The cases below were found. The
reviewer also worked, cycle by cycle and without finding a fault, the end
and the answer arriving in either order or in one cycle, an end on the first
beat, a late end, gaps inside a cell, record reuse, three count falls of one
class in one cycle, back-to-back short frames at one per slot in the large
build against the free queue's depth of eight, a discard beside a fence, an
undone allocation and ECC injection, and the margin between the last write
of a discarded cell and the next hand-out of its pointer.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - ``RESERVED_MIN[0]`` is C and every buffer cell of the input holds a
       class-0 cell. The last one is discarded in cycle D and a class-0
       cell asks in D + 4. The counts already leave the discarded cell
       out, so the reserved rule seems to hold, but its pointer reaches
       the free list only in D + S + 2, and the cell is dropped for want of
       a free cell up to D + S + 2.
     - medium
     - The specification states when a freed or discarded buffer cell can
       be handed out again (Admission), so that "the buffer has a free
       cell" is exact for a full buffer. The pointer keeps its slot of
       delay, which covers the cell read of a freed cell.
     - ``test-admission`` refuses a request S + 2 cycles after such a
       discard and admits one S + 3 cycles after.
   * - D2
     - The ingress drops or repeats the discard of an admitted malformed
       cell. The admission unit's conservation check still holds, so only
       the ingress testbench's own model would see the leaked or doubled
       buffer cell.
     - low
     - Immediate assertions in the ingress checker that every admitted
       malformed record is discarded exactly once.
     - ``make formal`` (``ingress:prove``) and every simulation with the
       checker bound.
