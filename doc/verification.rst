Mafra-VOQ top-level verification
================================

The switch is verified at three levels. The top-level testbench drives
``mv_switch`` through its ports only, is written from the interface
specification and takes every expected value from its own transaction-level
model of the buffers, counts and queues. Unit testbenches check the
admission unit, the queue manager, the weight generator, the ingress and the
egress and register units against references of their own, the scheduler is
compared with a cycle-exact model (``doc/verification_scheduler.rst``), and
the proofs are described in ``doc/formal.rst``.

Testbench
---------

One C++ Verilator harness (``dv/tb/harness.cpp``) serves both shipped
builds. Each build is compiled once with ``--assert``, so the bound checker
modules run in every test, and a test is selected on the command line of the
simulation binary. The design starts from random state (``-x-initial
unique`` and ``+verilator+rand+reset+2``, seeded per test).

=============  ======================================================================================
part           role
=============  ======================================================================================
line card      AXI4-Stream source per input with random ``rx_tvalid`` gaps. It keeps a beat stable
               until it is accepted, can hold a chosen beat back, and acts on ``xoff`` after a set
               delay. A paused class starts no new cell, and the first cell of a class that is not
               paused goes ahead of it. Headers carry the harness's own CRC-16, checked at start-up
               against the specification's example.
transmit sink  AXI4-Stream sink per output with random ``tx_tready``. A stalled beat must keep its
               data and ``tx_tlast``, ``tx_tkeep`` must be all ones, and ``tx_tlast`` must mark beat
               S-1 only.
APB master     Every register answers within one wait state, ``GROUP_DATA`` and ``STAT_LOW`` within
               64, and ``GROUP_DATA`` waits for the group-table sweep. While a flush may run, the
               master reads ``FLUSH_BUSY`` whenever the bus is free. It keeps a copy of the shadow
               registers that follows accepted writes only.
generators     Bernoulli unicast to uniform or single outputs, multicast through groups of fanout 2
               to 8, and the ON-OFF source of "Design of an Input-queued ATM Switch supporting
               multicast and Research on its Scheduling Policy", section 3.3.1 (peak rate P,
               OFF-to-ON probability A, ON-to-OFF probability B), each on a named seed
               (``dv/tb/traffic.cpp``).
=============  ======================================================================================

Reference model
---------------

Each cell carries a tag in payload bytes 16 to 23, and the other payload
bytes are a pattern derived from the tag. The model (``dv/model/``) keeps
one record per offered cell with its input, class, header kind and arrival
order, and with these expectations:

* Destinations. The set is taken at the first beat from the group table as
  written over APB (both bitmaps when a group write completes fewer than
  S + 4 cycles after the first beat) and masked by the outputs in service in
  the enqueue slot, the first slot that starts at least eight cycles after
  the last beat. An empty set means that the cell is dropped.
* Admission. Every admission rule is monotone in the buffer counts, so the
  model keeps bounds on them and decides a cell only where the bounds decide
  the rule for every configuration that may be active at its first beat. The
  upper bound on ``use[c]`` counts every cell from its first beat until its
  last copy has left or its flush has ended. The lower bound counts the
  cells of class c certainly admitted and queued, less the copies of class c
  that may sit in an egress buffer (at most E + 1 per output). An admitted
  cell found malformed, with first beat a and last beat t, stays in both
  bounds up to cycle max(t + 3, a + 6), and a first beat in that cycle is
  still decided with it (``malformed_free_shown`` and
  ``malformed_free_decided`` in ``dv/model/model.h``). For the full-buffer
  rule its buffer cell stays held in the lower bound up to a first beat in
  max(t + S + 3, a + S + 6), and in the upper bound for four slots more,
  because other cells leaving the counts can hold its hand-out back. The
  upper bound on ``head[c]`` counts held lossless cells that the reserved
  and shared rules could not prove. A cell admitted at the upper bounds must
  be admitted, a lossy cell dropped at the lower bounds must be dropped, and
  a cell between may go either way.
* Output service. A period out of service runs from the slot start of the
  copy that clears ``OUT_ENABLE[j]`` to the copy that sets it, or to the end
  of the flush seen in ``FLUSH_BUSY`` if that comes first. A copy is
  required when its output is in service for the whole enqueue window (the
  slot of the last beat and the two after it) and no later period starts,
  and allowed when the output may be in service in it.
* Fences. An input may be fenced from the ``ERR_INJECT`` write of a
  double-bit error that no later injection to the same memory and input
  replaced while the input held no cell. Its cells are then not required,
  and a cell arriving after ``FENCED`` shows the input must not leave.

A reset ends every record. A cell still held is lost and must not leave
afterwards, and a finished cell keeps the expectation it had before the
reset. Every departure must name an offered, well-formed cell by its tag,
carry the 256 bytes sent, leave on an output of its expected set, be the
first copy there, follow every earlier cell of its input, output and class,
start at least L slots after its last beat, be the only cell of its output
in its slot, not survive a reset, be first presented before its output left
service, and not be a cell that the admission rules drop.

At the end of a drained test every cell with a provable admission has left
once on every required output, every partly served cell is complete,
nothing has left for E + 4L + 16 slots, and ``BUF_USED`` reads zero at
every input that is not fenced, so every queue is empty. A fenced input
frees no buffer. Its ``BUF_USED`` must be at least the cells certainly
admitted and queued on an output that was never flushed and that never
left there, and at most the cells that may have been admitted before the
``FENCED`` read, less those certainly freed before the earliest possible
fence, which is the earliest read of a double-bit flip that may be found.

xoff
~~~~

``xoff`` is compared with the model in every cycle after reset, for every
input and class. The Flow control section raises it three cycles after the
first beat of the cell that reaches the limit and lets it follow a free
within two slots (``kXoffAdmitLatency`` and ``kXoffFreeLatency`` in
``dv/model/model.h``), the only tolerance. The lower bound on the counts
takes every decided admission at least one slot old and every possible free,
giving up the copies that may wait in an egress buffer (at most those
committed at the previous slot start plus one, less every last beat since,
and at most E). The upper bound takes every possible admission and keeps a
freed cell two slots past its last copy. A configuration applied in the last
two slots is tried in both versions. ``xoff`` is an error when it is:

* high on a class that is lossy in every configuration of the last two slots
* low while the limit holds at the lower bounds, with all of ``use[c]``
  taken as the charge (the at-the-limit check)
* high after the XON condition held at the upper bounds with no cell
  possibly in the headroom and no possible limit since
* rising while the limit is not possible at the upper bounds, or falling on
  a lossless class before the XON point is reached at the lower bounds
  (``head[c]`` taken as possibly zero)
* different from the active ``LOSSLESS`` marks from the first ``FENCED``
  read that names the input, a bit changed by an apply holding either mark
  until the last cycle of the slot of the copy

The limit looks at ``use[c] - head[c]``, which the model does not know, so
the at-the-limit check is made only while no cell of the class may be in the
headroom, or while no other class of the input may hold a cell and no
configuration was applied since the first cell that may have gone there, as
in ``flow_xoff_lone``. ``flow_xoff_shared`` and ``flow_xoff_both`` instead
hold every cell of the input behind full egress buffers, apply the Admission
rules in first-beat order (``dv/model/admission.h``) and check every
decision, ``BUF_USED`` and ``xoff`` against the exact counts in every cycle.
Between a double-bit error and the ``FENCED`` read that shows it only lossy
classes are checked. A case fails in which a lossless class reached its
limit with no ``xoff`` level or rise checked against the limit.

Counters
~~~~~~~~

``Env::check_counters`` checks every counter at least 16 slots after the
last event, with each event placed in the cycles where it may fall:
``served`` at the last beat, ``malformed`` from the last beat to the rise
of ``INT_STATUS[2]``, ``accepted`` (and ``dropped`` for an empty set) in the
enqueue slot, ``dropped`` at admission or at a fenced input in the four
cycles after the first beat, ``flushed`` and ``discarded`` in the flush
period, and ``corrected`` and ``uncorrectable`` at the read. A
``STAT_CLEAR`` is placed at its write. An event that ends more than two
cycles before its ``pready`` is cleared, an event that starts after the
clear is done counts, and one between may count. The clear is done by the
``penable`` of the first ``CTRL`` or ``STATUS`` read that shows it finished,
and 72 cycles after the write at the latest.

Without a clear ``malformed`` and ``served`` must be exact, ``accepted`` and
``dropped`` must lie between the cells certainly and possibly queued, and
their sum must equal the well-formed cells offered, or that number plus the
cells found malformed after the first beat. The sum of ``flushed`` and
``discarded`` per class must lie between the copies certainly and possibly
removed by a flush. The specification leaves open when a queued copy leaves
its input (no earlier than L slots after it was queued), so the split is
bounded. ``flushed`` per input and class is at least the certainly removed
copies queued fewer than L - 1 slots before their flush began, plus the
other certainly removed copies for an output beyond E per flush of that
output, and its sum over all ports shares the E cells of each flush.
``discarded`` per output is at most E per flush.

ECC counts
~~~~~~~~~~

``corrected`` and ``uncorrectable`` count flipped words that are read, so
the model counts a flip only where it knows the read (``dv/model/ecc.cpp``).
An ``ERR_INJECT`` write flips the first word of its memory and input
written after it, unless a later injection there comes first. A free-list
word is written when a cell is freed, and the word at position p (the frees
before the injection) is read by allocation C + p. A reference count is
written in the enqueue slot and at every decrement and read only by a later
decrement, so the only decrement of a unicast cell writes a word that is
never read, and only the decrement of a single copy is a sure write. A next
pointer is written by the enqueue of copy k of a queue holding two or more
copies and read when copy k - 2 leaves with copy k + 1 queued. A flip counts
for certain when a write certainly falls between the injection and the next
one and every write that may be the first after it is certainly read, and
may count when any of those writes may be read. Nothing is read at an input
after its fence. Selections outside the table must read zero.

Registers and ports
~~~~~~~~~~~~~~~~~~~

``pslverr`` is expected on an unlisted or unaligned address, a write to a
read-only register, a ``DRR_QUANTUM`` write of zero, a ``CTRL.APPLY`` write
while the shadow ``LOSSLESS`` marks a class whose shadow ``RESERVED_MIN`` is
zero, and a ``LOSSLESS`` or ``RESERVED_MIN`` write that would leave such a
class while an apply is pending (from the cycle after the ``pready`` of an
accepted apply to the cycle before the slot start of its copy, judged at the
rise of ``penable``), and on no other access. Every case ends by reading
``OUT_ENABLE``, ``LOSSLESS``, ``XON_HYST``, ``ALPHA``, ``CLASS_TIER``,
``RATE_CFG``, ``AGE_LIMIT``, ``RESERVED_MIN``, ``HEADROOM`` and
``DRR_QUANTUM`` back against the harness copy. The starvation bound holds
only while no other queue of the same output or input had an aged head in
the last 30 slots, which the ports hide, so only the starvation and age
cases check it.

``rx_tready``, ``tx_tvalid``, ``pready``, ``xoff`` and ``irq`` are low
while ``rst_n`` is low. ``rx_tready`` is low for the first G cycles after
reset, and from G + 4 cycles on it is high inside a cell and, between cells,
exactly when S cycles have passed since the previous first beat. ``irq``
stays low while ``INT_ENABLE`` is zero. A test that makes no progress on any
port for 4G cycles (at least 20,000) fails.

Egress order
~~~~~~~~~~~~

The harness reads the cell stream from the crossbar into the egress units
(interface ``cells`` in ``mv_switch``, made public by ``dv/tb/hier.vlt``).
In the cycle after a last beat, with ``tx_tready`` high in both cycles,
``tx_tvalid`` must be high when a held cell is at least ``kBackToBackLead``
(3) cycles old, unless a ``DRR_QUANTUM`` written since reset is below the
longest payload offered or the output left service in the last two slots.

``dv/model/egress.cpp`` checks every presented cell against strict priority
and the deficit round robin of the Transmit section. A presented cell must
not be of a lower tier than a held cell that had waited for the arrival lead
K, under the tiers in force (either set in the first three cycles of a copy
of changed tiers). For the round robin the model keeps every state (deficits
and the class holding each tier's turn) that the cells presented so far
allow, and each presented cell must be the head of its class and the choice
of at least one of them. A held cell counts for certain only if it had
waited for the lead by the later of the presentation of the cell ahead and
its own arrival. A turn that starts within S + 16 cycles of a copy of
``DRR_QUANTUM`` is tried with both quanta, and a class whose last cell is
presented loses its deficit. Two parts that the specification leaves open
are not checked: a turn that passes over two or more classes while a cell of
its tier may come too late to join it, and a lower tier whose turn may pass
on while a higher tier is chosen. Such a tier is checked again once it is
empty, the turns after a copy of changed tiers from the next empty buffer,
and every turn restarts at class 0 after a flush.

``registers_shadow`` and ``egress_tier_stall`` hold output 3 stalled until
``BUF_USED`` reads zero at every input and four slots more (the S + 3
cycles from dequeue to the egress unit and the 3-cycle lead). The cell
presented while it stalled must then leave first, and every cell of the
higher active tier before any cell of the lower. ``registers_shadow`` also
places classes 2 and 6 on tier 7 and the others on tier 0. With a class 2
cell presented on stalled output 4, classes 4, 3, 1 and 0 reach the egress
buffer against class order and must leave as 0134, and with a class 7 cell
presented, classes 2 and 6 must leave as 62. A round whose cells arrive in
the expected order fails, and against a reversed expectation
``registers_shadow_small`` failed in both phases.

Congestion marking
~~~~~~~~~~~~~~~~~~

The model cannot see the dequeue cycle of a copy, the class-queue length at
that cycle or the random number drawn, so it bounds each of them from the
ports. The enqueue slot follows from the last-beat cycle (Destinations), the
earliest dequeue from the rules of Queues and service, and the latest from
the presentation cycle less S + 4 cycles. Copies of one input, output and
class leave in order, so the length at each slot of the window follows from
the arrivals and departures of that queue. For every departing ECT copy with
CE clear the model then requires a mark (the lower length bound at or above
``MARK_MIN + 2^SPAN``, ``xoff`` of a lossless class high through the whole
window, or the egress rule certain from the copies held), forbids it
(marking off for the class with ``EGRESS_MARK`` zero, or the upper bound at
or below ``MARK_MIN`` with neither limit nor egress rule possible), or allows
it. Where the window is one slot the model draws the random number from its
own generator and the input-side mark is exact.

Inside the ramp the copies whose length is known to within two cells form a
sample, and its marked count must lie within four standard deviations of
the summed mark probabilities, plus one copy. Every departing header is
compared byte for byte: a marked copy must equal its arrived header with CE
set and the check bytes recomputed by the model's own CRC, any other copy
must leave unchanged, and CE is never cleared. Counter set 8 must equal the
copies that the model saw leave with CE set by the core, under the 16-slot
rule of ``STAT_LOW``. With the marking registers at reset every byte must
leave unchanged, which every case checks.

Tests
-----

Each case runs in the builds marked S (small, suffix ``_small``) and L
(large, suffix ``_large``) and checks its points beside the checks above.
The large flush, flow-control, counter, error and shadow-register cases send
fewer cells. The measurement cases are described after the table.

====================================  ======================================================================================
case                                  stimulus and checks
====================================  ======================================================================================
``uniform_unicast`` S L               Bernoulli unicast at 60% load, all classes, ``rx_tvalid`` gaps. No drop.
``backpressure`` S                    Unicast at 50% load, ``tx_tready`` high half the time. Stall stability.
``multicast`` S L                     Multicast only, 16 groups of fanout 2 to 8. No drop, every copy.
``drr_traffic`` S                     55% load with 20% multicast, ``tx_tready`` high 70% of the time, classes 0 to 3 on
                                      tier 0 and 4 to 7 on tier 5, quanta of 40, 100, 240, 600, 64, 150, 256 and 1,000
                                      bytes. The egress order.
``on_off_mixed`` S                    ON-OFF sources (P 1, A 0.05, B 0.15) with 25% multicast. The admission bound.
``on_off_mixed_pnr``                  ``on_off_mixed_small`` in the layout build, run by ``make pnr-gate``.
``load_paths_pnr``                    Layout build, run by ``make pnr-gate`` on the tile units. Admission decisions and
                                      ``xoff`` of one input at its limits, a full buffer, a flush under load, single-bit
                                      errors in every protected memory and a double-bit free-list error that fences the
                                      input.
``malformed`` S L                     Every malformed kind between good cells, one-beat frames back to back, late ends,
                                      ``tkeep`` and ``tuser`` errors, a cell held 7 cycles before its last beat,
                                      ``INT_ENABLE`` and ``INT_STATUS`` writes. ``irq`` in the cycle of ``INT_STATUS[2]``
                                      and after each write, malformed cells never leave, good neighbours kept, ``rx_tready``
                                      spacing, ``BUF_USED`` zero.
``malformed_release`` S L             Every egress buffer filled by E cells from every input behind stalled ports, an
                                      empty shared pool (``RESERVED_MIN[1]`` 0xFFF) and ``RESERVED_MIN[0]`` one above the
                                      good cells held at the input. Then, at each input in turn, an admitted class 0 cell
                                      with a ``tkeep`` or ``tuser`` fault on one beat, an early end or a late end,
                                      followed by a good class 0 cell 2 (S) or 4 (L) and 5 cycles after the last beat,
                                      and in the cycle before and the cycle of max(t + 4, a + 7). The good cell dropped
                                      before that cycle and admitted from it, ``BUF_USED`` at a + 3 and in the cycle
                                      before or the cycle of max(t + 3, a + 6), the accepted, dropped and malformed
                                      counters, no cell crossing while the ports stall, the good cells leaving once they
                                      take beats. ``malformed_release_keep``, ``_user`` and ``_late`` (S) move the good
                                      cell over 1 to 21 cycles after the last beat, ``malformed_release_early`` (S) over 2
                                      to 21 and ``malformed_release_sweep`` (L) over 5 to 21.
``registers`` S L                     Every register after reset from random state, an access in the first cycle after
                                      reset, shadow read-back, ``CTRL.APPLY``, ``GROUP_INDEX`` modulo G, bitmap bits above
                                      N, W1C, refused accesses, a second reset. Values from the register table.
``reset_mid_traffic`` S L             Reset for 1 to 12 cycles in traffic, then a read and a cell in the first cycle after
                                      it. No cell survives, the read completes at once, the cell is accepted after the sweep
                                      and leaves, ``BUF_USED`` zero.
``group_rewrite`` S L                 A group rewritten while its cells wait on stalled outputs and more arrive. Cells
                                      before the write leave on the old bitmap, later ones on the new.
``disable_mid_rx`` S L                A unicast and a multicast cell held 200 slots in mid-cell while their output is
                                      disabled. The unicast cell is dropped, the multicast cell leaves on its other output
                                      only, later cells reach both, ``BUF_USED`` zero.
``multicast_same_slot`` S L           A lone fanout-2 cell with both sinks ready. Both copies start in the same cycle.
``buffer_full`` S                     One input floods a stalled output with class 0. ``BUF_USED`` at the class limit,
                                      admitted cells between the limit and the limit plus E + L + 2, a class 1 cell within
                                      its reserve admitted.
``target_uniform95`` S                Bernoulli unicast at 95% load over 50,000 slots. No drop, every VOQ under 64 cells at
                                      the end.
``flush_unicast`` S                   40 cells per input for a stalled output, disabled as its port starts and enabled
                                      again. ``FLUSH_BUSY``, ``OUT_ACTIVE``, ``STATUS[2]`` and ``INT_STATUS[4]``,
                                      ``BUF_USED`` zero, later cells leave.
``flush_multicast_partial`` S         Fanout-2 cells, one output stalled until the other is served, then flushed.
                                      ``BUF_USED`` zero, so every partly served cell is freed.
``flush_same_slot`` S                 120 fanout-2 cells per input on two stalled outputs, service of one starting in the
                                      slot in which the other's flush starts. ``BUF_USED`` zero, then C + 64 cells per input
                                      leave intact, which fails if a pointer was freed twice.
``flush_group_rewrite`` S             A group rewritten while copies wait on two stalled outputs, one then flushed. Old
                                      cells on the old kept output only, new cells on the new one.
``flush_reenable`` S                  A backlogged output disabled and enabled two slots later, then disabled, enabled and
                                      disabled during one flush. ``OUT_ACTIVE`` low while ``FLUSH_BUSY`` is high, ``irq``
                                      two cycles after the slot start at which ``FLUSH_BUSY`` falls, both low for six slots
                                      after the clear, every cell freed once.
``flush_fenced`` S                    A double-bit count error at one input with cells for a stalled output, which is then
                                      flushed and enabled. ``FENCED``, ``ECC_FIRST``, ``irq``, the fenced ``BUF_USED``
                                      frozen and its queue never served, the flush ends, recovery after reset.
``flush_tx_stalled`` S                Two outputs disabled, one stalled mid-cell and one on its first beat, both stalled for
                                      100 slots after the flush. The flush ends while both stall, the held cells finish
                                      whole before later cells.
``flush_mask_enqueue`` S              Eight disables at every phase with cells ending back to back. ``FLUSH_BUSY`` low after
                                      the flush, no buffer leaks.
``flush_enqueue_edge`` S              ``CTRL.APPLY`` in every phase of a slot, cells ending in every cycle of the four slots
                                      before a disable and before the following enable. ``CTRL.APPLY`` reads 1 up to the
                                      next slot start, a cell ending one slot before the disable is dropped and three or
                                      more before is queued (the reverse for the enable), every cell in its enqueue slot.
``flush_random`` S                    ON-OFF traffic with 30% multicast, twelve random sets of outputs taken down and up.
                                      Counters, drained state, a probe cell through every port.
``flow_lossy_lossless`` S L           Class 7 floods output 0 beside lossless class 3 at ``ALPHA`` 0 and 5% load, the line
                                      card acting after 8 slots, 3,000 slots. Every lossless cell leaves, ``xoff`` rose,
                                      lossy cells dropped.
``flow_drain_xon`` S L                Class 3 paused under the flood with ``ALPHA`` 15 and ``XON_HYST`` 100, ``LOSSLESS[3]``
                                      cleared and set again, then released. ``xoff`` falls and rises in phase 3 of the slot
                                      of each copy and falls once the class drains.
``flow_fanout8`` S L                  A lossless fanout-8 class at its limit, then a cell from a line card that misses the
                                      pause. ``BUF_USED`` at the limit, one headroom cell, which leaves on all eight
                                      outputs.
``flow_alpha`` S L                    A lossy and then the lossless class at ``ALPHA`` 0 and 15 on a stalled output. Lossy
                                      ``BUF_USED`` exactly at the limit, lossless within its headroom of it, no loss.
``target_lossless`` S L               The flood for 10,000 slots, class 3 at ``ALPHA`` 2 and 10% load to random outputs (S),
                                      ``ALPHA`` 0 and 2% to output 0 (L), ``xoff`` acted on after 12 slots. No lossless cell
                                      lost, ``xoff`` rose, lossy cells dropped, which the next five cases also check.
``flow_reaction_max`` S L             The flood with class 3 at ``ALPHA`` 15 and the longest reaction that ``HEADROOM``
                                      covers (127 cycles), 30% load for 6,000 slots (S), 15% for 3,000 slots with a 256-cell
                                      pool (L).
``flow_reaction_alpha6`` S            The same at the reset ``ALPHA`` 6.
``target_lossless_reset`` S L         ``target_lossless`` with every register at reset apart from ``LOSSLESS``.
``target_lossless_paused_reset`` S L  The same with class 3 for output 0 at 30% (S) and 15% (L).
``flow_reaction_max_reset`` L         ``flow_reaction_max_large`` at the reset registers apart from ``LOSSLESS`` (pool of
                                      1,760 cells), 6,000 slots.
``flow_xoff_lone`` S L                ``flow_reaction_max`` with input 1 sending class 3 alone. ``xoff`` high whenever the
                                      limit is certainly reached.
``flow_xoff_shared`` S L              Input 0 floods class 7 (``ALPHA`` 15) and sends class 3 (``ALPHA`` 6) for 600 slots
                                      behind egress buffers full of input 1's cells, with a pool of 192 (S) or 256 (L)
                                      cells, then frees them one at a time. The exact-count ``xoff`` and ``BUF_USED``
                                      checks, ``xoff`` high while a headroom cell is held, the fall within two slots of the
                                      free that the rules name.
``flow_xoff_both`` S L                The same with ``XON_HYST`` 0, a class 7 admission that brings class 3 to its limit and
                                      XON point at once, then 6 headroom cells. ``xoff`` rises at that admission, stays high
                                      at the limit and XON point after the headroom drains, falls after the next free.
``flow_fenced`` S L                   Classes 3 (paused behind a stalled output) and 5 lossless on input 1, a double-bit
                                      error in its reference counts found by the first service of a fanout-2 cell,
                                      ``LOSSLESS`` applied as 0x48, 0, 0x80 and 0x28 while fenced, then reset. ``FENCED``
                                      read back to back from the injection, ``xoff[1]`` equal to the active lossless marks
                                      from the first read that names the input, low after reset.
``counters_mixed`` S                  Mixed traffic with 5% malformed cells, an output stalled 400 slots, a flush. Every
                                      counter, ``INT_STATUS``, ``irq``, ``irq`` low after W1C.
``counters_full_load`` S L            The same with a cell on every input in every slot. Every counter exact or within
                                      bounds.
``stat_read`` S L                     Served counters read under traffic, ``STAT_SELECT`` changed between ``STAT_LOW`` and
                                      ``STAT_HIGH``, ``STAT_CLEAR`` twice with a read during it. Each read between the
                                      events of 16 slots before and up to it, the read during the clear the old count or
                                      zero, done within 72 cycles.
``stat_clear_traffic`` S L            Three rounds of ``STAT_CLEAR`` under traffic with one cell in twenty malformed, a
                                      served counter read at once, 60 more slots. The read the old count or a restarted one,
                                      every counter with the clear at its write, a round with too few events around it
                                      fails.
``ecc_double_freelist`` S             A double-bit error in the free list of one input brought to a read, and the same in
                                      the reference counts (``ecc_double_refcount``, S L) and the next pointers
                                      (``ecc_double_nextptr``, S). ``FENCED``, ``ECC_FIRST`` (address below C), ``irq``,
                                      later cells dropped and counted, ``BUF_USED`` frozen, recovery after reset.
``ecc_single`` S L                    One single-bit error per memory brought to a read (three rounds S, two L), then three
                                      flips whose words are never read. Counters and ``ECC_CORRECTED`` equal to the read
                                      flips, no fence or loss, ``irq`` at t + 4 for a free-list word (t the first beat of
                                      the C-th cell after the injection), ``ECC_CORRECTED`` at t + 5 without and t + 6 with
                                      the word, unchanged by ``STAT_CLEAR``.
``ecc_same_cycle`` S L                A single-bit free-list word and a double-bit count of input 1 read in one cycle, then
                                      a double-bit free-list word beside a single-bit and a double-bit count. Bit 1 without
                                      bit 0 at t + 4, ``irq`` from bit 0 at t + 5, ``FENCED`` and ``ECC_FIRST``, both
                                      memories counted where both are double-bit, failure when the errors never meet.
``ecc_inject_twice`` S L              Two ``ERR_INJECT`` writes to one free list before the flip is used, in both orders of
                                      kind. One flip of the later kind each time, with ``irq``, ``FENCED``, ``ECC_FIRST``
                                      and ``ECC_CORRECTED`` in the cycles it gives.
``ecc_first_two`` S L                 Double-bit free-list words at inputs 2 and N - 3 taken in the same slot-start cycle.
                                      ``FENCED`` naming both at t + 5, ``irq`` at t + 5, ``ECC_FIRST`` giving input 2 at
                                      position 5.
``registers_shadow`` S L              ``BUF_USED`` after a first beat, the tier and turn rounds of Egress order, refused
                                      accesses, writes during a pending apply, tiers, quanta, rate and age changed under
                                      traffic, injections naming memory 3 or input N + 1, double-bit errors at three inputs.
                                      ``BUF_USED`` 0 then 1, orders 0134 and 62, refusals change nothing, input 1 never
                                      fenced, each error in ``FENCED`` and its own memory's counter, ``ECC_FIRST`` at the
                                      first.
``shadow_twice`` S L                  Two ``OUT_ENABLE`` writes before one apply, then swapped tiers overwritten before the
                                      apply. ``OUT_ACTIVE`` as the later write, class 7 cells before class 0.
``apply_pending`` S L                 ``CTRL.APPLY`` written again before its copy, and an ``OUT_ENABLE`` write with
                                      ``pready`` in or after the slot-start cycle of the copy. ``CTRL.APPLY``, ``STATUS[1]``
                                      and ``OUT_ACTIVE`` as the one copy left them.
``drr_apply`` S L                     New quanta of classes 0 and 1 applied one to three cells into a turn, in three plans
                                      of four rounds. The order of a round robin reference with the old quanta up to the
                                      turn of the copy and the new ones after, deficits kept.
``apply_slot_start`` S L              ``CTRL.APPLY`` in a slot-start cycle t with swapped tiers and a disable, then writes
                                      and reads on both sides of copy cycle c. The copy at t + S, registers old in c - 1 and
                                      new in c (``FLUSH_BUSY`` in c + 1), a write in c waits for the next apply, a
                                      lossless-rule write refused in c - 1 and accepted in c.
``clip_cells`` S                      ``RESERVED_MIN[1]``, ``HEADROOM[3]`` and ``XON_HYST`` above 2C - 1. ``BUF_USED`` equal
                                      to C, ``xoff`` falls at the XON point with the hysteresis taken as 2C - 1.
``int_clear_race`` S L                A clear of ``INT_STATUS[2]`` or ``[3]`` with ``pready`` one cycle before, in, or after
                                      the setting event. The bit kept exactly when ``pready`` was no later than the event,
                                      and ``irq`` with it.
``int_cycle`` S L                     Refused lossless cells and free-list errors with ``INT_STATUS`` or ``FENCED`` read one
                                      cycle before and in the expected cycle. ``irq`` and the read set exactly from t + 5
                                      (bits 3 and 0) or t + 4 (bit 1), ``ECC_FIRST`` valid.
``egress_tier_stall`` S L             A class 0 cell presented on stalled output 3, another class 0 and three class 7 cells
                                      behind it. The class 7 cells leave before the second class 0 cell.
``tier_arrival_ready`` S L            A class 7 cell arriving at every phase of a draining class 0 backlog. Back to back,
                                      class 7 ahead of every class 0 cell not yet presented 3 cycles after it arrived.
``tier_apply_ready`` S L              The reset tiers applied at every offset around a class 0 boundary. Back to back, old
                                      tiers only up to two cycles after the copy.
``reset_flush_xoff`` S L              Reset while a flush runs and ``xoff`` is high. Reset values, ``xoff`` low, counters
                                      zero, cells flow after the sweep.
``unicast_short`` L                   300 slots of unicast at load 0.6. The scoreboard.
``mark_ramp`` S L                     90% load, 80% of cells ECT and 5% with CE already set, class 0 marked with
                                      ``MARK_MIN`` 1, span 2. Required, forbidden and ramp-fraction checks.
``mark_fan_in`` L                     31 inputs into one output at load 0.97 with marking on. Each input's marked
                                      fraction beside its share.
``mark_egress_stall`` S L             An output stalled for 150 slots with ``EGRESS_MARK`` 12, then drained, then a ramp
                                      at load 0.3. A copy required and one forbidden by the egress rule, the ramp fraction.
``mark_lossless_flood`` S L           The lossless flood of ``flow_flood`` with ECT set and ``MARK_MIN`` 4,095. Every copy
                                      of the paused class that leaves while ``xoff`` is high is marked.
``mark_multicast`` S L                Multicast at 0.25 beside unicast at 0.85, copies of one cell meeting different queue
                                      lengths. Each copy judged on its own queue.
``mark_apply`` S L                    Six applies of ``MARK_ENABLE`` and ``EGRESS_MARK`` under traffic at 0.85. Old or new
                                      values around each copy, counter set 8.
``mark_flush_fence`` S L              A flush and a double-bit fence while marking runs. Discarded and flushed copies
                                      never counted as marked.
``mark_registers`` S                  Reset values and read-back of the marking registers, clipping in the active set,
                                      counter set 8 selection.
``mark_timing`` S L                   Load 0.3, the earliest presentation of each copy against the timing rules.
``mark_random`` S L                   Isolated copies with a one-slot window, each mark against the model's generator.
``mark_closed_loop`` S                20,000 slots in which each input halves its offered rate on every marked copy seen at
                                      its output and raises it by 0.0003 per slot otherwise, ``MARK_MIN`` 8, span 3,
                                      PEXP 2. No drop, the longest VOQ reported (``make test-top-long``).
====================================  ======================================================================================

Fair sharing
~~~~~~~~~~~~

The ``share`` scenario (``target_share31_large``,
``share31_periodic_large``, ``share7_small``, ``share7_periodic_small``,
``share7_nodrop_small``) sends class 0 unicast cells from every input except
input 0 to output 0. A warm-up of ``warmup`` slots at ``warmup_load`` cells
per slot per input builds a backlog, and ``slots`` measured slots then run
at ``load``, Bernoulli or, with ``arrivals=periodic``, one cell every
1/``load`` slots with the inputs' phases spread over the period. ``rate_k``
and ``ceiling`` set k and w in ``RATE_CFG`` by a read-modify-write and an
apply, and the reset value (k = 12, w = 8) is kept without them. With
``drop_free=1`` the test fails when any input drops a cell, which holds
every queue past the ceiling without drops so that the keys tie, as in
``target_share31_large`` and ``share7_nodrop_small``. A cell counts for its
input when its first beat leaves output 0 inside the window, and each share
must lie within 5% of 1/(N-1).

Every input must be provably backlogged through the window. Its admitted
cells less its cells started on output 0 count every cell queued, waiting to
be queued (one) or dequeued and not yet transmitted (at most E + L), and the
test fails when that count less E + L + 2 falls below one in any slot of the
window, or when output 0 carries fewer cells than 98% of the slots.

``share_weighted`` (``target_share124_large``,
``target_share124_k12_large``, ``share124_k12_age_max_large`` with
``AGE_LIMIT`` 65535, ``share124_small`` and ``share124_k12_small``) assigns
the inputs in turn to groups offering 0.25, 0.5 and 1.0 cells per slot
(design review case R2) through warm-up and window alike. Every queue fills
to its class limit and drops, and a dropping queue is ranked by drop backlog
over rate, which settles with the time constant 2^k slots from its first
drop. The test fails unless every input, by the first drop in its records,
was dropping at least 4 x 2^k slots (``settle``) before the window, by when
the backlog is within 2% of its level. Each share must be within 10% of the
input's offered rate over the sum of the offered rates.

Every share case also prints, unjudged, the worst error over the first
10,000 slots after every input became backlogged from an empty switch
(``from_empty``), an input counting from the slot after the first one that
ends with more than E + L + 2 cells, and fails only when that error cannot
be formed.

Starvation guard
~~~~~~~~~~~~~~~~

The ``starvation`` scenario (``starvation_output`` and ``starvation_class``
in both builds) puts probe class 2 at tier 0, load class 5 at tier 7 and the
others at tier 3, with ``AGE_LIMIT`` 300. Inputs 1 to min(N-1, 15) send
class 5 cells to output 0 at 1.3 cells per slot in total, and after 200
slots input 0 sends a class 2 probe, three in all, each 20 slots after the
previous one left. In ``output`` mode the probe input sends nothing else and
the departure is seen when ``BUF_USED[0]``, read every slot, reads zero. In
``class`` mode the probe input also sends class 5 at 0.5 cells per slot, so
the probe shares its VOQ with the higher tier, and the departure is its
first beat on ``tx_tdata[0]``. A round fails when the probe leaves later
than ``AGE_LIMIT`` + 80 slots after it reached the head, when output 0 was
busy in fewer than 95% of the slots it waited, or when it left before
waiting ``AGE_LIMIT`` slots. The first probe meets a queue that has stood
empty for longer than ``AGE_LIMIT``, and its early departure is a note
unless ``idle_rule=1`` (``age_idle_queue_small``).

Aged heads
~~~~~~~~~~

``age_claim`` (``age_claim_l1``) and ``age_accept`` (``age_accept_l2``, and
``age_bind_voq`` with ``mode=voq``), each in both builds, write
``AGE_LIMIT`` 150 (bound 230 slots) and keep the reset tiers. A busy input
sends one class 6 cell per slot to its output for the whole test, after
input 4 first took that output with 200 class 7 cells at line rate, so the
busy input holds about 200 cells while the egress buffer holds no backlog
and every slot that the output loses shows as a gap at its port. In
``age_claim`` (busy input 5, output 0) a rate floor of 0x1000 and a ceiling
exponent of 0 give every class 0 queue the same key, and inputs 1 and 2 send
a class 0 cell to output 0 in the same cycle, input 2 one more behind it.
Both heads age in the same slot with equal keys, so either order is
accepted, but the second must start one slot after the first. In
``age_accept`` input 3 is busy for output 6 and sends five class 0 cells to
output 5 (``mode=output``) or 6 (``mode=voq``), each of which can only leave
on its own age. With ``mode=output`` output 6 may go at most one slot
without a cell within 30 slots of each departure. With ``mode=voq`` every
engine holds VOQ (3, 6) matched, and a class 0 cell must not follow the head
ahead of it on that head's age, because the class served by a commit is
ranked without its age. A head must leave after ``AGE_LIMIT`` slots and
within ``AGE_LIMIT`` + 80 slots of reaching the head, the wait of a cell
behind another measured between the two departures.

Multicast latency
~~~~~~~~~~~~~~~~~

The ``latency`` scenario (``target_mcast_latency_small``) writes 64 groups
of fanout 2 to 8 drawn on the seed and sends Bernoulli traffic of every
class, 25% of it multicast, at a rate per input that gives a mean output
load of 0.8. After 1,000 slots of warm-up, 20,000 slots are measured. The
latency runs from the first beat in to the first beat of the last copy out.
The 99th percentile of class 7 must be under 40 slots over at least 1,000
cells, each reaching all of its outputs.

Flow control
~~~~~~~~~~~~

The ``flow_flood`` scenario marks class 3 lossless and floods output 0 from
every input with lossy class 7. Each slot every line card tops its queue up
to two class 7 cells and adds a class 3 cell with probability
``lossless_load`` (0.2) for output 0, or for a random output with
``lossless_dest=uniform``. Class 3 is then served only by the starvation
guard, so it backs up to its limit and ``xoff`` rises. After ``slots``
(3,000) slots the waiting flood cells are withdrawn, and the switch drains
once every class 3 cell has started. The line card acts on ``xoff`` after
``delay_cycles`` (8S), ``ALPHA`` of classes 3 and 7 is ``alpha_lossless``
and ``alpha_lossy`` (6), ``HEADROOM[3]`` is ``headroom`` (C/64), ``pool``
sets the shared pool through ``RESERVED_MIN`` of the six idle classes, and
``lone_input`` sends class 3 and no flood cells. The test fails when a class
3 cell does not leave, when its ``xoff`` never rose, when the flood lost
nothing, and on any other error. Its ``RESULT`` line gives the class 3 cells
offered and lost, the flood cells offered and dropped, the input slots that
began with ``xoff`` high, the rises and the longest pause of one input.

A headroom of h cells covers a line card that starts no cell of a paused
class from R cycles after ``xoff`` rises, for R up to (h + 1) x S - 4. The
line card reads ``xoff`` one cycle after the port, so ``delay_cycles=127``
is R = 128, the limit for the reset ``HEADROOM`` in the large build (32
cells, slots of 4 cycles) and 4 cycles inside the limit of 132 in the small
build (16 cells, slots of 8). At ``ALPHA`` 15 the lossless limit moves by
512 cells per cell of free pool, so every freed flood cell raises it and
every cell in flight goes to the headroom. At ``ALPHA`` 6 on both classes
the lossless class reaches its limit only near a third of the pool (about
587 cells in the large build), so the large reaction case at the reset
settings runs 6,000 slots. A large case that sets a pool uses 256 cells,
because at the reset pool class 3 would hold about 1,750 cells per input and
the drain would take about 60,000 slots.

Unit testbenches
----------------

The unit testbenches are SystemVerilog modules verilated with ``--assert``
and the unit's bound checkers. Each runs directed cases and then random
traffic against a reference written from the specification.

==================  ==============================================================================================
target              builds, runs and checks
==================  ==============================================================================================
``test-admission``  Large and formal builds, seeds 1 and 2. Every admission decision against the Admission rules
                    on the model counts, with and without the frees of the last ``RuleLag`` cycles and under both
                    configurations after a change, every rule at its edges, the admitted count, ``xoff`` rise and
                    XON point of one class filling and draining against closed forms, ``xoff`` within one slot and
                    three cycles of the counts and in the cycle after an admission that reaches a limit, merged
                    service and flush decrements of one cell freed once, every freed pointer handed out again, single and double
                    errors of each memory with the fence and its record, ``xoff`` on a fenced input against the
                    lossless marks, reset in mid-operation. Discards in random traffic, also beside a release and
                    a count free, taken off ``BUF_USED`` in the next cycle and off the decision of a request
                    ``DiscardSeen`` (4) or more cycles later but not of one sooner, their pointers pushed once and
                    not handed out within S + 3 cycles, in a full buffer a request S + 3 cycles after a discard
                    admitted and one S + 2 cycles after it refused, and a discard on a fenced input that changes
                    nothing.
``test-voq``        Small and large builds, seeds 1 and 2, 3,000 slots. The queue order of every output and class
                    against a FIFO reference, the class bind among exactly non-empty classes with the served class
                    ranked without its age bit, enqueue and dequeue of one list in one slot, the flush walk of
                    unicast and multicast lists, also in the slot in which the same cell is served, corrected and
                    uncorrectable next-pointer words with the fence, and random traffic in epochs of filling and
                    draining. Every input-side mark against the Input-side mark rule, and the marks drawn at a
                    chance of 1/16 against independence, for one output in consecutive slots and for two outputs
                    in one slot.
``test-ingress``    Small, large and formal builds, seeds 1 and 2, 2,000 cells. Header decode and the reference
                    CRC, every malformation kind (a body error sometimes stacked on a header error), the enqueue
                    slot and its output mask, the elastic buffer and the cell beats at the crossbar, ``rx_tready``
                    after reset and the sweep, resets inside a cell. Every admitted cell of the four kinds found
                    after its header is discarded on the allocation link exactly in cycle max(t + 2, a + 5) with
                    its pointer and class and sends no enqueue request, with at least five discards of each kind
                    and of each bound. Its pointer returns to the bench's pool S + 5 cycles after the discard,
                    the earliest answer of admission, so that ``a_reuse_after_writes`` meets its margin.
``test-egress``     Large and formal builds, the egress unit and the register block in one model. Egress order
                    against a strict-priority and deficit round robin reference in stalled and running rounds, the
                    flush of a stalled or running port, tier races at every offset around a presentation and an
                    apply. For the register block every register and its reset value, refusals, the reserve rule
                    at every offset from an apply, the group table sweep, error records, every interrupt source
                    beside a clear, every counter under random and full traffic, 48-bit wrap and the high-word
                    latch, the clear sweep, ``ECC_CORRECTED`` saturation and reset with ``irq`` high.
``test-weight``     Large and formal builds. The weight generator, replicator and group table of one input (Weight
                    bench).
``test-sched``      Small and large builds. ``mv_sched_tb_top`` holds ``mv_slot_timer`` and ``mv_scheduler`` with
                    every interface signal on a flat port, and a C++ harness drives every input in every cycle and
                    compares the results in every slot with a cycle-exact model written from the Scheduler and
                    Slot timing sections of the microarchitecture document. Its directed tests, the share tests
                    with keys that follow the weight rules, and the matched-weight target (10,000 random key
                    matrices against the maximum-weight matching of ``scipy.optimize.linear_sum_assignment``) are
                    described in ``doc/verification_scheduler.rst``.
==================  ==============================================================================================

Weight bench
~~~~~~~~~~~~

The expected keys of ``make test-weight`` come from the rate and backlog
recurrences and the lag bounds of Class-queue weights (section Lag and
tolerance), never from the design. A case can be run alone with
``+only=NAME`` (the task name without ``test_``).

=====================================  ====================================================================================
case                                   checks
=====================================  ====================================================================================
``group_table``                        Sweep, writes, lookups at full rate on every lane, register reads.
``replicator``                         Masking by the enables of the enqueue slot, admit, drop and the release of a cell
                                       whose masked set is empty.
``lanes``, ``broadcast``               One lane per eight outputs, line-rate broadcast against the per-slot rate
                                       recurrence, the tier field of every class key.
``floor``, ``ceiling``                 Keys that follow the rate alone with the ceiling out of reach, a queue without
                                       arrivals at the floor, keys below, at and above the ceiling, exact ties of queues
                                       past the ceiling without drops, and the drop backlog added after the cap.
``age``, ``age_sweep``, ``age_clear``  The age override after a short and the longest limit, held across the slot count
                                       wrap, its lag over every refresh alignment with or without a visit just before the
                                       limit, and its clearing in the cycle after a head change, also with a visit in
                                       flight.
``decay``, ``bias``, ``climb``         Rate decay over varied visit intervals, the estimator against the per-slot model for
                                       Bernoulli and periodic arrivals, and a rate climbing towards one cell per slot,
                                       every state write against the model at its stamp.
``served_first``                       A served queue visited in the first phase 1 after its head change while every queue
                                       of the lane has pending arrivals.
``served_first_backlog``               As ``served_first``.
``rotation_passes_in_flight``          An arrival during a visit in flight still reaches the key within the lag bound.
``visit_at_enqueue``                   A visit at or after the enqueue phase takes the arrival of its slot.
``scan_order``                         Every visit against the lane model, and every dropped arrival in its key within the
                                       event lag (37 slots large, 8 formal).
``drop_behind_rotation``               The placement of one dropped arrival with the longest lag, searched on the model,
                                       shows in the slot that the model gives.
``visit_order``                        Two queues that drop in the same cycle are visited in rotating order.
``arrival_after_reset``                Every state write of class 0 of every output after a reset follows the recurrence at
                                       its stamp, within the event lag.
=====================================  ====================================================================================

A model of the first lane gives the visit of every cycle from the rules of
Class-queue weights, which ``scan_order`` and ``drop_behind_rotation``
compare with the lane's state writes eight cycles after each visit. In
``scan_order`` 16 queues around one queue get a head change in every slot
and every other queue one dropped arrival. ``drop_behind_rotation`` keeps
the rotation advancing S - 2 queues a slot, as the event lag assumes, and
searches every queue of the lane, the drop slots of one refresh period, a
head change of the measured queue one or two slots before its drop or none,
and one slot without head changes around the drop or none. ``visit_order``
runs at four positions, each refreshing in the drop slot 8 entries from both
queues and 8 past the queue ahead, so that a moved rotating position shows
the queue behind first. The visit bound proof (Formal verification, Weight
lane) makes 37 and 8 slots upper bounds.

Every case runs with ``rtl/weight/mv_weight_lag_checker.sv`` bound to each
lane, which asserts the arrival phase, the visit bound (33 slots large, 6
formal) and the invariant of the formal proof. A lane whose rotation moves
two entries past each queue it visits, built without ``mv_weight_checker``,
stopped ``scan_order`` of the formal build on the rotation progress
assertion. The first arrival may come in the ``PhEnqueue`` cycle of the
first slot that starts S + 7 cycles or more after the group-table sweep
ends, where a case run alone starts, and the bench fails on any earlier one.
With ``+from_reset`` a case starts at once, and ``served_first_backlog``
then stops on the checker's span assertion, because its arrivals come while
the state memory is cleared, which the specification leaves undefined.

Cover points
------------

Each point is a cover property in a bound checker module (a label starting
with ``c_``) or, where only the ports show it, a counter of the top-level
harness (``Env::register_covers``) written into the same coverage data.
Verilator adds the counts of a cover property over every instance of its
module, so a point is hit when any input or output reaches it.
``dv/coverage/cover_points.tsv`` lists the 54 points that ``make coverage``
requires. The first five are the corner cases of the requirements.

==========  ============================================  ======================================================================
place       cover point                                   counted when
==========  ============================================  ======================================================================
admission   ``c_flush_partly_served``                     A flush decrement reaches a cell that has had a service decrement
                                                          since it was queued.
scheduler   ``c_one_cell_reserved``                       An engine takes its snapshot while a VOQ holds one cell, outside the
                                                          commit of the slot, that an engine in flight has reserved.
harness     ``c_group_rewrite_waiting``                   A ``GROUP_DATA`` write completes while a copy of a multicast cell of
                                                          the group, whose first beat came S + 4 cycles or more earlier, is
                                                          known to be queued.
admission   ``c_fanout8_at_limit_xoff``                   A cell admitted into the headroom while its class's ``xoff`` is high
                                                          is queued with a reference count of 8.
weight      ``c_zero_rate_floor``                         A key is formed with a zero rate estimate and a non-zero
                                                          ``RATE_FLOOR``.
harness     ``c_malformed_<kind>``, 8 points              The first beat of a malformed cell of that kind is accepted.
harness     ``c_single_beat_then_good``                   A good cell starts S cycles after the first beat of a one-beat frame.
egress      ``c_tx_stall_three``                          A transmit beat waits three cycles or more for ``tx_tready``.
admission   ``c_drop_at_limit``                           A lossy cell is dropped above its reserved minimum and its dynamic
                                                          threshold.
replicator  ``c_multicast_empty_set``                     A cell with two or more destinations, none in service in its enqueue
                                                          slot, is released.
harness     ``c_reset_in_rx_cell``,                       Reset in a partly transferred receive or transmit cell.
            ``c_reset_in_tx_cell``
registers   ``c_access_after_reset``,                     ``psel`` high in the first cycle after reset, and a ``GROUP_DATA``
            ``c_group_data_sweep_wait``                   access waiting for the sweep.
harness     ``c_enable_during_flush``                     An apply returns an output to service before its flush was seen to
                                                          end.
VOQ         ``c_flush_fenced_cells``                      An output is flushed while a fenced input holds cells for it.
egress      ``c_flush_cell_half_sent``,                   A flush starts with a cell presented and partly taken, or presented
            ``c_flush_first_beat_held``                   with its first beat not yet taken.
harness     ``c_disable_apply_phase<p>``, 8 points        An apply that takes an output out of service completes in phase p.
replicator  ``c_enqueue_output_left``,                    A cell is enqueued in the first slot after a destination left or
            ``c_enqueue_output_joined``                   returned to service.
admission   ``c_xoff_rise``, ``c_xon_half_reserve``       ``xoff`` rises, and falls on the half-reserve term of the XON point
                                                          with the hysteresis margin not met.
harness     ``c_xoff_at_limit_checked``                   The model checks ``xoff`` high with the class certainly at its limit.
admission   ``c_fence_paused_and_running``,               An input is fenced with one lossless class paused and another not, and
            ``c_lossless_change_fenced``                  the active ``LOSSLESS`` marks change while it is fenced.
admission   ``c_headroom_charge``, ``c_headroom_full``    A lossless cell is charged to the headroom, and a class has its whole
                                                          ``HEADROOM`` charged.
admission   ``c_limit_alpha0``, ``c_limit_alpha15``       A cell arrives at its class limit under ``ALPHA`` 0 or 15.
admission   ``c_dbe_free_list``, ``c_dbe_refcount``,      An uncorrectable error is recorded in that memory, and two memories of
            ``c_dbe_next_ptr``, ``c_dbe_two_memories``    one input find one in the same cycle.
registers   ``c_refused_quantum``, ``c_refused_apply``    A ``DRR_QUANTUM`` write or an apply is refused with ``pslverr``.
harness     ``c_reset_flush_xoff``                        Reset while a flush runs and ``xoff`` is high.
ingress     ``c_discard_at_end``,                         An admitted malformed cell is discarded at its last beat, at its
            ``c_discard_at_answer``,                      allocation answer, or at both in one cycle.
            ``c_discard_same_cycle``
==========  ============================================  ======================================================================

Coverage
--------

Coverage is collected from the run of ``make test`` itself. Every model that
it builds, apart from the large top-level model, is verilated with
``--coverage-line`` and ``--coverage-user`` and writes its own data file
into ``build/coverage/data``. The counted runs are the five unit
testbenches, every scheduler test on both builds (listed tests included) and
the target run, and every small-build case. ``make coverage`` runs
``make coverage-report`` after ``make test``, which merges the data with
``verilator_coverage`` and runs ``dv/coverage/report.py``. The report gives
line and branch coverage per unit (folder of ``rtl/``) and in total, with
and without exclusions, every miss (also in ``build/coverage/misses.txt``)
and every cover point with the runs that hit it. It fails under 90% lines or
branches (``COVERAGE_MIN``), on a missed or absent cover point, on missing
or unreadable data and on a failed merge.

Verilator counts procedural blocks and decision arms, also an ``else`` that
is not written. A line counts once per file over all builds and instances,
and an arm once per file, line and column. A continuous assignment has no
line point, and only its conditional operators are counted. Generate
branches count where a build elaborates them. Checkers, testbenches,
hierarchical-block wrappers and the ``if`` and ``pkg`` folders (such as the
header CRC) are not counted.

``dv/coverage/exclusions.tsv`` gives each excluded region by file, written
line, the text of its first and last lines and a reason. The region is found
by its text, so an edit above it leaves the row valid, and a row without a
reason or whose text matches nothing fails the report. The reasons are of
three kinds:

* Constant functions that fill a parameter table at elaboration and never
  run in simulation (``step_values`` of the weight decay and log units).
* Arms that end in ``return`` (the constant tables ``exp_table``,
  ``shift_table``, ``recip_table`` and ``log_table`` of the weight
  generator, ``count_up`` of the weight lane and ``pick`` of the scheduler's
  maximum arbiter), which Verilator 5.052 never counts although they run,
  so which table entries were read is not measured.
* The ``default`` arm of the register block's state machine, which only the
  three unused state encodings reach.

Mutants
-------

``dv/mutants/table.tsv`` holds deliberate one-line faults, each with its
unit, kind (control or data), file and line, old and new text and the test
that must catch it. ``dv/mutants/draw.py`` draws lines with ``shuf`` on a
fixed seed from the unit folders, skipping checkers, declarations and
comments, half of them control lines, and gives each the first operator of a
fixed list that applies (``--since REV`` draws from changed lines only). A
row leaves the table only when its line is gone or it does not build, and a
moved line is found again by its text nearest to the line it was drawn from.

``make mutants`` runs ``dv/mutants/run.py``, two rows at a time
(``MUTANT_JOBS``). Every row is applied to its own copy of the repository
and runs the stages of its test (one build and seed, or one build and test,
formal build first, then small and large) until one fails. That stage is
then run once on an unmutated copy, and the row counts as killed only when
the design passes it. A row that does not build, times out (an hour,
``--timeout``), lost its line or whose stage fails on the design is a
failure of the run. A survivor listed in ``dv/mutants/equivalent.tsv`` is
proved first and counts as equivalent only when its proof passes. At most
two survivors can be waived in ``dv/mutants/waivers.tsv`` with a reason,
and any other survivor fails the target.

A row of ``dv/mutants/equivalent.tsv`` names its method and either the
modules kept as black boxes or the tasks of a SymbiYosys file. With
``equiv`` and ``eqy`` both sides are read with ``read_slang`` from
``rtl/sources.f`` with ``MV_BUILD_FORMAL``, flattened, and their memories
mapped to registers, and the black boxes become one cell whose inputs are
proved equal. ``equiv`` matches the signals of the two sides by name, merges
identical cells (registers excepted) and proves every pair with
``equiv_simple -undef -short -seq 2`` and ``equiv_status -assert``. Every
register of the mutant is proved from its inputs, so the result holds at
every cycle from any state in which the matched registers are equal, reset
included, and the mutant refines the design. The same script proved none of
the killed rows M28, M31, M34, M40, M45 and M49. ``eqy`` uses strategy
``sat`` at depth 5. ``sby`` runs the named tasks on the mutated copy.

M38 stays on eqy. It sets ``rd_first_q`` in reset, but the register is read
only while ``rd_pending_q`` is set and both are loaded by a read, so the
outputs never differ although the register does. M44 writes one entry past
the end of the age and tier pipelines, which the language ignores. M42 makes
the ingress retirement readiness ``decided && mapped || ended && drained``,
which eqy cannot prove because ``retire_ready`` itself differs for free
register values. The ``prove`` task of ``formal/mv_ingress.sby`` on the
mutated copy proves it, showing that ``retire`` equals ``retire_due`` and
the readiness rule as the design writes it (``a_retire_as_designed``) in
every reachable state under the timing of the admission and lookup answers,
so the copy retires in the same cycles. Only a lookup answered later than
``GroupLookupMaxLatency``, which the interface does not allow, could tell
the two apart.

M72, M74 and M83 run a loop one pass past the end of its array. The extra
pass writes only ``out_q[3]``, ``lossy_reached[8]`` or ``arrive_offset[3]``,
which do not exist, and equiv proves the three units unchanged. M73 resets ``net_1_q`` to 1. The flag is
read only by the lossy limit, which is held at zero until both limit stages
are filled two cycles after reset, and by then the flag has been loaded from
``charge_net`` twice. Equiv cannot show this because it proves the register
from its inputs alone, where the reset values differ. The ``prove`` task of
``formal/mv_admission_limit.sby`` runs the unit with every input free and
reset at any cycle, and asserts that the two flags hold the net charges of
the two cycles before whenever ``filled_b_q`` is set
(``a_late_charges``).

Checks against planted faults
-----------------------------

Each fault below was planted in a scratch copy of the repository, never in
its design or testbench, and the case named failed on that copy with the
message given after the fault. A fault in the RTL changes the design. A
fault in the testbench or model view changes what the harness sees of the
design (or takes a write to have done), so that the case meets the port
behaviour of a design that breaks the rule named.

============================  ========================================================================================
case                          fault, then the failing message
============================  ========================================================================================
``shadow_twice_small``        ``mv_csr.sv``, the ``OUT_ENABLE`` shadow write ANDed with the old value. OUT_ACTIVE
                              after two OUT_ENABLE writes reads 0x000000f9, expected 0x000000fb.
``apply_pending_small``       ``mv_csr.sv``, the apply-pending flag toggled by every write of 1. Round 0: OUT_ACTIVE
                              reads 0xff, expected 0xfd from the one copy.
``int_clear_race_small``      ``mv_csr.sv``, ``INT_STATUS`` updated as ``(status | event) & ~clear`` instead of
                              ``(status & ~clear) | event``. INT_STATUS reads 0x00 after a clear with pready +0 cycles
                              from the set, expected the bit set.
``drr_apply_small``           ``mv_csr.sv``, the ``DRR_QUANTUM`` shadow copied from the active value. Classes 0 and 1
                              left in order 0011000111..., expected 0000001100111011...
``drr_apply_small``           ``mv_egress_drr.sv``, the deficit term removed from the spare sum. Classes 0 and 1 left
                              in order 0000001101101101..., expected 0000001100111011...
``drr_apply_small``           ``mv_egress_drr.sv``, the topped deficit of a class starting its turn set to the quantum
                              alone. Charged and built round 0: classes 0 and 1 left in order
                              0000000000000000011111111, expected 0001000000000001000111111. Also ``drr_apply_large``,
                              and only the two plans in which class 1 adds up its deficit over turns that send nothing
                              catch it.
``clip_cells_small``          ``mv_csr.sv``, the XON hysteresis not clipped. xoff[2][3] fell with BUF_USED 691,
                              expected at 569 cells.
``stat_clear_traffic_small``  ``mv_stats_bank.sv``, the clear writing the drained value instead of zero. Served
                              counter of output 5 class 1 reads 17 after the clear, expected 14 to 16.
``registers_shadow_small``    ``mv_csr.sv``, the memory field of an injection XOR 1. FENCED reads 0x2 with ECC_FIRST
                              0xa01001a0 after injections naming memory 3 or an input of N or more.
``registers_shadow_small``    ``mv_csr.sv``, the input range check of an injection dropped. The same message with
                              ECC_FIRST 0x9010019f.
``registers_shadow_small``    ``mv_switch.sv``, the input index of the injection select XOR 1. FENCED reads
                              0x00000004, expected 0x0000002c.
``registers_shadow_small``    ``mv_egress_drr.sv``, the last class of every tier written on a charge. The cells left
                              in class order 3401, expected 0134, and in class order 26, expected 62.
``ecc_single_small``          ``ECC_CORRECTED`` counting a corrected word one cycle early. ECC_CORRECTED read with
                              penable at t + 5 returned 3, expected 2. Also ``ecc_single_large``.
``ecc_single_small``          ``ECC_CORRECTED`` counting a corrected word one cycle late. ECC_CORRECTED read with
                              penable at t + 6 returned 5, expected 6. Also ``ecc_single_large``, where only the t + 6
                              read of the second repeat catches it, which is why the large case runs two repeats.
``ecc_first_two_small``       ``mv_csr.sv``, the priority loop of ``ECC_FIRST`` reversed. ECC_FIRST (0x094) reads
                              0x80500009, expected 0x80200005.
``ecc_inject_twice_small``    ``mv_free_list.sv``, the double-bit flag of an injection made sticky. irq rose at cycle
                              9246, expected 9245.
``flow_xoff_shared_small``    ``mv_admission.sv``, ``xoff`` delayed by one cycle. xoff[0][3] is 0 at cycle 4475 with
                              no cell of the input freed, expected 1 from the admission of the class 7 cell whose
                              first beat was at cycle 4472. Also ``flow_xoff_both_small``.
``flow_xoff_both_small``      ``mv_admission.sv``, the XON point taking precedence over the limit, ``xoff`` set from
                              ``(reached | xoff_q) & ~xon_settled``. xoff[0][3] is 0 at cycle 4008 with no cell of the
                              input freed, expected 1 from the admission of the class 7 cell whose first beat was at
                              cycle 4002, and xoff[0][3] fell at cycle 5140, before the free of lossless cell 7 that
                              the rules need.
``ecc_same_cycle_small``      ``mv_admission.sv``, the corrected free-list word not counted in a cycle in which the
                              input finds a double-bit error. INT_STATUS read with penable at t + 4 returned 0x10,
                              expected bit 1 from the free-list word and bit 0 clear, and ECC_CORRECTED reads 1,
                              expected 2.
``ecc_same_cycle_small``      ``mv_admission.sv``, the memory priority of an input's double-bit record reversed, next
                              pointers ahead of reference counts ahead of the free list. ECC_FIRST (0x094) reads
                              0x901003ff, expected 0x80100000.
``int_cycle_small``           ``mv_admission.sv``, the lossless refusal flag taken from the admission request, one
                              cycle before the decision. Refused lossless cell: irq 1 in cycle 9964 and 1 in cycle
                              9965, expected the rise in 9965.
``int_cycle_small``           ``mv_csr.sv``, the corrected-error event taken from the registered per-input sums, one
                              cycle late. Single-bit free-list word: irq 0 in cycle 36914 and 0 in cycle 36915,
                              expected the rise in 36915.
``int_cycle_small``           ``mv_admission.sv``, the double-bit report of an input driven from the errors found in
                              the cycle instead of their register. Double-bit free-list word: irq 1 in cycle 54929 and
                              1 in cycle 54930, expected the rise in 54930, and ECC_FIRST reads 0x80000000, expected
                              valid, memory 0, input 0, address 34.
``registers_shadow_small``    Testbench view, the copy of the shadow registers follows every write, also one that
                              returned ``pslverr``. Write to 0x010 (data 0x00000001, penable at cycle 5008) returned
                              pslverr 0, expected 1 (CTRL.APPLY with a lossless class whose shadow RESERVED_MIN is
                              zero). Also ``apply_slot_start_small``, with the same message at cycles 11236 and 15135.
``registers_shadow_small``    Testbench view, every ``LOSSLESS`` and ``RESERVED_MIN`` write seen as accepted, as from
                              a design that stores a refused write. Write to 0x044 (data 0x00000000, penable at cycle
                              4974) returned pslverr 0, expected 1 (RESERVED_MIN write leaving a lossless class
                              without reserved cells while an apply is pending). Also ``apply_slot_start_small``, with
                              the same message for the ``LOSSLESS`` write at 0x028 with penable at cycle 9095.
``flush_unicast_small``       Testbench view, every copy removed by a flush counted as discarded at the flushed output
                              instead of flushed at its input, which keeps every per-class sum. Counter flushed over
                              all inputs and classes reads 0, expected 254 to 318, and counter discarded over all
                              classes of port 2 reads 318, expected 0 to 64. Also ``flush_multicast_partial_small``,
                              ``flush_fenced_small`` and ``counters_mixed_small``, in which counter flushed port 2
                              class 2 reads 0, expected 1 to 21. The per-class sums passed.
``flow_fenced_small``         Testbench view, ``BUF_USED`` of a fenced input reads 0, as from a design that frees the
                              cells of a fenced input. BUF_USED[1] of the fenced input reads 0 after the drain,
                              expected 400 to 512, and 1 to 79 in ``ecc_double_nextptr_small``. ``flush_fenced_small``
                              passed, its bounds being 0 to 13.
``ecc_single_small``          Testbench view, each corrected counter reads the number of single-bit ``ERR_INJECT``
                              writes that named its input and memory and were not replaced, as from a design that
                              counts a flip whether or not its word is read. Counter corrected port 0 class 0 reads 4,
                              expected 3, and the same for classes (memories) 1 and 2. ``ecc_same_cycle_small``
                              passed, every flip of it being read or possibly read.
``stat_clear_traffic_small``  Testbench view, each malformed counter reads also the malformed cells of its input whose
                              ``INT_STATUS[2]`` cycle came before the last clear, as from a clear that leaves set 3.
                              Counter malformed port 0 class 0 reads 9, expected 2, in the ``Env::check_counters`` of
                              the first round. ``stat_read_small`` passed, having no malformed cell before its clear.
``stat_clear_traffic_small``  Model, ``dv/model/model.cpp``, the counters leave out every event of a cell whose first
                              beat came before the clear was done, which was the rule before the clear was placed at
                              its write. Counter accepted port 0 class 0 reads 16, expected 15, and counter served
                              port 0 class 0 reads 16, expected 14, on the design, so the earlier rule could not be
                              checked under traffic.
``drr_traffic_small``         Model view, ``dv/model/model.cpp``, every apply keeps the reset ``DRR_QUANTUM`` values,
                              which the check meets as a design that ignores the applied quanta would meet a correct
                              model. Output 1: class 6 cell 112 (payload 92) presented at cycle 1445 against the
                              deficit round robin, with classes 156 waiting in arrival order. Also ``drr_apply_small``
                              (output 3: class 0 cell 43, payload 240, presented at cycle 3168 against the deficit
                              round robin). ``registers_shadow_small`` passed, because its changed quanta act only on
                              classes alone in their tier.
``drr_traffic_small``         Model view, ``dv/model/model.cpp``, every apply keeps the reset ``CLASS_TIER`` values.
                              Output 0: class 0 cell 11 presented at cycle 1278 while a cell of a higher tier had
                              waited for 3 cycles in the egress buffer, and the same message in
                              ``registers_shadow_small``, ``tier_apply_ready_small`` and ``drr_apply_small``.
``test_scan_order``           ``mv_weight_lane.sv`` (``test-weight``, formal build), the phase-1 choice taking the
                              lowest-numbered of the oldest head changes instead of the first at or after the rotating
                              position. Scan order: 611 of 777 visits out of order, the first in slot 18 phase 1
                              visited queue 4, expected 18.
``test_scan_order``           ``mv_weight_lane.sv`` (``test-weight``, formal build), the rotation taking the first
                              candidate after the rotating position instead of at or after it. Queue 20 waited beyond
                              7 slots for a visit (lane checker), and with the checker left out of the build, scan
                              order: 668 of 777 visits out of order, the first in slot 17 phase 4 visited queue 15,
                              expected 14.
============================  ========================================================================================

The reversed memory priority stopped ``ecc_same_cycle_small`` at
``a_dbe_mem_first`` in ``mv_admission_checker`` when the two double-bit
words met, so its message comes from a second copy whose checker leaves that
assertion out. On that copy ``ecc_same_cycle_small`` without the double-bit
free-list word passed, as did ``ecc_first_two_small`` and the three
``ecc_double`` cases of the small build, none of which finds double-bit
errors in two memories of one input in one cycle. The rotation fault stopped
the weight bench at the lane checker's bound on the wait for a visit, and
its scan-order message comes from a copy without
``rtl/weight/mv_weight_checker.sv``.

``flow_lossy_lossless_small`` and ``flow_reaction_max_small`` passed on the
delayed ``xoff``. They also passed on a copy whose ``xoff`` rose one cycle
late (``xoff`` taken as the AND of the flop and its value one cycle
earlier), which failed both exact-count cases in the third cycle after the
first beat of the limit's admission. The deficit fault of the quantum alone
passed the first plan of ``drr_apply``, where every turn sends a cell.

The copies for the rows of ``flow_xoff_both_small`` with the XON point
first, ``ecc_same_cycle_small`` and ``int_cycle_small`` were built without
coverage counters (``COVERAGE_FLAGS=``) and each case run alone with
``dv/run_tests.py --only``, and the weight copies in the formal build with
``+only=scan_order``. Every case passed on the design built the same way.

Running
-------

``make test-top`` builds the small build into ``build/topdv/small`` and runs
every small-build line of ``dv/tests/cases/top_tests.txt`` (name, build,
scenario, seed and options) with ``dv/run_tests.py`` on ``TOPDV_JOBS``
workers (half the cores, at least two), and ``make test-top-large`` does the
same for the large build. ``make test-top-large-short`` runs the large cases
tagged ``@test``, which is ``unicast_short_large``, and is part of ``make
test``. A single case is run with ``dv/run_tests.py --builds small --only
NAME`` and logs to ``build/topdv/logs``. The runner starts the longest cases
first and reports the wall and CPU time of every case.

Known issues
~~~~~~~~~~~~

``dv/known_issues.txt`` holds one entry per line: the name, the expected
error texts in double quotes and the reason. The entry of a failing test
gives every check that the test is expected to fail, by the exact message
that the testbench prints for it (the text after ``ERROR`` for a top-level
case, and after ``FAIL <test>:`` for a scheduler test). ``dv/known.py``
reads the list for both runners and judges each run of a listed test as
follows.

=================================================  ===================  ==============
run of a listed test                               reported as          target
=================================================  ===================  ==============
passes                                             ``PASS``, to be      passes
                                                   taken off the list
exit code 1, every listed message printed, no      ``KNOWN`` with the   passes
other error, and the closing ``FAIL`` line counts  reason
as many failed checks as were printed
any other error or a listed message missing        ``FAIL``             fails
crash, time-out or no closing ``FAIL`` line        ``FAIL``             fails
=================================================  ===================  ==============

The count on the closing line must equal the number of messages printed,
because the top-level model prints at most 40 errors and counts some
without a message, and the scheduler harness prints at most five. A
Verilator ``%Error`` line is never a listed message. A failing test whose entry has no expected text fails the run. ``make
test-sched`` runs the listed scheduler tests on both builds after the
others. Entries that are not tests (``formal_voq_order``,
``formal_admission_bounded`` and ``pnr_egress_large``) record a bounded
proof and a layout miss, and the case runner notes each of them as not a
case of ``top_tests.txt``.

Verilator generates the code of a module reached through interface ports
once per instance, so the input tile has flat ports, with local copies of
the shared interfaces in which row 0 is its own input, and is verilated once
as a hierarchical block (``dv/tb/hier.vlt``) for every input. A bind into a
block fails in the verilation of the rest of the design, so the cell-buffer
check is bound to ``mv_cell_buffer`` and takes the reset of the cell reader
by an upward name. The block is refused with ``-fno-inline``. Its wrapper
makes every tile output depend on every input, so ``dv/tb/hier.vlt`` waives
``UNOPTFLAT`` for the testbench build and ``make lint`` checks the flat
design. ``dv/top.mk`` verilates first and compiles in a recursive make that
takes its jobs from the calling make, because the generated makefile would
verilate the block twice at once. The top-level, scheduler and weight models
are compiled at ``-O1``, the admission, egress and VOQ testbenches at
``-Og`` and the ingress testbench at ``-O0`` (``OPT_SLOW`` at ``-O0`` in
every model). Where ccache is installed every compile goes through it
(``OBJCACHE``), caching in ``${TMPDIR:-/tmp}/mv-ccache`` under ``.ci/run``.

CI run
------

``.ci/run`` installs what the run needs and runs ``make -j$(nproc) lint test
elab formal coverage mutants``, so one job server shares the jobs among
every target. The mutant copies take half the cores, at least two, and
``formal`` runs two tasks at a time, the longest first. Verilator needs
about 7 GB for the large build, so the large model waits for the large lint
and each waits up to half an hour for 8 GB to be free (``LARGE_MEMORY_KB``).
Mutant copies build only the model of their stage and reuse the ccache, and
the queue manager checker registers its two order results, so that Verilator
samples two flags rather than every list. No case is shortened, because the
long cases are targets or report figures that depend on their length. Yosys
read the large build without ``flatten`` for over ten minutes and 4.8 GB
without leaving its SystemVerilog frontend, so ``make elab`` leaves it out,
and it is linted by Verilator and slang instead. CI stops a run after 120
minutes, and the run is budgeted at 60 minutes on two cores.

The two-core run of the release was made under ``taskset -c 0,1`` on a clean
clone (``env HOME=$(mktemp -d) TMPDIR=$(mktemp -d) bash .ci/run``, so that
ccache and the SciPy environment started empty), beside a second ``.ci/run``
of the same commit on cores 2 to 7 for its first 26 minutes (load average 4
to 12). Every test passed or failed as listed.

Results
-------

Every figure below was taken on the release RTL unless its row says
otherwise. The rows marked CI come from the two-core run of the release (CI
run), whose small-build models carry coverage counters. Every target row is
at the reset register settings (``RATE_CFG`` k = 12, ceiling w = 8) unless
it names another setting, and the lossless cases also set ``LOSSLESS``,
which defines the lossless class.

======================  ==========================================================================================
check                   make target, target and result
======================  ==========================================================================================
CI on two cores         ``.ci/run`` (``make -j2 lint test elab formal coverage mutants``). Passed in 3,489 s (58.2
                        minutes, 6,775 CPU seconds), within the budget of 60 minutes by 1.8 minutes. The
                        requirement's aim of half an hour is not met.
CI on six cores         ``.ci/run``. The same commit passed on cores 2 to 7 in 1,586 s (7,183 CPU seconds).
lint and elaboration    ``make lint``, ``make elab`` (CI). The large, small and formal builds pass Verilator
                        ``-Wall`` and slang, and the small and formal builds pass the Yosys checks.
unit testbenches        ``make test-admission``, ``test-voq``, ``test-ingress``, ``test-egress``, ``test-weight``
                        (CI). Every build and seed passed.
matched weight          ``make test-sched`` (CI). Mean matched weight of 10,000 random full-size matrices at least
                        85% of maximum. Met with 92.94% (worst matrix 81.32%), and every test of both builds
                        passed.
small-build cases       ``make test-top`` (CI). 71 cases, every one passed apart from
                        ``target_lossless_reset_small``, which failed as listed.
uniform 95%, small      ``make test-top`` (``target_uniform95_small``). Met with offered load 0.9504, no drop,
                        longest VOQ 12 cells, largest ``BUF_USED`` 37.
multicast, small        ``make test-top`` (``target_mcast_latency_small``). 99th-percentile latency of the top
                        class under 40 slots at 80% output load with 25% multicast of fanouts 2 to 8. Met with
                        15.1 slots for class 7 over 8,130 cells (mean 7.9, largest 23.1), measured output load
                        0.800, no cell lost.
lossless reset, small   ``make test-top`` (``target_lossless_paused_reset_small``,
                        ``target_lossless_reset_small``, ``flow_reaction_alpha6_small``), run alone by
                        ``dv/run_tests.py --builds small --only`` with one worker (198, 80 and 123 CPU seconds).
                        ``target_lossless_paused_reset_small`` offered 24,051 lossless cells over 10,000 slots and
                        lost none, ``xoff`` rising 1,141 times and high on 233,927 input slots, longest pause 12
                        cells, 65,024 of 77,364 flood cells dropped. ``target_lossless_reset_small`` lost none of
                        7,962 lossless cells and dropped 58,887 of 72,038 flood cells, but ``xoff`` never rose, so
                        it fails and is listed. ``flow_reaction_alpha6_small`` lost none of 14,366 lossless cells,
                        with 491 rises of ``xoff``.
lossless, small         ``make test-top`` (``target_lossless_small``, ``flow_reaction_max_small``). Class 3 at
                        ``ALPHA`` 2 and 15 beside the flood. 7,972 and 14,379 lossless cells, none lost, 63,154
                        and 35,043 flood cells dropped.
equal shares, small     ``make test-top`` (``share7_small``). Equal shares (1/7 = 0.1429) within 5%, Bernoulli
                        arrivals, 2,000 warm-up slots at 0.3 then 0.17 cells per slot. In every share row output 0
                        carried 10,000 cells in the 10,000 measured slots, and every input was provably backlogged
                        through the window. Met with 0.1381 to 0.1477, worst 3.4% (input 2), least provably queued
                        233 cells. The queues of this case and of ``share7_periodic_small`` reach the class limit
                        of 464 cells between slots 7,100 and 7,510, inside the window, and drop 924 and 1,018
                        cells in it, so the drop backlogs order them for the rest of the window.
periodic shares, small  ``make test-top`` (``share7_periodic_small``). As above with periodic arrivals. Met with
                        0.1406 to 0.1459, worst 2.1% (input 6), least provably queued 245 cells.
no-drop shares, small   ``make test-top`` (``share7_nodrop_small``). As above without drops, 2,000 warm-up slots
                        at 0.25 then 0.155. Met with 0.1428 to 0.1429, no cell dropped, worst 0.0% (input 1),
                        least provably queued 102 cells. The keys tie and the rotating pointers split the output
                        exactly.
1:2:4, k = 10, small    ``make test-top`` (``share124_small``). 1:2:4 rates (groups 0.200, 0.267 and 0.533) within
                        10% at k = 10, 8,000 warm-up slots. Met with groups 0.209, 0.264 and 0.526, worst 6.8%
                        (input 1), least provably queued 365 cells. The lightest group was dropping by slot 2,230,
                        5,770 slots before the window against the 4,096 required.
1:2:4, k = 12, small    ``make test-top`` (``share124_k12_small``). As above at k = 12, 21,000 warm-up slots. Met
                        with groups 0.198, 0.263 and 0.539, worst 3.4% (input 2), least provably queued 375 cells.
                        The lightest group was dropping by slot 2,189, 18,811 slots before the window against the
                        16,384 required.
directed, small         ``make test-top`` (``buffer_full_small``, ``reset_mid_traffic_small``,
                        ``multicast_same_slot_small``). ``BUF_USED`` 464 at the class limit with 528 of 728 flood
                        cells admitted (464 to 533 expected), the first cell after each reset accepted 1,024
                        cycles after ``rst_n`` rose, every copy of each multicast cell started in the same cycle.
starvation, small       ``make test-top`` (``starvation_output_small``, ``starvation_class_small``,
                        ``age_idle_queue_small``). Starvation guard at ``AGE_LIMIT`` 300 (bound 380). Probes left
                        their input 323, 360 and 360 slots after reaching the head and started on output 0 after
                        324, 361 and 359 slots, and the probe at a queue empty since reset left its input after
                        323 slots, behind the saturating tier-7 class.
short large case        ``make test-top-large-short`` (CI). ``unicast_short_large`` passed.
large-build cases       ``make test-top-large``. 58 cases in 7,022 s wall and 14,059 CPU seconds, 57 passed and
                        ``target_share124_large`` failed, as listed (Large-build results).
equal shares, large     ``make test-top-large`` (``target_share31_large``, ``share31_periodic_large``). Shares
                        within 5% of 1/31. Met with 0.0322 to 0.0324, worst input error 0.4%, every input
                        backlogged, no drop in the window (Bernoulli arrivals at 0.04 after 2,000 slots at 0.16).
                        Periodic arrivals, worst 0.2%. From empty, 0.4% (backlogged from slot 686) and 0.2%.
1:2:4, k = 12, large    ``make test-top-large`` (``target_share124_k12_large``, ``share124_k12_age_max_large``).
                        1:2:4 rates (groups 0.155, 0.282 and 0.563) within 10% at k = 12, 22,500 warm-up slots.
                        Met with groups 0.161, 0.280 and 0.559, worst 7.2% (input 19), every input backlogged.
                        Without aged heads 0.157, 0.281 and 0.562, worst 7.2% (input 1). From empty (backlogged
                        from slot 374) 75.2% (groups 0.040, 0.157 and 0.803) and 87.2% (0.021, 0.158 and 0.820),
                        outside 10%.
1:2:4, k = 10, large    ``make test-top-large`` (``target_share124_large``). As above at k = 10, 10,500 warm-up
                        slots. Not met with 0.177, 0.291 and 0.532, worst 22.1% (input 19), listed. From empty
                        (backlogged from slot 345) 38.9% (0.103, 0.224 and 0.673).
lossless, large         ``make test-top-large`` (``target_lossless_large``, ``flow_reaction_max_large``). Class 3
                        at ``ALPHA`` 0 offered 6,293 lossless cells over 10,000 slots and lost none, ``xoff`` high
                        on 1,286,708 input slots, 279,308 of 317,713 flood cells dropped. With ``ALPHA`` 15 and a
                        256-cell pool, 14,258 lossless cells, none lost, 83,747 of 89,474 flood cells dropped.
lossless reset, large   ``make test-top-large`` (``target_lossless_paused_reset_large``,
                        ``target_lossless_reset_large``, ``flow_reaction_max_reset_large``), run alone (1,404, 765
                        and 1,003 CPU seconds). ``target_lossless_paused_reset_large`` offered 47,889 lossless
                        cells over 10,000 slots and lost none, ``xoff`` rising 1,233 times and high on 1,426,095
                        input slots, longest pause 12 cells, 271,341 of 301,665 flood cells dropped.
                        ``target_lossless_reset_large`` lost none of 6,504 lossless cells and dropped 277,307 of
                        313,498 flood cells, but ``xoff`` never rose, so it fails and is listed.
                        ``flow_reaction_max_reset_large`` lost none of 28,719 lossless cells over 6,000 slots,
                        ``xoff`` rising 80 times and high on 758,778 input slots, longest pause 32 cells, 145,419
                        of 174,182 flood cells dropped.
starvation, large       ``make test-top-large`` (``starvation_output_large``, ``starvation_class_large``).
                        Starvation guard at ``AGE_LIMIT`` 300 (bound 380). Probes left their input 332, 360 and
                        360 slots after reaching the head, and started on output 0 after 332, 361 and 361 slots.
stronger checks, large  ``make test-top-large`` (``ecc_single_large``, ``flush_fenced_large``,
                        ``registers_shadow_large``, ``drr_apply_large``, ``apply_slot_start_large``,
                        ``stat_clear_traffic_large``), run alone (Large-build results). All passed.
                        ``ecc_single_large`` read and counted six flips and did not count three never read (296
                        CPU seconds). ``flush_fenced_large`` kept ``BUF_USED`` of the fenced input 5 within bounds
                        of 0 to 7 (374 s). ``registers_shadow_large`` read fenced ``BUF_USED`` 9, 1 and 10 against
                        0 to 27, 0 to 1 and 0 to 74, with 15,452 round robin checks and 1,760 presentations not
                        checked (277 s). ``drr_apply_large`` made 331 round robin checks, none left out (49 s).
                        ``apply_slot_start_large`` saw ``pslverr`` of every access as the register map gives it,
                        and the shadow read-back (37 s). ``stat_clear_traffic_large`` checked every counter after
                        each of the three clears (548 s).
egress order counts     ``make test-top`` (``drr_traffic_small``), run alone (Large-build results). 26,307 tier
                        checks, 4,320 round robin checks and 8,888 presentations not checked.
event lag search        ``make test-weight`` (``drop_behind_rotation``). Longest lag of one dropped arrival found
                        by the search (event lag 37 slots large, 8 formal) is 35 slots in the large build and 7 in
                        the formal build, with the drop shown exactly then and every visit as the lane model
                        gives.
coverage                ``make coverage`` (CI). Met with 100.0% of 2,086 lines and 751 branches after 263 lines
                        and 251 decision arms excluded, all 51 cover points hit.
proofs, cover tasks     ``make formal`` (CI). Every run passed (``doc/formal.rst``).
planted faults          ``make mutants`` (CI). 62 rows, 47 killed, 13 proved equivalent (eleven by ``equiv``, one
                        by eqy and one by SymbiYosys) and 2 waived survivors.
======================  ==========================================================================================

Large-build results
~~~~~~~~~~~~~~~~~~~

``make test-top-large`` ran once on the release RTL, four cases at a time,
with every bound checker in the model and the testbench before the stronger
model checks of the register settings, ``STAT_CLEAR``, the ECC counts, the
egress order and the fenced and flushed counters. The three large lossless
cases at the reset settings were run alone on the same RTL by its runner
(``dv/run_tests.py --builds large --timeout 5400 --only NAME`` on the model
of ``make topdv-large``, with at most two workers).

The six large cases with the stronger model checks and the egress-order
counts of ``drr_traffic_small`` were run alone, with two jobs, by the
testbench that has those checks on the RTL before the pairwise VOQ key
selection of the weight generator. That selection is proved equal to the one
it replaced in the formal build (``doc/formal.rst``, VOQ key selection).

On the current RTL every large case ran once with the stronger model
checks, through ``dv/run_tests.py --builds large --timeout 5400`` on the
model of ``make topdv-large``, in three runner processes of three or four
workers that shared the list. Of the 72 cases 67 passed,
``target_share124_large``, ``target_lossless_reset_large`` and
``mark_random_large`` failed with exactly their listed messages, and
``flush_tx_stalled_large`` failed on two flushed counters and is listed.
``registers_large`` failed because it took ``MARK_CFG[0]`` for an unlisted
address, and passes with that corrected. The three 1:2:4 share cases ran
on the model before its per-class egress slack.

Not run
~~~~~~~

* The large-build cases other than ``test-top-large-short`` are outside
  ``.ci/run``.
* The large top-level model has no coverage counters (Coverage), and ``make
  elab`` does not read the large build (CI run).
* The top-level model predicts nothing from ``RATE_CFG`` and ``AGE_LIMIT``,
  whose terms act through the weights and the matching that the weight and
  scheduler testbenches check, so an apply of them under traffic is checked
  for loss, order and counts only. The deficit round robin is not checked
  where the specification leaves the turn open (Egress order).
* The clipping of cell-count registers above 2C - 1 is tested in the small
  build only (``clip_cells_small``), because no top-level case runs in the
  formal build.
* No stimulus of the weight bench reaches the event lag bound of 37 slots
  in the large build or 8 in the formal build.
* The waits of the aged-head cases, the figures of the flush, counter and
  error cases, the ``xoff`` check counts of the flow-control cases, the
  counts of the exact-count ``xoff`` cases and the visit counts of the
  weight bench were not recorded on the release RTL, although every one of
  those cases passed in the runs above. Nor were the coverage figures per
  unit that ``make coverage`` prints, or the shares from an empty switch of
  the small share cases.
