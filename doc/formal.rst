Formal verification
===================

The free list, the reference counts, the scheduler's booking, the ingress
record readiness and the visit bound of the weight lanes are proved in full
with SymbiYosys, and the admission unit's own properties are a bounded
check. The queue order of the queue manager is described in Queue order. The proofs run on the formal
build (``rtl/formal.f``: N = 4 ports, C = 16 cells per input, S = 8 cycles
per slot, E = 8 egress cells, L = 3 engines), and the weight lane proof also
in the small and large builds. Each unit is placed in a harness module in
``formal/`` that drives its ports with free values, keeps them inside the
link protocol of the microarchitecture, tracks the expected state itself,
and starts the unit with one reset cycle.

Yosys reads the sources through ``read_slang`` with ``MV_BUILD_FORMAL`` and
``FORMAL`` defined, together with the bound checker of the unit. A checker
states each property as an immediate assertion, which the proof takes, and
as a concurrent assertion under ``ifndef SYNTHESIS``, which the Verilator
testbenches run. ``rtl/sched/mv_sched_checker.sv`` and
``rtl/voq/mv_voq_checker.sv`` are not read, because ``read_slang`` rejects
their concurrent assertions outside that guard. A full proof is k-induction
(``smtbmc`` with bitwuzla) over the harness assertions and strengthening
invariants. An invariant on the unit's own state is a signal of its checker
and also a concurrent assertion there, so the unit testbenches check it in
simulation, and an invariant that relates the unit to the harness's model
is asserted in the harness only. Invariants that read a memory word by word
are built only where a memory holds at most 64 words, which is the formal
build.

=====================================================  ==================  =====================
property                                               unit                method
=====================================================  ==================  =====================
every pointer is free or allocated, once, none lost    ``mv_free_list``    full proof
every count equals the copies still queued less the    ``mv_refcount``     full proof
decrements not yet applied, never falls below zero,
and frees its cell once
one cell per output and per input in a slot, no VOQ    ``mv_scheduler``    full proof
or output booked past its cells or credits
an ingress record is ready when it falls due           ``mv_ingress``      full proof
a queue with a pending arrival is visited within the   ``mv_weight_lane``  full proof, three
visit bound of the build                                                   builds
the registered in-flight mask and refresh selection    ``mv_weight_lane``  equivalence proof
equal the decoded ones
the pairwise VOQ key selection equals the tree it      ``mv_weight_gen``   equivalence proof
replaced
admission answers, buffer use, return path and flow    ``mv_admission``    bounded, depth 48
control
cells of one output and class leave in the order they  ``mv_voq_mgr``      Queue order
were queued
=====================================================  ==================  =====================

Free list
---------

``formal/mv_free_list_formal.sv`` checks ``mv_free_list`` alone, because a
pointer re-enters allocation only after all C fresh pointers have been
handed out, which takes 16 slots of the admission harness. The harness pops
in any cycle in which ``available`` is high and pushes any pointer it holds
in any cycle, with no memory errors, and keeps the set of free pointers,
starting with all C. ``rtl/admission/mv_free_list_checker.sv`` keeps the
same set from the pops and pushes it sees and is bound in every build.

* Exclusive ownership: every popped pointer is in the free set and every
  pushed one is not (``a_pop_free``, ``a_push_held``).
* No pointer lost: ``available`` is high exactly when the free set, less a
  pop awaiting its answer, is not empty (``a_available``).
* No false error: ``pop_single_error`` and ``pop_double_error`` stay low.

The invariants of the checker's ``g_queue`` block make the proof inductive.
The queue holds the words from ``head_q`` up to ``level_q`` entries on, and
the fresh boundary is ``fresh_q``, less one while a fresh pop awaits its
answer. ``fresh_q`` and ``level_q`` are at most C, ``tail_q`` is ``head_q``
plus ``level_q`` and no injection is armed (``ranges``, ``pointers``). A
fresh answer carries ``fresh_q`` - 1, and a recycled answer comes only once
``fresh_q`` is C and reads a clean word of a free pointer
(``answer_state``, ``answer_pointer``). Every pointer at or above the fresh
boundary is free (``fresh_free``). Every queued word is a clean code word of
a free pointer below the boundary, no two queued words hold one pointer,
and none holds the pointer of a recycled answer (``entry_clean``,
``entry_free``, ``entry_unique``). The free set has exactly as many
pointers as lie above the boundary, in the queue and in a recycled answer
(``free_total``). The admission testbench checks these invariants in the
formal build and switches them off after the first error injection.

Reference counts
----------------

``formal/mv_refcount_formal.sv`` checks ``mv_refcount`` alone and keeps the
number of queued copies of every cell. ``rtl/admission/mv_refcount_checker.sv``
keeps the expected count of every cell (the init count less every service
and flush decrement issued, a flush that meets an init or a service
decrement of its own cell applying after it). The harness issues ``init``
in ``PhEnqueue`` for a cell with no copies whose last free has been seen,
with a count of 1 to N, ``dec`` in ``PhDequeue`` for a cell with copies, by
1 up to its copies, and ``flush`` at most once per slot in any phase for a
cell with a copy left after a ``dec`` of the same cycle, counting an
``init`` of the same cycle. There are no memory errors.

* Freed exactly once: ``free_valid`` comes only for a cell whose last copy
  has gone and whose free has not been seen (``a_free_after_last``,
  ``a_free_expected``).
* Never below zero: ``underflow`` stays low.
* Merge: the hold never overflows, and a service and a flush decrement of
  one cell in one cycle both apply (``cell_count``).
* No cell lost: a cell whose last copy has gone has a decrement in flight or
  its free in stage 3 (``cell_freeing``).
* No false error: ``single_error`` and ``double_error`` stay low.

The checker's ``g_counts`` block folds the operations in stage 1, stage 2
and the hold into the count that stage 3 or the RAM holds for each cell. The
folded count of every counted cell equals its expected count
(``cell_count``). The word of a counted cell is clean unless its init is
still in stage 1, 2 or 3 (``cell_clean``). A cell is counted with a non-zero
count or freeing with a zero count, never both, and a freeing cell has its
last decrement in flight (``cell_state``, ``cell_freeing``). Every operation
in flight is on a counted or freeing cell, every decrement is by at least 1,
and no operation on a cell is ahead of its init (``flight_active``,
``flight_amounts``, ``flight_order``). A free in stage 3 is the last
operation in flight on its cell (``free_last``). The merge flags of stage 2
match the writes ahead of it, the write two operations ahead and the RAM
word agree, an operation that forwards nothing read the current word
without error, and the last write is in the RAM (``stage2_hits``,
``stage2_forward``, ``stage2_read``, ``stage1_read``, ``written1_word``).
The harness adds that the checker's counts equal its copies, that no count
or decrement in flight exceeds N, and that the hold is busy only in the
cycle after ``PhEnqueue`` or ``PhDequeue``.

A flush decrement can wait in the hold for two cycles in the large build,
where a flush in the last phase of one slot and one in the first phase of
the next meet the hold in turn. The invariants that would cover its free are
built only for up to 64 cells per input, so in the large build no assertion
checks that such a free comes. There ``a_free_once`` checks only that every
free was expected, and a free that never came would show in the top-level
cases as ``BUF_USED`` above zero after the drain.

Admission
---------

``formal/mv_admission_formal.sv`` holds every pointer that the unit grants
until it is released or its count is decremented to zero. ``alloc.req`` comes
at most once per S cycles in any class, and not in the first S cycles after
reset, because the admission limits are registered and hold their reset
value for three cycles (at the switch ports ``rx_tready`` stays low during
the group-table sweep). ``refcnt.init`` and ``refcnt.release`` come in
``PhEnqueue`` for a granted pointer without a count (init with a count of 1
to N), ``refcnt.dec`` in ``PhDequeue`` by 1 up to the outstanding count,
and ``refcnt.flush`` at most once per slot for a pointer with a count left,
so it may meet a ``dec`` or an ``init``. ``RESERVED_MIN``, ``HEADROOM``,
``ALPHA``, ``LOSSLESS`` and ``XON_HYST`` take any value during reset and
hold it, and there are no memory errors.

* Answer timing: ``rsp_valid`` comes exactly ``AllocLatency`` cycles after
  every request and at no other time.
* Exclusive ownership: a granted pointer is never one that the harness
  holds.
* Buffer use: ``buf_used`` is never below the held pointers and never above
  them plus the requests in flight and the frees of the last S cycles.
* No pointer lost: a request of a class whose reserved minimum is at least C
  is granted whenever the held pointers plus the frees of the last 2S cycles
  are fewer than C.
* Return path: every pointer pushed to the free list was freed and not yet
  pushed, and every freed pointer is pushed within 2S cycles.
* No fence, and flow control: ``sched.fenced`` stays low, ``xoff`` is low
  for every lossy class, and a lossless drop event comes only with a refused
  answer.
* Unit checker: conservation of cells over use, return path and free list,
  free-list range, return-queue room, class RAM port conflict, count
  underflow, one count operation per cycle, room in the flush hold, no push
  when fenced, no push of a free pointer, and no pointer freed twice before
  its push.

These properties are a bounded check to depth 48 in ``make formal-deep``.
Its free list and count properties are proved on the units alone.

Scheduler
---------

``formal/mv_sched_formal.sv`` keeps its own length for every VOQ and the
cells held in every egress buffer, and
``rtl/sched/mv_sched_booking_checker.sv`` holds the booking properties and
their invariants and reads the matched outputs of each engine from
``g_engine``. ``voq_len`` is the harness length, raised by a free enqueue in
any cycle (up to C) and lowered in ``PhDequeue`` for every VOQ in the commit
bitmaps. ``voq_key``, ``ext_cand``, ``fenced`` and ``out_enable`` are free,
and ``credit_return`` is free for an output whose egress buffer holds a
cell.

* One cell per output: no output is in the commit bitmaps of two inputs,
  and ``src_valid[j]`` is high exactly when one input commits to output j
  (``a_output_once``).
* One cell per input: a commit bitmap holds the matched output and
  extension candidates of the same input only (``a_input_once``).
* No queue underrun: every VOQ in a commit bitmap holds a cell. The matched
  VOQ is one that the committing engine reserved, and an extension VOQ holds
  more cells than the other engines in flight reserve
  (``a_commit_reserved``).
* Credit: no cell is sent without a credit, and no egress buffer holds more
  than E (``a_within_credit``).
* Commit phase: commit bitmaps are empty outside ``PhCommit``.

``next_engine`` is below L, and an engine in flight is at step s + a x S,
where s counts the cycles since the last snapshot (1 to S) and a is its age
in slots, the oldest engine being idle in the snapshot cycle and the
committing one (``engine_timing``). ``pend`` of every VOQ and ``pend_out``
of every output equal the engines in flight that reserve them
(``pend_exact``, ``pend_out_exact``). The outputs matched by an engine are
its ``out_matched``, distinct and reserved by it, and its reserved outputs
are in ``reserve_out`` (``engine_matches``). Every output's credit is at
most E and at least its ``pend_out`` (``credit_cover``). In the harness,
every length is at least ``pend`` plus, in ``PhDequeue``, the commit of the
slot, the registered commit equals the harness copy (``length_cover``), and
the egress occupancy plus the credit is E (``credit_match``). The
k-induction depth of 8 covers the two arbiter stages between a grant request
and its accept, so the arbiter registers need no invariant. The properties
concern booking only and do not depend on the age rules.

Ingress
-------

A cell record in the ingress falls due seven cycles after the last beat of
its cell is accepted (later for a cell of fewer than S beats), and the unit
then retires it with no further check of its state.
``formal/mv_ingress_formal.sv`` checks that the record is decided, mapped
and drained by then (``a_ready_when_due``, also a concurrent assertion of
``rtl/ingress/mv_ingress_checker.sv``, which is read). The AXI4-Stream
inputs and ``sweep_done`` are free in every cycle, which covers every source
because the unit samples them only on a transfer. ``slot.phase`` takes any
value at reset and then steps once per cycle. ``alloc.rsp_valid`` comes
exactly ``AllocLatency`` cycles after every request with any ``rsp_ok`` and
``rsp_ptr``, and ``lookup.rsp_valid`` 1 to ``GroupLookupMaxLatency`` cycles
after every request with any bitmap.

* Lookup spacing: no lookup request while an earlier one is unanswered.
* Ready when due: ``retire_due`` implies ``retire_ready``.
* Retirement rule: ``retire`` equals ``retire_due`` and the four record
  flags as the design writes them (``a_retire_as_designed``).
* Answer models: the admission and lookup requests in flight match the
  unit's wait state, and the age of a lookup in flight plus the wait of its
  record is at least ``OpenWait`` (12).
* Unit checker: room in the elastic buffer, no bank write in the read phase
  of its beat, no record opened while busy, and every invariant of the
  ``g_records`` block.

The assertion alone is not inductive, so the checker states what the unit
keeps true between a cell's first beat and its retirement, for builds whose
slot is eight cycles. Each invariant is a concurrent assertion there, so the
unit testbench checks them in the small and formal builds (not in the large
build), and the harness asserts each in immediate form. The current cell is
the one of ``rx_tag_q``, and the previous cell the one before it.

* Receive stages: ``start_hold_q`` counts the first S cycles of the current
  cell, so the record opening, the header check, both admission stages and
  the current record's wait (``start_hold_q`` + 6) are fixed by it, and the
  beat, head and admission stages carry the current tag.
* Record window: only the previous and the current record can be busy,
  ``retire_tag_q`` points at the oldest busy one, and a busy previous record
  has ended with a wait of at most ``start_hold_q`` - 2.
* Decision and lookup: a busy record not yet decided or mapped is the
  current one in the stage that will set the flag, or the record of the
  lookup in flight, whose wait is at least 4.
* Elastic order: the buffer holds beats of the previous cell and then of the
  current one, each in beat order up to its final beat, the beat stage and
  ``beat_index_q`` continue the last entry, and a record is drained exactly
  when its final beat has left.
* Drain schedule: counting one cycle per beat, one blocked cycle where the
  head beat meets its bank's read phase, and the cycles until an undecided
  cell is decided, the previous cell's final beat leaves within its wait,
  and the current cell's last queued beat within ``EndWait`` (5) cycles and
  within its wait once the cell has ended.
* Stalls: in the first S cycles every cycle without a new beat shortens that
  schedule unless the queue ran empty, a cell whose final beat is not beat
  S-1 drains within ``EndWait`` - 1 cycles once its slot has passed, and a
  schedule of exactly ``EndWait`` cycles ends in a phase in which the next
  cell's first beat is not blocked.

With them k-induction to depth 8 proves every assertion of the harness. The
cover statements reach a retirement of an admitted cell, a lookup answered
in its last allowed cycle, and a retirement in the first cycle after the
final beat was drained (step 16), so the delay has no spare cycle. With the
retirement delay shortened by one cycle in a copy of the unit, both the
bounded check and the proof failed at step 3 on the drain schedule
(``a_current_drain``, ``a_early_drain``).

Weight lane
-----------

``formal/mv_weight_formal.sv`` drives one ``mv_weight_lane`` with the lane
size of the build (E = 32 queues in the formal build, 64 in the small and
large builds) and its own slot timer. ``formal/mv_weight.sby`` reads the
lane with ``MV_BUILD_FORMAL`` (task ``prove``), ``MV_BUILD_SMALL``
(``prove_small``) and ``MV_BUILD_LARGE`` (``prove_large``). Arrivals come in
``PhEnqueue`` only, with any class, bitmap and drop flag, and head changes
are free in every cycle for any number of queues. The class lengths are held
at zero and the configuration at fixed values, because the visit choice
reads neither.

``rtl/weight/mv_weight_lag_checker.sv`` is bound to every lane in the weight
bench and in these proofs, but not in the top-level models
(``rtl/checkers.f``), because it watches every queue of every lane in every
cycle. It keeps, for each queue, the slot of the oldest arrival that no
visit has taken, unless that arrival came while the state memory was being
cleared. Under ``FORMAL`` it does this for one queue whose index the solver
picks and holds. Its assertions are plain concurrent assertions, which
``read_slang`` accepts, so the proof and the testbench read the same lines.

* Arrival phase: an arrival reaches the lane only in ``PhEnqueue``.
* Visit bound: a queue with a pending arrival is visited within
  floor(9/S) + ceil(E/(S-2)) - 1 slots of the arrival's slot (6 in the
  formal build, 11 in the small build, 33 in the large build).
* Rotation progress: from cycle 9 of the arrival's slot on, the queue is
  neither in flight nor without events, and its distance from the rotating
  position plus the rotation cycles (phases 2 to S-1) since that cycle is at
  most E-1.

Rotation progress is the invariant that makes the visit bound inductive. A
visit made before the arrival is in flight for at most seven cycles after
it, and from then on every rotation cycle visits a candidate at or after the
rotating position and not past the queue, so the distance falls by one at
least, while phase 0 and a phase-1 visit of a head change leave the position
where it is. With it, k-induction to depth 12 proves both assertions in each
build. The proof shows that no lane is slower than the bound, not that a
lane can be that slow (Verification, section Weight bench). In a copy of
the lane that also gives phase 2 to a waiting head change, leaving five
rotation cycles a slot, the induction step of ``prove`` failed on the
rotation progress assertion.

The in-flight mask and the refresh selection are registers loaded one cycle
ahead from the visit, the stages before the state write and the next
refresh position, so the phase 1 choice starts from flops.
``formal/mv_weight_lane_equiv.sh`` takes a reference lane from a given
commit, one that decodes both from the stage registers and the refresh
position, and pairs every equally named signal of the two lanes. Yosys
``equiv_simple`` and ``equiv_induct`` prove every pair equal when all pairs
were equal in the four cycles before, and a SymbiYosys bounded check of depth
5 shows every pair equal from power-up in reset, with the flops without a
reset starting at zero on both sides. Against the lane that decoded the
mask, every equivalence cell of the paired and merged signals is proven
(8,179 in the formal build, 13,924 in the small build and 13,991 in the
large build), and every base case passes. A copy whose registered mask left
out stage 6 failed the induction step of the formal build on 64 of them.
The script is not part of ``make formal``, because it needs the reference
commit. The lane checker asserts in every cycle that the mask equals the
decode of stages 0 to 7 and the selection the decode of the refresh
position.

VOQ key selection
-----------------

The VOQ key of the weight generator compares every pair of class keys and
lets the class lengths, which arrive late from the queue manager, gate only
the selection. It replaced a tree of pairwise maxima over the keys of the
non-empty classes. The whole ``mv_weight_gen`` of the formal build, with the
rate decay, the logarithms and the state memory as the same black boxes on
both sides, was proved equal to the generator with the tree by the yosys
proof of the ``equiv`` method of ``dv/mutants/run.py`` (every one of 5,130
equivalence cells proven, 308 s). The proof was run once from the command
line and is not part of ``make formal``.

Queue order
-----------

``formal/mv_voq_formal.sv`` drives ``mv_voq_mgr`` as the replicator and the
scheduler would, with every output in service, no flush and no memory
errors, and keeps one list of pointers per output and class.

.. list-table::
   :header-rows: 1

   * - input
     - rule
   * - ``voq_enq``
     - in ``PhEnqueue``, a pointer that no list holds, any class and any
       non-empty bitmap of outputs whose list has room
   * - ``weight.class_key``
     - free in every cycle
   * - ``sched.match``
     - in ``PhMatch``, any output that holds a cell
   * - ``sched.commit``
     - in ``PhCommit`` after a match, the matched output and any of the
       extension candidates given in ``PhBind``

.. list-table::
   :header-rows: 1

   * - property
     - assertion
   * - order
     - the cell read in ``PhDequeue`` is the oldest of its class on every
       output in the commit (``a_in_order``)
   * - lengths
     - ``voq_len`` equals the harness lengths
   * - service interfaces
     - a read comes exactly in the ``PhDequeue`` after a commit, and its
       decrement names the read cell with the popcount of the commit

``rtl/voq/mv_voq_checker.sv`` keeps the same order in simulation, a ring
of pointers per output and class, and checks both the service pops
(``a_service_order``) and the flush walk (``a_walk_order``) against it. It
registers both results and asserts them at the next clock edge, so that a
simulator samples two flags rather than the whole ring, and it stops
checking once the tile is frozen. The harness also holds invariants
for a full proof: the head, second entry, tail and length of every list,
each link word of the next-pointer banks, the class and uniqueness of every
listed pointer, and the bind, extension and dequeue registers of the slot.
They hold at every step of the bounded checks, but neither k-induction
(``prove``, depth 3, with bitwuzla or yices) nor ``abc pdr`` (``pdr``, 29
minutes) decided the proof (see Queue order runs), so the order is a
bounded check.

Queue order runs
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - kind
     - cases reached
   * - ``mv_voq.sby bmc``, ``deep``
     - smtbmc bitwuzla, no presat check
     - bounded, depth 20 (``make formal``) and 36 (``make formal-deep``)
     - pops from lists of up to three and up to five cells
   * - ``mv_voq.sby cover``
     - smtbmc yices
     - depth 40
     - a multicast commit, a second class behind another cell, and a pop
       from a list of four or more cells, which refills its second entry
       from the bank

``make formal`` runs the bounded order check on one job and every other
run on the second. The order check leaves the presat check out to save
time. Bitwuzla stays its engine because every other engine tried was slower
on the same model at depth 20. Its time is spread evenly over the steps,
about 16 s of processor time each, half in the solver and half in
``yosys-smtbmc``, so it follows the size of the harness model more than the
depth.

Run alone with ``sby`` on cores 2 to 7 of a shared eight-core machine (load
average 9 to 20), ``mv_voq.sby bmc`` passed to depth 20 in 563 s wall and
363 s of processor time, with its earlier engine line, which had the presat
check, and ``mv_voq.sby cover`` reached all 3 cover statements (step 29 for
the long list) in 73 s wall and 50 s of processor time. In one run of
``taskset -c 2-3 make formal`` the order check took 441 s on one job.

Other engines were tried on the order check at depth 20, at most two runs at
a time on the same cores. A run that was stopped is not a pass.

.. list-table::
   :header-rows: 1

   * - engine
     - outcome
   * - ``smtbmc bitwuzla``
     - pass in 563 s wall (above)
   * - ``smtbmc bitwuzla`` without ``--unroll``
     - pass in 550 s wall and 338 s processor for the engine alone, run on
       the model of the run above, whose engine took 520 s of its 563 s
   * - ``smtbmc --nopresat bitwuzla``
     - step 10 reached after 138 s against 209 s with the presat check,
       then stopped
   * - ``smtbmc --nomem bitwuzla``
     - 14 s to 23 s per step, slower than the default, stopped at step 5
   * - ``smtbmc --stbv bitwuzla``
     - step 1 not reached after two minutes, stopped
   * - ``smtbmc --syn bitwuzla``
     - model not written after five minutes, stopped
   * - ``smtbmc yices`` without ``--unroll``
     - steps 0 to 11 within 59 s of its start, then 173 s for step 12, and
       step 14 not decided after more than five minutes, stopped
   * - ``smtbmc boolector``
     - 297 s for steps 0 to 5, each step slower than the last, stopped
   * - ``btor btormc``
     - about 40 s per step after the model, stopped at step 5
   * - ``abc bmc3``
     - three minutes to write the AIGER model, steps 0 to 13 in 37 s, and
       step 14 not decided after more than six minutes, stopped
   * - ``abc dc2; scorr; dc2; bmc3``
     - no step reported four minutes after the model, stopped

The queue-order proof was tried with no change to its harness, each attempt
beside one other run on the same machine.

.. list-table::
   :header-rows: 1

   * - task
     - outcome
   * - ``mv_voq.sby prove``, k-induction to depth 3 with bitwuzla
     - undecided, stopped after 23 minutes in the induction step
   * - ``mv_voq.sby prove`` with yices
     - undecided, stopped by a 1,500 s time-out after 23 minutes in the
       induction step
   * - ``mv_voq.sby pdr`` (``abc pdr``)
     - undecided, stopped by a 2,000 s time-out after 29 minutes in
       ``abc pdr`` (frame 22), with ``a_read_with_commit``, ``a_dec_count``
       and ``a_no_flush`` proved and the order, list and slot assertions
       not

The order check at depth 36 has not been run to its end. An earlier run,
before the harness held its invariants, passed every step up to 36 before it
was stopped. The bounded order is listed in ``dv/known_issues.txt``
(``formal_voq_order``). The runs of this subsection were made before the
class served by a dequeue was bound without its sampled age bit, and the
release's ``make formal`` passed ``mv_voq.sby bmc`` and ``cover`` inside
``.ci/run``.

Targets and engines
-------------------

``make formal`` runs ``make formal-proofs``, the runs of ``FORMAL_RUNS``
from ``formal/*.sby`` into ``build/formal``. A make of its own runs them
``FORMAL_JOBS`` (2) at a time, longest first. It holds the full proofs,
every ``cover`` task and the runs of Queue order, and is meant to finish
within ten minutes on two cores. ``make formal-deep`` runs
``FORMAL_DEEP_RUNS`` outside CI in the same way: the admission check at
depth 48, the deep order check and the bounded checks of the units that also
have a full proof. A run removes its old results before it starts, and both
targets fail when any run does not report PASS, including a run that cannot
start, is undecided or times out. A ``cover`` task fails when one of its
cover statements is not reached within its depth.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - kind
     - cases reached
   * - ``mv_free_list.sby prove``, ``mv_refcount.sby prove``
     - smtbmc bitwuzla
     - full proof, k-induction to depth 2
     - every reachable state
   * - ``mv_sched.sby prove``, ``mv_ingress.sby prove``
     - smtbmc bitwuzla
     - full proof, k-induction to depth 8
     - every reachable state
   * - ``mv_weight.sby prove``, ``prove_small``, ``prove_large``
     - smtbmc bitwuzla
     - full proof, k-induction to depth 12
     - every reachable state
   * - ``mv_admission.sby bmc``
     - smtbmc bitwuzla
     - bounded, depth 48
     - see Admission
   * - ``mv_free_list.sby cover``
     - smtbmc yices
     - depth 23
     - all C fresh pointers and the first recycled pops (from cycle 19),
       down to one free pointer
   * - ``mv_refcount.sby cover``
     - smtbmc yices
     - depth 40
     - a service and a flush decrement of one cell that free it, a flush
       that frees alone, a partial decrement, a flush meeting the init of
       its cell, and a freed cell counted and freed again
   * - ``mv_sched.sby cover``
     - smtbmc yices
     - depth 96
     - commits from cycle 28, fanout extension, every input committing, an
       output sent its last credit, and a snapshot that skips a VOQ whose
       one cell an engine in flight holds
   * - ``mv_admission.sby cover``, ``mv_ingress.sby cover``
     - smtbmc yices
     - depth 48 and 40
     - see Admission and Ingress

A depth of D covers the reset cycle and the D-1 cycles after it. The
harnesses hold no assumptions, so the check that the assumptions can be met
at every step (``--presat``) cannot fail there. The admission ``prove`` task
(``abc pdr``) was undecided after 20 minutes with an earlier harness and is
in neither target.

Each full proof was also run on copies of the repository with one line of
the design changed, and none of them passed: the free list reporting
``available`` only with two recycled pointers left, the count merge without
the flag of the write in stage 3, a flush that meets a service decrement
issued at once instead of held, an extension candidate taken when the VOQ
holds only reserved cells, a snapshot that ignores the commit of its own
slot, and a request to an output whose credits its engines in flight
already hold.

Results
-------

``make formal`` passed inside the two-core ``.ci/run`` of the release
(``doc/verification.rst``, CI run): every full proof, every run of Queue
order and every cover task. Its run time as a whole was not measured on the
current RTL. The tasks below were each run alone with ``sby`` on cores 2
to 7 of a shared eight-core machine, at a load average of 9 to 20, one
after the other, on the RTL and harness of the release. Processor time is
the user and system time of the run and of every process it started, and
every run reads and prepares the design in about 50 s before its engine
starts.

==============================  ==================================  =====  =========
task                            result                              wall   processor
==============================  ==================================  =====  =========
``mv_sched.sby cover``          all 5 cover statements reached      150 s  76 s
``mv_free_list.sby prove``      pass, k-induction to depth 2        69 s   38 s
``mv_sched.sby prove``          pass, k-induction to depth 8        28 s   20 s
``mv_refcount.sby prove``       pass, k-induction to depth 2        27 s   18 s
``mv_ingress.sby prove``        pass, k-induction to depth 8        23 s   16 s
``mv_ingress.sby cover``        all 3 cover statements reached      17 s   11 s
``mv_refcount.sby cover``       all 6 cover statements reached      8 s    5 s
``mv_free_list.sby cover``      both cover statements reached       6 s    4 s
==============================  ==================================  =====  =========

The weight lane tasks (``prove``, ``prove_small``, ``prove_large``) and
``mv_admission.sby cover`` pass in ``make formal`` but were not timed alone
on the current RTL, because the weight lane's registered in-flight mask and
the admission unit's per-memory double-bit mask came after their timed runs.

Not run
-------

* ``make formal-deep`` was not run on the current RTL. Its admission check
  was last run on an earlier admission unit, and its bounded free list,
  scheduler and ingress checks were last run before their full proofs, at
  depths 23, 96 and 24. The bounded count check (depth 24) has not been run.
* The equivalence proofs of the weight lane's registered mask and of the
  pairwise VOQ key selection are not part of ``make formal``.
* In the large build no assertion checks that the free of a flush decrement
  held for two cycles comes (Reference counts), and the ingress record
  invariants are not checked by the large build's testbench.
