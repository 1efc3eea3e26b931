Scheduler verification
======================

The scheduler has its own testbench. ``mv_sched_tb_top`` instantiates
``mv_slot_timer`` and ``mv_scheduler`` with the four interfaces they use and
brings every interface signal out as a flat port. A C++ Verilator harness
drives every scheduler input in every cycle, steps a cycle-exact model of the
scheduler rules with the same values and compares the results in every slot.
The model is written from the Scheduler and Slot timing sections of the
microarchitecture document and does not depend on the RTL.

Testbench top
-------------

Pair (i, j) is placed at index ``i*N+j`` of the flat vectors, and a port
number at index ``i*PortWidth``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - connects to
   * - ``slot_start``, ``phase``, ``slot_count``
     - out
     - ``mv_slot_if``
   * - ``cfg_out_enable``, ``cfg_other``
     - in
     - ``cfg.active`` (``out_enable`` and the remaining fields)
   * - ``voq_len``, ``voq_key``, ``fenced``, ``ext_cand``
     - in
     - ``mv_sched_if``
   * - ``credit_return``
     - in
     - ``mv_credit_if``
   * - ``match_valid``, ``match_out``, ``commit_valid``, ``commit_bitmap``,
       ``src_valid``, ``src``
     - out
     - ``mv_sched_if``
   * - ``build_*``
     - out
     - package constants read by the harness at start-up

The remaining configuration fields carry a fixed random value, because the
scheduler rules use only ``out_enable``.

Model
-----

The model keeps the state named by the rules (``pend``, ``pend_out``,
``credit``, ``gp`` and ``ap``) and one record per engine in flight holding
its requests, reservations and matches. ``pend`` and ``pend_out`` are
counted from the engine records. In each cycle every read uses the state as
it stands at the start of the cycle, and the writes of the cycle (updates,
commit, credit returns and the new engine's reservations) take effect in
the next cycle.

.. list-table::
   :header-rows: 1

   * - cycle
     - sampled
     - action
   * - T0 (phase 3 of slot s)
     - ``voq_len``, ``fenced``, ``out_enable``
     - snapshot and reservations, with the commit of slot s subtracted
   * - T0+1+5r
     - ``voq_key``
     - grant of iteration r, with the age bit of held pairs cleared, and a
       claim of each granted pair whose key still has the age bit
   * - T0+3+5r
     - ``voq_key``
     - accept of iteration r, with the age bit cleared on every granted
       pair that the same grant did not claim or whose ``hold`` is set
   * - T0+5+5r
     - none
     - matches, reservation drops, pointer updates in iteration 0
   * - ``PhMatch`` of slot s+L
     - ``fenced``, ``out_enable``
     - ``match_valid``, ``match_out``
   * - ``PhBind`` of slot s+L
     - ``ext_cand``, ``out_enable``
     - none
   * - ``PhCommit`` of slot s+L
     - ``voq_len``, ``slot_count``
     - extension (never onto a pair that another engine holds matched),
       ``commit_bitmap``, ``src``, credit use, reservation release
   * - every cycle
     - ``credit_return``
     - credit increment

A request that loses its grant is not claimed, so it keeps its age bit in
the grant stage of the next engine. A claim reaches ``hold`` with the grant
result, two cycles after the grant stage that made it. The model forms
``hold`` at the end of every cycle from the claims made two and three cycles
before, the matches of the engines still in flight after the cycle's
updates, and the commit bitmaps of the last two commits.

``commit_valid`` is expected equal to the ``match_valid`` of the same slot.
An output is counted as matched in the extension pass only when its primary
pair was presented in ``PhMatch``.

Checks
------

The harness compares ``match_valid`` and ``match_out`` in every ``PhMatch``
cycle and ``commit_valid``, ``commit_bitmap``, ``src_valid`` and ``src`` in
every ``PhCommit`` cycle, from the first slot after reset. Port numbers are
compared only where the valid bit is set. A difference fails the test with
the slot, the cycle, the expected and the seen values. The slot timer
outputs are checked against the cycle count. Independently of the model,
every test fails when an output receives a cell with all E egress cells
taken, and tests with emulated queues fail when a VOQ is served a cell it
does not hold.

Emulated queues apply the dequeues of a commit from the next ``PhMatch`` and
arrivals in ``PhEnqueue``. Where lengths are random instead, they are redrawn
every cycle and kept at one or more in the snapshot cycle for every pair of
the slot's commit. Credits are returned only for cells that were sent. Enable
changes are made in phase 0 only, as in the switch, because the scheduler
requires ``out_enable`` to hold from ``PhBind`` to ``PhCommit``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks besides the model
   * - ``live``
     - keys and lengths (0 to 3) redrawn every cycle, ``ext_cand`` at 30%,
       credit returns at 30% per cycle, random enable and fence changes
     - matches and extensions occur
   * - ``held``
     - keys held for 40 slots, emulated queues, ``ext_cand`` at 20%
     - as ``live``
   * - ``scarce``
     - lengths 0 to 8, credit returns at 3% per cycle, so outputs run out
     - as ``live``
   * - ``queue``
     - emulated queues at 1/N arrivals per VOQ, keys held for 10 slots
     - as ``live``
   * - ``one_cell``
     - cells arrive at VOQ (3,5) in slots 7, 8 and 30, VOQ (4,5) holds a long
       queue with a lower key
     - (3,5) is committed in slots 7+L, 8+L and 30+L only, output 5 serves
       input 4 in every other slot
   * - ``len_pend``
     - VOQ (2,6) holds two cells with a high key, VOQ (2,1) a long queue
     - input 2 is committed to output 6 in slots L and L+1 and to output 1
       afterwards
   * - ``credit``
     - every input holds cells for output 4, no credit returns for output 4
       until slot E+3L+10, then ten
     - output 4 takes exactly E cells before the returns and E+10 in all,
       input 0 moves to output 5 once output 4 is out of credit
   * - ``extension``
     - inputs 1, 2 and N-2 matched to outputs 0, 3 and N-1, each with a
       candidate bit and cells for output 5, a candidate without cells and a
       candidate on a disabled output
     - output 5 goes to the first of the three inputs from ``slot_count mod
       N``, and no other extension is made
   * - ``fence``
     - random traffic, inputs 1 and 3 fenced from reset, N-2 from slot 40,
       0 from slot 80
     - a fenced input is never matched, committed or a crossbar source
   * - ``disable``
     - random traffic, output 2 disabled from slot 40 to 119, output 5 from
       slot 80
     - a disabled output never appears in a match or commit
   * - ``share``
     - every input but 0 backlogged into output 0 at equal periodic rates,
       keys formed from the queue lengths
     - shares, below
   * - ``share_tie``
     - as ``share`` with one key for every non-empty VOQ
     - shares, below
   * - ``share_lag``
     - as ``share`` with keys as old as the weight generator's full event lag
     - shares, below
   * - ``age_claim``
     - from slot 4, inputs 1 and 2 hold aged tier-0 heads of equal key for
       output 0, input 2 with one more cell behind, input 5 a long tier-7
       queue for output 0
     - output 0 serves input 1, then input 2 in the next slot on its age,
       then input 5 only
   * - ``age_accept``
     - from slot 4, input 3 holds an aged tier-0 head with four cells behind
       it for output 5 and a long tier-7 queue for output 6, and no other
       input has cells
     - input 3 is committed to output 5 once, then to output 6 in every
       following slot
   * - ``age_extend``
     - from slot 4, multicast cell P of input 2 heads VOQs (2, 1) (one cell)
       and (2, 4) (three cells). The key of (2, 4) takes the age bit at the
       snapshot of the next engine, when input 7 also gets a heavier queue
       for output 4. ``ext_cand`` follows P
     - the first commit sends P to output 1 only, the next sends P to
       output 4, and output 4 serves input 7 after that
   * - ``second_bind``
     - input 3 alone, with cells for outputs 0, 2, 4 and 6 and the largest
       key on output 0, so that every engine holds (3, 0) matched. The
       candidates follow the class that a bind would pick from the class
       keys of the cycle: aged P (outputs 0 and 2), then P2 (0 and 4) while
       class a keeps its override, or Q of tier 7 (0 and 6) once the
       override has left in ``PhBind`` of the slot after P's commit. Outside
       ``PhBind`` the candidates follow the keys of ``PhMatch``
     - the first two commits send outputs {0, 2} and {0, 6}
   * - ``target``
     - 10,000 random N by N key matrices on the large build
     - matched weight, below

In the four age tests the harness clears the age bit of a served head in
``PhBind`` of the slot after its commit, which is when the head change
reaches the class key in the large build. Their expected outcomes are
written from the age and extension rules and checked besides the model, so
``--model-only`` checks the model against the rules. The class bind itself
is made in the queue manager, which this testbench does not contain, so
``second_bind`` checks only that the scheduler extends with the candidates
of ``PhBind`` of its own slot.

Matched weight
--------------

Each matrix holds uniformly random 19-bit keys and is applied from the cycle
after one engine's snapshot for 16 cycles, which covers every key sample of
that engine. Every VOQ holds 1000 cells, credits are returned as soon as they
are used and ``ext_cand`` is zero. The weight of a matching is the sum of the
keys of its pairs. ``matching_ratio.py`` computes the maximum-weight matching
of each matrix with ``scipy.optimize.linear_sum_assignment`` and reports the
mean of the ratio of recorded to maximum weight. The test fails below 0.85.

Shares
------

The share tests check the fairness target on the scheduler alone, with keys
that follow the weight rules exactly, so that a miss at the top level can be
placed either in the scheduler or in the weights. Every input except input 0
offers 1.24/(N-1) cells per slot to output 0, one arrival each time a running
sum of the rate passes a whole cell, from a random phase. Each queue starts
with 80 to 111 cells, and credits are returned as soon as they are used. The
key of VOQ (i, 0) is ``floor(1024 log2(length / rate))``. Its length is the
newer of two samples. The first is the emulated length in ``PhMatch`` of the
slot that lies the key lag earlier, where the key lag bounds the weight
generator's rotating visits at ceil(Q/(S-2)) + 3 slots for Q busy queues in
a lane. The second is the length taken by the visit that the weight
generator makes after each dequeue (Class-queue weights, section Lag and
tolerance). For a commit in slot t it is the emulated length in phase 1 of
slot t+3 (large build) or t+2 (small build), and it is used from phase 1 of
slot t+5 or t+3. In ``share`` and ``share_tie`` Q is 1, as in the fairness
target, which gives a key lag of 4 slots. In ``share_lag`` Q is 64, which
gives 35 slots on the large build and 14 on the small one. ``share_tie``
gives every non-empty VOQ the same key, so only the pointers decide.
``--key-lag`` overrides the key lag.

After 2,000 warm-up slots the run is measured in four windows of 10,000
slots, and each window is checked on its own. A test fails when output 0
sends nothing in a slot of a window, when input 0 appears as the source, when
a queue falls to L cells or fewer, or when any input's share of a window
differs from 1/(N-1) by more than 5% of 1/(N-1).

The served-queue visit decides ``share_lag``. With every key a whole event
lag old (25 slots on the large build before the visit was added) the input
with the largest key wins every engine until its own service shows in its
key, about L + 25 grants in a row, and the test misses the 5% rule on the
large build.

Running
-------

``make test-sched`` builds both builds into ``build/scheddv``, creates the
Python environment in ``MV_VENV`` (default ``${TMPDIR:-/tmp}/mv-venv``) with
SciPy and NumPy when it is missing, and runs every test of both builds and
the target run on the large build. A missing SciPy fails the target. A
test listed in ``dv/known_issues.txt`` runs after the others and must pass
or fail with exactly its listed messages (top-level verification, section
Known issues).
``SCHED_SEED`` selects the seed (1 by default). Each test writes its log to
``build/scheddv/<build>/<test>.log`` and appends its differences to
``build/scheddv/mismatches.log``. One test can be run alone, for example
``build/scheddv/small/Vsched --test credit --seed 1``. With
``--model-only`` the harness feeds the model's results back as the seen
values, which checks the directed expectations against the rules without the
RTL. ``--snapshot-phase`` moves the model's snapshot to another phase for
diagnosis. ``--coverage FILE`` writes the coverage data of a coverage build
to FILE, which ``make coverage`` uses to run the same tests with coverage on
(top-level verification, section Coverage). Its scheduler cover point
``c_one_cell_reserved`` is the requirements' case of two interleaved
matchings meeting on a VOQ that holds one cell.

The model takes the snapshot in phase 3, as the slot timing table gives it.
The package constant ``PhSnapshot`` is 0, and the harness prints a note when
the two differ. A snapshot in phase 0 could not subtract the extensions of
the slot's commit, which are known only in ``PhCommit``.

Results
-------

Measured with ``make test-sched`` at seed 1. Every test of the table above
passes on both builds with the model agreeing in every slot.

.. list-table::
   :header-rows: 1

   * - result
     - value
   * - mean matched / maximum weight (large build, 10,000 matrices)
     - 0.9294
   * - lowest single-matrix ratio
     - 0.8132
   * - mean matching size
     - 30.71 of 32

Half of the random keys carry the age bit, so the age hold clears it on
many pairs that earlier matrices left matched in other engines. Before the
hold the ratio was 0.9417 (lowest 0.8415). While a grant stage claimed
every aged pair it was asked for, the ratio was 0.9254 (lowest 0.7962).

The worst share error of the four windows, as a fraction of 1/(N-1), at
seeds 1, 2 and 3 (seed 1 as ``make test-sched`` runs it, the others from
``Vsched --test <test> --seed <seed>``), with the served-queue visit in the
key model:

.. list-table::
   :header-rows: 1

   * - test
     - small build
     - large build
   * - ``share``
     - 0.32%, 0.32%, 0.31%
     - 1.73%, 1.11%, 1.37%
   * - ``share_tie``
     - 0.04% (seed 1)
     - 0.44% (seed 1)
   * - ``share_lag``
     - 0.45%, 0.46%, 0.45%
     - 2.04%, 2.61%, 2.30%

Without the served-queue visit the same scheduler gave at seed 1 ``share``
0.32% and 2.04% and ``share_lag`` 1.16% and 6.33% (fails) on the small and
large builds. An earlier scheduler gave ``share_lag`` 7.57% and 5.45% on the
large build at seeds 2 and 3.
