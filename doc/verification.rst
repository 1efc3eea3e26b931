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
       tells the model when each output's bit falls.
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
  is dropped and freed;
* an admission verdict. Every admission rule is monotone in the buffer
  counts, so the model keeps bounds on them and decides a cell only where
  the bounds decide the rule for every configuration that may be active at
  its first beat (an apply lands within one slot of the ``CTRL`` write).
  The upper bound on ``use[c]`` counts every cell from its first beat until
  its last copy has left or its flush has ended. The lower bound counts
  cells that were certainly admitted and queued, less the copies that may
  sit committed in an egress buffer (E + 1 per output). The upper bound on
  ``head[c]`` counts held lossless cells that the reserved and shared rules
  could not prove. A cell that the rules admit at the upper bounds must be
  admitted, a lossy cell that they drop at the lower bounds must be
  dropped, and a cell between the two may go either way;
* the periods in which each output is out of service. A period starts at
  the apply that clears ``OUT_ENABLE[j]`` and ends at the apply that sets
  it or, when that apply comes first, at the end of the flush seen in
  ``FLUSH_BUSY``. A copy is required when its output is in service for
  the whole enqueue window and no later period starts, allowed when the
  output may be in service in that window, and a copy that does not leave
  while a later period runs is counted as flushed or discarded;
* the inputs that may be fenced, from the ``ERR_INJECT`` write of a
  double-bit error. Their cells are no longer required, and a cell that
  arrives after ``FENCED`` shows the input must not leave.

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
``tx_tvalid`` after its output left service (at the latest slot start the
apply can use) is an error, and so is the transmission of a cell that the
admission rules drop.

At the end of a drained test every cell with a provable admission has left
once on every required output, every partly served cell is complete,
nothing has left for a quiet period of E + 4L + 16 slots, and ``BUF_USED``
reads zero at every input that is not fenced. A queued copy holds its
cell's buffer, so zero ``BUF_USED`` also means that every queue is empty.

``xoff`` is checked against the bounds at every slot start. For each
lossless class the model works out whether the limit of the Flow control
rules is certainly reached (at the lower bounds) or possibly reached (at
the upper bounds), and whether ``use[c]`` is certainly or possibly at the
XON point. ``xoff`` must be high when the limit was certainly reached at
the last three slot starts with no possible XON, and low when the XON
point was certainly reached at the last two slot starts with no possible
limit. It must be low for a class that is lossy in every active
configuration. The one-slot delay between the counts and ``xoff`` that the
specification allows is inside these windows. Fenced inputs are not
checked, because the specification does not say what their ``xoff`` does.

The counters are checked by ``Env::check_counters`` at least 16 slots after
the last event. ``malformed`` and ``served`` must be exact. ``accepted`` and
``dropped`` must lie between the cells certainly and possibly queued, and
their sum must equal the well-formed cells offered, or that number plus the
cells found malformed after the first beat (the Admission and Statistics
sections leave open whether such a cell also counts as dropped).
``flushed`` and ``discarded`` are bounded per port and class by the copies
that may have been removed, and their sum per class over all ports must lie
between the copies certainly and possibly removed. ``corrected`` and
``uncorrectable`` must equal the errors injected. Selections outside the
table must read zero.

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
   * - ``on_off_mixed_small``
     - ON-OFF sources (P 1, A 0.05, B 0.15) with 25% multicast
     - admission bound
   * - ``malformed_{small,large}``
     - every malformed kind between good cells, then one-beat frames back to
       back followed at once by good cells, late ends, ``tkeep`` and
       ``tuser`` errors
     - malformed cells never leave, good neighbours are not lost, the
       ``rx_tready`` spacing rule, ``BUF_USED`` zero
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
       again two slots later
     - ``OUT_ACTIVE`` stays low while ``FLUSH_BUSY`` is high and rises once
       the flush ends, every cell freed once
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
   * - ``flush_random_small``
     - ON-OFF traffic with 30% multicast, twelve random sets of outputs
       taken down and up, 90% ``tx_tready``
     - counters, drained state and a probe cell through every input and
       output at the end
   * - ``flow_lossy_lossless_small``
     - lossy class 7 (the highest tier) floods output 0 from every input
       beside lossless class 3 at 5% load to the same output, the line card
       acting on ``xoff`` after 8 slots
     - every lossless cell leaves, ``xoff`` rose, lossy cells dropped
   * - ``flow_drain_xon_small``
     - lossless class 3 paused under a lossy flood with ALPHA 15 and
       ``XON_HYST`` 100, then its output released
     - ``xoff`` falls once the class drains, while the flood holds the free
       pool near zero
   * - ``flow_fanout8_small``
     - a lossless fanout-8 class filled to its limit on stalled outputs,
       then one more fanout-8 cell from a line card that misses the pause
     - ``BUF_USED`` at the limit of the Admission rules, one headroom cell
       for the late cell, which leaves on all eight outputs
   * - ``flow_alpha_small``
     - a lossy class and then the lossless class at ALPHA 0 and 15 on a
       stalled output
     - lossy ``BUF_USED`` exactly at the limit, lossless within its
       headroom of the limit and no loss
   * - ``target_lossless_small``, ``target_lossless_large``
     - every input floods output 0 with lossy class 7 while lossless class
       3 goes to random outputs at 10% load, ``xoff`` acted on after 12
       slots
     - no lossless cell lost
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
       between ``STAT_LOW`` and ``STAT_HIGH``, ``STAT_CLEAR``
     - each read between the events 16 slots before it and the events up
       to it, every counter zero after the clear
   * - ``ecc_double_{freelist,refcount,nextptr}_small``
     - a double-bit error in one memory of one input, with the word brought
       to a read, under traffic on every other input
     - ``FENCED``, ``ECC_FIRST`` memory and input and an address below C,
       ``irq``, later cells of the input dropped and counted, its
       ``BUF_USED`` frozen, recovery after reset
   * - ``ecc_single_small``
     - three single-bit errors in each memory, each brought to a read
     - ``ECC_CORRECTED`` and the corrected counters equal the injections,
       no fence, no cell lost
   * - ``registers_shadow_small``
     - reset values of the new registers, refused ``DRR_QUANTUM`` write
       and refused apply, ``OUT_ENABLE`` with and without apply, tiers
       swapped in the shadow and then applied, quanta, rate and age changed
       under traffic, back-to-back accesses
     - strict priority follows the active tiers only, a refused apply
       changes nothing, ``OUT_ACTIVE`` does not change before the slot start
   * - ``reset_flush_xoff_small``
     - reset while a flush runs and ``xoff`` is high, a register write in
       the first cycle after reset
     - reset values, ``xoff`` low, counters zero, cells flow after the sweep
   * - ``target_share31_large``, ``share31_periodic_large``,
       ``share7_small``, ``share7_periodic_small``
     - every other input into output 0 at equal rates, Bernoulli or
       periodic arrivals (see Fair sharing)
     - every input provably backlogged, each input's share within 5% of
       1/(N-1)
   * - ``target_share124_large``, ``share124_small``
     - three interleaved input groups offering 0.25, 0.5 and 1.0 cells per
       slot into output 0 with their queues at the class limit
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
period, so that every input offers the same rate. ``rate_k`` programs the
rate time constant of ``RATE_CFG`` and by default the reset value is kept.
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
slot, the rates of design review case R2). The warmup lasts until
``BUF_USED`` of every input, read in turn over APB, has come within two
cells of the class limit (reserved minimum plus shared pool), or for at
most ``warmup`` slots. The expected share of an input is its offered rate
over the sum of the offered rates, counting every offered cell whether
admitted or dropped, and each input must be within ``tolerance`` (10%) of
it. The same backlog and carried-load checks apply, and the ``RESULT`` lines
add the share, the offered and the dropped cells of each group.

Starvation guard
----------------

The ``starvation`` scenario programs ``CLASS_TIER`` with the probe class 2
at tier 0, the load class 5 at tier 7 and every other class at tier 3,
writes ``AGE_LIMIT`` (300 slots in the cases) and applies both. Inputs 1 to
min(N-1, 15) then send class 5 cells to output 0 at 1.3 cells per slot in
total, and after 200 slots input 0 sends one class 2 probe cell to output 0.
The probe is queued, and so reaches the head of its otherwise empty class
queue, in the slot after its last beat. A new probe is sent 20 slots after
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

Cover points
------------

The tests are built to reach these points. Each is observed at the ports.

.. list-table::
   :header-rows: 1

   * - cover point
     - reached by
   * - every malformed kind on every input
     - ``malformed``
   * - one-beat frames back to back, then a good cell at once
     - ``malformed``
   * - stalled transmit beat held for several cycles
     - ``backpressure_small``, ``multicast_large``
   * - admission drop with the class at its limit
     - ``buffer_full_small``
   * - multicast cell with an empty masked set
     - ``disable_mid_rx``
   * - group rewritten while copies wait
     - ``group_rewrite``
   * - reset inside a receive cell and inside a transmit cell
     - ``reset_mid_traffic``
   * - APB access in the first cycle after reset
     - ``registers``, ``reset_mid_traffic``
   * - ``GROUP_DATA`` access waiting for the sweep
     - ``registers``
   * - a multicast copy flushed while its other copy was served
     - ``flush_multicast_partial``, ``flush_same_slot``
   * - enable written while the flush of the output runs
     - ``flush_reenable``
   * - flush of an output for which a fenced input holds cells
     - ``flush_fenced``
   * - disable with a transmit cell half sent and with a first beat held
     - ``flush_tx_stalled``
   * - disable applied at every phase of the slot under back-to-back cells
     - ``flush_mask_enqueue``
   * - ``xoff`` asserted, and released by the half-reserve term of the XON
       point
     - ``flow_*``, ``flow_drain_xon``
   * - lossless cell charged to the headroom
     - ``flow_fanout8``
   * - ALPHA 0 and 15
     - ``flow_alpha``
   * - double-bit error in the free list, the counts and the next pointers
     - ``ecc_double_*``
   * - refused ``DRR_QUANTUM`` write and refused apply
     - ``registers_shadow``
   * - reset with a flush running and ``xoff`` high
     - ``reset_flush_xoff``

Running
-------

``make test-top`` builds the small build into ``build/topdv/small`` and runs
every small-build line of ``dv/tests/cases/top_tests.txt`` on two workers.
``make test-top-large`` does the same for the large build in
``build/topdv/large``. The runner lists every case of the other build as
not run. A word ``@NAME`` on a line tags the case, and ``dv/run_tests.py
--tag NAME`` runs the tagged cases only. ``make test-top-large-short``
builds the large build and runs the cases tagged ``@test``, which is
``unicast_short_large`` (300 slots of unicast at load 0.6). It is not part
of ``make test`` yet (see Model build). A single test
is run with ``dv/run_tests.py --builds small --only NAME``, and its log is
in ``build/topdv/logs``. A selection that matches no case fails.

Each flush, flow-control, counter, error and shadow-register case also has
a large-build line with the same scenario and fewer cells, run by
``make test-top-large``.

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
before and after the change, and only the count of named wires grows by the
tile ports.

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
then compiles on ``TOPDV_JOBS`` jobs.

The builds below were timed with ``/usr/bin/time -v`` and two build jobs on
the shared eight-core machine, whose load average stayed between 20 and 27,
so the wall times are several times what two idle cores would give. CPU is
user plus system time.

.. list-table::
   :header-rows: 1

   * - build
     - C++ generated
     - wall
     - CPU
     - peak memory
   * - large, flat (flags before the change)
     - 349 MB in 1,498 files
     - stopped after 66.8 minutes, with the largest output group still
       compiling after 23 CPU minutes
     - 2,370 s at the stop
     - 5.7 GB
   * - large, tile as a block (``make topdv-large``)
     - 11.7 MB for the tile, 53.7 MB for the rest
     - 20.4 minutes
     - 453 s
     - 0.71 GB
   * - small, tile as a block (``make topdv-small``)
     - 5.6 MB for the tile, 12.0 MB for the rest
     - 10.0 minutes
     - 148 s
     - 0.32 GB

On the block build ``uniform_unicast_large``, ``multicast_large``,
``registers_large``, ``reset_mid_traffic_large`` and ``flush_unicast_large``
passed, in 73, 77, 111, 154 and 929 s wall on two workers at the same load
(404 CPU seconds for the five), and the whole small-build list gave 39
passed and the 3 listed known failures.

Whether a clean large build and ``unicast_short_large`` fit into the
ten minutes of ``make test`` on two cores has not been measured. One run of
``make -j2 test`` with ``TOPDV_JOBS=2`` and the case added stopped after 38.6
minutes wall (915 s user and 666 s system time) because ``test-ingress``
did not elaborate against an earlier form of the cell-buffer bind, since
fixed. The large build alone needs 453 CPU seconds, at least 3.8 minutes on
two idle cores, of which the 111 s of verilation run on one core. The case
therefore stays out of ``make test`` until a complete run shows the total.

Results
-------

Measured by ``make test-top`` (small build, two workers). On the shared
machine the build took 8 minutes wall with one job (185 CPU seconds) and the
tests 16 minutes wall on two workers (377 CPU seconds).

.. list-table::
   :header-rows: 1

   * - target
     - test
     - required
     - measured
   * - small build, uniform Bernoulli unicast at 95% load over 50,000 slots
     - ``target_uniform95_small``
     - no drop, every VOQ under 64 cells at the end
     - offered load 0.9504, no drop, longest VOQ 15 cells, largest
       ``BUF_USED`` 39
   * - small build, 25% multicast with fanouts 2 to 8 at 80% output load
     - ``target_mcast_latency_small``
     - 99th-percentile latency of the top class under 40 slots
     - 15.4 slots for class 7 over 8,130 cells (mean 8.2, largest 22.4),
       measured output load 0.800, no drop
   * - large build, 31 backlogged inputs at equal rates into one output
       over 10,000 slots
     - ``target_share31_large``
     - each input's share within 5% of 1/31
     - not met, see the large-build results
   * - large build, three input groups at rates 1:2:4 into one output
     - ``target_share124_large``
     - each input's share within 10% of proportional
     - not met, see the large-build results

The directed and diagnostic figures of the same run are listed below.

.. list-table::
   :header-rows: 1

   * - test
     - measured
   * - ``buffer_full_small``
     - ``BUF_USED`` 912 at the class limit (16 reserved plus 896 shared),
       976 of 1,176 flood cells admitted
   * - ``reset_mid_traffic_small``
     - first cell after reset accepted 1,024 cycles after ``rst_n`` rose
   * - ``multicast_same_slot_small``
     - both copies of six fanout-2 cells started in the same cycle
   * - ``share7_small``
     - fails: shares 0.1326 to 0.1484 against 1/7 (0.1429), worst error
       7.2%, at least 201 cells provably queued at every input
   * - ``share7_periodic_small``
     - shares 0.1409 to 0.1442, worst error 1.4%
   * - ``share124_small``
     - fails: group shares 0.759, 0.222 and 0.019 against 0.200, 0.267 and
       0.533, worst input error 293%. The 0.25 group is served at its full
       offered rate and never reaches its class limit.
   * - ``starvation_output_small``
     - probes left their input 357 and 360 slots after reaching the head
       (bound 380). The first probe, at a queue empty for 333 slots, left
       after 5 slots.
   * - ``starvation_class_small``
     - probes started on output 0 after 323, 361 and 359 slots (bound 380)
   * - ``age_idle_queue_small``
     - fails: the probe at a queue empty for 333 slots left after 5 slots,
       ahead of the saturating tier-7 class

``share7_small`` and ``share124_small`` were also run by hand with a longer
rate time constant (``rate_k``). With k = 8 the equal shares of
``share7_small`` came within 4.4%. With k = 12 the groups of
``share124_small`` got 0.554, 0.295 and 0.151, still far from
proportional.

Large-build results
~~~~~~~~~~~~~~~~~~~

Measured by ``make test-top-large``'s binary, one case at a time.

.. list-table::
   :header-rows: 1

   * - test
     - measured
   * - ``target_share31_large``
     - fails: output 0 carried 10,000 cells in the 10,000 measured slots,
       every input had at least 80 cells provably queued throughout, and
       the shares ranged from 0.0227 to 0.0405 against 1/31 (0.0323), a
       worst error of 29.6%
   * - ``target_share124_large``
     - fails: the groups offering 0.25, 0.5 and 1.0 cells per slot got
       0.713, 0.157 and 0.130 of the output against 0.155, 0.282 and 0.563,
       a worst input error of 463%. Every input of the two heavier groups
       reached its class limit of 1,824 cells, and the test took 35 CPU
       minutes.
   * - ``share31_periodic_large``
     - fails: with periodic arrivals at exactly 0.04 cells per slot and at
       least 162 cells provably queued at every input, the shares ranged
       from 0.0309 to 0.0340, a worst error of 5.4%
   * - ``starvation_output_large``
     - probes left their input 363 and 359 slots after reaching the head
       (bound 380). The first probe, at a queue empty for 1,233 slots, left
       after 8 slots.
   * - ``starvation_class_large``
     - probes started on output 0 after 331, 357 and 365 slots (bound 380)

Flush, flow-control, counter and error tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the output flush, the dynamic threshold and ``xoff`` merged, the
flush, flow-control, counter, error and shadow-register cases pass every
check except the counter reads, and are listed in ``dv/known_issues.txt``
with their reasons. Measured on the small build:

.. list-table::
   :header-rows: 1

   * - test
     - measured
   * - ``flow_alpha_small``
     - lossy class at its limit exactly (30 cells at ALPHA 0, 911 at
       ALPHA 15)
   * - ``flow_fanout8_small``
     - ``BUF_USED`` 456 when ``xoff`` rose, the limit of the Admission
       rules
   * - ``flush_same_slot_small``
     - 4,352 cells through the flushed inputs afterwards, none missing
   * - ``ecc_double_{freelist,refcount,nextptr}_small``
     - fence, ``ECC_FIRST``, ``irq``, dropped later arrivals and recovery
       after reset
   * - ``ecc_single_small``
     - ``ECC_CORRECTED`` 9 for 9 injected single-bit errors, no cell lost

``flush_reenable_small`` also finds a flush that does not end after an
enable written during it, ``reset_flush_xoff_small`` finds ``xoff`` high
during reset, and in ``flow_lossy_lossless_small`` and
``target_lossless_small`` the lossless class never reached its limit, so
those cases do not yet exercise ``xoff``.

The register table of the interface specification places ``HEADROOM[c]``
at 0x0A0 + 4c for eight classes, which puts ``HEADROOM[4]`` to
``HEADROOM[6]`` on ``STAT_SELECT``, ``STAT_LOW`` and ``STAT_HIGH``. The
design follows the ``HEADROOM`` rows, so no counter can be read, and every
test that checks counters fails until the table is changed. The flow-control
tests use lossless class 3 to stay clear of the overlap.
