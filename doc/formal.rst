Formal verification
===================

The free list, the reference counts, the scheduler's booking, the ingress
record readiness and the visit bound of the weight lanes are proved in full
with SymbiYosys, the admission unit's own properties are a bounded check,
and the queue order of the queue manager is described in Queue order. The
proofs run on the formal build (``rtl/formal.f``: N = 4 ports, C = 16 cells
per input, S = 8 cycles per slot, E = 8 egress cells, L = 3 engines), and
the weight lane proof also in the small and large builds. Each unit is
placed in a harness in ``formal/`` that drives its ports with free values
inside the link protocol of the microarchitecture, tracks the expected state
and starts the unit with one reset cycle. No harness injects memory errors.

Yosys reads the sources and the unit's bound checker through ``read_slang``
with ``MV_BUILD_FORMAL`` and ``FORMAL`` defined. A checker states each
property as an immediate assertion for the proof and as a concurrent
assertion under ``ifndef SYNTHESIS`` for the Verilator testbenches.
``rtl/sched/mv_sched_checker.sv`` and ``rtl/voq/mv_voq_checker.sv`` are not
read, because ``read_slang`` rejects their concurrent assertions outside
that guard. A full proof is k-induction over the harness assertions and
strengthening invariants. An invariant on the unit's own state is also a
checker signal and concurrent assertion, so the unit testbenches check it,
and one that relates the unit to the harness model is asserted in the
harness only. Invariants that read a memory word by word are built only for
memories of at most 64 words, as in the formal build.

Free list
---------

``formal/mv_free_list_formal.sv`` checks ``mv_free_list`` alone, because a
pointer re-enters allocation only after all C fresh pointers have been
handed out, which takes 16 slots of the admission harness. The harness pops
whenever ``available`` is high, pushes any pointer it holds and keeps the
free set, starting with all C, as ``rtl/admission/mv_free_list_checker.sv``
does in every build.

* A popped pointer is free and a pushed one held (``a_pop_free``,
  ``a_push_held``).
* ``available`` is high exactly when the free set less a pending pop is not
  empty (``a_available``).
* ``pop_single_error`` and ``pop_double_error`` stay low.

The checker's ``g_queue`` invariants make the proof inductive. The queue
holds ``level_q`` words from ``head_q``, and the fresh boundary is
``fresh_q``, less one while a fresh pop awaits its answer. ``fresh_q`` and
``level_q`` are at most C, ``tail_q`` is ``head_q`` plus ``level_q`` and no
injection is armed (``ranges``, ``pointers``). A fresh answer carries
``fresh_q`` - 1, and a recycled one comes only once ``fresh_q`` is C and
reads a clean word of a free pointer (``answer_state``, ``answer_pointer``).
Every pointer at or above the boundary is free (``fresh_free``), and every
queued word is a clean code word of a free pointer below it that no other
queued word or recycled answer holds (``entry_clean``, ``entry_free``,
``entry_unique``). The free set has exactly as many pointers as lie above
the boundary, in the queue and in a recycled answer (``free_total``). The
admission testbench checks these invariants in the formal build up to the
first error injection. The cover task reaches all C fresh pointers, the
first recycled pops (from cycle 19) and one free pointer left.

Reference counts
----------------

``formal/mv_refcount_formal.sv`` checks ``mv_refcount`` alone and keeps the
queued copies of every cell, and ``rtl/admission/mv_refcount_checker.sv``
keeps the expected count, the init count less every decrement issued, a
flush that meets an init or service decrement of its own cell applying
after it. The harness issues ``init`` in ``PhEnqueue`` with 1 to N for a
cell with no copies whose last free has been seen, ``dec`` in ``PhDequeue``
by 1 up to the copies of a cell, and ``flush`` at most once per slot in any
phase for a cell with a copy left after a ``dec`` or ``init`` of the same
cycle.

* ``free_valid`` comes once per cell, after its last copy
  (``a_free_after_last``, ``a_free_expected``).
* ``underflow``, ``single_error`` and ``double_error`` stay low.
* The hold never overflows, and merged decrements both apply (``cell_count``).
* A cell without copies has a decrement or its free in flight
  (``cell_freeing``).

The ``g_counts`` invariants fold stage 1, stage 2 and the hold into the
count of stage 3 or the RAM, which equals the expected count of every
counted cell (``cell_count``). A counted word is clean unless its init is in
stage 1, 2 or 3 (``cell_clean``). A cell is counted with a non-zero count or
freeing with a zero count and its last decrement in flight, never both
(``cell_state``). Every operation in flight is on a counted or freeing cell,
by 1 or more and behind its cell's init, and a free in stage 3 is the last
one on its cell (``flight_active``, ``flight_amounts``, ``flight_order``,
``free_last``). The stage-2 merge flags match the writes ahead of it, the
write two operations ahead agrees with the RAM word, an operation that
forwards nothing read the current word without error, and the last write is
in the RAM (``stage2_hits``, ``stage2_forward``, ``stage2_read``,
``stage1_read``, ``written1_word``). The harness adds that the checker's
counts equal its copies, that no count or decrement in flight exceeds N, and
that the hold is busy only in the cycle after ``PhEnqueue`` or
``PhDequeue``. The cover task reaches a service and a flush decrement
freeing one cell, a flush freeing alone, a partial decrement, a flush
meeting its cell's init, and a cell freed, counted and freed again.

In the large build a flush in the last phase of a slot and one in the first
phase of the next meet the hold in turn, so a flush decrement can wait there
two cycles. The invariants that would cover its free are built only up to 64
cells per input, so there ``a_free_once`` checks only that every free was
expected, and a missing free would show in the top-level cases as
``BUF_USED`` above zero after the drain.

Admission
---------

``formal/mv_admission_formal.sv`` holds every granted pointer until it is
released or its count reaches zero. ``alloc.req`` comes at most once per S
cycles in any class and not in the first S cycles after reset, because the
registered limits hold their reset value for three cycles (at the switch
ports ``rx_tready`` is low during the group-table sweep). ``refcnt.init``
(1 to N) and ``refcnt.release`` come in ``PhEnqueue`` for a granted pointer
without a count, ``refcnt.dec`` in ``PhDequeue`` by 1 up to the outstanding
count, and ``refcnt.flush`` at most once per slot for a pointer with a count
left, so it may meet a ``dec`` or an ``init``. ``alloc.discard`` comes in
any cycle, at least four cycles apart, for a granted pointer without a count
with the class of its request, so it may meet a release and a count free. ``RESERVED_MIN``,
``HEADROOM``, ``ALPHA``, ``LOSSLESS`` and ``XON_HYST`` take any value in
reset and hold it. The properties are a bounded check to depth 48 in ``make
formal-deep``, and the free list and count properties are proved on the
units alone.

* ``rsp_valid`` comes exactly ``AllocLatency`` cycles after each request.
* A granted pointer is never one that the harness holds.
* ``buf_used`` lies between the held pointers and those plus the requests in
  flight and the frees of the last S cycles.
* A class reserving C or more is granted while the held pointers and the
  frees of the last 2S cycles are fewer than C.
* A pushed pointer was freed and not yet pushed, and a freed one is pushed
  within 2S cycles.
* ``sched.fenced`` and lossy ``xoff`` stay low, and a lossless drop event
  comes only with a refused answer.
* The unit checker's cell conservation, free-list range, return-queue and
  flush-hold room, class RAM port, count underflow, one count operation per
  cycle, no push when fenced or of a free pointer, no pointer freed twice
  before its push, and no discarded pointer pushed within S + 1 cycles of
  its discard.

Scheduler
---------

``formal/mv_sched_formal.sv`` keeps its own length for every VOQ and the
cells of every egress buffer, and ``rtl/sched/mv_sched_booking_checker.sv``
holds the booking properties and invariants, reading each engine's matched
outputs from ``g_engine``. ``voq_len`` rises by a free enqueue in any cycle
(up to C) and falls in ``PhDequeue`` for every VOQ in the commit bitmaps.
``voq_key``, ``ext_cand``, ``fenced`` and ``out_enable`` are free, and so is
``credit_return`` for an output whose egress buffer holds a cell.

* No output is in two commit bitmaps, and ``src_valid[j]`` is high exactly
  when one input commits to output j (``a_output_once``).
* A commit bitmap holds its own input's match and extensions only
  (``a_input_once``).
* A matched VOQ was reserved by its engine, and an extension VOQ holds more
  cells than the other engines in flight reserve (``a_commit_reserved``).
* No cell is sent without a credit, and no egress buffer exceeds E
  (``a_within_credit``).
* Commit bitmaps are empty outside ``PhCommit``.

The invariants keep ``next_engine`` below L and each engine in flight at
step s + a x S, s being the cycles since the last snapshot (1 to S) and a
its age in slots, the oldest engine idle in the snapshot cycle and the
committing one (``engine_timing``). They equate ``pend`` and ``pend_out``
with the reservations in flight (``pend_exact``, ``pend_out_exact``), keep
each engine's ``out_matched`` distinct and reserved by it and its reserved
outputs in ``reserve_out`` (``engine_matches``), and hold each credit
between ``pend_out`` and E (``credit_cover``). The harness adds that every
length is at least ``pend`` plus, in ``PhDequeue``, the slot's commit, that
the registered commit equals its copy (``length_cover``), and that egress
occupancy plus credit is E (``credit_match``). The depth of 8 spans the two
arbiter stages from grant request to accept, so the arbiters need no
invariant, and no property depends on the age rules. The cover task reaches
commits from cycle 28, fanout extension, every input committing, an output
sent its last credit, and a snapshot that skips a VOQ whose one cell an
engine in flight holds.

Ingress
-------

A cell record falls due seven cycles after the last beat of its cell is
accepted (later for a cell of fewer than S beats) and is then retired with
no further check. ``formal/mv_ingress_formal.sv`` checks that it is decided,
mapped and drained by then (``a_ready_when_due``, also in
``rtl/ingress/mv_ingress_checker.sv``, which is read). The AXI4-Stream
inputs and ``sweep_done`` are free, which covers every source because the
unit samples them only on a transfer. ``slot.phase`` is free at reset and
then steps once per cycle. ``alloc.rsp_valid`` comes ``AllocLatency`` cycles
after each request with any ``rsp_ok`` and ``rsp_ptr``, and
``lookup.rsp_valid`` 1 to ``GroupLookupMaxLatency`` cycles after each
request with any bitmap.

* No lookup is requested while one is unanswered.
* ``retire_due`` implies ``retire_ready``.
* ``retire`` equals ``retire_due`` and the four record flags as the design
  writes them (``a_retire_as_designed``).
* The requests in flight match the wait state, and a lookup's age plus its
  record's wait is at least ``OpenWait`` (12).
* The unit checker's elastic buffer room, no bank write in its read phase,
  no record opened while busy, no discard of two records in one cycle
  (``a_one_discard``), every record discarded on the allocation link once
  it is admitted, malformed and ended and never otherwise
  (``a_discard_state``, ``a_discard_once``), and the ``g_records``
  invariants.

The cover task reaches a discard at the last beat, at the allocation answer
and at both in one cycle.

The ``g_records`` invariants of the checker hold for eight-cycle slots, so
the unit testbench checks them in the small and formal builds only. The
current cell is that of ``rx_tag_q``, the previous cell the one before.

* ``start_hold_q`` fixes the receive stages and the wait (``start_hold_q`` + 6),
  and the beat, head and admission stages carry the current tag.
* Only the previous and current records are busy, ``retire_tag_q`` names the
  oldest, and a busy previous one ended waiting ``start_hold_q`` - 2 or less.
* An undecided or unmapped record is in its stage or lookup, waiting 4 or more.
* The elastic buffer keeps cell and beat order, continued by ``beat_index_q``,
  and drains a record with its final beat.
* Counting a cycle per beat, one where the head beat meets its bank's read
  phase and the cycles until an undecided cell is decided, the previous cell
  drains within its wait and the current one within ``EndWait`` (5) cycles,
  and within its wait once it has ended.
* In the first S cycles a cycle without a new beat shortens that schedule
  unless the queue ran empty, a final beat other than S-1 drains within
  ``EndWait`` - 1 cycles after its slot, and a schedule of exactly
  ``EndWait`` cycles ends in a phase that does not block the next first beat.

With them k-induction to depth 8 proves every harness assertion. The cover
task reaches the retirement of an admitted cell, a lookup answered in its
last allowed cycle, and a retirement in the first cycle after the final beat
was drained (step 16), so the delay has no spare cycle. A copy retiring one
cycle earlier failed the bounded check and the proof at step 3 on the drain
schedule (``a_current_drain``, ``a_early_drain``).

Weight lane
-----------

``formal/mv_weight_formal.sv`` drives one ``mv_weight_lane`` (E = 32 queues
in the formal build, 64 in the small and large builds) with its own slot
timer, and ``formal/mv_weight.sby`` reads it with ``MV_BUILD_FORMAL`` (task
``prove``), ``MV_BUILD_SMALL`` (``prove_small``) and ``MV_BUILD_LARGE``
(``prove_large``). Arrivals come in ``PhEnqueue`` with any class, bitmap and
drop flag, head changes are free for any queues, and the class lengths and
configuration are held, because the visit choice reads neither.
``rtl/weight/mv_weight_lag_checker.sv`` keeps for each queue the slot of the
oldest arrival no visit has taken, unless it came while the state memory was
being cleared, and under ``FORMAL`` for one queue picked by the solver. It
is bound in the weight bench and these proofs but not in the top-level
models (``rtl/checkers.f``), because it watches every queue in every cycle,
and its plain concurrent assertions serve both.

* An arrival reaches the lane only in ``PhEnqueue``.
* A pending arrival is visited within floor(9/S) + ceil(E/(S-2)) - 1 slots.
* Rotation progress holds from cycle 9 of the arrival's slot.

The visit bound is 6 slots in the formal build, 11 in the small build and 33
in the large build. Rotation progress makes it inductive by keeping the
queue neither in flight nor without events and its distance from the
rotating position plus the rotation cycles (phases 2 to S-1) since then at
most E-1. A visit made before the arrival is in flight for at most seven
cycles after it, and then every rotation cycle visits a candidate from the
rotating position up to the queue, so the distance falls by one at least,
while phase 0 and a phase-1 visit of a head change leave the position in
place. K-induction to depth 12 proves both assertions in each build, which
shows that no lane is slower than the bound, not that one can be that slow
(Verification, section Weight bench). A lane that also gave phase 2 to a
waiting head change, leaving five rotation cycles a slot, failed the
induction step of ``prove`` on rotation progress.

The in-flight mask and refresh selection are registers loaded one cycle
ahead, so the phase 1 choice starts from flops.
``formal/mv_weight_lane_equiv.sh`` pairs every equally named signal with a
reference lane of a given commit that decodes both. Yosys ``equiv_simple``
and ``equiv_induct`` prove every pair equal when all were equal in the four
cycles before, and a SymbiYosys bounded check of depth 5 shows them equal
from power-up in reset, with unreset flops at zero. Every equivalence cell
is proven (8,179 in the formal build, 13,924 small, 13,991 large) with every
base case, and a mask without stage 6 failed the formal induction step on
64 of them. The lane checker also asserts the mask and selection against
their decodes in every cycle.

VOQ key selection
-----------------

The VOQ key of the weight generator compares every pair of class keys, and
the class lengths, which arrive late from the queue manager, gate only the
selection. It replaced a tree of pairwise maxima over the keys of the
non-empty classes. The formal build's ``mv_weight_gen``, with the rate
decay, logarithms and state memory as the same black boxes on both sides,
was proved equal to the tree version by the ``equiv`` method of
``dv/mutants/run.py`` (all 5,130 equivalence cells proven, 308 s).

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

Targets and results
-------------------

``make formal`` runs ``make formal-proofs``, the runs of ``FORMAL_RUNS``
from ``formal/*.sby`` into ``build/formal``, ``FORMAL_JOBS`` (2) at a time
in a make of its own, longest first. It holds the full proofs, every cover
task and the runs of Queue order, and is meant to finish within ten minutes
on two cores. ``make formal-deep`` runs ``FORMAL_DEEP_RUNS`` outside CI in
the same way, which are the admission check at depth 48, the deep order
check and the bounded checks of the units that also have a full proof. A
run removes its old results first. Both targets fail when a run does not
report PASS, also when it cannot start, is undecided or times out, and a
cover task fails when a cover statement is not reached within its depth. A
depth of D covers the reset cycle and the D-1 cycles after it. The
harnesses hold no assumptions, so the ``--presat`` check cannot fail there.
The admission ``prove`` task (``abc pdr``) was undecided after 20 minutes
with an earlier harness and is in neither target.

``make formal`` passed inside the two-core ``.ci/run`` of the release
(``doc/verification.rst``, CI run), with every full proof, every run of
Queue order and every cover task. Its run time as a whole was not measured
on the current RTL. The times below are of each task run alone with ``sby``
on cores 2 to 7 of a shared eight-core machine (load average 9 to 20), one
after the other, on the release RTL and harness. Processor time is the user
and system time of the run and its processes, and each run spends about
50 s reading and preparing the design. The weight lane tasks and
``mv_admission.sby cover`` were not timed alone on the current RTL, because
the weight lane's registered in-flight mask and the admission unit's
per-memory double-bit mask came after their timed runs.

==============================  ===============  ===========================  =====  =========
task                            engine           kind                         wall   processor
==============================  ===============  ===========================  =====  =========
``mv_free_list.sby prove``      smtbmc bitwuzla  k-induction, depth 2         69 s   38 s
``mv_refcount.sby prove``       smtbmc bitwuzla  k-induction, depth 2         27 s   18 s
``mv_sched.sby prove``          smtbmc bitwuzla  k-induction, depth 8         28 s   20 s
``mv_ingress.sby prove``        smtbmc bitwuzla  k-induction, depth 8         23 s   16 s
``mv_weight.sby prove``         smtbmc bitwuzla  k-induction, depth 12
``mv_weight.sby prove_small``   smtbmc bitwuzla  k-induction, depth 12
``mv_weight.sby prove_large``   smtbmc bitwuzla  k-induction, depth 12
``mv_admission.sby bmc``        smtbmc bitwuzla  depth 48, ``formal-deep``
``mv_free_list.sby cover``      smtbmc yices     depth 23, both reached       6 s    4 s
``mv_refcount.sby cover``       smtbmc yices     depth 40, all 6 reached      8 s    5 s
``mv_sched.sby cover``          smtbmc yices     depth 96, all 5 reached      150 s  76 s
``mv_ingress.sby cover``        smtbmc yices     depth 40, all 3 reached      17 s   11 s
``mv_admission.sby cover``      smtbmc yices     depth 48
==============================  ===============  ===========================  =====  =========

Each full proof was also run on copies of the repository with one design
line changed, and none of them passed: the free list reporting ``available``
only with two recycled pointers left, the count merge without the flag of
the write in stage 3, a flush that meets a service decrement issued at once
instead of held, an extension candidate taken when the VOQ holds only
reserved cells, a snapshot that ignores the commit of its own slot, and a
request to an output whose credits its engines in flight already hold.

Not run
-------

* ``make formal-deep`` was not run on the current RTL. Its admission check
  last ran on an earlier admission unit, and its bounded free list,
  scheduler and ingress checks before their full proofs, at depths 23, 96
  and 24. The bounded count check (depth 24) has not been run.
* The equivalence proofs of the weight lane's registered mask and of the
  pairwise VOQ key selection are not part of ``make formal``.
* In the large build no assertion checks that the free of a flush decrement
  held for two cycles comes (Reference counts), and the large build's
  testbench does not check the ingress record invariants.
