Mafra-VOQ top-level verification
================================

The top-level testbench drives ``mv_switch`` through its ports only. It is
written from the interface specification, and every expected value comes
from its own transaction-level model of the buffers, counts and queues,
never from the design. One C++ Verilator harness serves both shipped builds.
Each build is compiled once, and a test is selected on the command line of
the simulation binary.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - part
     - source
     - job
   * - line card
     - ``dv/tb/harness.cpp``
     - AXI4-Stream source per input. Holds a queue of frames, inserts random
       ``rx_tvalid`` gaps, keeps a beat stable until it is accepted, and can
       hold a chosen beat back for a set number of cycles. Acts on ``xoff``
       after a set delay in cycles (zero unless a test sets it): a paused
       class starts no new cell, and the first queued cell of a class that is
       not paused goes ahead of it. Builds headers
       with its own CRC-16, which is checked at start-up against the
       specification's example.
   * - transmit sink
     - ``dv/tb/harness.cpp``
     - AXI4-Stream sink per output with random ``tx_tready``. Checks that a
       stalled beat stays valid with the same data and ``tx_tlast``, that
       ``tx_tkeep`` is all ones, and that ``tx_tlast`` marks beat S-1 only.
   * - APB master
     - ``dv/tb/harness.cpp``
     - Setup and access phases, ``pready`` wait states, ``pslverr``.
       Checks at most one wait state for every register except
       ``GROUP_DATA`` and ``STAT_LOW`` (at most 64), and that ``GROUP_DATA``
       waits for the group-table sweep. While the model knows of a flush that
       has not ended, it reads ``FLUSH_BUSY`` whenever the bus is free and
       tells the model when each output's bit falls. Every access is checked
       against the ``pslverr`` that the register map gives it (see below),
       and the harness keeps a copy of the shadow registers that changes
       only with accepted writes.
   * - generators
     - ``dv/tb/traffic.cpp``
     - Bernoulli unicast with uniform or single-output destinations,
       multicast through configured groups of fanout 2 to 8, and the ON-OFF
       source of "Design of an Input-queued ATM Switch supporting multicast
       and Research on its Scheduling Policy", section 3.3.1 (peak rate P,
       OFF-to-ON probability A, ON-to-OFF probability B, so the source is ON
       with probability A/(A+B)). Every generator runs on a named seed.
   * - model and scoreboard
     - ``dv/model/model.cpp``
     - Transaction-level model of every offered cell, its destination set,
       its admission bound and its queue order, with the departure checks
       listed below.
   * - cases and runner
     - ``dv/tests/cases/top_tests.txt``, ``dv/run_tests.py``
     - One line per test: name, build, scenario, seed and options.

The design starts from random state (``-x-initial unique`` and
``+verilator+rand+reset+2``, seeded per test) and is compiled with
``--assert``, so the bound checker modules run in every test.

Reference model
---------------

Each cell is identified by a tag in payload bytes 16 to 23, and the other
payload bytes are a pattern derived from the tag. The model keeps one record
per cell offered:

* input, class, header kind (good or one of the malformed kinds) and the
  order of arrival at its input;
* the destination set at the first beat, taken from the group table as
  written over APB. When a group write completes fewer than S + 4 cycles
  after the first beat, both bitmaps are accepted;
* the output enables active around the enqueue slot. A cell is expected on
  its destination set masked by these enables. An empty set means the cell
  is dropped and freed. The enqueue window is the slot of the last beat and
  the two slots after it;
* an admission verdict. Every admission rule is monotone in the buffer
  counts, so the model keeps bounds on them and decides a cell only where
  the bounds decide the rule for every configuration that may be active at
  its first beat (the copy is made at the first slot start after the
  ``CTRL`` write completes, and a decision in the slot of the copy may use
  either configuration).
  The upper bound on ``use[c]`` counts every cell from its first beat until
  its last copy has left or its flush has ended. The lower bound counts
  cells that were certainly admitted and queued, less the copies that may
  sit committed in an egress buffer (E + 1 per output). The upper bound on
  ``head[c]`` counts held lossless cells that the reserved and shared rules
  could not prove. A cell that the rules admit at the upper bounds must be
  admitted, a lossy cell that they drop at the lower bounds must be
  dropped, and a cell between the two may go either way;
* the periods in which each output is out of service. A period starts at
  the slot start of the copy that clears ``OUT_ENABLE[j]`` and ends at the
  copy that sets it or, when that copy comes first, at the end of the flush
  seen in ``FLUSH_BUSY``. A copy is required when its output is in service for
  the whole enqueue window and no later period starts, allowed when the
  output may be in service in that window, and a copy that does not leave
  while a later period runs is counted as flushed or discarded;
* the inputs that may be fenced, from the ``ERR_INJECT`` write of a
  double-bit error that no later injection to the same memory and input
  replaced while the input held no cell. Their cells are no longer
  required, and a cell that arrives after ``FENCED`` shows the input must
  not leave.

A reset ends every record. A cell that was still held is lost and must not
leave afterwards. A cell that had finished keeps the expectation it had just
before the reset, because the reset clears the output periods and fences
that decided it.

Every departure is checked against the record:

.. list-table::
   :header-rows: 1

   * - check
     - failure reported
   * - the tag names an offered, well-formed cell
     - unknown cell or malformed cell transmitted
   * - all 256 bytes equal the bytes sent
     - changed bytes
   * - the output is in the expected destination set
     - wrong output
   * - first copy on this output
     - duplicate
   * - no later cell of the same input, output and class left before it
     - order
   * - it starts at least L slots after its last beat
     - left too early
   * - the output carries at most one cell per slot
     - port rate exceeded
   * - the cell was received before reset when it leaves after reset
     - cell survived reset

A departure is also checked against the flush: a cell first presented on
``tx_tvalid`` after its output left service (at the slot start of the
copy) is an error, and so is the transmission of a cell that the
admission rules drop.

At the end of a drained test every cell with a provable admission has left
once on every required output, every partly served cell is complete,
nothing has left for a quiet period of E + 4L + 16 slots, and ``BUF_USED``
reads zero at every input that is not fenced. A queued copy holds its
cell's buffer, so zero ``BUF_USED`` also means that every queue is empty.
A fenced input frees no buffer, so after a drain its ``BUF_USED`` (read
with the counters and wherever the buffers are checked) must lie between
two bounds. The lower bound counts the cells that were certainly admitted
and certainly queued on an output that was never flushed, and that never
left there. The upper bound counts every cell that may have been admitted
before the ``FENCED`` read, less those certainly freed before the earliest
possible fence: a malformed cell whose last beat came before it, and a cell
each of whose copies was presented on ``tx_tvalid`` or removed by a flush
that ended before it. The fence rises when a double-bit word is read, so
the earliest fence is the earliest read of a double-bit flip that may be
found (see the ECC counts below), and no earlier than its injection. The
exact value depends on which copies had left the input when the fence rose,
which the specification does not fix.

``xoff`` is compared with the model in every cycle after reset, for every
input and class. The Flow control section raises ``xoff`` three cycles
after the first beat of the cell that reaches the limit and lets it follow a
free within two slots, and these two latencies are the only tolerance. They are ``kXoffAdmitLatency`` and ``kXoffFreeLatency``
in ``dv/model/model.h``. At each cycle the model bounds the counts that the
port may show. The lower bound takes every admission at least one slot old
whose outcome the Admission rules decide, and assumes every possible free.
The upper bound takes every possible admission and keeps a freed cell for
two slots after the model saw its last copy leave. A configuration applied
in the last two slots is tried in both versions.

A copy leaves its queue before it is seen at the transmit port, so the lower
bound gives up the copies that may wait in an egress buffer. An output takes
at most one cell per slot, so the copies committed to it and not yet sent
are at most those of the previous slot start plus one, less every last beat
seen since. The bound is also at most E and at most the copies that may
still be queued for the output.

.. list-table::
   :header-rows: 1

   * - check
     - when
     - error
   * - lossy
     - the class is lossy in every configuration of the last two slots
     - ``xoff`` high
   * - at the limit
     - the limit holds at the lower bounds, taking all of ``use[c]`` as the
       charge that the limit looks at (see below)
     - ``xoff`` low
   * - below XON
     - the XON condition held at the upper bounds with no cell possibly in
       the headroom, and the limit was not possible in any cycle since
     - ``xoff`` high
   * - rise
     - ``xoff`` rises
     - the limit is not possible at the upper bounds
   * - fall
     - ``xoff`` falls on a class lossless in every configuration of the
       last two slots
     - the XON point is not reached at the lower bounds
   * - fenced
     - from the completion of the first ``FENCED`` read that names the
       input
     - ``xoff`` differs from the active ``LOSSLESS`` marks; a bit changed
       by an apply may hold either mark until the last cycle of the slot
       that starts with the copy

The limit looks at ``use[c] - head[c]``, and the model does not know
``head[c]``. While ``head[c]`` is zero the two are equal. While it is above
zero the limit held at the last headroom charge, and since then the charge
of the class can only have grown, so the limit still holds unless the free
pool grew. The check is therefore made only while no cell of the class may
be in the headroom, or while no other class of the input may hold a cell and
no configuration was applied since the first cell that may have gone to the
headroom. The model also cannot tell how many headroom cells are left after
a free, so the fall check takes ``head[c]`` as possibly zero.

A cell that has left its queue may wait in the egress buffer, so the counts
of an input are known closely only where its cells cannot pile up there. The
at-the-limit check is made in ``flow_xoff_lone``, where one input sends the
lossless class alone to an output that transmits a flood of other inputs
without stalling. In the other flow cases the class shares its input with
the flood or waits on a stalled output, and the model does not learn that
the limit was reached. ``flow_xoff_shared`` and ``flow_xoff_both`` hold
every cell of the input behind full egress buffers instead, so that the
test knows ``use[c]`` and ``head[c]`` of every class exactly. The test
applies the Admission rules to the cells in first-beat order
(``dv/model/admission.h``), checks every decision against the ports and
``BUF_USED``, and checks ``xoff`` against those counts in every cycle. The free that lowers ``xoff``
is placed between the departure that makes room for the freed cell in its
egress buffer and the presentation of that cell on ``tx_tvalid``.

Between a double-bit error and the ``FENCED`` read that shows it, only lossy
classes are checked, because the fence may already hold ``xoff``. The fenced check is also applied to the
cycles between that read and the moment the test reacts to it.

Every case prints a ``RESULT`` line with the number of checks of each kind.
A case in which a lossless class reached its limit (its ``xoff`` rose, or
its limit was possible at the upper bounds) and no ``xoff`` level or rise
was checked against the limit fails.

The counters are checked by ``Env::check_counters`` at least 16 slots after
the last event. Each event is given the cycles in which it may fall: the
last beat on ``tx_tvalid`` for ``served``, the last beat up to the cycle in
which ``INT_STATUS[2]`` rises for ``malformed``, the enqueue slot for
``accepted`` and for a drop of an empty destination set, the first four
cycles after the first beat for a drop at admission or at a fenced input,
the flush period for ``flushed`` and ``discarded``, and the cycles of the
read for ``corrected`` and ``uncorrectable``. A ``STAT_CLEAR`` is placed at
its write, as seen on the bus. An event that ends more than two cycles
before the ``pready`` of the write is cleared, an event that starts after
the clear is done counts, and an event between the two may or may not
count. The clear is done by the ``penable`` of the first ``CTRL`` or
``STATUS`` read that shows it no longer running, and 72 cycles after the
write at the latest. A write while a clear may still run extends that
clear. Reset clears every counter at once. Without a clear every event
counts, and ``malformed`` and ``served`` must then be exact. ``accepted`` and
``dropped`` must lie between the cells certainly and possibly queued, and
their sum must equal the well-formed cells offered, or that number plus the
cells found malformed after the first beat (the Admission and Statistics
sections leave open whether such a cell also counts as dropped).
Only a flush removes a copy, also at a fenced input, so a copy counts as
possibly removed when its output left service after the start of its
enqueue window, and as certainly removed when the copy was certainly queued,
did not leave, and that flush was seen to end. The sum of ``flushed`` and
``discarded`` per class over all ports must lie between the copies certainly
and possibly removed. Each removed copy counts once, as flushed at its input
when it was still queued there or as discarded at its output when it had
left its input, and the specification does not say when a queued copy
leaves, only that it leaves no earlier than L slots after it was queued. The
split between the two counters is therefore not exact, and the checks keep
the tightest bounds that the specification gives:

* ``flushed`` per input and class lies between a lower bound and the
  copies that may have been removed. A certainly removed copy that was
  queued fewer than L - 1 slots before its flush began was still in its
  queue then and counts as flushed. Of the other certainly removed copies
  for an output, at most E per flush of that output may have left, because
  a flush finds at most E cells in the egress buffer, the ones in flight
  included. The lower bound takes these two terms per output. A fenced
  input is bounded in the same way, because its copies for a flushed output
  count as flushed when the flush starts (or the fence rises), and those it
  had sent before are discarded.
* ``flushed`` summed over every input and class has the same bounds with
  the E cells of each flush shared by every input and class, which is
  tighter than the sum of the per-port bounds.
* ``discarded`` per output and class is at most the copies that may have
  been removed there and at most E per flush of the output, and its sum over
  the classes of one output is at most E per flush. The lower bound is zero,
  since every copy may still have been in its queue.

``corrected`` and ``uncorrectable`` count the flipped words that are read
(Memory errors), and the model counts a flip only where it knows the read
(``dv/model/ecc.cpp``). It takes every ``ERR_INJECT`` write seen on the bus
that names a memory and an input of the build, and places the flip on the
first word of that memory and input written after the write, unless a later
injection to the same memory and input comes first and replaces it. Each
write of a word is given the cycles in which it may fall, from the records
of the cells:

* a free-list word is written when a cell is freed, between its enqueue
  slot and the first beat of its last copy on ``tx_tvalid`` (or the end of
  the flush that removed it, or the last beat of a malformed cell), and the
  word at position p is read by allocation C + p. The position of the
  flipped word is the number of frees before the injection, and the
  allocations are the cells offered to admission that were certainly
  admitted (the rules decide it, or a copy left) or may have been;
* a reference count is written in the enqueue slot of its cell and at
  every decrement, a copy leaving its queue no earlier than L - 1 slots
  after that slot and no later than its first beat on ``tx_tvalid``. The
  word of the enqueue is read by the first decrement, and a decrement's word
  only by a later decrement, so the only decrement of a unicast cell writes
  a word that is never read. Decrements of one commit merge, so only the
  decrement of a single copy is a sure write;
* a next pointer is written by the enqueue of copy k of a queue (input,
  output and class) while the queue holds two or more copies, and read when
  copy k - 2 leaves with copy k + 1 already queued. A copy queued with j
  copies of its queue still ahead of it cannot leave before j + 1 - E
  cells have been presented on the output since it was queued, because the
  egress buffer holds at most E cells. This bound is used only on an output
  that was never flushed, since a flush frees the buffer unseen.

A flip is counted for certain when a write certainly falls after the
injection and before the next one, and every write that may be the first
after the injection is certainly read. It may count when any of those writes
may be read. Nothing is read at an input after its fence, so a flip whose
read may fall after a double-bit word of the same input was found may not
count. A fence seen in ``FENCED`` comes from a found double-bit word, so
where only one double-bit flip of the input may have been found, it was.
Selections outside the table must read zero.

``pslverr`` is expected on an access to an unlisted or unaligned address,
on a write to a read-only register, on a ``DRR_QUANTUM`` write of zero, on a
``CTRL.APPLY`` write while the shadow ``LOSSLESS`` marks a class whose shadow
``RESERVED_MIN`` is zero, and on a ``LOSSLESS`` or ``RESERVED_MIN`` write that
would leave such a class while an apply is pending. An apply is pending from
the cycle after the ``pready`` of an accepted ``CTRL.APPLY`` write up to the
cycle before the slot start of its copy, and the write is judged at the
cycle in which its ``penable`` rises. Every other access must complete
without ``pslverr``. The copy of the shadow registers follows the accepted
writes only, so a refused write changes neither the copy nor the
configuration that the model is given at the next apply. At the end of every
case ``OUT_ENABLE``, ``LOSSLESS``, ``XON_HYST``, ``ALPHA``, ``CLASS_TIER``,
``RATE_CFG``, ``AGE_LIMIT``, ``RESERVED_MIN``, ``HEADROOM`` and
``DRR_QUANTUM`` are read back and compared with the copy.

Port checks run in every cycle:

* while ``rst_n`` is low, ``rx_tready``, ``tx_tvalid``, ``pready`` and
  ``irq`` are low;
* ``rx_tready`` is low for the first G cycles after reset. From G + 4
  cycles on it is high inside a cell, and between cells it is high exactly
  when S cycles have passed since the previous first beat;
* ``xoff`` and ``irq`` are low during reset, and ``irq`` stays low while
  ``INT_ENABLE`` is zero;
* a test that makes no progress on any port for the watchdog time
  (4G cycles, at least 20,000) fails.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - drives
     - checks beyond the scoreboard
   * - ``uniform_unicast_{small,large}``
     - Bernoulli unicast at 60% load, all classes, ``rx_tvalid`` gaps
     - no drop
   * - ``backpressure_small``
     - unicast at 50% load, ``tx_tready`` high half the time
     - stall stability
   * - ``multicast_{small,large}``
     - multicast only, 16 groups of fanout 2 to 8
     - no drop, every copy
   * - ``drr_traffic_small``
     - Bernoulli traffic at 55% load with 20% multicast, ``tx_tready``
       high 70% of the time, classes 0 to 3 on tier 0 and 4 to 7 on tier 5,
       quanta of 40, 100, 240, 600, 64, 150, 256 and 1,000 bytes
     - the egress order against strict priority and the deficit round
       robin (see Egress order)
   * - ``on_off_mixed_small``
     - ON-OFF sources (P 1, A 0.05, B 0.15) with 25% multicast
     - admission bound
   * - ``malformed_{small,large}``
     - one cell with a line error alone, ``INT_ENABLE`` and ``INT_STATUS``
       written with ``irq`` watched, then every malformed kind between good
       cells, then one-beat frames back to back followed at once by good
       cells, late ends, ``tkeep`` and ``tuser`` errors, a one-beat cell and
       a full cell held 7 cycles before its last beat
     - ``irq`` rises in the exact cycle of ``INT_STATUS[2]``, on each branch
       of its rule, and follows both writes in their ``pready`` cycle,
       malformed cells never leave,
       good neighbours are not lost, the ``rx_tready`` spacing rule,
       ``BUF_USED`` zero
   * - ``registers_{small,large}``
     - every register after reset from random state, an access in the first
       cycle after reset, read-write and shadow read-back, ``CTRL.APPLY``,
       ``GROUP_INDEX`` modulo G, bitmap bits above N, W1C, writes to
       read-only registers and accesses to unlisted addresses, a second
       reset
     - values from the register table
   * - ``reset_mid_traffic_{small,large}``
     - reset for 1 to 12 cycles at a random point of traffic with
       backpressure, then an APB read and a cell presented in the first
       cycle after reset
     - no cell survives reset, the read completes at once, the cell is
       accepted after the sweep and leaves, ``BUF_USED`` zero
   * - ``group_rewrite_{small,large}``
     - multicast cells held by stalled outputs, the group rewritten with
       arrivals running across the write
     - cells before the write leave on the old bitmap, cells after it on
       the new one
   * - ``disable_mid_rx_{small,large}``
     - a unicast and a multicast cell held for 200 slots in mid-cell while
       their output is disabled and the change applied
     - the unicast cell is dropped, the multicast cell leaves on its other
       output only, cells after the enable reach both, ``BUF_USED`` zero
   * - ``multicast_same_slot_{small,large}``
     - a lone fanout-2 multicast cell with both sinks always ready
     - both copies start in the same cycle
   * - ``buffer_full_small``
     - one input floods a stalled output with class 0
     - ``BUF_USED`` equals the class limit (reserved minimum plus shared
       pool), admitted cells lie between the limit and the limit plus E + L
       + 2, a class 1 cell below its reserved minimum is admitted
   * - ``target_uniform95_small``
     - Bernoulli unicast at 95% load over 50,000 slots
     - no drop, every VOQ under 64 cells at the end
   * - ``flush_unicast_small``
     - 40 cells from every input for a stalled output, the output disabled
       as its port starts to take cells, then enabled again
     - ``FLUSH_BUSY`` set, ``OUT_ACTIVE`` clear and ``STATUS[2]`` set
       after the apply, ``INT_STATUS[4]`` at the end of the flush,
       ``BUF_USED`` zero, cells after the return leave
   * - ``flush_multicast_partial_small``
     - fanout-2 cells from every input, one output stalled until every
       copy on the other has left, then flushed
     - ``BUF_USED`` zero once the flush ends, so every partly served cell
       is freed
   * - ``flush_same_slot_small``
     - 120 fanout-2 cells per input on two stalled outputs, then service
       of one output starts in the slot in which the other's flush starts,
       so both walk the same cells
     - ``BUF_USED`` zero, then C + 64 more cells per input all leave intact,
       which fails if a pointer was freed twice
   * - ``flush_group_rewrite_small``
     - a group rewritten while copies on two stalled outputs wait, then
       one of its outputs flushed
     - cells before the write leave on the old kept output only, cells
       after it on the new one
   * - ``flush_reenable_small``
     - a backlogged output with multicast arrivals disabled and enabled
       again two slots later, then disabled, enabled and disabled again
       during one flush
     - ``OUT_ACTIVE`` stays low while ``FLUSH_BUSY`` is high and rises once
       the flush ends, the second flush raises ``irq`` from ``INT_STATUS[4]``
       two cycles after the slot start at which back-to-back ``FLUSH_BUSY``
       reads see it fall, and once ``INT_STATUS[4]`` is cleared
       ``FLUSH_BUSY`` and ``INT_STATUS[4]`` stay low for six slots with the
       output left out of service, every cell freed once
   * - ``flush_fenced_small``
     - cells of every input for a stalled output, a double-bit error in
       the reference counts of one input, then the output flushed and
       enabled again
     - ``FENCED``, ``ECC_FIRST`` and ``irq``, the fenced input's
       ``BUF_USED`` frozen and its queue never served again, the flush
       ends, the other inputs' cells leave, recovery after reset
   * - ``flush_tx_stalled_small``
     - two outputs disabled, one with ``tx_tready`` dropped mid-cell and
       one holding its first beat, both stalled for 100 slots after the
       flush
     - the flush ends while both ports stall, ``tx_tvalid`` stays up, the
       held cells finish whole before the cells sent after the return
   * - ``flush_mask_enqueue_small``
     - eight disables at every phase of the slot with cells for the output
       ending back to back on every input
     - ``FLUSH_BUSY`` stays low after the flush, no buffer leaks
   * - ``flush_enqueue_edge_small``
     - ``CTRL.APPLY`` written in every phase of a slot, then one cell ending
       in every cycle of the four slots before a disable of its output and
       one before the enable that follows the flush
     - ``CTRL.APPLY`` reads 1 up to the slot start after the write and 0
       after it. From the accepted and dropped counters, a cell that ends
       in the slot before the disable is dropped and one that ends three or
       more slots before it is queued, and the reverse for the enable. A
       cell that ends two slots before is only reported by the scenario,
       while the model checks every cell against its exact enqueue slot,
       the first that starts at least eight cycles after its last beat
   * - ``flush_random_small``
     - ON-OFF traffic with 30% multicast, twelve random sets of outputs
       taken down and up, 90% ``tx_tready``
     - counters, drained state and a probe cell through every input and
       output at the end
   * - ``flow_lossy_lossless_{small,large}``
     - lossy class 7 (the highest tier) floods output 0 from every input
       beside lossless class 3 at ALPHA 0 and 5% load to the same output,
       the line card acting on ``xoff`` after 8 slots, 3,000 slots (see
       Flow control)
     - every lossless cell leaves, ``xoff`` rose, lossy cells dropped
   * - ``flow_drain_xon_{small,large}``
     - lossless class 3 paused under a lossy flood with ALPHA 15 and
       ``XON_HYST`` 100, ``LOSSLESS[3]`` cleared and set again with the
       line card held, then its output released
     - ``xoff`` falls and rises again in phase 3 of the slot of each copy,
       and falls once the class drains, while the flood holds the free pool
       near zero
   * - ``flow_fanout8_{small,large}``
     - a lossless fanout-8 class filled to its limit on stalled outputs,
       then one more fanout-8 cell from a line card that misses the pause
     - ``BUF_USED`` at the limit of the Admission rules, one headroom cell
       for the late cell, which leaves on all eight outputs
   * - ``flow_alpha_{small,large}``
     - a lossy class and then the lossless class at ALPHA 0 and 15 on a
       stalled output
     - lossy ``BUF_USED`` exactly at the limit, lossless within its
       headroom of the limit and no loss
   * - ``target_lossless_small``
     - the flood of ``flow_lossy_lossless`` for 10,000 slots with class 3
       at ALPHA 2 and 10% load to random outputs, ``xoff`` acted on after
       12 slots
     - no lossless cell lost, ``xoff`` rose, lossy cells dropped
   * - ``target_lossless_large``
     - the flood of ``flow_lossy_lossless`` for 10,000 slots with class 3
       at ALPHA 0 and 2% load to output 0, ``xoff`` acted on after 12
       slots
     - no lossless cell lost, ``xoff`` rose, lossy cells dropped
   * - ``flow_reaction_max_{small,large}``
     - the flood with class 3 at ALPHA 15, the line card at the longest
       reaction time that ``HEADROOM`` covers (127 cycles), 30% load to
       output 0 for 6,000 slots (small), 15% for 3,000 slots with a
       256-cell pool (large)
     - no lossless cell lost, ``xoff`` rose, lossy cells dropped
   * - ``flow_reaction_alpha6_small``
     - the same at the reset ALPHA 6 of class 3
     - no lossless cell lost, ``xoff`` rose, lossy cells dropped
   * - ``target_lossless_reset_{small,large}``
     - ``target_lossless`` with every register at reset apart from
       ``LOSSLESS``, so class 3 at the reset ALPHA 6
     - no lossless cell lost, ``xoff`` rose, lossy cells dropped
   * - ``target_lossless_paused_reset_{small,large}``
     - ``target_lossless_reset`` with class 3 cells for output 0 at 30%
       (small) and 15% (large) load, enough to reach the limit
     - no lossless cell lost, ``xoff`` rose, lossy cells dropped
   * - ``flow_reaction_max_reset_large``
     - ``flow_reaction_max_large`` with every register at reset apart from
       ``LOSSLESS`` (ALPHA 6 and the reset pool of 1,760 cells) for 6,000
       slots
     - no lossless cell lost, ``xoff`` rose, lossy cells dropped
   * - ``flow_xoff_lone_{small,large}``
     - ``flow_reaction_max`` with input 1 sending class 3 alone, so that
       its counts are known closely enough to check ``xoff`` at the limit
     - ``xoff`` high whenever the limit is certainly reached (the
       at-the-limit check), no lossless cell lost
   * - ``flow_xoff_shared_{small,large}``
     - input 0 floods class 7 (ALPHA 15) and sends class 3 (ALPHA 6) at
       30% load for 600 slots, with a pool of 192 (small) or 256 (large)
       cells and the line card acting on ``xoff`` after 12 slots. Both
       outputs wait behind egress buffers full of input 1's cells, so no
       cell of input 0 is freed. The class 7 cells then leave, and the
       class 3 cells leave one at a time
     - ``xoff`` in every cycle equal to the level that the Admission and
       Flow control rules give for the cells admitted so far, changed in
       the third cycle after the first beat, ``BUF_USED`` equal to the
       counts, ``xoff`` high while a headroom cell is held, and the fall
       after the free that the rules name and within two slots of it
   * - ``flow_xoff_both_{small,large}``
     - the same counts with ``XON_HYST`` 0 and 6 headroom cells, from a
       planned sequence in which a class 7 admission brings class 3 to its
       limit and its XON point at once, followed by 6 headroom cells
     - ``xoff`` rises at that admission, stays high when the headroom has
       drained and the class stands at its limit and its XON point again,
       and falls after the next free
   * - ``flow_fenced_{small,large}``
     - class 3 paused and class 5 idle (both lossless) on input 1, a
       double-bit error in its reference counts, then ``LOSSLESS`` changed
       four times while the input is fenced, then reset
     - ``xoff`` of the fenced input equal to the active lossless marks from
       the ``FENCED`` read that names it, either mark only up to the last
       cycle of the slot of each copy, low after reset
   * - ``counters_mixed_small``
     - Bernoulli mixed traffic with 5% malformed cells, an output stalled
       for 400 slots, a flush in mid-run
     - every counter, ``INT_STATUS`` and ``irq``, and ``irq`` low after the
       W1C clear
   * - ``counters_full_load_small``
     - the same with a cell offered on every input in every slot
     - every counter exact or within the model's bounds
   * - ``stat_read_small``
     - reads of served counters under traffic, ``STAT_SELECT`` changed
       between ``STAT_LOW`` and ``STAT_HIGH``, ``STAT_CLEAR`` written twice
       in a row with a ``STAT_LOW`` read during the clear
     - each read between the events 16 slots before it and the events up
       to it, ``STATUS[3]`` high before the second write, the read during
       the clear either the old count or zero and followed by at least one
       ``CTRL.STAT_CLEAR`` read of 1, the clear done within 72 cycles of the
       second write, every counter zero after it
   * - ``stat_clear_traffic_{small,large}``
     - Bernoulli unicast of classes 0 and 1 at load 0.5 among up to eight
       ports, one cell in twenty of a malformed kind, and in each of three
       rounds ``CTRL.STAT_CLEAR`` written under the traffic, a served
       counter read through ``STAT_LOW`` and ``STAT_HIGH`` at once after the
       write, then 60 more slots of traffic and a drain
     - the read during the clear either the count before it or a count
       restarted from zero, with ``STAT_HIGH`` zero, the clear done within
       72 cycles, and after the drain every served and accepted counter of
       those ports and classes between the events after the clear ended and
       the events from the write on (Statistics, and Where requests meet,
       events during a ``STAT_CLEAR``). The round fails when too few events
       came before the clear, or none after it, to tell the counts apart.
       Then every counter against the model (``Env::check_counters``) with
       the clear at its write
   * - ``ecc_double_{freelist,refcount,nextptr}_small``
     - a double-bit error in one memory of one input, with the word brought
       to a read, under traffic on every other input
     - ``FENCED``, ``ECC_FIRST`` memory and input and an address below C,
       ``irq``, later cells of the input dropped and counted, its
       ``BUF_USED`` frozen, recovery after reset
   * - ``ecc_single_{small,large}``
     - rounds of one single-bit error in each memory, each brought to a
       read, three rounds in the small build and two in the large build.
       Then three flips whose words are never read: a free-list word that
       fewer than C allocations follow, the count written by the only
       decrement of a unicast cell (injected between its enqueue slot and
       its earliest leave, L - 1 slots later), and a link written into a
       queue of three copies that never holds four, each cell waiting
       behind a full egress buffer
     - ``ECC_CORRECTED`` and the corrected counters equal the injections,
       no fence, no cell lost, ``irq`` for a free-list word at t + 4, where
       t is the first beat of the cell that the pointer reuse order names
       (the C-th cell after the injection), ``ECC_CORRECTED`` read with
       ``penable`` at t + 5 without the word in the first and third rounds
       and at t + 6 with it in the second. The three unread flips leave
       ``ECC_CORRECTED`` and the counters as they were, and after
       ``STAT_CLEAR`` the corrected counters are zero and ``ECC_CORRECTED``
       unchanged
   * - ``ecc_same_cycle_{small,large}``
     - a single-bit error in a free-list word and a double-bit error in a
       reference count of input 1, with the cell that takes the free-list
       word started so that both words are read in one cycle. The lag from
       a first beat to the read of its count is measured first with a
       single-bit count, and up to three attempts, each after a reset, aim
       at the lag seen. The same cycle is then met twice more, after a
       reset each, with a double-bit free-list word beside a single-bit
       count and beside a double-bit count
     - ``INT_STATUS`` read with ``penable`` at t + 4 shows bit 1 and not
       bit 0, ``irq`` rises from bit 0 at t + 5, ``FENCED`` names input 1,
       ``ECC_FIRST`` gives the reference count of pointer C - 1,
       ``ECC_CORRECTED`` counts the single-bit errors, ``FENCED`` zero
       after reset (Where requests meet, a double-bit error on an input
       with a single-bit error in the same cycle). With the double-bit
       free-list word, ``ECC_FIRST`` gives the free list at position 0
       beside either count, and the uncorrectable counters of both memories
       count one where both words are double-bit (Where requests meet,
       double-bit errors in several memories of one input in one cycle).
       A single-bit count must raise ``irq`` from bit 1 at t + 4, and with
       two double-bit words the copy of the count's cell must be presented
       on ``tx_tvalid`` in the same cycle after its first beat as beside
       the single-bit count. The case fails when the two errors never met
       in one cycle
   * - ``ecc_inject_twice_{small,large}``
     - two ``ERR_INJECT`` writes to the free list of input 3 before the
       flip is used, first double-bit then single-bit, with C + 2 cells
       after them, then single-bit then double-bit, with C + 1 cells
     - one flip each time, of the later kind: ``irq`` at t + 4 from the word
       that allocation C takes, with ``FENCED`` and ``ECC_FIRST`` zero and
       ``ECC_CORRECTED`` 1, then ``irq`` at t + 5 from the word that
       allocation 2C + 2 takes, with ``FENCED`` naming input 3,
       ``ECC_FIRST`` at free-list position 2 and ``ECC_CORRECTED`` still 1
       (Where requests meet, a second ``ERR_INJECT`` write to one memory
       and input before its flip is used)
   * - ``ecc_first_two_{small,large}``
     - double-bit errors in the free-list words freed sixth at input 2 and
       tenth at input N - 3, then one cell on each input in the same
       slot-start cycle, both taking the flipped words
     - ``FENCED`` zero before, and read with ``penable`` at t + 5 naming
       both inputs, ``irq`` at t + 5, ``ECC_FIRST`` giving input 2 at
       position 5 (Where requests meet, double-bit errors at several inputs
       in one cycle)
   * - ``registers_shadow_{small,large}``
     - ``BUF_USED`` read two and three cycles after a first beat, classes 2
       and 6 on tier 7 and the others on tier 0 with cells sent behind a
       presented cell of either tier (see Tier order), reset values of the
       new registers, unaligned addresses, an ``ERR_INJECT`` read, refused
       ``DRR_QUANTUM`` write and refused apply, a ``RESERVED_MIN[1]`` write
       of zero and a ``LOSSLESS`` write marking class 2 (whose reserved
       minimum is zero) with class 1 lossless and ``penable`` two cycles
       before the copy of a pending apply, ``OUT_ENABLE`` with and
       without apply, an ``OUT_ENABLE`` write with ``pready`` in the
       slot-start cycle of a pending copy and one a cycle earlier, tiers
       swapped in the shadow and then applied, quanta, rate and age changed
       under traffic, back-to-back accesses. Then double-bit injections
       naming memory 3 of input 1 and every memory of input N + 1, where a
       truncated field would point at input 1, with traffic that writes and
       reads back a word of every memory of input 1, and real double-bit
       errors in the reference counts of input 3, the next pointers of
       input 5 and the free list of input 2
     - ``BUF_USED`` 0 then 1, departure orders 0134 and 62 from arrival
       orders other than those, unaligned accesses refused, strict priority
       follows the active tiers only, a refused apply changes nothing, both
       writes during the pending apply are refused and leave the shadow
       registers as they were,
       ``OUT_ACTIVE`` does not change before the slot start, and the write
       in the slot-start cycle waits for the next apply while the earlier
       one is copied. Input 1 is never fenced and its error counters and
       ``ECC_CORRECTED`` stay zero (Registers, a write naming memory 3 or an
       input of N or more flips nothing). Each real error adds its input to
       ``FENCED``, leaves ``ECC_FIRST`` at the first one (reference counts
       of input 3) and counts one uncorrectable error in its own memory
       only
   * - ``shadow_twice_{small,large}``
     - two ``OUT_ENABLE`` writes before one apply, each taking another
       output out of service, back to back or with an ``XON_HYST`` write
       between them, in three rounds with cells for both outputs. Then
       swapped ``CLASS_TIER`` values overwritten before the apply by tiers
       that keep class 7 above class 0, with 12 cells of each class for
       stalled output 3
     - ``OUT_ACTIVE`` equal to the later write, the cells for the output of
       the first write leave and those for the output of the later write do
       not, and after the first cell presented every class 7 cell leaves
       before any class 0 cell (Where requests meet, two writes to one
       shadow register before an apply)
   * - ``apply_pending_{small,large}``
     - ``CTRL.APPLY`` written, written again 1 to S - 3 cycles before the
       slot start of the copy, and followed by an ``OUT_ENABLE`` write that
       takes output 5 out of service with ``pready`` in that slot-start cycle
       or two cycles after it, six rounds with cells for output 5
     - ``CTRL.APPLY`` 0 after the copy, ``STATUS[1]`` 0 two slots after it,
       ``OUT_ACTIVE`` as the one copy left it two and six slots after it,
       the cells for output 5 leave on it (Where requests meet,
       ``CTRL.APPLY`` written while an apply is pending, and a shadow write
       whose ``pready`` is in the slot-start cycle of the copy)
   * - ``drr_apply_{small,large}``
     - classes 0 and 1 on tier 0 after a flush of output 3, each class sent
       from its own input and held in the egress buffer behind a class 7
       cell on the stalled port, new quanta written, and ``CTRL.APPLY``
       written once the first cell of a chosen turn of class 0 is presented,
       so that the copy lands one to three cells into that six-cell turn.
       Three plans run in each of four rounds: 20 cells of each class with
       100-byte payloads and quanta of 650 and 350 changed to 150 and 250,
       with the copy in the first turn; three 240-byte and fourteen 40-byte
       class 0 cells against eight 200-byte class 1 cells with quanta of 240
       and 90 changed to 100 and 60, so that class 1 adds up its deficit over
       turns that send nothing and carries the rest of a charged cell into
       the copy; the same cells with quanta of 240 and 60 changed to 100 and
       30, so that class 1 has sent nothing when the copy lands
     - the departure order of the two classes equal to a deficit round
       robin reference in which the turns up to the one holding the copy add
       the old quanta, every later turn adds the new ones, and every deficit
       is kept across the copy, with the copy seen between the first and the
       last cell of that turn (Transmit, an apply of ``DRR_QUANTUM``)
   * - ``apply_slot_start_{small,large}``
     - ``CTRL.APPLY`` written with ``pready`` in slot-start cycle t, with
       swapped tiers of classes 0 and 7 and output 5 disabled in the shadow,
       and three cells of each of the two classes waiting behind a class 3
       cell on stalled output 3, whose last beat is accepted in t + S - 2.
       ``CTRL``, ``STATUS``, ``OUT_ACTIVE`` or ``FLUSH_BUSY``, one in each
       round, is read with ``penable`` rising in t + S - 1 and t + S + 2.
       Then ``CTRL.APPLY`` completing S to 3 cycles before a slot start,
       followed by a ``CLASS_TIER``, ``OUT_ENABLE`` or ``LOSSLESS`` write
       with ``pready`` in that slot-start cycle, six rounds of each part.
       Then an apply that disables output 5, completing 3 to S cycles before
       the copy, with one read per apply whose ``penable`` rises in the last
       cycle that must show the old value or the first that must show the
       new one, and four applies with a ``LOSSLESS`` or ``RESERVED_MIN[6]``
       write that leaves class 6 lossless without reserved cells, with
       ``penable`` rising in the cycle before the copy or in the copy cycle
     - the copy at t + S and not at t: ``CTRL.APPLY`` and ``STATUS[1]`` 1
       before it and 0 after it, ``OUT_ACTIVE[5]`` 1 then 0,
       ``FLUSH_BUSY[5]`` 0 then 1, the cell presented in t + S - 1 ordered
       by the old tiers and every later one by the new tiers (Registers,
       ``CTRL.APPLY``). The write in the slot-start cycle of the copy is
       left for the next apply: old tiers after the copy and the new ones
       after the next apply, ``OUT_ACTIVE`` and ``FLUSH_BUSY`` unchanged
       until the next apply, and a ``LOSSLESS`` write that marks a class
       whose ``RESERVED_MIN`` is zero refused with ``pslverr`` (Where
       requests meet, a shadow write whose ``pready`` is in the slot-start
       cycle of the copy). With the copy in cycle c, ``CTRL.APPLY``,
       ``STATUS[1]`` and ``OUT_ACTIVE[5]`` read 1 with ``penable`` rising in
       c - 1 and 0 in c, and ``FLUSH_BUSY[5]`` reads 0 in c and 1 in c + 1
       (Registers, Output flush). The lossless-rule write is refused in
       c - 1 and accepted in c, reads back from the shadow, and two later
       applies are refused with ``pslverr`` and leave ``STATUS[1]`` clear
       until ``RESERVED_MIN[6]`` is written again (Flow control)
   * - ``clip_cells_small``
     - ``RESERVED_MIN[1]`` and then ``HEADROOM[3]`` written as 2C + 16, each
       class sent from one input into a stalled output until the buffer is
       full (class 3 lossless, its line card ignoring ``xoff``), then
       ``XON_HYST`` 3000 with class 3 at ``RESERVED_MIN`` 8, ``HEADROOM`` 16
       and ``ALPHA`` 9, paused behind the stalled output and released
     - each register reads back as written, ``BUF_USED`` of the input equal
       to C in the first two steps, and ``xoff`` falls at the XON point
       computed with the hysteresis taken as 2C - 1, less up to three cells
       freed since (Registers, a value above 2C - 1 takes effect as
       2C - 1). There is no large case, because 2C - 1 fills the large
       build's 12-bit fields
   * - ``int_clear_race_{small,large}``
     - a write that clears ``INT_STATUS[2]`` with ``pready`` one cycle
       before, in, or one cycle after the cycle in which a malformed cell
       sets the bit, then the same for bit 3 and a lossless cell refused at
       a full input, each twice
     - the bit set after the write when ``pready`` came no later than the
       set cycle and clear otherwise, ``irq`` high in the set cycle and in
       the cycle after it only when the bit was kept (Where requests meet,
       a write to ``INT_STATUS`` in the cycle an event sets the same bit)
   * - ``int_cycle_{small,large}``
     - lossless cells refused at a full input (bit 3, four times), then a
       single-bit and a double-bit error in a free-list word of input 0
       (bits 1 and 0, twice each, with a reset between the double-bit
       rounds), with ``INT_STATUS``, or ``FENCED`` for bit 0, read with
       ``penable`` one cycle before the expected cycle in alternate rounds
       and in it in the others
     - ``irq`` low in the cycle before and high in the cycle that the
       ``INT_STATUS`` table gives (t + 5 for bits 3 and 0, t + 4 for bit 1,
       t the first beat of the cell that sets it), the read clear before
       that cycle and set in it, ``ECC_FIRST`` valid with memory 0, input 0
       and the free-list position of the flipped word (Registers, and
       Memory errors)
   * - ``egress_tier_stall_{small,large}``
     - output 3 stalled, a class 0 cell presented, a second class 0 cell
       and then three class 7 cells brought into the egress buffer, the
       port started 16 slots later
     - after the presented cell, the three class 7 cells leave before the
       second class 0 cell
   * - ``tier_arrival_ready_{small,large}``
     - a class 7 cell brought into the egress buffer of a ready port at
       every phase of a draining class 0 backlog
     - back to back on the port (see Back-to-back transmit), and the class 7
       cell ahead of every class 0 cell not yet presented 3 cycles after it
       arrived
   * - ``tier_apply_ready_{small,large}``
     - the reset tiers applied at every offset around a class 0 cell
       boundary on a ready port, with a class 7 cell waiting
     - back to back on the port, old tiers only for a cell presented in the
       cycle of the copy or the two cycles after it, new tiers for every
       later cell
   * - ``reset_flush_xoff_small``
     - reset while a flush runs and ``xoff`` is high, a register write in
       the first cycle after reset
     - reset values, ``xoff`` low, counters zero, cells flow after the sweep
   * - ``target_share31_large``, ``share31_periodic_large``,
       ``share7_small``, ``share7_periodic_small``, ``share7_nodrop_small``
     - every other input into output 0 at equal rates, Bernoulli or
       periodic arrivals, with or without admission drops (see Fair
       sharing)
     - every input provably backlogged, each input's share within 5% of
       1/(N-1)
   * - ``target_share124_large``, ``target_share124_k12_large``,
       ``share124_small``, ``share124_k12_small``
     - three interleaved input groups offering 0.25, 0.5 and 1.0 cells per
       slot into output 0, every queue dropping at its class limit for at
       least 4 x 2^k slots before the window (k = 10 and k = 12)
     - each input's share within 10% of its offered rate over the sum of
       offered rates
   * - ``starvation_{output,class}_{small,large}``
     - a tier-0 probe cell under a saturating tier-7 class, at its own
       input or inside a loaded VOQ (see Starvation guard)
     - the probe leaves no later than ``AGE_LIMIT`` + 80 slots after it
       reached the head of its queue
   * - ``age_idle_queue_small``
     - the same probe arriving at a queue that has stood empty for longer
       than ``AGE_LIMIT`` slots
     - the probe does not leave before it has waited ``AGE_LIMIT`` slots
   * - ``age_claim_l1_{small,large}``
     - inputs 1 and 2 each send a tier-0 cell to output 0 in the same cycle,
       input 2 one more behind it, under a tier-6 backlog of input 5 (see
       Aged heads)
     - the two heads leave in consecutive slots, in either order, each
       head within the starvation bound and not before it aged
   * - ``age_accept_l2_{small,large}``
     - input 3 sends five tier-0 cells to output 5 while it keeps a tier-6
       backlog for output 6 (see Aged heads)
     - each of the five leaves only on its own age, within the starvation
       bound, and output 6 loses no more than one slot to each
   * - ``age_bind_voq_{small,large}``
     - as ``age_accept_l2``, with the five tier-0 cells in the tier-6 VOQ
       (3, 6)
     - each of the five leaves only on its own age, within the starvation
       bound
   * - ``target_mcast_latency_small``
     - 25% multicast with fanouts 2 to 8 at 80% mean output load
     - 99th-percentile latency of the top class under 40 slots

Fair sharing
------------

The ``share`` scenario sends class 0 unicast cells from every input except
input 0 to output 0 (the hot output, option ``hot_output``). A warmup of
``warmup`` slots at ``warmup_load`` cells per slot per input builds a
backlog, and then ``slots`` measured slots run at ``load``. Arrivals are
Bernoulli by default. With ``arrivals=periodic`` each input sends exactly one
cell every 1/``load`` slots, with the inputs' phases spread evenly over the
period, so that every input offers the same rate. ``rate_k`` and
``ceiling`` program the rate time constant k and the normalised-length
ceiling exponent w of ``RATE_CFG``. The scenario reads the register, replaces only the fields it
is given, writes it back, applies it and reads it again, so the rate floor
keeps its value. Without either option the reset value (k = 12, w = 8) is
kept. Every share case states both. With ``drop_free=1`` the test fails
when any input drops a cell, which keeps a case in the state where every
queue is past the ceiling and none drops, so that the keys tie. This is the
state of ``target_share31_large``, whose queues held 250 to 330 cells
against a class limit of 928 in a diagnostic run for design review case
S6, which was not repeated. ``share7_nodrop_small`` is its small-build
twin.
A cell counts for its input when its first beat leaves output 0 inside the
window, and each input's share of those cells must lie within
``tolerance`` (5%) of 1/(N-1).

Backlog is shown from the records after the drain. A cell that left on
output 0 was admitted, so the admitted cells an input has received minus the
cells of that input started on output 0 counts every cell that is queued,
waiting to be queued (one per input) or dequeued and not yet transmitted (at
most E + L). That count less E + L + 2 is a lower bound on the cells queued
at the input, and the test fails when it falls below one in any slot of the
window. The test also fails when output 0 carries fewer cells than 98% of
the window's slots. ``RESULT`` lines list, per input, the share, its error,
the cells offered in the window and the least provable queue.

The ``share_weighted`` scenario assigns the inputs in turn to groups with
the offered rates of ``rates`` (by default 0.25, 0.5 and 1.0 cells per
slot, the rates of design review case R2) and sends at those rates through
``warmup`` slots and the window alike. Every queue fills to its class limit
and then drops. Queues that drop are ordered by drop backlog over rate, and
the backlog of a queue approaches its final level with the time constant
2^k slots from the slot in which the queue starts dropping. The lightest
group starts last. The slot of each input's first admission drop is taken
from the records (a good cell that never left), and the test fails unless
every input was dropping at least ``settle`` slots before the window. The
default is 4 x 2^k slots, after which the backlog is within 2% of its
level, so a case at k = 12 needs 12,288 slots more warmup than one at
k = 10.

The expected share of an input is its offered rate over the sum of the
offered rates, counting every offered cell whether admitted or dropped, and
each input must be within ``tolerance`` (10%) of it. The same backlog and
carried-load checks apply. ``RESULT`` lines add, per input, the cells
dropped in the window and the slot of the first drop, then the latest
first drop and its margin before the window, the class limit given by the
admission rules, and the share, offered and dropped cells of each group.

Starvation guard
----------------

The ``starvation`` scenario programs ``CLASS_TIER`` with the probe class 2
at tier 0, the load class 5 at tier 7 and every other class at tier 3,
writes ``AGE_LIMIT`` (300 slots in the cases) and applies both. Inputs 1 to
min(N-1, 15) then send class 5 cells to output 0 at 1.3 cells per slot in
total, and after 200 slots input 0 sends one class 2 probe cell to output 0.
The probe is queued, and so reaches the head of its otherwise empty class
queue, in the first slot that starts at least eight cycles after its last
beat. A new probe is sent 20 slots after
the previous one leaves, three times in all.

.. list-table::
   :header-rows: 1

   * - mode
     - probe input
     - departure seen at
   * - ``output``
     - carries only the probe
     - ``BUF_USED[0]``, read every slot, reading zero
   * - ``class``
     - also sends class 5 cells to output 0 at 0.5 cells per slot, so the
       probe shares its VOQ with a saturating higher tier
     - the first beat of the probe on ``tx_tdata[0]``

Each round fails when the probe leaves later than ``AGE_LIMIT`` + ``bound``
slots after it reached the head (``bound`` is 80, from the interface
specification), when output 0 carried a cell in fewer than 95% of the slots
the probe waited, or when the probe leaves before it has waited
``AGE_LIMIT`` slots. The last means that the higher tier did not hold the
output, so the guard was not exercised. In ``class`` mode the departure is
seen at the transmit port, so the measured wait includes the crossbar and
egress latency. The egress buffer of output 0 holds no backlog there,
because output 0 receives at most one cell per slot and transmits one per
slot.

The first probe of a test arrives at a class queue that has been empty
since reset, which is longer than ``AGE_LIMIT`` in the large build and with
200 slots of settling in the small build. Its early departure is reported
as a note unless ``idle_rule=1`` is given, as in ``age_idle_queue_small``,
which holds the probe to the same rule as every other cell: it has not
waited, so it must not win over the higher tier.

Aged heads
----------

The ``age_claim`` and ``age_accept`` scenarios check how an aged head wins
its grant when another aged head, or the cells behind it, compete for the
same output or input. Both write ``AGE_LIMIT`` (150 slots in the cases) and
keep the reset ``CLASS_TIER``, so that class c has tier c. The aged cells
are class 0. A busy input sends one class 6 cell per slot to its output for
the whole test. A blocking input (input 4) first sends 200 class 7 cells to
the same output at line rate, which take the output from the busy input,
and the test goes on once the last of them has left. The busy input is then
left with a queue of about 200 cells that it keeps at line rate, while the
egress buffer of its output holds no backlog, so every slot that the output
loses shows as a gap at its transmit port.

In ``age_claim`` the busy input is input 5 and the output is output 0.
``RATE_CFG`` gets a rate floor of 0x1000, above the rate of any class 0
queue of the test, and a ceiling exponent w of 0, so that every class 0
queue has the same key from its first cell on. Inputs 1 and 2 then send a
class 0 cell to output 0 in the same cycle and input 2 a second one behind
it. Both heads age in the same slot and their keys tie, so the rotating
pointer of output 0, which the top level does not show, decides which of
the two heads is granted first. The case accepts either order. Output 0
keeps class order, so the transmit order of the class 0 cells is their
commit order. The test fails unless the second head is the next cell after
the first on output 0 and starts one slot later. A VOQ that loses a grant
keeps its age for the next one.

In ``age_accept`` input 3 is the busy input for output 6, and it sends five
class 0 cells to output 5 (``mode=output``) or to output 6 (``mode=voq``).
Each of them can only leave on its own age, because the class 6 queue
outweighs it at input 3 and inside the VOQ until then. With
``mode=output`` the test also fails when output 6 goes more than one slot
without a cell within 30 slots of any of the five departures. With
``mode=voq`` every engine holds VOQ (3, 6) matched, so the VOQ is
committed in consecutive slots. The class of each bind comes from the keys
of the previous commit cycle, in which the class that commit served is
ranked without its age (Queues and service), so a class 0 cell must not
follow the head ahead of it on that head's age.

In both scenarios a head must leave after it has waited ``AGE_LIMIT``
slots and no later than ``AGE_LIMIT`` + 80 slots after it reached the head
of its queue. The first head of a queue reaches it in its enqueue slot, and
a cell behind it when the cell ahead leaves. The departure is the first beat
at the transmit port, and for a cell behind another the wait is the
distance between the two departures, so that the egress latency cancels.
Both tests drain the switch and fail on any drop.

Back-to-back transmit
---------------------

The model checks the back-to-back rule of the Transmit section on every
ready port in every top-level case. The harness reads the cell stream from
the crossbar into the egress units (``valid``, ``first`` and ``last`` of
the interface instance ``cells`` in ``mv_switch``, made public by
``dv/tb/hier.vlt``), and the model keeps the cycle of each complete cell's
last beat per output. In the cycle after a last beat, with ``tx_tready``
high in both cycles, ``tx_tvalid`` must be high when a held cell is at least
``kBackToBackLead`` (3) cycles old. The check is off while a
``DRR_QUANTUM`` written since reset is below the longest payload offered,
and for two slots after an output leaves service. Each case reports its
count of checks.

Tier order
----------

The tier checks of ``registers_shadow`` and ``egress_tier_stall`` send
their cells to output 3 while its ``tx_tready`` is held low. The order of
service across inputs is left to the scheduler, which may take a lower-tier
cell first (keys lag the queues, and engines in flight grant a VOQ for a
class that an earlier engine has already taken). The checks therefore hold
the port until ``BUF_USED`` reads zero at every input, so that every cell
has left its queues, and then four more slots. The interface specification
gives no time from a cell leaving its input to its arrival in the egress
buffer. The four slots cover the crossbar timing of the microarchitecture,
in which the last beat reaches the egress unit S + 3 cycles after the
dequeue and the buffer cell is freed after its read. Once the port runs,
the cell presented while it stalled leaves first, and then every cell of
the higher active tier must leave before any cell of the lower, because
the Transmit section serves the highest tier with a waiting cell first.
That section lets a higher-tier cell pass a lower-tier one that is not yet
presented once it has been in the egress buffer for 3 cycles. The four
slots leave at least that margin after the S + 3 cycles of the crossing,
and ``egress_tier_stall`` keeps the port stalled for 16 slots more.

The check was run against a reversed expectation (class 0 first at the
reset tiers and class 7 first after the swap) on ``registers_shadow_small``
and failed in both phases, with class 7 and then class 0 reported as the
lower tier that left first.

``registers_shadow`` also checks that every tier keeps its own deficit
round robin turn. Classes 2 and 6 are placed on tier 7 and the others on
tier 0, and cells are sent to output 4 while a cell of input 0 is presented
on its stalled port. With a class 2 cell presented, inputs 1 to 4 send
classes 4, 3, 1 and 0. The output grants them in input order, so they reach
the egress buffer against class order, and since the class 2 cell moved only
the turn of tier 7 they must leave as 0134, the first turn of tier 0 after
reset. With a class 7 cell presented, which is on tier 0, inputs 1 and 2
then send classes 2 and 6, which must leave as 62, because class 2 was
served last on tier 7.
The arrival order is taken from the crossbar into the egress unit, and a
round whose cells arrive in the expected departure order fails, because the
turn was not exercised.

Egress order
------------

The model checks every cell presented on ``tx_tvalid`` in every case
against strict priority and the deficit round robin of the Transmit
section (``dv/model/egress.cpp``). It takes each cell entering an egress
buffer from the same cell stream, with the tag, class and payload length of
its first beat and its arrival at its last beat, and removes it at its
first beat on ``tx_tvalid``. ``CLASS_TIER`` and ``DRR_QUANTUM`` come from
the configuration applied through the model.

A presented cell must not be of a lower tier than a held cell that had
waited for the arrival lead K, under the tiers in force at its presentation
(either set in the first three cycles of a copy of changed tiers).

For the deficit round robin the model keeps every state (the deficit of
each class and the class that holds the turn of each tier) that the cells
presented so far allow, and each presented cell must be the head of its
class and the choice of at least one of them. The specification fixes the
lead only for the tier and lets the round robin choose from the cells held
when the next cell is needed. A cell therefore counts for certain only if it
had waited for the lead by the later of the presentation of the cell ahead
and the arrival of the presented cell, and a later one is tried both as held
and as not held. A turn that starts within S + 16 cycles after a copy of
``DRR_QUANTUM`` is tried with both quanta, and a class whose last cell is
presented loses its deficit.

These parts of the round robin are left open by the specification and are
not checked:

* a tier whose turn passes over two or more classes while one of its cells
  may have come too late, because the turn takes cycles and the cell may
  join it part way;
* a lower tier whose turn may have to pass on when a cell of a higher tier
  is chosen, because the lower tier may already have started to pass it.

The deficits of such a tier are unknown until it holds no cell, and are then
zero. The turns after a copy of changed tiers are not defined either, so
the round robin is checked again from the next empty buffer, with the turn
of each tier taken from its first cells. During a flush the buffer is not
followed, and afterwards the cells that came before the flush ended are
dropped and every turn starts at class 0. Each case reports its checks of
each kind and the presentations whose round robin was not checked. In
``drr_traffic_small`` these were 26,307 tier checks, 4,320 round robin
checks and 8,888 presentations not checked.

``RATE_CFG`` and ``AGE_LIMIT`` are in the model's configuration and are
read back against the harness copy, but the model predicts nothing from
them. The rate terms act through the weights and the matching, which the
top-level model does not reproduce (the weight and scheduler benches check
them against their own references). The bound of the starvation guard holds
only while no other queue of the same output or input has had an aged head
in the last 30 slots, which the ports do not show, so it is checked only by
the starvation and age cases, which arrange those conditions.

Multicast latency
-----------------

The ``latency`` scenario writes 64 groups of fanout 2 to 8 drawn on the
test seed and sends Bernoulli traffic of every class, 25% of it multicast
through those groups and the rest unicast to uniform outputs. The rate per
input is set from the groups' mean fanout so that the mean output load is
0.8 cells per slot. After 1,000 slots of warmup, 20,000 slots are measured.
The latency of a cell runs from its first beat in to the first beat of its
last copy out. The 99th percentile over the class of the highest tier
(class 7 at the reset ``CLASS_TIER``) must be under 40 slots, at least 1,000
such cells must be measured and every one of them must reach all of its
outputs. A ``RESULT`` line gives the percentile of every class.

Flow control
------------

The ``flow_flood`` scenario marks class 3 lossless and floods output 0 from
every input with lossy class 7, the highest tier at the reset
``CLASS_TIER``. In every slot each line card tops its queue up to two
class 7 cells and adds a class 3 cell with probability ``lossless_load``,
for output 0 or, with ``lossless_dest=uniform``, for a random output.
While the flood lasts, class 3 cells for output 0 are served only by the
starvation guard, one head cell per input every ``AGE_LIMIT`` slots, so
they back up to the class limit and ``xoff`` rises. The line card acts on
``xoff`` late by ``delay_cycles`` cycles (``delay_slots`` slots unless
given), and a paused class starts no cell while the flood cells go ahead
of it. After ``slots`` slots the flood cells that have not started are
withdrawn. The line card goes on following ``xoff`` until every class 3
cell has started, and then the switch is drained.

.. list-table::
   :header-rows: 1

   * - option
     - default
     - meaning
   * - ``slots``
     - 3000
     - slots of flood
   * - ``lossless_load``, ``lossless_dest``
     - 0.2, ``hot``
     - class 3 cells per slot per input, and their outputs
   * - ``delay_slots``, ``delay_cycles``
     - 8, 8S
     - cycles between ``xoff`` at the port and the line card reading it
   * - ``alpha_lossless``, ``alpha_lossy``
     - 6, 6
     - ``ALPHA`` of classes 3 and 7
   * - ``headroom``
     - C/64
     - ``HEADROOM[3]``
   * - ``pool``
     - reset
     - shared pool P in cells, set through ``RESERVED_MIN`` of the six
       idle classes
   * - ``lone_input``
     - none
     - input that sends class 3 cells and no flood cells

The test fails when a class 3 cell does not leave on its output, when
``xoff`` of class 3 never rose, when the flood lost no cell, and on any
scoreboard, ``xoff``, interrupt or counter error. The ``RESULT`` line gives
the class 3 cells offered and lost, and of the lost ones those that started
after the flood ended (``lost_after_flood``), the flood cells offered and
dropped, and up to the start of the last class 3 cell the input slots that
began with ``xoff`` high, the number of rises, and the class 3 cells that
started in such a slot, in all (``started_paused``) and in the worst single
pause of one input (``worst_pause``).

The longest reaction time that the headroom covers is given by the Flow
control rules: a headroom of h cells covers a line card that starts no cell
of a paused class from R cycles after ``xoff`` rises, for R up to
(h + 1) x S - 4. The testbench line card reads ``xoff`` one cycle after the
port shows it, so ``delay_cycles=127`` is R = 128, the limit for the reset
``HEADROOM`` of C/64 in the large build (32 cells, slots of 4 cycles), and
4 cycles inside the limit of 132 in the small build (16 cells, slots of 8).
Before ``xoff`` rose in the cycle after the admission decision, the large
case lost one lossless cell in a pause that started 33 cells against the 32
of the headroom (99 of 14,258 cells in all). On the current design it
passes.

``flow_reaction_max`` runs the flood at this limit with ``ALPHA`` 15 on
the lossless class. Its limit then moves by 512 cells for every cell that
the free pool gains or loses. Each flood cell freed at the input raises
the limit, so ``xoff`` falls, and the next admission lowers it again with
the class over its limit, so every cell in flight goes to the headroom.
``head[c]`` falls only as class 3 cells are freed, which under the flood
happens once per ``AGE_LIMIT`` slots. With ``ALPHA`` 15 on the flood class
instead, the free pool stays near zero while the flood lasts and the
lossless limit near its reserved minimum, so ``xoff`` falls only after the
class has freed its headroom cells and ``XON_HYST`` more.
``flow_reaction_alpha6_small`` repeats the case at the reset ``ALPHA``.
``target_lossless_reset`` and ``flow_reaction_max_reset_large`` run the
target case and the large reaction case with every register at reset apart
from ``LOSSLESS``. At ``ALPHA`` 6 on both classes the lossless class reaches
its limit only when its shared use is near a third of the pool, because the
flood stays at a limit equal to the free pool. That is about 587 cells in
the large build, so the large reaction case runs 6,000 slots instead of
3,000. The target case's load builds far less than that, and
``target_lossless_paused_reset`` keeps its 10,000 slots and 12-slot
reaction with the load of the reaction cases, all to output 0.
With ``lone_input`` set, that input sends no flood cells. Its class 3 cells
still wait behind the flood of the other inputs for output 0, but its counts
hold nothing else, so the model can tell when the limit is reached
(Reference model).
The small build runs at the reset pool. The large build uses a pool of 256
cells, because at the reset pool class 3 would hold about 1,750 cells per
input and the drain through output 0 would take about 60,000 slots.

The ``flow_fenced`` scenario marks classes 3 and 5 lossless and pauses
class 3 on input 1 behind a stalled output, with the line card following
``xoff`` at once. It then fills the egress buffer of another output, injects
a double-bit error into the reference counts of input 1 and sends a fanout-2
cell from it, whose count is read when its first copy is served. ``FENCED``
is read back to back from the injection, and the first read that names the
input fixes the cycle from which ``xoff[1]`` must equal the active lossless
marks (Reference model). ``LOSSLESS`` is then applied as 0x48, 0, 0x80 and
0x28 while cells of every class keep arriving at the fenced input, and after
reset the input must carry cells again with ``xoff`` low.

Weight bench
------------

The weight bench (``make test-weight``) drives the weight generator,
replicator and group table of one input in the large and formal builds. Its
expected keys come from the rate and backlog recurrences and the lag bounds
of Class-queue weights (section Lag and tolerance), never from the design.

A model of the first lane in the testbench gives the visit of every cycle
from the rules of Class-queue weights, and the scan-order and drop-behind
cases compare it with the lane's state writes, each eight cycles after its
visit. Phase 0 visits the refresh queue unless a visit of that queue is in
flight. Phase 1 visits the ready queue whose head change has waited since
the earliest slot, and among the queues of that slot the first at or after
the rotating position. The other phases, and phase 1 when no head change
waits, visit the first ready queue with events at or after the rotating
position, which then moves to the next queue. Neither the refresh nor the
phase-1 visit of a head change moves it. A visit takes the events of its own
cycle and is in flight until its state write. An event in any other cycle
makes its queue a candidate from the next cycle. A head change that reaches
the lane while a visit of its queue is in flight is kept for the rotation
but does not wait for phase 1, because that visit samples the length after
it. A queue with a head change that still waits keeps the slot of that
change when a further one comes. The refresh position, which the rules do
not tie to the slot count, is taken from the first refresh write, and one
arrival alone sets the rotating position before each case.

In the scan-order case (``test_scan_order``) 16 queues of the first lane,
eight on each side of one queue in index order, get a head change in every
slot, and each other queue of the lane gets one dropped arrival, one queue
per slot. The case fails when a visit differs from the model, or when the
drop shows in a queue's key later than the event lag of the build (37
slots in the large build, 8 in the formal build). On the current design
all 897 cycles compared in the large build (871 visits) and all 769 in the
formal build (736 visits) agreed with the model, and the latest drop showed
11 slots after its arrival in the large build and 4 in the formal build.
The model that took the first head change at or after the rotating position
in phase 1 put 511 of the 897 cycles of the large build out of order on the
current design.

The case of a drop behind the rotation (``test_drop_behind_rotation``)
searches the model for the placement of one dropped arrival with the
longest lag and then runs that placement on the lane. In every slot one
arrival reaches every output of the first lane, the classes in turn, and
the measured queue gets none before its drop. Where these arrivals bring
more queues a slot than the rotation takes (the large build), one head
change a slot goes to the queue 28 entries past the rotating position, so
that phase 1 serves a queue away from the rotation and the rotation
advances S - 2 queues a slot, as the event lag assumes. In the formal build
every queue but the measured one gets a head change in every slot instead.
The search covers every queue of the lane, the drop slots of one refresh
period, a head change on the measured queue alone one or two slots before
its drop or none, and one slot without head changes from the slot before
the drop to the slot after it or none. The case fails when the drop shows
in another slot than the model gives, later than the event lag, or when a
visit differs from the model. On the current design the search gave 35
slots in the large build and 7 in the formal build, and the drop showed
exactly then, with every visit as the model gives. Neither event lag is
reached. The longest placements have the rotation just past the measured
queue when the drop arrives, so the rotation takes the other 63 queues
first (about 32 slots in the large build) and the class key follows 15
cycles after the visit. The event lag also allows for a visit made just
before the drop (the refresh of the drop slot, or the rotation in the last
phase of the slot before it) that keeps the queue in flight up to cycle 8
of the drop slot, counted from its phase 0, while the rotation makes no visit until then and every
rotation cycle after it visits one of the other queues in turn. In the
search the refresh, which takes every queue once in 64 slots, then either
visits the queue first or leaves queues without events that the rotation
skips. ``make formal`` proves the visit bound behind both event lags
(Formal verification, section Weight lane), so 37 and 8 slots are upper
bounds that the search does not reach.

Every case runs with ``rtl/weight/mv_weight_lag_checker.sv`` bound to each
lane. It asserts that arrivals reach the lane only in ``PhEnqueue``, that
every queue with a pending arrival is visited within the visit bound of
Class-queue weights (33 slots in the large build, 6 in the formal build),
and the invariant of the formal proof, the queue's distance from the
rotating position against the rotation cycles since it became a candidate. A
copy of the lane whose rotation moves two entries past each queue it visits,
built without ``mv_weight_checker`` so that the older scan bound does not
stop it first, stops the scan-order case of the formal build on the rotation
progress assertion (cycle 7,275 of a run with ``+only=scan_order``).

In the visit-order case (``test_visit_order``) one queue of the first lane
gets an arrival alone, and two slots later one dropped arrival reaches the
queue just behind it and the queue 16 entries after it. The case fails
unless the queue after it shows its drop first and both show it within the
event lag. It is run at four positions, two of them with the queue ahead
wrapped past the last entry and one with the visited queue at entry 0. Each
position is run twice, once with the refresh of the drop slot 8 entries
from both queues and once with it 8 entries past the queue ahead. In the
second run a lane whose refresh moved the rotating position would show the
queue behind first. On the current design the queue ahead showed its drop
one cycle before the queue behind in all eight runs of both builds. A copy
of the lane whose refresh also moves the rotating position past the
refreshed queue, run with the visit-order case alone, passed the four
positions of the first run and failed the four of the second in both
builds, with the queue behind one cycle ahead. M55 fails the four positions
of the first run in both builds and is killed by
``dv/mutants/run.py --jobs 1 --ids M55``.

No arrival reaches the lane before a cell could be queued after reset. A
cell starts no earlier than the cycle in which the group-table sweep ends
and is queued in the first slot that starts at least eight cycles after its
last beat, so the first arrival comes in the ``PhEnqueue`` cycle of the
first slot that starts S + 7 cycles or more after the end of the sweep. The
bench counts every arrival before that cycle and fails on any. A case can be
run alone with ``+only=NAME`` (the task name without ``test_``), and it then
starts in that cycle. The served-first backlog case started at once after
reset instead (``+from_reset``) stops on the checker's span assertion in
cycle 79 of the large build and 42 of the formal build (counted from the
start of the run), because its arrivals come while the state memory is
still being cleared. Class-queue weights and the interface specification do
not say what such arrivals do.

In the arrival-after-reset case (``test_arrival_after_reset``) the bench is
reset again, and from the first allowed cycle class 0 of every output gets
an arrival in every slot for twice the event lag. Every state write of
those queues in the first lane must match the recurrence at its stamp, and
each queue must be written with a rate within the event lag. The state
memory of the first lane was cleared 64 cycles after reset in the large
build and 32 in the formal build, and the first arrival came 4,109 and 33
cycles after reset. All 240 and 57 state writes matched the recurrence.

Cover points
------------

The tests are built to reach the points below. Each is a cover property in
a bound checker module (a label starting with ``c_``) or, where only the
ports show it, a counter of the top-level harness (``Env::register_covers``
in ``dv/tb/harness.cpp``), which a coverage build writes into the same
coverage data. ``make coverage`` reports each point as hit or missed
(Coverage). Verilator adds the counts of one cover property over every
instance of its module, so a point is hit when any input or output reaches
it. The first five points are the corner cases of the requirements.

.. list-table::
   :header-rows: 1

   * - cover point
     - place
     - counted when
   * - ``c_flush_partly_served``
     - admission checker
     - a flush decrement reaches a cell that has had a service decrement
       since it was queued, so a multicast cell partly served loses a
       destination to a flush
   * - ``c_one_cell_reserved``
     - scheduler checker
     - an engine takes its snapshot while a VOQ holds exactly one cell,
       that cell is not in the commit of the slot and an engine in flight
       holds a reservation of it, so two interleaved matchings meet on one
       cell and the new one must not request it
   * - ``c_group_rewrite_waiting``
     - harness
     - a ``GROUP_DATA`` write completes while a well-formed multicast cell
       of the group, whose first beat came at least S + 4 cycles earlier,
       still has a copy that the model knows to be queued and that has not
       left
   * - ``c_fanout8_at_limit_xoff``
     - admission checker
     - a cell admitted past its class limit into the headroom while the
       class's ``xoff`` is high is queued with a reference count of 8
   * - ``c_zero_rate_floor``
     - weight checker
     - a key is formed for a queue whose rate estimate is zero while
       ``RATE_FLOOR`` is not, so the floor is the denominator
   * - ``c_malformed_<kind>``, one per kind (8 points)
     - harness
     - the first beat of a malformed cell of that kind is accepted
   * - ``c_single_beat_then_good``
     - harness
     - a well-formed cell starts in the first cycle allowed after a one-beat
       frame (S cycles after its first beat)
   * - ``c_tx_stall_three``
     - egress checker
     - a transmit beat stays valid without ``tx_tready`` for three cycles
       or more
   * - ``c_drop_at_limit``
     - admission checker
     - a lossy cell is dropped with its class above its reserved minimum
       and its dynamic threshold
   * - ``c_multicast_empty_set``
     - replicator checker
     - a cell with two or more destinations, none of them in service in
       its enqueue slot, is released
   * - ``c_reset_in_rx_cell``, ``c_reset_in_tx_cell``
     - harness
     - reset is asserted while a receive cell or a transmit cell is partly
       transferred
   * - ``c_access_after_reset``
     - register checker
     - ``psel`` is high in the first cycle after reset
   * - ``c_group_data_sweep_wait``
     - register checker
     - a ``GROUP_DATA`` access waits while the group-table sweep runs
   * - ``c_enable_during_flush``
     - harness
     - an apply returns an output to service before its flush has been
       seen to end
   * - ``c_flush_fenced_cells``
     - VOQ checker
     - an output is flushed while a fenced input holds cells for it
   * - ``c_flush_cell_half_sent``, ``c_flush_first_beat_held``
     - egress checker
     - the flush of an output starts with a transmit cell presented and
       partly taken, or presented with its first beat not yet taken
   * - ``c_disable_apply_phase<p>``, one per phase (8 points)
     - harness
     - a ``CTRL.APPLY`` write that takes an output out of service completes
       in phase p of a slot
   * - ``c_enqueue_output_left``, ``c_enqueue_output_joined``
     - replicator checker
     - a cell is enqueued in the first slot after a destination left or
       returned to service, so one copy is dropped or kept by the change
   * - ``c_xoff_rise``
     - admission checker
     - ``xoff`` of a class rises
   * - ``c_xon_half_reserve``
     - admission checker
     - ``xoff`` of a lossless class falls with the class holding at most
       half its reserved minimum and the hysteresis margin not met, so the
       half-reserve term of the XON point released it
   * - ``c_xoff_at_limit_checked``
     - harness
     - the model checks ``xoff`` high with the class certainly at its limit
   * - ``c_fence_paused_and_running``
     - admission checker
     - an input is fenced with one lossless class paused and another not
   * - ``c_lossless_change_fenced``
     - admission checker
     - the active ``LOSSLESS`` marks change while the input is fenced
   * - ``c_headroom_charge``, ``c_headroom_full``
     - admission checker
     - a lossless cell is charged to the headroom, and a lossless class has
       its whole ``HEADROOM`` charged
   * - ``c_limit_alpha0``, ``c_limit_alpha15``
     - admission checker
     - a cell arrives with its class at its limit under ``ALPHA`` 0 or 15
   * - ``c_dbe_free_list``, ``c_dbe_refcount``, ``c_dbe_next_ptr``
     - admission checker
     - an uncorrectable error is recorded in that memory
   * - ``c_dbe_two_memories``
     - admission checker
     - two memories of one input find double-bit errors in one cycle
   * - ``c_refused_quantum``, ``c_refused_apply``
     - register checker
     - a ``DRR_QUANTUM`` write or a ``CTRL`` apply is refused with
       ``pslverr``
   * - ``c_reset_flush_xoff``
     - harness
     - reset is asserted while a flush runs and ``xoff`` is high

``dv/coverage/cover_points.tsv`` lists the points that ``make coverage``
requires.

Coverage
--------

Coverage is collected from the run of ``make test`` itself. Every model
that ``make test`` builds, apart from the large top-level model, is
verilated with ``--coverage-line`` and ``--coverage-user``, and every run
writes its own data file into ``build/coverage/data``, which ``make test``
empties first. The counted runs are the five unit testbenches, the
scheduler testbench on both builds with its target run and its known-issue
case, and every small-build top-level case. The short large-build case
(``unicast_short_large``) is not counted, because its model is built
without counters.

``make coverage`` depends on ``make test`` and then runs ``make
coverage-report``, so within one make (``make test coverage``, or
``.ci/run``) every test runs once. ``make coverage-report`` alone reports
on the data that an earlier ``make test`` left. ``verilator_coverage``
merges the data files into ``build/coverage/merged.dat`` and writes
annotated sources into ``build/coverage/annotated``, and
``dv/coverage/report.py`` reads the merged file. It prints line and branch
coverage per unit (folder of ``rtl/``) and in total, the totals without
exclusions, every missed line and branch (also written to
``build/coverage/misses.txt``), and every cover point with its count and the
runs that hit it. ``COVERAGE_FLAGS=`` builds the models without counters,
and the report then fails on the missing data.

Verilator places a coverage point at the start of every procedural block
and on every arm of every decision: the ``if`` arm and the ``else`` arm,
also where no ``else`` is written, every ``case`` item including
``default``, and both arms of a conditional operator. Each point names the
source lines that run when it is reached. The report counts:

* lines: every source line that a point names, once per file over all
  builds, testbenches and instances, covered when a point that names it was
  reached;
* branches: every decision arm, once per file, line and column over all
  builds, testbenches and instances, covered when it was reached.

A continuous assignment has no line point of its own. Its conditional
operators are counted as branches, and the rest of it is measured by
neither figure. A generate branch counts only where a build elaborates
it. The checker modules, the testbenches and the wrappers that
Verilator writes for hierarchical blocks are not counted.

``dv/coverage/exclusions.tsv`` lists each excluded region with its file,
the line where it was written, the text of its first line, the text of its
last line (``-`` for a region of one line) and the reason. The region is
found by its text, as ``dv/mutants/run.py`` finds a moved mutant line: the
line whose text, without indentation, equals the first text and lies
nearest to the written line starts it, and the next line from there whose
text equals the last text ends it. An edit above the region therefore
leaves the row valid. The lines in the region and the decision arms that
start in it leave both figures. A row without a reason, a row whose text is
not found and a row that matches no line or arm fail the report. The rows
are of three kinds:

* constant functions that fill a parameter table at elaboration and never
  run in simulation (``step_values`` of the weight decay and log units);
* arms that end in ``return``: the constant tables of the weight generator
  (``exp_table``, ``shift_table``, ``recip_table``, ``log_table``),
  ``count_up`` of the weight lane and ``pick`` of the scheduler's maximum
  arbiter. Verilator 5.052 never counts such an arm: in a small module
  whose ``if`` arm returned in 11 of 20 cycles, the arm read zero. The
  functions run, but the counts of their arms cannot be taken, so which
  table entries were read is not measured;
* the ``default`` arm of the register block's state machine, which only
  the three unused state encodings reach.

The report fails when the total line or branch coverage is under 90%
(``COVERAGE_MIN``), when a listed cover point was not hit or is not in the
data, when the data file of any counted run is missing or cannot be read,
or when the merge fails. ``make coverage`` also fails when ``make test``
fails, and then prints no report.

The counters cost compile and run time in ``make test``. The cost was
measured on earlier designs, before the queue manager checker registered
its order results, and the CI run gives the current time of the small-build
cases with counters (2,218 CPU seconds for the 55 cases). On the small
top-level model, built alone with two jobs and without ccache on the shared
machine, the compile took 205 CPU seconds with the counters against 142
without, and four cases (``uniform_unicast_small``, ``multicast_small``,
``flush_random_small`` and ``target_lossless_small``) took 111.1 CPU
seconds against 55.9. In an earlier ``.ci/run`` the longest cases took 2.4
to 2.6 times their CPU time without counters (``target_uniform95_small``
260 against 106 seconds, ``share124_k12_small`` 167 against 65), and the
50 small-build cases of that design took 1,967 CPU seconds together,
against 996 for the 49 cases timed without counters (Test time). The unit
and scheduler benches were not timed both ways. Before coverage was taken
from the run of ``make test``, ``make coverage`` built and ran every
counted test a second time, which took 50 minutes with two jobs.

Coverage results
~~~~~~~~~~~~~~~~

The CI run gives the current totals: 100.0% of lines and of branches,
with all 51 cover points hit (CI run). The figures per unit below come from
one earlier run of ``make coverage``, on an earlier design, when the target
still built and ran the same tests a second time with the same counters
(50 minutes wall with two jobs on the shared machine). Every test run
passed, apart from the scheduler's ``share_lag`` on the large build, which
missed its share rule on that design and passes since the served-queue
visit. Its report first failed because one exclusion row
named a line by number and the line had moved, which the rows now avoid by
naming their text. With the row corrected, ``make coverage-report`` on the
same data read every expected data file, found no line or branch missed,
and all 50 cover points hit.

.. list-table::
   :header-rows: 1

   * - unit
     - lines covered
     - branches covered
     - lines and arms excluded
   * - ``admission``
     - 319 of 319
     - 103 of 103
     - none
   * - ``common``
     - 67 of 67
     - 30 of 30
     - none
   * - ``csr``
     - 411 of 411
     - 142 of 142
     - 1 line, 1 arm
   * - ``egress``
     - 195 of 195
     - 85 of 85
     - none
   * - ``ingress``
     - 152 of 152
     - 62 of 62
     - none
   * - ``replicator``
     - 74 of 74
     - 32 of 32
     - none
   * - ``sched``
     - 273 of 273
     - 78 of 78
     - 1 line, 2 arms
   * - ``top``
     - 29 of 29
     - 11 of 11
     - none
   * - ``voq``
     - 180 of 180
     - 72 of 72
     - none
   * - ``weight``
     - 264 of 264
     - 82 of 82
     - 261 lines, 248 arms
   * - ``xbar``
     - 51 of 51
     - 20 of 20
     - none
   * - total
     - 2,015 of 2,015 (100.0%)
     - 717 of 717 (100.0%)
     - 263 lines, 251 arms
   * - total without exclusions
     - 2,023 of 2,278 (88.8%)
     - 719 of 968 (74.3%)
     -

The figures without exclusions are printed for reference. The 255 lines
and 249 arms that they miss all lie in the excluded regions: the register
block's ``default`` arm (one line and one arm) and the constant functions,
table functions and ``return`` arms that cannot be counted. The excluded
``else`` arms of ``count_up`` and ``pick`` were reached. The folders ``if``
and ``pkg`` have no counted line, so the package functions (such as the
header CRC) are not measured. A figure of 100% covers procedural code and
conditional operators only, and says nothing of the rest of the continuous
assignments, which hold much of the datapath and the unit glue.

The corner-case points were reached as follows (counts summed over all
runs). The other 45 points were each hit in at least one run, and the
report of ``make coverage`` lists the runs.

.. list-table::
   :header-rows: 1

   * - cover point
     - count
     - hit in
   * - ``c_flush_partly_served``
     - 4,876
     - ``test-admission`` and seven top-level flush and counter cases,
       ``flush_multicast_partial_small`` (176) among them
   * - ``c_one_cell_reserved``
     - 114,708
     - ``test-sched`` (both builds, 12 tests each, ``one_cell`` among
       them) and 45 top-level cases
   * - ``c_group_rewrite_waiting``
     - 2
     - ``group_rewrite_small``, ``flush_group_rewrite_small``
   * - ``c_fanout8_at_limit_xoff``
     - 13
     - ``test-admission``, ``flow_fanout8_small``
   * - ``c_zero_rate_floor``
     - 2,594,453
     - ``test-weight`` and every top-level case, mostly from the refresh
       scan of idle queues


Running
-------

``make test-top`` builds the small build into ``build/topdv/small`` and runs
every small-build line of ``dv/tests/cases/top_tests.txt`` on
``TOPDV_JOBS`` workers (half the cores, at least two).
``make test-top-large`` does the same for the large build in
``build/topdv/large``. The layout build (``pnr``, 4 ports, 64 buffer cells
and 16 groups) has one case, ``on_off_mixed_pnr``, which only the gate-level
checks run (``make pnr-gate-rtl`` on the RTL, see the synthesis document).
The runner lists every case of the other builds as not run. A word ``@NAME`` on a line tags the case, and ``dv/run_tests.py
--tag NAME`` runs the tagged cases only. ``make test-top-large-short``
builds the large build and runs the cases tagged ``@test``, which is
``unicast_short_large`` (300 slots of unicast at load 0.6), and is part
of ``make test``. A single test
is run with ``dv/run_tests.py --builds small --only NAME``, and its log is
in ``build/topdv/logs``. A selection that matches no case fails. The runner
starts the cases with the most slots first, a warmup counted as slots, and
reports the wall and CPU time of every case and of the whole list.

Each flush, flow-control, counter, error and shadow-register case also has
a large-build line with the same scenario and fewer cells, run by
``make test-top-large``, except ``counters_mixed``,
``flow_reaction_alpha6``, ``ecc_double_freelist``,
``ecc_double_nextptr`` and ``clip_cells``, which run in the small build
only.

``dv/known_issues.txt`` lists failing tests, one line each with the reason.
A listed test that fails is reported as a known failure and does not fail
the target. A listed test that passes is reported so that the line can be
removed. The runner ends with the count of known failures and then
``N passed, M failed``, and exits non-zero when an unlisted test fails.

Model build
-----------

Verilator generates the code of a module reached through interface ports
once for every instance. Built flat, the large model is 349 MB of C++ in
1,498 files, most of it the 32 copies of the input tile. The tile therefore
has flat ports, with local copies of the shared interfaces inside it in
which row 0 is its own input, and the testbench build verilates it once as
a hierarchical block (``dv/tb/hier.vlt``) that every input instances. The
error-injection select is compared with the input number at the top instead
of in the admission unit. Read into Yosys, flattened and optimized with
``opt -full``, the small build has the same number of cells of every type
with the tile built flat and as a block, and only the count of named wires
grows by the tile ports.

The bound checkers run inside the block as in the flat model, under
``--assert``. Of the 130 assertion labels in the checker modules, 126 are in
the generated code of the hierarchical large and small models. The other
four (``a_dec_with_read``, ``a_walk_decrement``, ``a_rx_known`` and
``a_tx_keep``) are constant and were also absent from the flat large model.
A checker fault planted in a copy of the repository, the cell-buffer bank
check given the read beat as its write beat, failed ``uniform_unicast_small``
and ``multicast_small`` with the assertion reported inside
``g_input[7].u_tile``. The testbench reaches the design through its ports
only, so nothing else depends on the hierarchy.

Four Verilator limits shape the build:

- A hierarchical block cannot have interface ports.
- A bind into the block module fails in the verilation of the rest of the
  design, where the block is a wrapper without its insides. The cell-buffer
  check is therefore bound to ``mv_cell_buffer`` and takes the reset of the
  cell reader beside it by an upward name (``u_cell_read.rst_n``), which
  also holds in the ingress unit bench.
- With ``-fno-inline`` the block is refused (every modport item is reported
  as not found), so the model is built with module inlining.
- The block wrapper makes every tile output depend on every tile input,
  which Verilator reports as combinational loops through the scheduler.
  ``dv/tb/hier.vlt`` waives ``UNOPTFLAT`` for the testbench build only, and
  ``make lint`` still checks the flat design.

The makefile that Verilator generates verilates the block twice at once
when it runs with more than one job, so ``dv/top.mk`` verilates first and
then compiles in a recursive make that takes its jobs from the calling make,
or runs ``TOPDV_JOBS`` jobs when make was started without ``-j``.

The sizes and peak memory below were measured with ``/usr/bin/time -v``
and two build jobs on the shared eight-core machine, when the tile was
first built as a block. The build times of the block models are given once,
in Test time. The flat large build, with the compile flags used before
those of Test time, was stopped after 66.8 minutes wall and 2,370 CPU
seconds, with its largest output group still compiling after 23 CPU
minutes.

.. list-table::
   :header-rows: 1

   * - build
     - C++ generated
     - peak memory
   * - large, flat
     - 349 MB in 1,498 files
     - 5.7 GB at the stop
   * - large, tile as a block (``make topdv-large``)
     - 11.7 MB for the tile, 53.7 MB for the rest
     - 0.71 GB
   * - small, tile as a block (``make topdv-small``)
     - 5.6 MB for the tile, 12.0 MB for the rest
     - 0.32 GB

On the first block build ``uniform_unicast_large``, ``multicast_large``,
``registers_large``, ``reset_mid_traffic_large`` and ``flush_unicast_large``
passed, and the small-build list of that design passed apart from its
listed known failures.

Test time
---------

``make test`` has every test target as a prerequisite, the small
top-level cases first because they are the longest chain of the run, then
``test-top-large-short``, ``test-sched``, ``test-weight`` and the other unit
targets, and make runs them side by side as jobs free up. Every model is verilated on its own and compiled by a
recursive make that takes its jobs from the calling make, so ``make -j2``
compiles at most two files at once, and a model is rebuilt only when one of
its sources changes. The runner of the top-level cases takes one job and
runs ``TOPDV_JOBS`` cases at a time.

The generated C++ is compiled with these flags (``OPT_FAST`` for the
evaluation code, ``OPT_SLOW`` for constructors and initial values,
``OPT_GLOBAL`` for the Verilator run-time library):

.. list-table::
   :header-rows: 1

   * - models
     - ``OPT_FAST``, ``OPT_SLOW``, ``OPT_GLOBAL``
     - reason
   * - top level (small and large), scheduler
     - ``-O1``, ``-O0``, ``-O1``
     - the cases run for minutes of CPU
   * - admission, egress and VOQ benches
     - ``-Og``, ``-O0``, ``-Og``
     - most of the run-time gain of ``-O1`` for little more compile time
       than ``-O0``
   * - ingress bench
     - ``-O0``, ``-O0``, ``-O0``
     - the six runs took 14 CPU seconds together
   * - weight bench
     - ``-O1``, ``-O0``, ``-O1``
     - the large run took over 100 CPU seconds

No Verilator option that controls assertions or initial values was
changed, and no case, seed or check was removed or shortened. The flags
were chosen from these measurements on the shared machine, made before the
models carried coverage counters:

.. list-table::
   :header-rows: 1

   * - model
     - flags
     - compile (CPU s)
     - run (CPU s)
   * - large admission bench
     - ``-O0``
     - 69
     - 20.4 (seed 1)
   * - large admission bench
     - ``-Og``
     - 78
     - 3.7 (seed 1)
   * - large admission bench
     - ``-O1``
     - 99
     - 2.2 (seed 1)
   * - small top level
     - ``-O2``, ``-O0``, ``-O2``
     - 415 (175 at ``-O1``)
     - no difference above the noise on ``uniform_unicast_small``
   * - ``test-weight``, whole target
     - ``-Og``
     - 490 in all (400 at ``-O1``)
     -
   * - ``test-ingress``, whole target
     - ``-Og``
     - 221 in all (166 at ``-O0``)
     -

Where ccache is installed, every compile goes through it (``OBJCACHE``,
empty to turn it off), with paths hashed relative to the repository. A
second build, or a copy of the repository made by ``make mutants``, then
reuses the objects of identical files. ``.ci/run`` installs ccache and keeps
the cache in ``${TMPDIR:-/tmp}/mv-ccache``. Every figure here was taken
with an empty cache.

The figures below record the build rework of this section, in which the
compile flags above were chosen and every compile was moved into a
recursive make that takes its jobs from the calling make. They were
measured on earlier designs and checkers, before the models of ``make
test`` carried coverage counters, so they are history. The current times
are those of the CI run.

Each target was timed alone with ``make -j2 TARGET`` on the build before
the rework, one after the other, while other jobs kept the load average of
the eight-core machine between 11 and 22. CPU is user plus system time in
seconds. Verilation is the CPU time that Verilator reports, and the runs of
the unit benches were timed again on their own.

.. list-table::
   :header-rows: 1

   * - target
     - verilation
     - C++ compile
     - run
     - CPU
     - wall
   * - small top-level model (``topdv-small``)
     - 14
     - 162
     -
     - 175
     - 153
   * - ``test-top``, 49 cases
     -
     -
     - 996
     - 996
     - 1,537
   * - large top-level model (``topdv-large``)
     - 60
     - 450
     -
     - 509
     - 1,168
   * - ``test-top-large-short``
     -
     -
     - 28
     - 28
     - 91
   * - scheduler models (``sched-build``)
     - 16
     - 203
     -
     - 219
     - 352
   * - ``test-sched`` runs and reference
     -
     -
     - 114
     - 114
     - 227
   * - ``test-admission``
     - 4
     - 103
     - 47
     - 155
     - 328
   * - ``test-egress``
     - 13
     - 171
     - 146
     - 329
     - 777
   * - ``test-ingress``
     - 5
     - 148
     - 14
     - 167
     - 391
   * - ``test-voq``
     - 5
     - 127
     - 7
     - 139
     - 364
   * - ``test-weight``
     - 20
     - 253
     - 127
     - 400
     - 901

Of the 3,231 CPU seconds of the targets timed alone, the 49 small-build
cases took 996, the large model build 509 and the unit benches 1,190. After
the rework ``test-admission`` took 169 CPU seconds (434 s wall),
``test-egress`` 190 (328 s) and ``test-voq`` 123 (271 s), each alone and
with an empty ccache. ``test-ingress`` kept its flags and ``test-weight``
changed only ``OPT_GLOBAL`` (``-O1`` against ``-O0``), and neither was
timed alone again.

.. list-table::
   :header-rows: 1

   * - ``make -j2 test`` from an empty build folder
     - wall
     - CPU
     - load average
   * - before the rework
     - 69.0 minutes
     - 3,151 s (52.5 minutes)
     - 12 to 22 for most of the run
   * - after the rework
     - 20.0 minutes
     - 2,862 s (47.7 minutes)
     - 8 to 11

Before the rework each Verilator build ran two compile jobs of its own
beside the two make jobs, so up to six processes ran at once on the
eight cores. After it the compiles stay within the two make jobs, and the
load was lower during the second run, so the wall times of the two runs
are not comparable and the CPU times are the better measure. Both runs
passed every target, and every figure that a case or bench prints was the
same in both, from the 49 small-build cases and ``unicast_short_large`` to
the matching ratio of ``test-sched`` and the counts of the unit benches.

``make test`` has not been brought within ten minutes on two cores. In the CI
run the 55 small-build cases alone took 1,810 s wall on two workers with
coverage counters (CI run), and shortening them would change the figures
that they report.

CI run
~~~~~~

``.ci/run`` runs ``make -j$(nproc) lint test elab formal coverage
mutants``. The lint of each build and every test target are prerequisites
of this one make, so one job server shares the jobs among all of them.
Make starts the three lints and the small top-level model first, then the
small cases, and once the lint of the large build is done the large model,
``test-sched``, ``test-weight`` and the other benches, ``elab``,
``formal`` and ``mutants``, in that order. The case runners and the mutant copies take half the cores
each, at least two (``TOPDV_JOBS`` and ``MUTANT_JOBS``), and ``formal``
runs its tasks two at a time, the longest first. ``coverage`` reports once
``test`` has passed. The mutants start once the unit and scheduler models
are built, so that their copies find the unmutated objects in ccache. CI
stops a run after 120 minutes, and the run is budgeted at 60 minutes on
two cores.

Verilator needs about 7 GB for the large build, in its lint as in its
model. The model therefore waits for the lint where both run, and each of
them waits up to half an hour until 8 GB are free (``LARGE_MEMORY_KB``),
which on a machine of its own never happens.

These choices shorten the run without changing what it checks:

* coverage comes from the run of ``make test``, instead of a second build
  and run of every counted test;
* a mutant copy builds only the model of its current stage and stops at
  its first failing stage, so a killed row usually builds one model of the
  formal or small build and runs one seed or one test;
* a row of ``dv/mutants/equivalent.tsv`` is proved first, and its test is
  not run once the proof passes, because an equivalent design passes every
  test that the design passes (every such row survived its whole test in
  earlier runs before it was listed). A row whose proof fails runs its
  test like any other row;
* a killed row's failing stage is run on an unmutated copy once, instead
  of every stage of every test before the first row. In a run of ``make
  mutants`` alone, every killed row stopped at the first stage of its test
  (the formal build, or the small build with its first seed or test), so
  the design ran six short stages;
* the mutant and baseline copies compile through the ccache of the run;
* the queue manager checker registers its two order results, so that
  Verilator samples two flags rather than the ring of every list at each
  evaluation (``unicast_short_large`` fell from 291 to 24 CPU seconds).

No case was shortened. The long small-build cases are target rows
(``target_uniform95_small``, ``target_mcast_latency_small``,
``target_lossless_small``) or report figures that depend on their length
(the share cases, whose warmups are set by the rate time constant). The
flow-control cases of 6,000 slots would check fewer lossless cells if
shortened. ``make elab`` leaves out the large build. Read without
``flatten`` (``hierarchy``, ``proc`` and ``check`` per module), Yosys was
still in its SystemVerilog frontend after ten minutes wall and 3.2 CPU
minutes, with 4.8 GB resident, and was stopped.

The schedule was measured piece by piece on cores 0 and 1 while the rest
of the machine carried a layout and synthesis runs (load average 13 to
27), so CPU seconds (user and system) are the measure there and wall times
are not comparable between rows.

.. list-table::
   :header-rows: 1

   * - item
     - measured
     - outcome
   * - lint of the large build
     - 317 to 336 CPU seconds and 7.08 GB. Verilator 5.052 runs its whole
       pipeline up to the C++ emit under ``--lint-only`` (185 of 1,119 s
       wall in the emit stage)
     - kept, no cheaper check with the same warnings was found
   * - top-level models verilated with ``-Wall`` in place of the lint
     - the hierarchical small model stopped on nine ``UNUSEDSIGNAL``
       warnings for interface members inside the tile block (such as
       ``slot_start`` of ``mv_slot_if``), which the flat lint does not
       report. The lint takes 25 CPU seconds for the small build and 10 for
       the formal build
     - not taken, the warnings differ
   * - small top-level model at ``-O2`` with counters
     - compile 479 CPU seconds against 205 at ``-O1`` (Test time).
       ``uniform_unicast_small``, ``share7_small`` and
       ``flow_reaction_max_small`` together 158.5 CPU seconds against 166.0
     - not taken, the compile costs more than the cases save
   * - mutant baselines
     - six first stages (one per test) on the design, 93 CPU seconds, in
       place of the six tests in full. The whole table then took 880 CPU
       seconds for the killed rows, the two waived survivors and the
       baselines, besides the proofs
     - taken
   * - stage order of a row
     - each of the 40 killed rows stopped at the first stage of its test
     - nothing to gain
   * - proofs of M21, M36 and M44 on ``mv_weight_gen``
     - 177 CPU seconds for M21, 90% of it in ``equiv_simple``. The design
       side reads in 2.5 s
     - nothing to share between the rows
   * - ``make elab``
     - 51 CPU seconds for both builds
     -
   * - ccache in a mutant copy
     - the small scheduler model hit 33 of 33 objects, 4.6 CPU seconds
       against 47 for the first build
     - already shared
   * - make's walk order
     - with every target in one make but no rule for the order, the small
       cases started 15.4 minutes into the run, after every unit model,
       ``elab`` and ``formal``, because make starts the runnable targets of
       one walk before it walks again
     - the other models, ``elab`` and ``formal`` wait for the small model
       and the large lint

Each timed run below was made under ``taskset -c 0,1`` on a clean clone
(``git clone``, then ``env HOME=$(mktemp -d) TMPDIR=$(mktemp -d) bash
.ci/run``, so that ccache and the SciPy environment started empty), on the
shared eight-core machine. During the first two the large-build cases and
synthesis ran on cores 2 to 7 (load average 10 to 16). The third had the
machine to itself apart from short builds (load average 2 to 4). During the
fourth a layout, synthesis runs and other builds ran on the machine (load
average 6.7 to 17.1), and its whole run took 5,621 CPU seconds (user and
system).

.. list-table::
   :header-rows: 1

   * - design
     - wall
     - stages (minutes after the start)
   * - before the per-memory double-bit mask and the strengthened checks
     - 4,306 s (71.8 minutes)
     - lint of the three builds 9.5 (the large build 415 CPU seconds and
       6.9 GB in Verilator), ``formal`` 20.2, the 55 small-build cases
       36.3 (1,810 s wall, 2,218 CPU seconds with coverage counters),
       ``unicast_short_large`` 47.2, ``coverage`` 50.7, ``mutants`` 71.8
       (51 rows: 38 killed, 11 proved equivalent, 2 waived)
   * - with the per-memory double-bit mask and the stronger checks, before
       the ``penable`` cycle of the ``FLUSH_BUSY`` reads
     - stopped at 61 minutes
     - ``lint``, ``test``, ``elab``, ``formal`` and ``coverage`` passed in
       58.5 minutes (the 55 small-build cases 2,447 CPU seconds), then the
       run was stopped in ``mutants`` to time the current design
   * - current, before the schedule below
     - 4,625 s (77.1 minutes)
     - lint of the three builds 11.8, the 55 small-build cases 31.9 (1,539 s wall, 2,294 CPU seconds with coverage counters), ``formal`` 39.3, ``unicast_short_large`` 49.5, ``coverage`` 53.5, ``mutants`` 77.1 (53 rows: 40 killed, 11 proved equivalent, 2 waived)
   * - current, one make for the whole run and mutant baselines of the
       failing stages only
     - 3,172 s (52.9 minutes)
     - lint of the three builds 6.9 (the large build 330 CPU seconds in
       Verilator), the 55 small-build cases 27.1 (1,373 s wall, 1,693 CPU
       seconds with coverage counters), ``unicast_short_large`` 37.4,
       ``formal`` 40.5, ``coverage`` 43.4, ``mutants`` from 41.9 to 52.9
       (53 rows: 40 killed, 11 proved equivalent, 2 waived)

The last row was measured before the cases and proofs added since (the
register, error and flow-control rows of Where requests meet, the
strengthened ``drr_apply`` and ``ecc_same_cycle``, ``apply_slot_start`` and
the three visit-bound proofs of the weight lane). Two later runs were
timed the same way, on a clean clone under ``taskset -c 0,1`` with empty
``HOME`` and ``TMPDIR``, the first on the design before the weight lane's
in-flight mask was registered and the second on the current design:

.. list-table::
   :header-rows: 1

   * - load on the other six cores
     - wall
     - CPU (user and system, whole process tree)
   * - four layout threads, the large-build cases and a tile synthesis
       (load average 11 to 12)
     - 3,681 s (61.4 minutes)
     - 7,317 s
   * - a layout on four cores for the first 37 minutes, then nothing
     - 3,054 s (50.9 minutes)
     - 5,932 s
   * - a second ``.ci/run`` of the same design on cores 2 to 7 for the first
       26 minutes, and formal proof searches (load average 4 to 12)
     - 3,489 s (58.2 minutes)
     - 6,775 s

The third run is of the release, with 71 small-build cases, the stronger
model checks and the 62-row mutant table (47 killed, 13 proved equivalent,
2 waived). It passed every check, with 100.0% of 2,086 lines and 751
branches and 51 cover points, and the same commit passed ``.ci/run`` on
cores 2 to 7 in 1,586 s (7,183 CPU seconds). The first two runs passed every
lint, 68 small-build cases,
``unicast_short_large``, every unit bench, ``test-sched``, ``elab``,
``formal``, ``coverage`` (100.0% of lines and branches, 51 cover points)
and ``mutants``, and every figure that the cases print was the same in
both. The first ran the table of 58 rows (44 killed, 12 proved equivalent,
2 waived), the second the table of 60 rows (46 killed, 12 proved
equivalent, 2 waived). The stages were not timed. An earlier run of the
same tests, in which M61 landed on the wrong loop after the wait counter
moved its line and was neither proved nor killed, failed in ``mutants``
after 4,025 s.

The release therefore meets the budget of 60 minutes on two cores, by 1.8
minutes, with a second CI run on the other cores. An earlier design missed
it by 1.4 minutes with the other cores oversubscribed. Every run misses the
requirement's aim of half an hour. The small-build cases, the lint of the
large build, the large model of ``test-top-large-short`` and the proofs on
``mv_weight_gen`` are the largest parts.

With the default jobs, the CI service ran ``.ci/run`` of the current
design in 927 s, and of the two designs before the bind change in 1,700 s
and 1,813 s, on machines whose core count is not known here.

Results
-------

The small-build figures below come from the ``test-top`` run of a two-core
``.ci/run`` of the current RTL (two workers, models with coverage
counters), in which every small-build case passed. The large-build target
rows are in Large-build results.

.. list-table::
   :header-rows: 1

   * - target
     - test
     - required
     - measured
   * - small build, uniform Bernoulli unicast at 95% load over 50,000 slots
     - ``target_uniform95_small``
     - no drop, every VOQ under 64 cells at the end
     - offered load 0.9504, no drop, longest VOQ 12 cells, largest
       ``BUF_USED`` 37
   * - small build, 25% multicast with fanouts 2 to 8 at 80% output load
     - ``target_mcast_latency_small``
     - 99th-percentile latency of the top class under 40 slots
     - 15.1 slots for class 7 over 8,130 cells (mean 7.9, largest 23.1),
       measured output load 0.800, no cell lost
   * - small build, a lossless class while a lossy class floods the same
       inputs, at the reset settings
     - ``target_lossless_paused_reset_small``,
       ``target_lossless_reset_small``
     - no lossless cell lost, ``xoff`` rose
     - 24,051 lossless cells over 10,000 slots, none lost, ``xoff`` rising
       1,141 times and high on 233,927 input slots, longest pause 12 cells,
       65,024 of 77,364 flood cells dropped. ``target_lossless_reset_small``
       lost none of 7,962 lossless cells, with 58,887 of 72,038 flood cells
       dropped, but ``xoff`` never rose, so it fails and is listed
   * - small build, a lossless class while a lossy class floods the same
       inputs, class 3 at ALPHA 2 and 15
     - ``target_lossless_small``, ``flow_reaction_max_small``
     - no lossless cell lost
     - 7,972 and 14,379 lossless cells, none lost, 63,154 and 35,043 flood
       cells dropped

The figures at the reset settings come from ``dv/run_tests.py --builds
small --only target_lossless_paused_reset_small target_lossless_reset_small
flow_reaction_alpha6_small``, the runner of ``make test-top``, on the small
model of the current design with one worker (198, 80 and 123 CPU
seconds), not from the CI run. In that run ``flow_reaction_alpha6_small``
passed with 14,366 lossless cells, none lost, and 491 rises of ``xoff``.

The directed and diagnostic figures of the CI run are listed below.

.. list-table::
   :header-rows: 1

   * - test
     - measured
   * - ``buffer_full_small``
     - ``BUF_USED`` 464 at the class limit, 528 of 728 flood cells admitted
       (464 to 533 expected)
   * - ``reset_mid_traffic_small``
     - first cell after each reset accepted 1,024 cycles after ``rst_n``
       rose
   * - ``multicast_same_slot_small``
     - every copy of each multicast cell started in the same cycle
   * - ``starvation_output_small``
     - probes left their input 323, 360 and 360 slots after reaching the
       head (bound 380)
   * - ``starvation_class_small``
     - probes started on output 0 after 324, 361 and 359 slots (bound 380)
   * - ``age_idle_queue_small``
     - the probe at a queue empty since reset left its input 323 slots
       after reaching the head, behind the saturating tier-7 class

Fair-sharing results
~~~~~~~~~~~~~~~~~~~~

From the same run, at the reset ``RATE_CFG`` (k = 12, w = 8) apart from
``share124_small`` (k = 10). In every case output 0 carried 10,000 cells in
the 10,000 measured slots, and every input was provably backlogged through
the whole window.

.. list-table::
   :header-rows: 1

   * - test
     - k
     - shares
     - worst error
     - least provably queued
   * - ``share7_small``
     - 12
     - 0.1381 to 0.1477 against 1/7 (0.1429)
     - 3.4% (input 2)
     - 233 cells
   * - ``share7_periodic_small``
     - 12
     - 0.1406 to 0.1459 against 1/7
     - 2.1% (input 6)
     - 245 cells
   * - ``share7_nodrop_small``
     - 12
     - 0.1428 to 0.1429 against 1/7, no cell dropped
     - 0.0% (input 1)
     - 102 cells
   * - ``share124_small``
     - 10
     - groups 0.209, 0.264 and 0.526 against 0.200, 0.267 and 0.533
     - 6.8% (input 1)
     - 365 cells
   * - ``share124_k12_small``
     - 12
     - groups 0.198, 0.263 and 0.539 against 0.200, 0.267 and 0.533
     - 3.4% (input 2)
     - 375 cells

In ``share7_nodrop_small`` the keys tie, and the rotating pointers split
the output exactly. The queues of the other two equal-share cases reach the
class limit of 464 cells between slots 7,100 and 7,510, inside the window,
and drop from then on (924 and 1,018 cells dropped in the window), so the
drop backlogs order them for the rest of the window. In the 1:2:4 cases the
lightest group started dropping by slot 2,230 (k = 10) and 2,189 (k = 12),
which is 5,770 and 18,811 slots before the window against the 4,096 and
16,384 that the settle check requires.

Every share case also prints the shares from an empty switch
(``from_empty`` lines). They count the cells that left output 0 in the
first 10,000 slots after every input became backlogged, by the slot of
their first beat on ``tx_tvalid`` as the measured shares do, at the same
``RATE_CFG``. An input counts as backlogged from the slot after the first
slot at whose end it holds more cells than the E + L + 2 that may already
have left its queues, by the count of the backlog check above. The worst
error is printed against the tolerance of the row and is not judged. The
case fails only when the figure cannot be formed, because some input was
never shown backlogged or fewer than 10,000 slots of traffic were left
after that slot. The measured window of each row starts after its warm-up:

.. list-table::
   :header-rows: 1

   * - test
     - warm-up before the measured window
     - backlogged from slot
     - shares from an empty switch
     - worst error from empty
   * - ``share7_small``
     - 2,000 slots at 0.3 cells per slot per input, then 0.17
     - 470
     - 0.1392 to 0.1455
     - 2.6% (input 1), within 5%
   * - ``share7_periodic_small``
     - 2,000 slots at 0.3, then 0.17, periodic
     - 441
     - 0.1403 to 0.1489
     - 4.2% (input 2), within 5%
   * - ``share7_nodrop_small``
     - 2,000 slots at 0.25, then 0.155
     - 917
     - 0.1428 to 0.1429
     - 0.0% (input 5), within 5%
   * - ``share124_small``
     - 8,000 slots at the rates of the window
     - 607
     - groups 0.161, 0.251 and 0.588
     - 21.1% (input 7), outside 10%
   * - ``share124_k12_small``
     - 21,000 slots at the rates of the window
     - 612
     - groups 0.136, 0.256 and 0.608
     - 33.2% (input 1), outside 10%

The large rows warm up for 2,000 slots at 0.16 cells per slot per input and
then run at 0.04 (``target_share31_large``, ``share31_periodic_large``),
and for 10,500 slots (``target_share124_large``) and 22,500 slots
(``target_share124_k12_large``, ``share124_k12_age_max_large``) at the
rates of the window. Their figures from an empty switch are in Large-build
results. ``target_share31_large`` was backlogged from slot 686, and the
1:2:4 rows from slot 345 (k = 10) and 374 (k = 12).

The small figures come from one run of ``dv/run_tests.py --builds small
--only`` with the five small cases on the current design, which gave the
same measured shares as the table above. Starting from an empty switch the
equal-rate shares stay within 5% of the target, and the 1:2:4 shares do
not, because the lightest group gets too little (0.161 and 0.136 against
0.200) while the drop backlogs build up. In ``share7_small`` input 3 was
not provably backlogged in every slot of the window from empty (least
provable queue 0), and in the other rows the least provable queue of some
input fell to 1 or 2 cells.

Large-build results
~~~~~~~~~~~~~~~~~~~

``make test-top-large`` ran once on the current RTL, with the testbench
of that RTL before the stronger model checks of the register settings,
``STAT_CLEAR``, the ECC counts, the egress order and the fenced and flushed
counters, four cases at a time on a machine shared with two layouts and
unit runs. Its 58
cases took 7,022 s wall and 14,059 CPU seconds, with every bound checker in
the model. 57 passed and ``target_share124_large`` failed, as listed. Every
target figure below equals that of the run of the design before the
registered in-flight mask and the pairwise VOQ key selection, both proved
equivalent to what they replaced (Formal verification). The lossless cases
at the reset settings (``target_lossless_paused_reset_large``,
``target_lossless_reset_large`` and ``flow_reaction_max_reset_large``) came
after that run and were run alone on the same RTL by its runner.

The target rows gave:

* ``target_share31_large``: shares 0.0322 to 0.0324 against 1/31, worst
  input error 0.4%, every input backlogged, no drop in the window.
  ``share31_periodic_large``: worst 0.2%.
* ``target_share124_k12_large`` (the reset k = 12): the groups get 0.161,
  0.280 and 0.559 against 0.155, 0.282 and 0.563, worst input error 7.2%
  (input 19). ``share124_k12_age_max_large``, where no head ages: 0.157,
  0.281 and 0.562, worst 7.2% (input 1).
* ``target_share124_large`` (k = 10): 0.177, 0.291 and 0.532, worst 22.1%
  (input 19), not met and listed.
* ``target_lossless_large`` (class 3 at ALPHA 0): 6,293 lossless cells over
  10,000 slots, none lost, ``xoff`` high on 1,286,708 input slots, 279,308
  of 317,713 flood cells dropped. ``flow_reaction_max_large`` (ALPHA 15,
  256-cell pool): 14,258 lossless cells, none lost, 83,747 of 89,474 flood
  cells dropped.
* At the reset settings, ``target_lossless_paused_reset_large``: 47,889
  lossless cells over 10,000 slots, none lost, ``xoff`` rising 1,233 times
  and high on 1,426,095 input slots, the longest pause 12 cells, 271,341 of
  301,665 flood cells dropped. ``target_lossless_reset_large``: 6,504
  lossless cells over 10,000 slots, none lost, 277,307 of 313,498 flood
  cells dropped, but ``xoff`` never rose, so the case fails and is listed.
  ``flow_reaction_max_reset_large``: 28,719 lossless cells over 6,000
  slots, none lost, ``xoff`` rising 80 times and high on 758,778 input
  slots, the longest pause 32 cells, 145,419 of 174,182 flood cells
  dropped. These three cases ran alone on the current design, by
  ``dv/run_tests.py --builds large --timeout 5400 --only NAME`` on the
  model of ``make topdv-large`` with at most two workers (1,404, 765 and
  1,003 CPU seconds).
* ``starvation_output_large``: probes left their input 332, 360 and 360
  slots after reaching the head. ``starvation_class_large``: probes started
  after 332, 361 and 361 slots (bound 380 for both).
* From an empty switch (``from_empty``), over the first 10,000 slots after
  every input was backlogged: ``target_share31_large`` 0.4% and
  ``share31_periodic_large`` 0.2%, within 5%. ``target_share124_k12_large``
  75.2% (groups 0.040, 0.157 and 0.803), ``share124_k12_age_max_large``
  87.2% (0.021, 0.158 and 0.820) and ``target_share124_large`` 38.9% (0.103,
  0.224 and 0.673), each outside 10%.

.. list-table::
   :header-rows: 1

   * - test
     - result
     - CPU seconds
   * - ``age_accept_l2_large``
     - pass
     - 39
   * - ``age_bind_voq_large``
     - pass
     - 36
   * - ``age_claim_l1_large``
     - pass
     - 33
   * - ``apply_pending_large``
     - pass
     - 32
   * - ``apply_slot_start_large``
     - pass
     - 40
   * - ``counters_full_load_large``
     - pass
     - 332
   * - ``disable_mid_rx_large``
     - pass
     - 25
   * - ``drr_apply_large``
     - pass
     - 54
   * - ``ecc_double_refcount_large``
     - pass
     - 387
   * - ``ecc_first_two_large``
     - pass
     - 240
   * - ``ecc_inject_twice_large``
     - pass
     - 478
   * - ``ecc_same_cycle_large``
     - pass
     - 724
   * - ``ecc_single_large``
     - pass
     - 306
   * - ``egress_tier_stall_large``
     - pass
     - 19
   * - ``flow_alpha_large``
     - pass
     - 354
   * - ``flow_drain_xon_large``
     - pass
     - 355
   * - ``flow_fanout8_large``
     - pass
     - 367
   * - ``flow_fenced_large``
     - pass
     - 244
   * - ``flow_lossy_lossless_large``
     - pass
     - 870
   * - ``flow_reaction_max_large``
     - pass
     - 566
   * - ``flow_xoff_both_large``
     - pass
     - 204
   * - ``flow_xoff_lone_large``
     - pass
     - 602
   * - ``flow_xoff_shared_large``
     - pass
     - 246
   * - ``flush_enqueue_edge_large``
     - pass
     - 267
   * - ``flush_fenced_large``
     - pass
     - 467
   * - ``flush_group_rewrite_large``
     - pass
     - 236
   * - ``flush_mask_enqueue_large``
     - pass
     - 310
   * - ``flush_multicast_partial_large``
     - pass
     - 264
   * - ``flush_random_large``
     - pass
     - 248
   * - ``flush_reenable_large``
     - pass
     - 241
   * - ``flush_same_slot_large``
     - pass
     - 308
   * - ``flush_tx_stalled_large``
     - pass
     - 240
   * - ``flush_unicast_large``
     - pass
     - 255
   * - ``group_rewrite_large``
     - pass
     - 21
   * - ``int_clear_race_large``
     - pass
     - 88
   * - ``int_cycle_large``
     - pass
     - 297
   * - ``malformed_large``
     - pass
     - 257
   * - ``multicast_large``
     - pass
     - 58
   * - ``multicast_same_slot_large``
     - pass
     - 24
   * - ``registers_large``
     - pass
     - 38
   * - ``registers_shadow_large``
     - pass
     - 291
   * - ``reset_flush_xoff_large``
     - pass
     - 248
   * - ``reset_mid_traffic_large``
     - pass
     - 53
   * - ``shadow_twice_large``
     - pass
     - 34
   * - ``share124_k12_age_max_large``
     - pass, earlier testbench
     - 1,097
   * - ``share31_periodic_large``
     - pass, earlier testbench
     - 414
   * - ``starvation_class_large``
     - pass
     - 57
   * - ``starvation_output_large``
     - pass
     - 44
   * - ``stat_clear_traffic_large``
     - pass
     - 56
   * - ``stat_read_large``
     - pass
     - 381
   * - ``target_lossless_large``
     - pass
     - 1,018
   * - ``target_share124_k12_large``
     - pass, earlier testbench
     - 1,089
   * - ``target_share124_large``
     - failed, listed
     - 884
   * - ``target_share31_large``
     - pass, earlier testbench
     - 403
   * - ``tier_apply_ready_large``
     - pass
     - 44
   * - ``tier_arrival_ready_large``
     - pass
     - 24
   * - ``unicast_short_large``
     - pass
     - 30
   * - ``uniform_unicast_large``
     - pass
     - 52

The cases added in the earlier runs, and ``registers_shadow``, ``ecc_single``
and ``drr_apply``, took the CPU times below on the loaded machine, alone. The small cases ran in models with coverage counters and
the large cases with one job. The small times of the two exact-count cases
differ from those in Flow-control results, which come from other runs.

.. list-table::
   :header-rows: 1

   * - case
     - small build (CPU s)
     - large build (CPU s)
   * - ``shadow_twice``
     - 2.2
     - 16.4
   * - ``apply_pending``
     - 2.8
     - 17.4
   * - ``int_clear_race``
     - 8.8
     - 53.6
   * - ``int_cycle``
     - 35.7
     - 208.8
   * - ``drr_apply``
     - 11.5
     - 65.2
   * - ``apply_slot_start``
     - 9.6
     - 48.0
   * - ``clip_cells``
     - 24.7
     - no large case
   * - ``stat_clear_traffic``
     - 8.9
     - 50.5
   * - ``ecc_same_cycle``
     - 11.1
     - 182.9
   * - ``ecc_inject_twice``
     - 20.2
     - 333.7
   * - ``ecc_first_two``
     - 11.5
     - 160.0
   * - ``registers_shadow``
     - 22.1
     - 221.1
   * - ``ecc_single``
     - 28.2
     - 233.5
   * - ``flow_xoff_shared``
     - 11.2
     - 160
   * - ``flow_xoff_both``
     - 9.1
     - 145

The ``ecc_same_cycle`` row was measured before the case met the same cycle
in three pairings of errors. In its current form the small case took 19.3 s
and 24.8 s of CPU in two runs of a model without coverage counters, and the
large case 724 s in the run above.

Aged-head results
~~~~~~~~~~~~~~~~~

The small rows come from the CI run and the large rows from the run of
Large-build results, except the first waits of the ``age_bind_voq`` rows,
which were measured with the bind change. The waits in parentheses are
those of the two runs, in which both bind cases failed. Every case runs at
``AGE_LIMIT`` 150 (bound 230 slots), and waits are in slots after the cell
reached the head of its queue.

.. list-table::
   :header-rows: 1

   * - test
     - measured
   * - ``age_claim_l1_small``
     - input 2's head one slot after input 1's, waits 185 and 186, input
       2's second cell 191
   * - ``age_claim_l1_large``
     - input 1's head one slot after input 2's, waits 189 and 190, input
       2's second cell 193. Before the claim fix the second head left two
       slots after the first, with a tier-6 cell between them
   * - ``age_accept_l2_small``
     - waits 161, 192, 192, 193 and 193, the busy output's longest gap
       around each departure 2 slots
   * - ``age_accept_l2_large``
     - waits 165 and four of 192, the busy output's longest gap around each
       departure 2 slots. Before the accept fix the four cells behind the head
       left in the four slots after it and output 6 went five slots without
       a cell
   * - ``age_bind_voq_small``
     - waits 167 and four of 192 (waits 167, 1, 191, 1 and 191 before the
       served class lost its age bit in the next bind)
   * - ``age_bind_voq_large``
     - waits 170 and four of 192 (170, 1, 191, 1 and 191 before)

Flush, flow-control, counter and error tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every flush, flow-control, counter, error and shadow-register case of the
small build that existed then passed in the ``make test-top`` run that gave
the figures below. The run came before the cases of the time table in
Large-build results and before the memory-error and turn checks of
``registers_shadow``.

.. list-table::
   :header-rows: 1

   * - test
     - measured
   * - ``flush_same_slot_small``
     - 4,352 cells through the flushed inputs afterwards, none missing
   * - ``flush_multicast_partial_small``
     - 176 cells held for the stalled output before its flush,
       ``BUF_USED`` zero after it
   * - ``flush_reenable_small``
     - the enable seen held in 48 reads, then ``OUT_ACTIVE`` set
   * - ``flush_random_small``
     - 19 flushes under 2,923 offered cells, no counter outside the model's
       bounds
   * - ``flush_enqueue_edge_small``
     - a cell ending in the slot before a disable is dropped in every
       phase, one ending two slots before is queued only when it ends in
       phase 0, and one ending three or four slots before is queued. The enable gives
       the mirror image. ``CTRL.APPLY`` read three cycles after the write
       is pending for write phases 0 to 5 and copied for 6 and 7, where the
       read falls after the slot start
   * - ``ecc_double_{freelist,refcount,nextptr}_small``
     - fenced 8,350, 108 and 159 cycles after the injection, later arrivals
       dropped, recovery after reset. No output is flushed, so the fenced
       input's queued copies count neither as flushed nor as discarded
   * - ``ecc_single_small``
     - ``ECC_CORRECTED`` 9 for 9 injected single-bit errors, no cell lost
   * - ``counters_mixed_small``, ``counters_full_load_small``
     - every counter inside the model's bounds, 13,123 and 16,893 cells
       accepted

The model expects a cell in exactly one enqueue slot, the first that
starts at least eight cycles after its last beat (doc/interface.rst,
Destinations), and masks its set by the outputs in service in that slot.

``flush_tx_stalled_large`` and ``flush_mask_enqueue_large`` failed on a
large model of the design before the enqueue slot was fixed. The ingress
then retired a cell four to eight cycles after its last beat and the
replicator waited one more slot, so the large build queued a cell two or
three slots after the slot of its last beat. A cell that ended three slots
before a disable was counted dropped, and copies of cells that ended while
the output was out of service, three slots before its enable, left on it.
On a large model of the fixed design both pass, and
``flush_enqueue_edge_large`` passes with every cell in its exact enqueue
slot.

``flush_reenable_small`` also finds a flush that does not end after an
enable written during it, and ``reset_flush_xoff_small`` finds ``xoff``
high during reset.

The cycle checks of the interrupt bits, ``irq``, ``BUF_USED``, the shadow
write in the slot-start cycle of a copy, the double ``STAT_CLEAR``, the
cancelled held enable and ``xoff`` after a ``LOSSLESS`` apply passed in
``malformed_small``, ``registers_shadow_small``, ``stat_read_small``,
``ecc_single_small``, ``flush_reenable_small`` and ``flow_drain_xon_small``.
In ``malformed_small`` ``irq`` rose 9 cycles after the last beat of the
malformed cell. The large cases of these scenarios are in Large-build
results.

The figures below come from one run of ``dv/run_tests.py --builds small``,
the run of ``make test-top`` without coverage, made before the bind change,
in which 54 cases passed and ``age_bind_voq_small`` failed, as then listed.
In ``flush_reenable_small`` the reads around the cancelled enable saw
``FLUSH_BUSY`` high at a slot start and low 3 cycles later, with ``irq`` 2
cycles after that slot start. In ``registers_shadow_small``, which then sent
one cell of class c from input 4 - c on one tier behind a presented class 7
cell, the four cells reached the egress buffer in class order 3, 2, 1, 0 and
left as 0, 1, 2, 3. In ``stat_read_small`` ``CTRL.STAT_CLEAR`` read 1
eight times after the read during the clear. In ``malformed_small`` the
one-beat cell raised ``irq`` S + 8 cycles after its first beat and the held
cell 9 cycles after its last beat. In
``ecc_single_small`` each of the three free-list words raised ``irq`` 4
cycles after the first beat of the cell that the pointer reuse order names.
``ecc_single_large`` now runs two repeats, so its reads at t + 5 and t + 6
both run. It ran one repeat, with the read at t + 5 alone, in the run of
Large-build results.

Flow-control results
~~~~~~~~~~~~~~~~~~~~

Every figure of this section was measured on the design before ``xoff``
rose in the cycle after the admission decision, with the cycle-by-cycle
``xoff`` checks of the Reference model section. The small cases were run by
``make test-top`` (with ``TOPDV_JOBS=1``), the large ones by
``dv/run_tests.py --builds large --only NAME`` on the model of ``make
topdv-large``. ``flow_lossy_lossless_large`` was measured before that, on a
large model that lacked the ``delay_cycles`` and ``pool`` options and the
rise and pause counts and counted ``xoff`` input slots during the flood
only. The small-build target rows of the current design are in Results,
and the large cases are in Large-build results.

.. list-table::
   :header-rows: 1

   * - test
     - lossless offered, lost
     - lossy dropped of offered
     - ``xoff`` input slots, rises, worst pause
     - result
   * - ``flow_lossy_lossless_small``
     - 1,153, none
     - 17,198 of 23,769
     - 55,541, 60, 8
     - passes
   * - ``flow_lossy_lossless_large``
     - 4,830, none
     - 62,313 of 93,733
     - 62,595, not reported
     - passes
   * - ``target_lossless_small``
     - 7,972, none
     - 61,306 of 74,479
     - 57,126, 116, 12
     - passes
   * - ``target_lossless_large``
     - 6,293, none
     - 279,525 of 317,159
     - 1,093,331, 222, 12
     - passes
   * - ``flow_reaction_max_small``
     - 14,379, none
     - 34,924 of 41,204
     - 79,377, 386, 16
     - passes
   * - ``flow_reaction_max_large``
     - 14,258, 99 (80 after the flood stopped)
     - 82,843 of 88,335
     - 280,913, 163, 32
     - failed on that design, passes on the current design
   * - ``flow_reaction_alpha6_small``
     - 14,366, none
     - 36,986 of 45,356
     - 133,058, 491, 16
     - passes
   * - ``flow_xoff_lone_small``
     - 14,574, none
     - 29,826 of 36,021
     - 79,823, 397, 16
     - passes
   * - ``flow_xoff_lone_large``
     - 14,350, 83 (70 after the flood stopped)
     - 79,993 of 85,348
     - 280,058, 162, 32
     - failed on that design, passes on the current design

The ``xoff`` checks of the same runs, as counted on their ``RESULT``
lines (class cycles are input and class pairs times cycles):

.. list-table::
   :header-rows: 1

   * - test
     - at the limit, high
     - below XON, low
     - rises, falls checked
     - fenced cycles
   * - ``flow_lossy_lossless_small``
     - 0
     - 141,720
     - 60, 60
     - 0
   * - ``target_lossless_small``
     - 0
     - 218,936
     - 116, 116
     - 0
   * - ``target_lossless_large``
     - 0
     - 2,170,824
     - 222, 222
     - 0
   * - ``flow_reaction_max_small``
     - 0
     - 196,848
     - 389, 389
     - 0
   * - ``flow_reaction_max_large``
     - 0
     - 42,264
     - 163, 163
     - 0
   * - ``flow_reaction_alpha6_small``
     - 0
     - 170,192
     - 492, 492
     - 0
   * - ``flow_xoff_lone_small``
     - 7,299
     - 208,520
     - 398, 398
     - 0
   * - ``flow_xoff_lone_large``
     - 4,421
     - 48,976
     - 163, 163
     - 0
   * - ``flow_fenced_small``
     - 0
     - 289,899
     - 1, 0
     - 15,869
   * - ``flow_fenced_large``
     - 0
     - 3,416,227
     - 1, 0
     - 51,047

No ``xoff`` check failed in any of these runs. In ``flow_xoff_lone_large``
the ``xoff`` of input 1 was high whenever its class was certainly at the
limit, yet 83 lossless cells were lost, the ten that the test prints all on
inputs that also carry the flood, as in ``flow_reaction_max_large``. Both
cases pass on the current design, in which ``xoff`` rises in the cycle
after the admission that reaches the limit.

In ``flow_fenced`` the fence was read 53 cycles (small) and 41 cycles
(large) after the injection, ``xoff`` of the input read 0x28 with classes 3
and 5 lossless, and 0x48, 0, 0x80 and 0x28 after the four applies.

.. list-table::
   :header-rows: 1

   * - test
     - measured
   * - ``flow_alpha_small``
     - lossy class at its limit exactly (30 cells at ALPHA 0, 911 at
       ALPHA 15), lossless class at 38 (limit 30) and 903 (limit 895)
       cells while paused
   * - ``flow_alpha_large``
     - lossy class at its limit exactly (60 cells at ALPHA 0, 1,821 at
       ALPHA 15), lossless class at 69 (limit 60) and 1,798 (limit 1,789)
       cells while paused
   * - ``flow_fanout8_small``
     - ``BUF_USED`` 456 when ``xoff`` rose, the limit of the Admission
       rules
   * - ``flow_fanout8_large``
     - ``BUF_USED`` 913 when ``xoff`` rose against the limit of 912, within
       the two cells allowed
   * - ``flow_drain_xon_small``
     - ``BUF_USED`` 911 while paused, ``xoff`` fell after the drain, no
       lossless cell lost
   * - ``flow_drain_xon_large``
     - ``BUF_USED`` 1,821 while paused, ``xoff`` fell after the drain, no
       lossless cell lost

The exact-count cases were run by ``dv/run_tests.py --only`` on the
current design. In every one ``BUF_USED`` equalled the counts of the
Admission rules, every decision agreed with the ports, and ``xoff`` matched
the rules in every cycle of the admissions.

.. list-table::
   :header-rows: 1

   * - test
     - the admission that reaches the limit
     - counts at the end of the admissions
     - fall
     - CPU
   * - ``flow_xoff_shared_small``
     - class 7, class 3 at use 52 with shared use and free pool 36
     - class 3 use 56 with 4 headroom cells, class 7 use 172, 600 cells
       decided
     - after free 4, the first free that brings ``head[c]`` to zero
     - 12.1 s
   * - ``flow_xoff_both_small``
     - class 7, class 3 at use 110 with shared use and free pool 94, also
       at its XON point of 110
     - class 3 use 116 with 6 headroom cells, class 7 use 20
     - after free 7, one after the free that brings ``head[c]`` to zero
       and leaves the class at its limit and its XON point
     - 10.2 s
   * - ``flow_xoff_shared_large``
     - class 7, class 3 at use 75 with shared use and free pool 43
     - class 3 use 80 with 5 headroom cells, class 7 use 245, 600 cells
       decided
     - after free 5, the first free that brings ``head[c]`` to zero
     - 160 s
   * - ``flow_xoff_both_large``
     - class 7, class 3 at use 158 with shared use and free pool 126, also
       at its XON point of 158
     - class 3 use 164 with 6 headroom cells, class 7 use 36
     - after free 7, as in the small build
     - 145 s

Register, counter, memory-error and egress-order checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the ``pslverr`` and shadow read-back checks, the flushed and discarded
bounds, the fenced ``BUF_USED`` bounds, the ECC counts of read words, the
counter clear at its write and the egress order checks in place, ``make
test-top`` (``TOPDV_JOBS=2``) passed all 69 small cases in 1,145 s wall and
2,245 CPU seconds on the loaded machine, and ``make test-top-large-short``
passed. Over the small cases the egress order check made 946,530 tier
checks and 895,701 round robin checks. The large cases below were run
alone, with two jobs, and passed. The rest of ``make test-top-large`` was
not run with these checks.

.. list-table::
   :header-rows: 1

   * - case
     - measured
     - CPU
   * - ``ecc_single_large``
     - six flips read and counted, three never read and not counted
     - 296 s
   * - ``flush_fenced_large``
     - ``BUF_USED`` of the fenced input 5, bounds 0 to 7
     - 374 s
   * - ``registers_shadow_large``
     - fenced ``BUF_USED`` 9, 1 and 10 against 0 to 27, 0 to 1 and 0 to 74,
       15,452 round robin checks, 1,760 presentations not checked
     - 277 s
   * - ``drr_apply_large``
     - 331 round robin checks, none left out
     - 49 s
   * - ``apply_slot_start_large``
     - ``pslverr`` of every access as the register map gives it, and the
       shadow read-back
     - 37 s
   * - ``stat_clear_traffic_large``
     - every counter after each of the three clears
     - 548 s

``stat_clear_traffic_large`` took 548 CPU seconds against 50.5 before,
because ``Env::check_counters`` now reads every counter of the 32 ports
after each round. ``stat_clear_traffic_small`` took 31 s against 10.

Checks against planted faults
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each fault below was planted in a scratch copy of the repository, never in
the design or the testbench of the repository, and the case named failed on
that copy with the message shown. A fault in the RTL changes the design. A
fault in the testbench's view changes what the harness sees of the design
(or what it takes a write to have done), so that the case meets the port
behaviour of a design that breaks the rule named.

.. list-table::
   :header-rows: 1

   * - case
     - fault (file and change)
     - failing message
   * - ``shadow_twice_small``
     - ``rtl/csr/mv_csr.sv``, the ``OUT_ENABLE`` shadow write ANDed with
       the old value
     - OUT_ACTIVE after two OUT_ENABLE writes reads 0x000000f9, expected
       0x000000fb
   * - ``apply_pending_small``
     - ``rtl/csr/mv_csr.sv``, the apply-pending flag toggled by every
       write of 1
     - round 0: OUT_ACTIVE reads 0xff, expected 0xfd from the one copy
   * - ``int_clear_race_small``
     - ``rtl/csr/mv_csr.sv``, ``INT_STATUS`` updated as
       ``(status | event) & ~clear`` instead of
       ``(status & ~clear) | event``
     - INT_STATUS reads 0x00 after a clear with pready +0 cycles from the
       set, expected the bit set
   * - ``drr_apply_small``
     - ``rtl/csr/mv_csr.sv``, the ``DRR_QUANTUM`` shadow copied from the
       active value
     - classes 0 and 1 left in order 0011000111..., expected
       0000001100111011...
   * - ``drr_apply_small``
     - ``rtl/egress/mv_egress_drr.sv``, the deficit term removed from the
       spare sum
     - classes 0 and 1 left in order 0000001101101101..., expected
       0000001100111011...
   * - ``drr_apply_small``, ``drr_apply_large``
     - ``rtl/egress/mv_egress_drr.sv``, the topped deficit of a class
       starting its turn set to the quantum alone
     - charged and built round 0: classes 0 and 1 left in order
       0000000000000000011111111, expected 0001000000000001000111111
   * - ``clip_cells_small``
     - ``rtl/csr/mv_csr.sv``, the XON hysteresis not clipped
     - xoff[2][3] fell with BUF_USED 691, expected at 569 cells
   * - ``stat_clear_traffic_small``
     - ``rtl/csr/mv_stats_bank.sv``, the clear writing the drained value
       instead of zero
     - served counter of output 5 class 1 reads 17 after the clear,
       expected 14 to 16
   * - ``registers_shadow_small``
     - ``rtl/csr/mv_csr.sv``, the memory field of an injection XOR 1
     - FENCED reads 0x2 with ECC_FIRST 0xa01001a0 after injections naming
       memory 3 or an input of N or more
   * - ``registers_shadow_small``
     - ``rtl/csr/mv_csr.sv``, the input range check of an injection
       dropped
     - the same message with ECC_FIRST 0x9010019f
   * - ``registers_shadow_small``
     - ``rtl/top/mv_switch.sv``, the input index of the injection select
       XOR 1
     - FENCED reads 0x00000004, expected 0x0000002c
   * - ``registers_shadow_small``
     - ``rtl/egress/mv_egress_drr.sv``, the last class of every tier
       written on a charge
     - the cells left in class order 3401, expected 0134, and in class
       order 26, expected 62
   * - ``ecc_single_small``, ``ecc_single_large``
     - ``ECC_CORRECTED`` counting a corrected word one cycle early
     - ECC_CORRECTED read with penable at t + 5 returned 3, expected 2
   * - ``ecc_single_small``, ``ecc_single_large``
     - ``ECC_CORRECTED`` counting a corrected word one cycle late
     - ECC_CORRECTED read with penable at t + 6 returned 5, expected 6
   * - ``ecc_first_two_small``
     - ``rtl/csr/mv_csr.sv``, the priority loop of ``ECC_FIRST`` reversed
     - ECC_FIRST (0x094) reads 0x80500009, expected 0x80200005
   * - ``ecc_inject_twice_small``
     - ``rtl/admission/mv_free_list.sv``, the double-bit flag of an
       injection made sticky
     - irq rose at cycle 9246, expected 9245
   * - ``flow_xoff_shared_small``, ``flow_xoff_both_small``
     - ``rtl/admission/mv_admission.sv``, ``xoff`` delayed by one cycle
     - xoff[0][3] is 0 at cycle 4475 with no cell of the input freed,
       expected 1 from the admission of the class 7 cell whose first beat
       was at cycle 4472
   * - ``flow_xoff_both_small``
     - ``rtl/admission/mv_admission.sv``, the XON point taking precedence
       over the limit, ``xoff`` set from ``(reached | xoff_q) &
       ~xon_settled``
     - xoff[0][3] is 0 at cycle 4008 with no cell of the input freed,
       expected 1 from the admission of the class 7 cell whose first beat
       was at cycle 4002, and xoff[0][3] fell at cycle 5140, before the free
       of lossless cell 7 that the rules need
   * - ``ecc_same_cycle_small``
     - ``rtl/admission/mv_admission.sv``, the corrected free-list word not
       counted in a cycle in which the input finds a double-bit error
     - INT_STATUS read with penable at t + 4 returned 0x10, expected bit 1
       from the free-list word and bit 0 clear, and ECC_CORRECTED reads 1,
       expected 2
   * - ``ecc_same_cycle_small``
     - ``rtl/admission/mv_admission.sv``, the memory priority of an
       input's double-bit record reversed, next pointers ahead of
       reference counts ahead of the free list
     - ECC_FIRST (0x094) reads 0x901003ff, expected 0x80100000
   * - ``int_cycle_small``
     - ``rtl/admission/mv_admission.sv``, the lossless refusal flag taken
       from the admission request, one cycle before the decision
     - refused lossless cell: irq 1 in cycle 9964 and 1 in cycle 9965,
       expected the rise in 9965
   * - ``int_cycle_small``
     - ``rtl/csr/mv_csr.sv``, the corrected-error event taken from the
       registered per-input sums, one cycle late
     - single-bit free-list word: irq 0 in cycle 36914 and 0 in cycle
       36915, expected the rise in 36915
   * - ``int_cycle_small``
     - ``rtl/admission/mv_admission.sv``, the double-bit report of an input
       driven from the errors found in the cycle instead of their register
     - double-bit free-list word: irq 1 in cycle 54929 and 1 in cycle
       54930, expected the rise in 54930, and ECC_FIRST reads 0x80000000,
       expected valid, memory 0, input 0, address 34
   * - ``registers_shadow_small``, ``apply_slot_start_small``
     - testbench view, ``dv/tb/harness.cpp``: the copy of the shadow
       registers follows every write, also one that returned ``pslverr``
     - write to 0x010 (data 0x00000001, penable at cycle 5008) returned
       pslverr 0, expected 1 (CTRL.APPLY with a lossless class whose shadow
       RESERVED_MIN is zero), and in ``apply_slot_start_small`` the same
       message at cycles 11236 and 15135
   * - ``registers_shadow_small``, ``apply_slot_start_small``
     - testbench view, ``dv/tb/harness.cpp``: every ``LOSSLESS`` and
       ``RESERVED_MIN`` write seen as accepted, as from a design that
       stores a refused write
     - write to 0x044 (data 0x00000000, penable at cycle 4974) returned
       pslverr 0, expected 1 (RESERVED_MIN write leaving a lossless class
       without reserved cells while an apply is pending), and in
       ``apply_slot_start_small`` the same message for the ``LOSSLESS``
       write at 0x028 with penable at cycle 9095
   * - ``flush_unicast_small``, ``flush_multicast_partial_small``,
       ``flush_fenced_small``, ``counters_mixed_small``
     - testbench view, ``dv/tb/harness.cpp``: every copy removed by a
       flush counted as discarded at the flushed output instead of flushed
       at its input, which keeps every per-class sum
     - counter flushed over all inputs and classes reads 0, expected 254 to
       318, and counter discarded over all classes of port 2 reads 318,
       expected 0 to 64 (``flush_unicast_small``). In
       ``counters_mixed_small`` counter flushed port 2 class 2 reads 0,
       expected 1 to 21. The per-class sums passed
   * - ``flow_fenced_small``, ``ecc_double_nextptr_small``
     - testbench view, ``dv/tb/harness.cpp``: ``BUF_USED`` of a fenced
       input reads 0, as from a design that frees the cells of a fenced
       input
     - BUF_USED[1] of the fenced input reads 0 after the drain, expected
       400 to 512 (``flow_fenced_small``) and 1 to 79
       (``ecc_double_nextptr_small``). ``flush_fenced_small`` passed, its
       bounds being 0 to 13
   * - ``ecc_single_small``
     - testbench view, ``dv/tb/harness.cpp``: each corrected counter reads
       the number of single-bit ``ERR_INJECT`` writes that named its input
       and memory and were not replaced, as from a design that counts a flip
       whether or not its word is read
     - counter corrected port 0 class 0 reads 4, expected 3, and the same
       for classes (memories) 1 and 2. ``ecc_same_cycle_small`` passed, every
       flip of it being read or possibly read
   * - ``stat_clear_traffic_small``
     - testbench view, ``dv/tb/harness.cpp``: each malformed counter reads
       also the malformed cells of its input whose ``INT_STATUS[2]`` cycle
       came before the last clear, as from a clear that leaves set 3
     - counter malformed port 0 class 0 reads 9, expected 2, in the
       ``Env::check_counters`` of the first round. ``stat_read_small``
       passed, having no malformed cell before its clear
   * - ``stat_clear_traffic_small``
     - model, ``dv/model/model.cpp``: the counters leave out every event of
       a cell whose first beat came before the clear was done, which was
       the rule before the clear was placed at its write
     - counter accepted port 0 class 0 reads 16, expected 15, and counter
       served port 0 class 0 reads 16, expected 14, on the design. So the
       earlier rule could not be checked under traffic
   * - ``drr_traffic_small``, ``drr_apply_small``
     - model view, ``dv/model/model.cpp``: every apply keeps the reset
       ``DRR_QUANTUM`` values, which the check meets as a design that
       ignores the applied quanta would meet a correct model
     - output 1: class 6 cell 112 (payload 92) presented at cycle 1445
       against the deficit round robin, with classes 156 waiting in arrival
       order (``drr_traffic_small``), and output 3: class 0 cell 43 (payload
       240) presented at cycle 3168 against the deficit round robin
       (``drr_apply_small``). ``registers_shadow_small`` passed, because its
       changed quanta act only on classes alone in their tier
   * - ``drr_traffic_small``, ``registers_shadow_small``,
       ``tier_apply_ready_small``, ``drr_apply_small``
     - model view, ``dv/model/model.cpp``: every apply keeps the reset
       ``CLASS_TIER`` values
     - output 0: class 0 cell 11 presented at cycle 1278 while a cell of a
       higher tier had waited for 3 cycles in the egress buffer
       (``drr_traffic_small``), and the same message in the other three
       cases
   * - ``test_scan_order`` (``test-weight``, formal build)
     - ``rtl/weight/mv_weight_lane.sv``, the phase-1 choice taking the
       lowest-numbered of the oldest head changes instead of the first at or
       after the rotating position
     - scan order: 611 of 777 visits out of order, the first in slot 18
       phase 1 visited queue 4, expected 18
   * - ``test_scan_order`` (``test-weight``, formal build)
     - ``rtl/weight/mv_weight_lane.sv``, the rotation taking the first
       candidate after the rotating position instead of at or after it
     - queue 20 waited beyond 7 slots for a visit (lane checker), and with
       the checker left out of the build, scan order: 668 of 777 visits out
       of order, the first in slot 17 phase 4 visited queue 15, expected 14

The reversed memory priority stops the case at ``a_dbe_mem_first`` in
``mv_admission_checker`` when the two double-bit words meet, so the message
above comes from a second copy whose checker leaves that assertion out. On
that copy the form of ``ecc_same_cycle_small`` without the double-bit
free-list word passed, as did ``ecc_first_two_small`` and the three
``ecc_double`` cases of the small build, because none of them finds
double-bit errors in two memories of one input in one cycle.

Only the t + 6 read of the second repeat of ``ecc_single`` catches the late
count, which the large case has run since it was given two repeats.
``flow_lossy_lossless_small`` and ``flow_reaction_max_small`` pass on the
delayed ``xoff``. They also passed on a copy whose ``xoff`` rose one cycle
late (``xoff`` taken as the AND of the flop and its value one cycle
earlier), which failed both exact-count cases in the third cycle after the
first beat of the admission that reached the limit.

A third fault in the deficit round robin, in which the topped deficit was
the quantum alone and so dropped the deficit carried into the turn, passed
the first plan of ``drr_apply``, whose every turn sends a cell. The two
plans in which class 1 adds up its deficit over turns that send nothing
catch it in both builds, with the same message.

The copies for the rows of ``flow_xoff_both_small`` with the XON point
first, ``ecc_same_cycle_small`` and ``int_cycle_small`` were built without
coverage counters (``COVERAGE_FLAGS=``), and each case was run alone with
``dv/run_tests.py --only``. All three cases passed on the design built the
same way. The weight copies were built and run in the formal build only,
with ``+only=scan_order``, and the case passed on the design there. The
rotation fault stops the bench at the lane checker's bound on the wait for
a visit before the case reaches its own checks, so the visit-order message
comes from a second copy whose build leaves out
``rtl/weight/mv_weight_checker.sv``. The rows for
``stat_clear_traffic_small`` above cover the clear under traffic.

Mutants
-------

``dv/mutants/table.tsv`` holds deliberate one-line faults, one row each
with its unit, its kind (control or data), the file and line, the old and
new text and the test that must catch it. ``dv/mutants/draw.py`` draws the
lines with ``shuf`` on a fixed seed from the unit folders, skipping
checkers, declarations and comments, and gives each line the first
operator of a fixed list that applies to it. Half of every draw is taken
from control lines. With ``--since REV`` it draws only from lines added or
changed since that revision, and new rows are numbered after the highest
id. A row leaves the table only when its line is gone or it does not build.

``make mutants`` runs ``dv/mutants/run.py`` over every unit, two rows at a
time (``MUTANT_JOBS``). Each test of the table is split into stages, one
build and one seed at a time for the unit testbenches and one build and
one test at a time for the scheduler testbench, whose target run on 10,000
matrices is a stage of its own and whose known-issue case is left out. The
formal build comes first, then the small build and then the large one. The
stages of a test together run exactly what its make target runs. Every
row is applied to its own copy of the repository and run stage by stage. A
stage builds only the model it runs, and the row stops at the first stage
whose test fails, so only a survivor runs the whole test. That stage is
then run on an unmutated copy of the repository, once for all the rows
that stop there, and the row counts as killed only when the design passes
it. A row whose model does not build, that times out (an hour for all its
stages, ``--timeout``), that has lost its line or whose stage also fails
on the design is a failure of the run, never a kill. Each row prints its
wall and CPU time. The copies compile through the same ccache as
the worktree and recompile only the generated files that differ. Verilator
numbers its temporaries over the whole model, so one changed line still
changes about half of them (25 of 52 files for each of two egress rows on
the formal build). A survivor listed in ``dv/mutants/equivalent.tsv`` is
checked for equivalence by the method that its row names (Equivalence
proofs), and counts as equivalent only when that proof passes. At
most two survivors can be waived in ``dv/mutants/waivers.tsv``, each with
its reason. A survivor named in ``dv/known_issues.txt`` is an open defect,
reported like a listed failing test and not failing the target, and any
other survivor fails the target. ``--ids`` runs the named rows only.

The table has 60 rows, 32 in control and 28 in data lines. The
whole-table run of ``make mutants`` in the two-core CI run of the current
design covered the 58 rows that the table then held and gave 44 killed, 12
proved equivalent and the 2 waived survivors, with no other survivor (CI
run). M58 and M59 come from the queue manager's bind without the served
age bit, M61 from the weight lane's oldest-pick loop, and M62 and M63 from
its wait counter. M64 and M65, drawn from the registered in-flight mask and
the refresh one-hot of the lane, were added after that run and run alone
with ``dv/mutants/run.py --ids``, and both were killed by ``test-weight``
on the formal build. A row whose line has moved is
found again by its text nearest to the line it was drawn from, so where the
same text stands on several lines the row keeps the line number of its
target: M61 and M09 were moved back onto the oldest-pick loop and the
rotation's reset after lines were added above them.

Three rows have left the table with their lines. M35 (the extension's
free-output mask) left when the mask moved into a register, and M47 puts
the same fault on the new line. M02, on the picker's valid flag in
``mv_egress_drr``, left when its line was rewritten for the egress choice
of the next cell when it is due. M60, on the subtraction of the head
wait from the slot count in the weight lane, left when the wait became a
counter of its own.

Rows M39 to M47 were drawn from the lines changed for the length ceiling,
the weight key pipeline, the register refusal during an apply, the
crossbar slices, the ingress retirement and the extension mask, and were
first run alone with ``dv/mutants/run.py --jobs 1 --ids``, each after the
baselines of its tests passed. None of them failed to build.

.. list-table::
   :header-rows: 1

   * - row
     - unit and line
     - test
     - outcome
   * - M39
     - weight, length ceiling saturation
     - ``test-weight``
     - killed
   * - M40
     - crossbar slice, first-beat marker
     - ``test-ingress``
     - killed
   * - M41
     - registers, reserve rule for unwritten classes
     - ``test-egress``
     - killed
   * - M42
     - ingress, retirement readiness
     - ``test-ingress``
     - survived, proved equivalent by SymbiYosys
   * - M43
     - weight, length ceiling shift
     - ``test-weight``
     - killed
   * - M44
     - weight, key pipeline loop bound
     - ``test-weight``
     - survived, proved equivalent by the ``equiv`` proof
   * - M45
     - crossbar slice, output valid reset value
     - ``test-ingress``
     - killed
   * - M46
     - registers, reserved-minimum write during an apply
     - ``test-egress``
     - killed
   * - M47
     - scheduler, extension free-output mask
     - ``test-sched``
     - killed

M44 writes one entry past the end of the age and tier pipelines, which the
language ignores. It is proved equivalent on the weight generator, with
``mv_weight_decay``, ``mv_weight_log`` and ``mv_ram_1r1w`` as black boxes,
by the ``equiv`` proof, and was also proved by eqy (Equivalence proofs).

M42 turns the readiness of the retiring record into ``decided && mapped ||
ended && drained``. ``retire_ready`` is read only where a due record
retires, and the mutant differs from the design only when a due record is
not ready. eqy on ``mv_ingress`` fails on ``retire_ready`` itself (1 of
1,336 partitions), because the signal differs for free register values.

The row is therefore checked with the ``prove`` task of
``formal/mv_ingress.sby`` (Formal verification, section Ingress), run on
the mutated copy. The task shows by k-induction that in every reachable
state, under the interface timing of the admission and lookup answers,
``retire`` equals ``retire_due`` and the readiness rule as the design
writes it (``a_retire_as_designed``). In the mutated copy ``retire`` is
``retire_due`` and the mutated expression, so the copy retires in the same
cycles as the design, and since nothing else reads ``retire_ready`` its
outputs are the same. The equivalence holds within those interface rules.
A group lookup answered later than ``GroupLookupMaxLatency``, which the
lookup interface does not allow, could still tell the two apart.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

Each row of ``dv/mutants/equivalent.tsv`` names a survivor, a method, a
unit or SymbiYosys file, and either the modules that the mutant leaves
alone or the tasks of the SymbiYosys file. Three methods are supported.

.. list-table::
   :header-rows: 1

   * - method
     - check
   * - ``equiv``
     - Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_status -assert``
       on the formal build of the unit, design against mutant, in one
       process
   * - ``eqy``
     - eqy, strategy ``sat`` at depth 5, on the formal build of the unit,
       one yosys process per partition
   * - ``sby``
     - the named tasks of the SymbiYosys file, run on the mutated copy

For ``equiv`` and ``eqy`` both sides are read with ``read_slang`` from
``rtl/sources.f`` with ``MV_BUILD_FORMAL`` defined, flattened, and their
memories mapped to registers. The listed modules stay black boxes on both
sides, and a row is refused when the mutated file defines one of them.
Matching black-box instances become one cell whose inputs are proved
equal, which is sound because both sides hold the same unmodified module.

The ``equiv`` proof matches the signals of the two sides by name and
gives every matched pair an ``$equiv`` cell. Identical cells with the
same inputs are merged first, registers excepted, so the solver sees only
the cones that the mutant changed. ``equiv_simple -undef -short -seq 2``
then proves each pair equal from the logic back to the other pairs over
two cycles, and the row passes only when ``equiv_status -assert`` finds no
unproven pair. Every register of the mutant is proved from its inputs, so
the result holds at every cycle from any state in which the matched
registers of the two sides are equal, reset included. Undefined bits of
the design (an undriven output row of ``mv_weight_gen``, register bits
removed as unused) are don't-cares, and undefined bits of the mutant
(an out-of-range read) are free values, so the mutant is shown to refine
the design, as eqy shows. The proof is unbounded.
The depth of two cycles limits only what can be proved, and a pair that
needs more fails the row.
The same script run on rows that their tests kill (M28, M31, M34, M40,
M45 and M49) proved none of them, and each failed on the mutated signal.

Before the ``equiv`` method was added, every row except M42 was checked
by eqy, which spent most of its time starting one yosys process for each
of about 4,000 partitions of the weight generator. The rows were measured
with the proof alone, after the row was applied to a copy of the
repository, by ``python3 dv/mutants/run.py --prove-only --ids ROW`` or by
the same functions of ``run.py`` called from a script, on the shared
machine at one-minute load averages of 12 to 23 on eight cores, with one
other job of this measurement beside each proof.

.. list-table::
   :header-rows: 1

   * - row
     - unit and black boxes
     - eqy, wall and CPU
     - ``equiv``, wall and CPU
   * - M21
     - ``mv_weight_gen``, with ``mv_weight_decay``, ``mv_weight_log`` and ``mv_ram_1r1w``
     - 1,356 s, 651 s
     - 440 s, 321 s, and 269 s, 270 s in a second run
   * - M22
     - ``mv_sched_arb_bank``, with ``mv_sched_max_arb`` for ``equiv`` and no black box for eqy
     - 162 s, 82 s
     - 1 s, under 1 s
   * - M23
     - ``mv_voq_mgr``, with ``mv_popcount``, ``mv_ram_sp``, ``mv_secded_dec`` and ``mv_secded_enc``
     - not measured
     - 17 s, 12 s
   * - M29
     - ``mv_voq_mgr``, as M23
     - not measured
     - 21 s, 12 s
   * - M30
     - ``mv_xbar_slice``, no submodules
     - 93 s, 48 s
     - 10 s, 5 s
   * - M36
     - ``mv_weight_gen``, as M21
     - 1,208 s, 604 s
     - 587 s, 294 s
   * - M37
     - ``mv_egress``, with ``mv_ram_1r1w`` and, for ``equiv``, ``mv_egress_drr``
     - 683 s wall in an earlier run, CPU not recorded
     - 21 s, 11 s
   * - M38
     - ``mv_egress``, with ``mv_ram_1r1w``, then also ``mv_egress_drr``
     - 418 s, 217 s, then 247 s, 121 s (the row's method)
     - not proved
   * - M44
     - ``mv_weight_gen``, as M21
     - 1,007 s, 618 s
     - 582 s, 319 s
   * - M54
     - ``mv_scheduler``, with ``mv_sched_reserve``, ``mv_sched_engine``, ``mv_sched_arb_bank``, ``mv_sched_extend`` and ``mv_sched_age_hold``
     - not run
     - 2 s, 1 s

M42 is checked by the ``prove`` task of ``formal/mv_ingress.sby`` (about
five minutes wall when last run) and was not timed again. M38 stays on
eqy. Its mutant sets ``rd_first_q`` in reset, but the register is read
only while ``rd_pending_q`` is set, and both are loaded in the same cycle
by a read. The outputs therefore never differ although the register does,
which the ``equiv`` proof, holding every matched register equal, cannot
show. Black-boxing ``mv_egress_drr`` as well roughly halved its eqy
proof. The eqy proofs of M21, M36 and M44 were run on the weight lane with
the served-first visit, and all three were proved (4,009 partitions each).
The six rows timed with both methods took 2,220 CPU seconds by eqy and
1,060 CPU seconds by the methods that ``dv/mutants/equivalent.tsv`` gives
them. The ten proofs of the table apart
from M42 take 1,096 CPU seconds, of which 934 s go to the three weight
rows, whose lane keeps about 2,900 register pairs for the solver.
