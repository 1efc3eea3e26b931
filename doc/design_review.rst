Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each row below is a fault
they showed with a concrete failing case, the change made to the plan, and
the test or run that covers it. A second set of cases (S1 to S7) was found by
reading the plan and the requirements later. Where the covering test does not
exist yet, or the feature it needs is not built, the row says so.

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
     - ``make synth`` of the scheduler at full size (+348 ps register to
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
       so headers, allocations and releases stay at one per slot.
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
