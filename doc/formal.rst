Formal verification
===================

The admission unit, its free list, the scheduler and the ingress are
checked with SymbiYosys on the formal build (``rtl/formal.f``: N = 4 ports, C = 16 cells
per input, S = 8 cycles per slot, E = 8 egress cells, L = 3 engines). Each
unit is placed in a harness module in ``formal/`` that drives its ports with free values, keeps
those values inside the link protocol of the microarchitecture, and tracks
the expected state itself. The assertions are immediate assertions in the
harness. The harness starts the unit with one reset cycle.

Yosys reads the sources through ``read_slang`` with ``MV_BUILD_FORMAL`` and
``FORMAL`` defined. ``rtl/admission/mv_admission_checker.sv`` is read as
well, so its immediate assertions are part of the admission check.
``rtl/sched/mv_sched_checker.sv`` is not read, because ``read_slang`` rejects
its concurrent assertions and ``$onehot0``.

Admission
---------

``formal/mv_admission_formal.sv`` holds every pointer that the unit grants
until the pointer is released or its count is decremented to zero by
service and flush decrements. The stimulus is chosen freely every cycle
within these rules.

.. list-table::
   :header-rows: 1

   * - input
     - rule
   * - ``alloc.req``
     - at most one per S cycles, none in the first S cycles after reset, any
       class
   * - ``refcnt.init``
     - in ``PhEnqueue``, for a granted pointer that has no count yet, with a
       count of 1 to N
   * - ``refcnt.release``
     - in ``PhEnqueue`` when there is no init, for a granted pointer that has
       no count yet
   * - ``refcnt.dec``
     - in ``PhDequeue``, for a pointer with an outstanding count, by 1 up to
       that count
   * - ``refcnt.flush``
     - at most one per slot, in any phase, for a pointer with a count left
       after a ``dec`` of the same cycle, so it may meet a ``dec`` or an
       ``init`` of the same or another cell
   * - ``RESERVED_MIN``, ``HEADROOM``, ``ALPHA``, ``LOSSLESS``, ``XON_HYST``
     - any value, chosen during reset and held
   * - memory errors
     - none, and no injection

The first slot after reset carries no request, because the admission
limits are registered and hold their reset value for three cycles. A request
in those cycles is refused even when the buffer is empty. At the
switch ports this cannot happen, since ``rx_tready`` stays low during the
group-table sweep.

.. list-table::
   :header-rows: 1

   * - property
     - assertion
   * - answer timing
     - ``rsp_valid`` comes exactly ``AllocLatency`` cycles after every
       request and at no other time
   * - exclusive ownership
     - a granted pointer is never one that the harness still holds
   * - buffer use
     - ``buf_used`` is never below the number of held pointers, and never
       above it plus the requests in flight plus the frees of the last S
       cycles, so every free is counted within S cycles
   * - no pointer lost
     - a request of a class whose reserved minimum is at least C is granted
       whenever the held pointers plus the frees of the last 2S cycles are
       fewer than C
   * - return path
     - every pointer pushed to the free list was freed and not yet pushed,
       and every freed pointer is pushed within 2S cycles
   * - no fence
     - ``sched.fenced`` stays low
   * - flow control
     - ``xoff`` is low for every lossy class, and a lossless drop event comes
       only with a refused answer
   * - unit checker
     - conservation of cells over use, return path and free list, free-list
       range, return-queue room, class RAM port conflict, count underflow,
       one count operation per cycle, room in the flush hold, no push when
       fenced, no push of a pointer that is already free, and no pointer
       freed twice before its push

Free list
---------

A pointer re-enters allocation only after all C fresh pointers have been
handed out, which takes 16 requests of the admission harness, one per slot.
That is deeper than its bound, so ``mv_free_list`` is also checked alone in
``formal/mv_free_list_formal.sv``. The harness pops in any cycle in which
``available`` is high and pushes any pointer it holds in any cycle, with no
memory errors. It keeps the set of free pointers, starting with all C.

.. list-table::
   :header-rows: 1

   * - property
     - assertion
   * - exclusive ownership
     - every popped pointer is in the free set
   * - no pointer lost
     - ``available`` is high exactly when the free set, less a pop awaiting
       its answer, is not empty
   * - no false error
     - ``pop_single_error`` and ``pop_double_error`` stay low

Scheduler
---------

``formal/mv_sched_formal.sv`` keeps its own length for every VOQ and the
number of cells held in every egress buffer.

.. list-table::
   :header-rows: 1

   * - input
     - rule
   * - ``voq_len``
     - the harness length, raised by a free enqueue in any cycle (up to C)
       and lowered in ``PhDequeue`` for every VOQ in the commit bitmaps of the
       slot
   * - ``voq_key``, ``ext_cand``, ``fenced``, ``out_enable``
     - free in every cycle
   * - ``credit_return``
     - free, for an output whose egress buffer holds at least one cell

.. list-table::
   :header-rows: 1

   * - property
     - assertion
   * - no double booking
     - no output is in the commit bitmaps of two inputs
   * - crossbar source
     - ``src_valid[j]`` is high exactly when one input commits to output j
   * - no queue underrun
     - every VOQ in a commit bitmap holds at least one cell
   * - credit
     - no cell is sent to an output whose egress buffer holds E cells, and
       no buffer ever holds more than E
   * - commit phase
     - commit bitmaps are empty outside ``PhCommit``

Ingress
-------

A cell record in the ingress falls due seven cycles after the last beat of
its cell is accepted (later for a cell of fewer than S beats), and the
unit then retires it with no further check of its state.
``formal/mv_ingress_formal.sv`` checks that the record is decided, mapped
and drained by then (``a_ready_when_due``, also a concurrent assertion of
``rtl/ingress/mv_ingress_checker.sv``). The checker is read, so its
immediate assertions are part of the check.

.. list-table::
   :header-rows: 1

   * - input
     - rule
   * - ``rx_tvalid``, ``rx_tdata``, ``rx_tkeep``, ``rx_tlast``, ``rx_tuser``
     - free in every cycle, which covers every AXI4-Stream source because
       the unit samples them only on a transfer
   * - ``sweep_done``
     - free in every cycle
   * - ``slot.phase``
     - any value at reset, then one step per cycle
   * - ``alloc.rsp_valid``
     - exactly ``AllocLatency`` cycles after every request and at no other
       time, with any ``rsp_ok`` and ``rsp_ptr``
   * - ``lookup.rsp_valid``
     - 1 to ``GroupLookupMaxLatency`` cycles after every request, with any
       bitmap

.. list-table::
   :header-rows: 1

   * - property
     - assertion
   * - lookup spacing
     - no lookup request while an earlier one is unanswered
   * - ready when due
     - ``retire_due`` implies ``retire_ready``
   * - retirement rule
     - ``retire`` equals ``retire_due`` and the four record flags as the
       design writes them (``a_retire_as_designed``)
   * - answer models
     - the harness's admission and lookup requests in flight match the
       unit's own wait state, and the age of a lookup in flight plus the
       wait of its record is at least ``OpenWait`` (12)
   * - record invariants
     - every invariant of the checker's ``g_records`` block (below)
   * - unit checker
     - room in the elastic buffer, no bank write in the read phase of its
       beat, no record opened while busy

The ``prove`` task shows ``a_ready_when_due`` for every reachable state.
The assertion alone is not inductive, so
``rtl/ingress/mv_ingress_checker.sv`` states what the unit keeps true
between a cell's first beat and its retirement, for builds whose slot is
eight cycles (the small and formal builds). Each invariant is a concurrent
assertion there, so the unit testbench checks them in the small and formal
builds, and the harness asserts each in immediate form. With them,
k-induction to depth 8 proves every assertion of the harness. The large
build's testbench does not check them. The current cell is the one of
``rx_tag_q``, and the previous cell is the one before it.

.. list-table::
   :header-rows: 1

   * - group
     - invariant
   * - receive stages
     - ``start_hold_q`` counts the first S cycles of the current cell, so
       the record opening, the header check, both admission stages and the
       current record's wait (``start_hold_q`` + 6) are fixed by it. The
       beat, head and admission stages carry the current tag.
   * - record window
     - only the previous and the current record can be busy, and
       ``retire_tag_q`` points at the oldest busy one. A busy previous
       record has ended, and its wait is at most ``start_hold_q`` - 2.
   * - decision and lookup
     - a busy record that is not yet decided or mapped is the current one
       in the stage that will set the flag, or the record of the lookup in
       flight, whose wait is at least 4
   * - elastic order
     - the buffer holds beats of the previous cell and then of the current
       cell, each cell in beat order up to its final beat, the beat stage
       and ``beat_index_q`` continue the last entry, and a record is
       drained exactly when its final beat has left
   * - drain schedule
     - counting one cycle per beat, one blocked cycle where the head beat
       meets its bank's read phase, and the cycles until an undecided cell
       is decided, the previous cell's final beat leaves within its wait,
       the current cell's last queued beat within ``EndWait`` (5) cycles,
       and within its wait once the cell has ended
   * - stalls
     - in the first S cycles every cycle without a new beat shortens that
       schedule unless the queue ran empty, a cell whose final beat is not
       beat S-1 drains within ``EndWait`` - 1 cycles once its slot has
       passed, and a schedule of exactly ``EndWait`` cycles ends in a phase
       in which the next cell's first beat is not blocked

The cover statements reach a retirement of an admitted cell, a lookup
answered in its last allowed cycle, and a retirement in the first cycle
after the final beat of the cell was drained (step 16), so the delay has no
spare cycle. With the retirement delay shortened by one cycle in a copy of
the unit, both the bounded check and the proof fail at step 3 on the drain
schedule (``a_current_drain``, ``a_early_drain``). Before the invariants
were added, the bounded check of that copy failed ``a_ready_when_due`` at
step 15.

Build and engines
-----------------

``make formal-proofs`` runs the tasks below from ``formal/*.sby`` into
``build/formal``, one after the other, and fails when any task does not
report PASS, including a task that cannot run. A ``cover`` task fails when
one of its cover statements is not reached within its depth, so a bound too
short to reach the cases it is meant to check does not pass.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - kind
     - cases reached within the bound
   * - ``mv_admission.sby bmc``, ``cover``
     - smtbmc bitwuzla, smtbmc yices
     - bounded, depth 48
     - five allocations, counts decremented in parts, a freed pointer
       pushed back to the free list (step 29), a refused request, a service
       and a flush decrement of one cell in one cycle that free it (step
       21), a cell freed by its flushed copy, ``xoff`` raised, a lossless
       drop event
   * - ``mv_free_list.sby bmc``, ``cover``
     - smtbmc bitwuzla, smtbmc yices
     - bounded, depth 23
     - all C fresh pointers and the first recycled pops (from cycle 19),
       down to one free pointer
   * - ``mv_sched.sby bmc``, ``cover``
     - smtbmc bitwuzla, smtbmc yices
     - bounded, depth 96
     - commits from cycle 28, fanout extension, every input committing,
       an output sent its last credit (cycle 84)
   * - ``mv_ingress.sby prove``
     - smtbmc bitwuzla
     - full proof, k-induction to depth 8
     - every reachable state
   * - ``mv_ingress.sby bmc``, ``cover``
     - smtbmc bitwuzla, smtbmc yices
     - bounded, depth 24 (``cover`` 40)
     - retirements of admitted cells, a lookup answered in its last allowed
       cycle, a retirement just after the final beat drained (all by step
       16)

A depth of D covers the reset cycle and the D-1 cycles after it. The
ingress ``prove`` task is the only full proof. The other ``.sby`` files
also hold a ``prove`` task with ``abc pdr``, which is left out of ``make
formal-proofs`` because it was still undecided when stopped: admission
after 20 minutes (with a harness that did not yet drive flush decrements or
the flow-control settings, and not run since), the free list after 10
minutes and the scheduler after 15 minutes. Before the record invariants
were added, the ingress ``prove`` task ran ``abc pdr`` and reached its time
limit of 30 minutes undecided. The deepest bounds
are set by run time, because the solver time per step grows steeply past
them (about a minute per step for the free list beyond cycle 22).

The recycled path of the free list is reached only by the free-list
harness, and only for its first few pops. The admission harness checks the
return path up to the push into the free list but never pops a recycled
pointer.

Results
-------

Measured by ``make formal-proofs``, which runs one task at a time. The
admission rows come from ``make formal-proofs FORMAL_RUNS="admission:bmc
admission:cover"`` on a shared, heavily loaded machine, the ingress rows
from ``make formal-proofs FORMAL_RUNS="ingress:prove ingress:bmc
ingress:cover"`` on a shared machine, and the other rows from an earlier
run of the whole target, which then took about seven and a half minutes.

.. list-table::
   :header-rows: 1

   * - task
     - result
     - run time
   * - ``mv_admission.sby bmc``
     - pass, depth 48
     - 1171 s
   * - ``mv_admission.sby cover``
     - all 8 cover statements reached
     - 14 s
   * - ``mv_free_list.sby bmc``
     - pass, depth 23
     - 138 s
   * - ``mv_free_list.sby cover``
     - both cover statements reached
     - 3 s
   * - ``mv_sched.sby bmc``
     - pass, depth 96
     - 122 s
   * - ``mv_sched.sby cover``
     - all 4 cover statements reached
     - 46 s
   * - ``mv_ingress.sby prove``
     - pass, k-induction to depth 8
     - 12 s
   * - ``mv_ingress.sby bmc``
     - pass, depth 24
     - 86 s
   * - ``mv_ingress.sby cover``
     - all 3 cover statements reached
     - 11 s
