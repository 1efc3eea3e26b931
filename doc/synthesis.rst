Synthesis and timing
====================

The large build is synthesized unit by unit with the OpenROAD flow on ASAP7
and timed at the slow corner (SS, RVT libraries) against the 480 MHz core
clock (2,083 ps). Timing is taken on the synthesized netlist before
placement, with an ideal clock and no wire load, so every slack below is
optimistic by the wires and clock skew that layout adds. Only data pins are
timed, because the reset net is unbuffered until placement.

Each run has a directory under ``syn/`` with its ``config.mk``, its SDC and a
wrapper that brings the unit's interfaces out as flat ports. The wrappers
connect only the unit's own row of each interface. Every SDC sets the clock,
an input and output delay of 20% of the period (417 ps) on every data port,
and a false path from ``rst_n``. Synthesis output stays in ``build/``.

.. list-table::
   :header-rows: 1

   * - make target
     - design
     - wrapper
   * - ``synth``
     - ``mv_scheduler``
     - ``syn/sched/mv_sched_synth_top.sv``
   * - ``synth-tile``
     - ``mv_input_tile``
     - ``syn/tile/mv_tile_synth_top.sv``
   * - ``synth-xbar``
     - ``mv_crossbar``
     - ``syn/xbar/mv_xbar_synth_top.sv``
   * - ``synth-egress``
     - ``mv_egress``
     - ``syn/egress/mv_egress_synth_top.sv``
   * - ``synth-group``
     - ``mv_group_table``
     - ``syn/group/mv_group_synth_top.sv``

The scheduler and the crossbar are mapped module by module
(``SYNTH_HIERARCHICAL``). Identical instances are folded into one module by
``syn/fold.tcl`` before mapping, so the 64 key arbiters, the 5 engines and
the 32 crossbar slices are each mapped once. The fold stops with an error if
two instances differ.

``syn/report.tcl`` times each netlist with one timing update. Paths launched
at an input are placed in their own path group (``from_inputs``) and every
other path stays in the clock group, so each path class is one group and one
set of endpoints:

.. list-table::
   :header-rows: 1

   * - class
     - path group
     - endpoints
   * - register to register
     - ``core_clock``
     - register and macro data pins
   * - input to register
     - ``from_inputs``
     - register and macro data pins
   * - register to output
     - ``core_clock``
     - output ports
   * - input to output
     - ``from_inputs``
     - output ports

The report also gives the worst path to each output bus, the worst slack
through each input bus, the failing endpoints by unit and, for ``synth``, the
worst endpoint of each register group named in ``syn/synth.mk``.

Synthesis times were taken on a machine shared with other builds. On the
scheduler netlist the report takes 1,364 s in the standalone OpenSTA (one
thread, 2.0 GB), nearly all of it in the first timing update. The four
classes, the bus figures and the register groups after it take under one
minute together. The whole timing step of the tile takes under two minutes.

Scheduler
---------

``make synth`` maps the whole scheduler of the large build (5 engines, 64
two-stage key arbiters of 20-bit ranked keys, the age hold). It holds
507,615 cells and 58,640 um2.

.. list-table:: Scheduler area by module
   :header-rows: 1

   * - module
     - instances
     - cells
     - area (um2)
   * - ``mv_sched_max_arb``
     - 64
     - 308,800
     - 34,303
   * - ``mv_sched_arb_bank`` (ranked keys)
     - 2
     - 3,348
     - 319
   * - ``mv_sched_engine``
     - 5
     - 45,250
     - 5,893
   * - ``mv_sched_reserve``
     - 1
     - 44,956
     - 5,428
   * - ``mv_sched_extend``
     - 1
     - 32,355
     - 3,097
   * - ``mv_sched_age_hold``
     - 1
     - 14,222
     - 2,539
   * - ``mv_scheduler`` (selection, accept keys, match, commit and
       extension registers)
     - 1
     - 58,683
     - 7,060

The 64 key arbiters with their ranked-key logic take 34,622 um2 (59%) and
the rest of the scheduler 24,018 um2 (41%).

The figures in this section are from ``make synth`` on the current design:
the claim of the granted pair only, the accept rule on the claim bit, the
extension rule for pairs held by other engines, and every extension input
but the lengths, reservations and credits taken from registers loaded in
``PhBind``. Synthesis took 2,190 s on the shared machine under a load of
10 to 16. The worst slack is +323.0 ps, the total negative slack is 0 and
no endpoint fails. The scheduler did not change with the class choice of the
queue manager, and a second run of ``make synth`` for the crossing below gave
the same cells, area and slacks (synthesis 2,461 s under a load of 14 to 25,
peak 2.8 GB in Yosys, report 477 s).

.. list-table::
   :header-rows: 1

   * - paths
     - slack (ps)
     - cells
     - worst path
   * - register to register
     - +323.0
     - 32
     - engine step counter (``u_scheduler/step``) through the decode of the
       grant issue cycle and the issuing engine's requests into the first
       stage of a grant arbiter (``u_grant`` ``group_q``)
   * - input to register
     - +410.1
     - 24
     - ``voq_key`` (417 ps input delay) through the accept key, whose bit 18
       is gated by the claim bit and the hold, into the first stage of the
       accept arbiters
   * - register to output
     - +724.1
     - 19
     - the reservations of ``u_reserve`` (``pend_out``) to the crossbar
       source ``src``
   * - input to output
     - +451.9
     - 17
     - ``voq_len`` through the fanout-extension arbiters (``u_extend``) to
       ``src``

The grant path was not changed by the claim and accept rules, and its slack
moved from +383.8 ps in the run before them to +323.0 ps with the mapping.
The accept path lost about 74 ps to the gate on bit 18 in that change. The tile's keys leave their
registers after 98 ps, so the key paths have about 300 ps more in the
design than the input delay gives them.

Every output bus meets timing. The arrival is taken after the clock edge,
with the 417 ps input delay on every input:

.. list-table::
   :header-rows: 1

   * - output
     - slack (ps)
     - arrival (ps)
     - cells
     - worst start point
   * - ``match_valid``
     - +733.4
     - 933.0
     - 12
     - ``out_enable``
   * - ``match_out``
     - +702.7
     - 963.7
     - 13
     - ``out_enable``
   * - ``commit_valid``
     - +1,002.5
     - 663.9
     - 6
     - ``phase``
   * - ``commit_bitmap``
     - +544.0
     - 1,122.4
     - 15
     - ``voq_len``
   * - ``src_valid``
     - +603.2
     - 1,063.2
     - 13
     - ``voq_len``
   * - ``src``
     - +451.9
     - 1,214.5
     - 17
     - ``voq_len``

The worst path of every output starts at an input, so these arrivals carry
the 417 ps input delay. ``phase``, ``slot_count`` and ``out_enable`` come
from registers in the switch. The worst slack through each input bus is
+410.1 ps (``voq_key``), +451.9 ps (``voq_len``), +702.7 ps
(``out_enable``), +732.1 ps (``phase``), +852.1 ps (``fenced``),
+1,343.5 ps (``credit_return``), +1,419.4 ps (``slot_count``) and
+1,567.5 ps (``ext_cand``). ``slot_count`` now loads only the register of
the rotating start. ``slot_start`` and the upper bits of ``slot_count``
have no load in the scheduler netlist.

.. list-table:: Worst endpoint of each register group
   :header-rows: 1

   * - group
     - slack (ps)
     - cells
   * - grant arbiter, first stage
     - +323.0
     - 32
   * - accept arbiter, first stage
     - +410.1
     - 24
   * - credits (``u_reserve``)
     - +732.6
     - 20
   * - reservations (``u_reserve``)
     - +791.5
     - 24
   * - committed bitmap
     - +891.9
     - 17
   * - match registers
     - +955.1
     - 15
   * - engine state
     - +996.1
     - 14
   * - grant and accept arbiters, second stage
     - +1,101.7
     - 22
   * - extension candidates
     - +1,264.6
     - 9
   * - step counter
     - +1,297.9
     - 9
   * - grant and accept pointers
     - +1,304.7
     - 15

The engine count stands. A 32-way key arbiter in two register stages fits
the 2,083 ps cycle with 323 ps to spare, so an iteration takes 5 cycles and
a matching 17 (``EngineCycles``). With one matching started every slot,
5 are in flight in the large build (4-cycle slot) and 3 in the small build
(8-cycle slot), which is ``NumEngines``. The small build was not
synthesized, but its arbiters are 8-way and its cycle budget is the same.
The margin is taken before placement, and wires across 64 arbiters will use
part of it.

Input tile
----------

``make synth-tile`` maps input tile 0 of the large build with its memories on
the macros listed above. The weight lanes give phase 1 to the head change
that has waited longest, counting each wait in slots (``doc/weights.rst``),
and the lanes register their in-flight mask and the refresh position as
a one-hot, loaded only when the refresh moves. The VOQ key selection
compares every pair of class keys ahead of the class lengths. ``make
synth-tile`` on the current design meets timing with a worst slack of
+145.3 ps between registers (``clearing_q`` of lane 1 into ``oldest_q``, 41
cells), +397.2 ps from the inputs (``cfg_active`` to the next-pointer
macros) and a total negative slack of 0. The tile holds 524,524 cells and
373,936 um2, and its synthesis took 1,426 s on a machine shared with a CI
run and layouts. The pairwise key selection added about 32,600 cells to the
run before it (+106.7 ps between registers, in the rate decay of lane 0,
491,904 cells, 369,901 um2), and no path through it is among the worst.

A first form of the registered mask loaded the one-hot in every cycle from
the next refresh position. It met timing with +144.2 ps (``cfg_active`` to
the next-pointer macros) and +184.5 ps between registers (``in_flight`` of
lane 3 through the maximum of the waits to ``oldest_q``, 39 cells), with
491,810 cells, 369,959 um2 and 2,355 s of synthesis. The current form loads
the one-hot only when the refresh moves, so that the two lanes pair
register for register in the equivalence proof
(``formal/mv_weight_lane_equiv.sh``).

The table below is from the run before the in-flight mask was registered
(491,207 cells and 369,778 um2). It missed timing by 16.4 ps, with a total
negative slack of -56.3 ps, on 11 or more ``oldest_q`` registers of lanes 2
and 3. Synthesis took 4,852 s on the shared machine under a load of 11 to
15, with a peak of 2.5 GB in Yosys.

.. list-table::
   :header-rows: 1

   * - paths
     - slack (ps)
     - cells
     - worst path
   * - register to register
     - -16.4
     - 44
     - the entry of the newest visit in flight (``stage_entry_q``, lane 2)
       through the in-flight decode, the 64-entry maximum of the waits and
       its compare into ``oldest_q``
   * - input to register
     - +216.5
     - 28
     - ``cfg_active`` (417 ps input delay) to the write data of the
       next-pointer macro of bank 30 in ``u_voq_mgr``
   * - register to output
     - +921.4
     - 12
     - free-list macro read data through the SECDED check to
       ``err_sbe_count``
   * - input to output
     - +881.8
     - 8
     - ``cfg_active`` to ``stats_accepted``

The ten worst endpoints are ``oldest_q`` registers of lanes 2 and 3, at
-16.4 ps to -1.1 ps, with paths of 42 to 44 cells. This is the second run of
the oldest-first choice. In the first, the wait of each head change was the
slot count less its stamp, and the subtraction in front of the maximum tree
failed by -343.6 ps from the ``slot_count`` input and by -23.1 ps between
registers. The wait is now counted in slots by each entry, so the tree starts
from registers, and the in-flight mask in front of it was what remained.
The registered mask removes it. Before the oldest-first choice the tile
met timing with +192.5 ps (Earlier runs).

The figures from here to Earlier runs are from the run before the
oldest-first choice (466,803 cells), and were not taken again. The worst
endpoints of the bind and class-choice registers of the queue
manager, with every path class included, are given below. They come from
``syn/run_sta.sh`` on the tile netlist with ``MV_ENDPOINT_GROUPS`` naming
these registers, which ``make synth-tile`` does not set. The class choice
(``aged_q``, ``ahead_q``, ``best_cls_q`` and ``best_ptr_q``) is formed from
registers of the tile alone.

.. list-table::
   :header-rows: 1

   * - register
     - slack (ps)
     - cells
   * - extension candidates (``ext_q``), from ``match_out``
     - +843.4
     - 17
   * - bound class (``bind_cls_q``)
     - +962.7
     - 15
   * - pairwise class order below the age bit (``ahead_q``)
     - +1,011.1
     - 24
   * - best head pointer per output (``best_ptr_q``)
     - +1,217.1
     - 17
   * - best class per output (``best_cls_q``)
     - +1,225.3
     - 17
   * - age bits of the class keys (``aged_q``)
     - +1,341.3
     - 7

The key outputs ``voq_key``, ``voq_len`` and ``ext_cand`` leave their
registers directly (+1,557.8 ps or more), ``xbar_data`` has +1,342.4 ps and
``rx_tready`` +1,059.5 ps (from ``sweep_done``). Under the base constraints
the scheduler inputs have +783.4 ps (``commit_bitmap``), +843.4 ps
(``match_out``), +1,277.4 ps (``match_valid``) and +1,615.7 ps
(``commit_valid``). The worst slack through the slot inputs is +518.2 ps
(``phase``) and +991.3 ps (``slot_count``).

.. list-table:: Tile logic by module, without the RAM views
   :header-rows: 1

   * - module
     - cells
     - area (um2)
   * - ``mv_weight_gen`` (4 lanes)
     - 231,769
     - 28,397
   * - ``mv_voq_mgr``
     - 189,989
     - 22,274
   * - ``mv_fifo`` (ingress elastic buffer)
     - 16,268
     - 2,255
   * - ``mv_admission``
     - 16,893
     - 2,116
   * - ``mv_ingress``
     - 6,097
     - 947
   * - ``mv_cell_buffer``
     - 4,055
     - 366

The RAM views hold 1,304 cells and 310,289 um2, nearly all of it in the
macros. The queue manager has 5,349 cells and 597 um2 more than in the run
before. Its change adds 256 registers for the age bits and the age gating
of the class choice, and the weight generator, whose design did not change,
moved by 414 cells with the mapping.
Yosys took 61 minutes of wall time for the tile on the loaded machine, and
1,150 s of its 1,591 CPU seconds were in its ``abc`` pass. In an earlier run
about 30 minutes of that pass went to the queue manager alone. ABC maps that
module as one netlist in one process, so this single run sets the time of
the pass.

Earlier runs
~~~~~~~~~~~~

Each row below is from a run of ``make synth-tile`` on the design of its
time. Only the last row is the current design.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - area (um2)
     - worst slack (ps)
     - failing endpoints
   * - weight key in one cycle
     - 402,199
     - 358,528
     - -734.7
     - 932
   * - weight key pipelined, output flush and flow control
     - 440,754
     - 363,505
     - -250.8
     - 407
   * - decay stage added, ``xoff`` one cycle after the admission that
       reaches the limit
     - 444,170
     - 364,174
     - +303.7
     - none
   * - head change clears the age bit, rate state of 24 fraction bits
     - 454,863
     - 365,333
     - +289.1
     - none
   * - served-first visit of the weight lane
     - 462,272
     - 366,232
     - +192.5
     - none
   * - served class bound without its sampled age bit
     - 466,803
     - 366,705
     - +192.5
     - none
   * - oldest waiting head change first in phase 1, wait as slot count less
       stamp
     - not recorded
     - not recorded
     - -343.6
     - not recorded
   * - oldest waiting head change first, wait counted per entry
     - 491,207
     - 369,778
     - -16.4
     - 11 or more (TNS -56.3 ps)
   * - in-flight mask and refresh one-hot registered, one-hot loaded in
       every cycle
     - 491,810
     - 369,959
     - +144.2
     - none
   * - one-hot loaded only when the refresh moves
     - 491,904
     - 369,901
     - +106.7
     - none
   * - pairwise VOQ key selection (current)
     - 524,524
     - 373,936
     - +145.3
     - none

The first of these runs failed on two paths of the weight generator. The VOQ key, the
largest of eight class keys among the non-empty classes, was one ripple
chain of comparisons (-693.8 ps, 53 cells, from ``weight.class_len`` to
``voq_key_q``). ``max(rate, floor)``, a 16-bit ripple comparison of 630 ps,
fed the leading-one detect and table of ``u_denominator_log`` in the same
cycle (-734.7 ps, 51 cells, from ``cfg_active.rate_floor``). The key is
now formed in its own register stages (see the weight document): the floor
selection, the cap, the minimum, the numerator sum, the leading-one detect
and the table of each logarithm, and the final sum. The VOQ key is a tree
of three levels of prefix comparisons.

The second failed only in the rate-decay block (``mv_weight_decay``),
from ``exponent_q`` to ``power_q`` (-211.8 ps, 47 cells) and from
``rate_shift`` to the ``base`` registers (-250.8 ps, 45 cells), with a
total negative slack of -52,764.5 ps. The decay now has a register stage
between the exponent and the power, and the shift constant is registered
from the configuration. In the two runs after it, the worst paths were the
next-pointer write data (+303.7 ps and +289.1 ps) and the decay from
``power_q`` to ``share`` (+306.6 ps in both).

Scheduler and tile crossing
---------------------------

The scheduler presents ``match_valid`` and ``match_out`` in ``PhMatch`` and
``commit_valid`` and ``commit_bitmap`` in ``PhCommit`` straight from its
logic, and the queue manager's bind and dequeue logic starts from them. The
commit bitmap itself depends on ``voq_len`` from every tile through the
fanout-extension arbiters. ``make synth-crossing`` times these paths on the
netlists of ``synth`` and ``synth-tile`` in three steps:

#. The tile netlist gives the arrival time of each tile output and the time
   that each tile input needs before the clock edge
   (``build/crossing/from_tile.sdc``). The time needed follows from the
   port's slack with a zero input delay, which is taken as its slack plus
   its input delay, so no second timing update is made.
#. The scheduler netlist is timed with those figures as its input and output
   delays. Its in-to-out paths are then the whole crossing from a tile
   register through the scheduler to a tile register. This step writes the
   scheduler's output arrivals and the time that each scheduler input needs
   before the clock edge (``build/crossing/from_sched.sdc``).
#. The tile netlist is timed again with the scheduler's figures.

Every other port keeps the base input or output delay of 417 ps. The
figures below are from one run of ``make synth-crossing`` on the netlists of
``make synth`` and of ``make synth-tile`` on the design before the pairwise
VOQ key selection, which keeps ``voq_key`` on the same output registers. It
was not run again on the current tile. Every crossing path meets timing. Steps 1 and 3 report
the tile's own worst path, the rate decay of a weight lane at +106.7 ps,
which no port reaches. The tile side, from step 1:

.. list-table::
   :header-rows: 1

   * - tile port
     - direction
     - figure (ps)
   * - ``voq_len``
     - out
     - arrives 108.7 after the clock edge
   * - ``voq_key``
     - out
     - arrives 98.0
   * - ``ext_cand``
     - out
     - arrives 98.0
   * - ``fenced``
     - out
     - arrives 133.8
   * - ``match_out``
     - in
     - needs 874.7 before the next edge
   * - ``match_valid``
     - in
     - needs 365.9
   * - ``commit_bitmap``
     - in
     - needs 883.2
   * - ``commit_valid``
     - in
     - needs 50.7

The scheduler must therefore deliver ``match_out`` within 1,208.3 ps of the
clock edge and ``commit_bitmap`` within 1,199.8 ps, wires included. The tile
outputs are registered and leave at least 1,940 ps for the scheduler's side.

.. list-table::
   :header-rows: 1

   * - step
     - worst slack (ps)
     - worst path
   * - 1, tile budget
     - +106.7
     - the tile's own worst path (rate decay of lane 0), no port on it
   * - 2, scheduler with the tile's arrivals
     - +244.6
     - ``out_enable`` (417 ps input delay) to ``match_out``, 13 cells.
       Register to output +336.2 ps (credit counters of ``u_reserve`` to
       ``commit_bitmap``), input to register +728.7 ps (``voq_key`` into
       the accept arbiters)
   * - 3, tile with the scheduler's arrivals
     - +106.7
     - the tile's own worst path. The worst crossing path runs from
       ``match_out`` through 17 cells to the extension-candidate registers
       (``ext_q``) of the queue manager, +244.6 ps

Step 3 times the tile with the scheduler's arrivals (933.0 ps for
``match_valid``, 963.7 ps for ``match_out``, 663.9 ps for ``commit_valid``
and 863.6 ps for ``commit_bitmap``). The tile's outputs leave registers
with +385.3 ps or more. The crossing has less margin than in the run
before the oldest-first choice (+296.3 ps) and the run with the tile at
-16.4 ps (+271.7 ps), because the tile's ``match_out`` path to ``ext_q``,
whose logic did not change, needs 874.7 ps in this mapping against 823.0 ps
and 847.6 ps. The scheduler netlist is that of ``make synth`` on the
current scheduler, whose design has not changed since.

``out_enable`` is ``cfg.out_active``, the active enables and the running
flushes combined in ``mv_flush_ctrl``, and it fans out to the scheduler and
every tile. It keeps the 417 ps input delay, although it leaves a register
through one gate, so the worst crossing has more time in the design than
these figures give it.

Earlier runs
~~~~~~~~~~~~

The runs below were made on earlier designs and are kept for the changes
that they led to. None of their figures holds for the current design.

An earlier design failed step 2 by -49.2 ps (total -300.3 ps over 19
endpoints) from ``out_enable`` through the fanout-extension arbiters to
``commit_bitmap``. The extension now takes its free outputs from a register
loaded in ``PhBind`` (see the microarchitecture document), so no path from
``out_enable`` reaches ``commit_bitmap`` or ``src``. The enables of
``PhBind`` and ``PhCommit`` are always equal, so the commits are unchanged.

The next runs met timing with +48.8 ps, and +49.3 ps with the age hold and
the 24-bit rate state, in steps 2 and 3. In step 2 the worst path ran from
``slot_count`` (417 ps input delay) through the rotating start of the
fanout-extension arbiters to ``commit_bitmap``, which came from the slot
timer's counter register in the switch. The rotating start is now
registered in ``PhBind`` like the free outputs, because ``slot_count``
changes only into phase 0, so ``slot_count`` reaches no output.

The run after that took the current scheduler netlist and the tile netlist
from before the served-first visit of the weight lane, and met timing with
+289.1 ps in step 1 and +253.6 ps in steps 2 and 3, on the same
``match_out`` paths as above. The tile's ``match_out`` path then needed
865.7 ps before the edge. The run on the served-first visit, before the
class choice of the queue manager cleared the served age bit, met timing
with +192.5 ps in steps 1 and 3 and +241.5 ps in step 2, and its
``match_out`` path needed 877.8 ps.

Crossbar
--------

``mv_crossbar`` is built from 32 identical output slices
(``mv_xbar_slice``). A slice holds its own committed and selected source,
the 4 first-stage beats of 512 bits (one 8-to-1 selection per bundle of
8 inputs) and the output beat. ``make synth-xbar`` maps one slice and uses it
for all 32. The slice holds 43,656 cells and 4,567 um2, of which 2,580
flip-flops take 940 um2. The crossbar holds 1,396,992 cells and
146,145 um2, nearly three times the area of the scheduler. On the current
design Yosys took 91 s and 0.3 GB, and the synthesis step took 185 s in
all, with a peak of 3.4 GB when OpenROAD reads the netlist. The cell count
and area are the same as in the run before it.

The timing step of ``make synth-xbar`` on the current design runs to
completion. The worst slack is +1,447.6 ps, the total negative slack is 0
and no endpoint fails. The report took 325 s after the netlist was read,
and OpenSTA peaked at 4.3 GB, which it reaches in the first timing update.

.. list-table::
   :header-rows: 1

   * - paths
     - slack (ps)
     - cells
     - worst path
   * - register to register
     - +1,633.6
     - 10
     - ``select_src_q`` through its fanout tree and the 8-to-1 selection
       into ``stage_data_q``
   * - input to register
     - +1,447.6
     - 6
     - ``phase`` (417 ps input delay) to ``select_src_q``
   * - register to output
     - +1,567.1
     - 0
     - ``out_data_q`` straight to ``out_data``

No path runs from an input to an output. Every output bus leaves a
register (+1,567.1 ps or more). The worst slack through each input bus is
+1,447.6 ps (``phase``), +1,467.0 ps (``in_valid``), +1,497.1 ps
(``in_data``) and +1,567.1 ps (``src`` and ``src_valid``). ``slot_start``
and ``slot_count`` have no load in the crossbar. Before placement the select
register of a slice drives 2,048 selections through a buffer tree of six
levels without wire load, so this margin will shrink with layout. The
selection itself is four cells deep.

Egress
------

``make synth-egress`` maps egress unit 0 of the large build with its
256-by-512-bit beat buffer on 16 ``fakeregfile_128x64``. On the current
design it holds 39,833 cells and 9,010 um2. The macros take 4,403 um2, and
3,013 flip-flops take 1,100 um2 of the logic. It meets timing with a worst
slack of +125.3 ps, the total negative slack is 0 and no endpoint fails.
Synthesis took 498 s on the shared machine.

.. list-table::
   :header-rows: 1

   * - paths
     - slack (ps)
     - cells
     - worst path
   * - register to register
     - +413.3
     - 20
     - class cell count ``count_q`` through the top-tier selection, the
       turn arbiter of ``u_drr`` and the drop of the chosen cell to the
       read address of the beat buffer
   * - input to register
     - +125.3
     - 20
     - ``cfg_active`` (a class tier, 417 ps input delay) along the same
       path to the read address
   * - register to output
     - +1,182.0
     - 9
     - ``drop_pending_q`` to ``egress_busy``
   * - input to output
     - +1,081.1
     - 4
     - ``in_valid`` to ``egress_busy``

The read address depends on the offer in the cycle of a drop, so the worst
paths end at the macros. The last gate of such a path drives the same
address bit of all 16 macros without a buffer before placement, which takes
about 555 ps of the path in earlier runs. The address and the read enable
are formed without the fit tests of the picker and without the room left
after the drop (a read may be wasted, never missed). ``cfg_active`` comes
from the shadowed configuration registers, so the worst path has more time
in the design than the input delay gives it. An earlier run of the design
before ``tx_tlast`` was gated by ``tx_tvalid`` gave +202.9 ps on the same
path, whose RTL has not changed since.

The worst slack through each input bus is +125.3 ps (``cfg_active``),
+738.6 ps (``flushing``), +864.7 ps (``tx_tready``), +988.2 ps
(``in_first``), +1,057.4 ps (``in_valid``), +1,107.7 ps (``in_last``) and
+1,562.8 ps (``in_data``). The slot inputs have no load in the egress unit.

Group table
-----------

``make synth-group`` maps the group table of the large build with its eight
lookup copies and the copy that serves register reads. Every copy holds
4,096 x 32 bits on 32 ``fakeregfile_128x64`` macros, banked by the upper five
group bits, and uses 32 bits of each 64-bit row. ``make synth-ram-check``
checks the view of this shape against a reference memory (16,345 reads, no
mismatch). The table holds 20,413 cells and 81,458 um2, of which the
288 macros take 79,254 um2 and the logic 2,203 um2 (892 flip-flops). It
meets timing with a worst slack of +889.9 ps, and no endpoint fails. Yosys
took about 80 s and the timing step under 30 s.

.. list-table::
   :header-rows: 1

   * - paths
     - slack (ps)
     - cells
     - worst path
   * - register to register
     - +1,212.4
     - 5
     - lane turn ``turn_q`` through the read selection of copy 4 to the
       read address of its macros
   * - input to register
     - +889.9
     - 5
     - ``lookup_req`` (417 ps input delay) through the read selection of
       copy 0 to the read address of its macros
   * - register to output
     - +1,217.8
     - 6
     - macro read data of copy 1 through the bank selection to
       ``lookup_rsp_bitmap``

No path runs from an input to an output. The read address of a copy drives
32 macro pins from one gate, which takes 540 ps of the first two paths
before placement. The worst slack through the other inputs is +980.9 ps
(``lookup_group``), +1,426.5 ps (``cfg_rd_group``), +1,469.2 ps
(``cfg_rd_req``) and +1,510.1 ps or more on the write port.
``cfg_rd_bitmap`` has +1,263.1 ps.

The first run failed by -7,597.4 ps because one write port was shared by all
copies, so the write group and bitmap drove 288 macro pins (1,440 fF) from
one gate. Every copy now registers its own write (``mv_group_copy``), so
each write register drives the 32 macros of one copy. A write therefore
reaches the memories one cycle after ``wr_valid``. The behaviour at the
ports is unchanged, because a lookup reads the table at least two cycles
after the first beat of its cell and a register read follows the completed
write by at least two cycles. The sweep presents each group one cycle early
and the copies hold the write of group 0 from reset, so the sweep still ends
after G cycles. Yosys merges the nine identical registers into one when the
design is flattened, which failed by -381.8 ps, so this run keeps every
module (``SYNTH_HIERARCHICAL`` with a minimum keep size of 0).

Layout
------

``make pnr`` lays out eight blocks with the stock OpenROAD flow on ASAP7 and
checks each result. Every block has its own directory under ``syn/pnr/``
with a ``config.mk`` and an SDC. The scheduler, the crossbar and the egress
unit use the wrappers of their synthesis runs, and each unit of the input
tile has a wrapper of its own in its layout directory. The blocks run one
after the other (``make pnr-layout``), with 3 threads unless ``NUM_CORES``
is set, and ``make pnr-check`` reads the sign-off figures of every block in
``PNR_BLOCKS`` from the reports of the flow. Layout output stays in
``build/pnr/``.

.. list-table::
   :header-rows: 1

   * - block
     - build
     - design
     - size
     - cells
     - macros
   * - ``egress``
     - small
     - ``mv_egress`` (output 0)
     - 256-bit beats, 64 cells
     - 37,278
     - 16 ``fakeregfile_128x64``
   * - ``sched``
     - small
     - ``mv_scheduler``
     - 8 ports, 3 engines
     - 29,460
     - none
   * - ``xbar``
     - small
     - ``mv_crossbar``
     - 8 slices of 256 bits
     - 46,056
     - none
   * - ``ingress``
     - layout
     - ``mv_ingress``, ``mv_replicator`` and ``mv_group_table``
     - 16 groups
     - 11,855
     - none
   * - ``admission``
     - layout
     - ``mv_admission`` with its free list and reference counts
     - 64 cells
     - 18,253
     - none
   * - ``voq``
     - layout
     - ``mv_voq_mgr``
     - 32 queues
     - 27,954
     - none
   * - ``weight``
     - layout
     - ``mv_weight_gen``
     - one lane of 32 queues
     - 54,975
     - none
   * - ``cellread``
     - layout
     - ``mv_cell_buffer`` and ``mv_cell_read``
     - 64 cells of 8 beats
     - 3,344
     - 8 ``fakeram7_64x256``

The cell counts are those of the synthesis step of each layout run, macros
included. The layout build (``MV_BUILD_PNR``, ``rtl/pnr.f``) has 4 ports of
256 bits, 64 buffer cells per input (one ``fakeram7_64x256`` per beat bank),
8 egress cells and 16 groups. It is the smallest useful build of the whole
switch, and it maps to 668,986 cells (``make pnr-synth-switch``), far past
the 40,000 cells above which the requirements lay a block out at a reduced
size or unit by unit. The switch is therefore not laid out whole.

The scheduler and the crossbar are laid out at the sizes of the small build,
the smallest they have, and the crossbar still holds 46,056 cells there. The
egress unit is laid out at the small build's 256-bit beat. At the large
build's 512-bit beat (39,833 cells) its detailed routing did not finish in
the time that a run had on the shared machine (see Earlier runs below).

The input tile of the layout build holds 124,348 cells (``make
pnr-synth-tile``). That is far above 40,000 cells, and above the roughly
60,000 cells that one layout run can take in the 23 GB of the machine (about
18 GB at that size), so the tile is laid out unit by unit at the layout
build's size. Each wrapper (``syn/pnr/<block>/mv_<block>_pnr_top.sv``)
connects its unit to local bundles as the tile does, with row 0 standing for
the unit's own input, and brings the unit's side of every bundle out as flat
ports. The ingress block also holds the replicator and the group table,
which serves the other three inputs through its ``peer_`` ports. It keeps a
bundle of its own for the table, because the ingress unit drives the whole
request vector of its bundle. The cell buffer is laid out with the cell read
unit. The weight generator is the largest unit at 54,975 cells, and its run
must have the machine to itself.

Whole switch and input tile
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-synth-switch`` and ``make pnr-synth-tile`` run the synthesis step
of the layout flow on the layout build and keep the hierarchy, so the
report of Yosys counts cells by module. Modules below 1,000 NAND2
equivalents (the platform's ``SYNTH_MINIMUM_KEEP_SIZE``) are flattened into
their parents. For the switch, ``syn/pnr/switch/fold.tcl`` folds every set of
modules of one name that elaborated alike into one module, leaves first, so
the four tiles and the four crossbar slices are each mapped once.

The egress units cannot be folded, because each keeps its own index, and
cannot be kept either. Each drives the whole of the shared statistics,
credit and flush bundles, with x on the rows of the other outputs, so four
kept modules drive the same nets and fail the final check of the flow.
Flattened as they are, they lose their own drivers to the x, because Yosys
resolves a conflict with a constant in favour of the constant. The fold
script therefore turns those x drivers into open wires and flattens the
egress units into ``mv_switch``. Their beat buffers and deficit round robin
stay modules of their own.

On the current RTL the switch run took 835 s and 3.6 GB, and the tile run
955 s and 0.6 GB, both on a machine loaded by layouts and simulations. The
VOQ key selection of the weight generator compares every pair of class keys
of a VOQ, so it is about twice its earlier size.

.. list-table:: Whole switch of the layout build by module
   :header-rows: 1

   * - module
     - instances
     - cells each
     - cells
     - area (um2)
   * - ``mv_weight_gen`` (one lane)
     - 4
     - 62,063
     - 248,252
     - 31,939
   * - ``mv_voq_mgr``
     - 4
     - 29,027
     - 116,108
     - 15,572
   * - ``mv_admission`` with free list and reference counts
     - 4
     - 18,929
     - 75,716
     - 10,229
   * - ``mv_ingress`` with its elastic buffer
     - 4
     - 11,370
     - 45,480
     - 6,601
   * - ``mv_cell_buffer`` (8 macros each)
     - 4
     - 3,310
     - 13,240
     - 49,887
   * - ``mv_csr`` with the statistics counters
     - 1
     - 67,469
     - 67,469
     - 9,630
   * - ``mv_egress_drr``
     - 4
     - 11,862
     - 47,448
     - 5,369
   * - egress beat buffer (4 ``fakeregfile_64x64`` each)
     - 4
     - 5
     - 20
     - 3,669
   * - ``mv_xbar_slice``
     - 4
     - 4,489
     - 17,956
     - 2,432
   * - ``mv_scheduler``
     - 1
     - 6,298
     - 6,298
     - 813
   * - ``mv_switch`` (the rest of the egress units, the replicators, cell
       read units, group table, slot timer, flush control and crossbar
       selection)
     - 1
     - 30,999
     - 30,999
     - 4,139
   * - total
     -
     -
     - 668,986
     - 140,282

The 48 macros take 52,226 um2 of the area. The four input tiles hold
498,796 cells in their kept modules, 75% of the switch. The statistics
counters of ``mv_csr`` (62,594 cells) are flops in this build, as are the
weight lane's state memory (14,548 cells) and the next pointers of the queue
manager, because each of these memories holds 4,096 bits or fewer.

.. list-table:: Input tile of the layout build by unit
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
   * - ``mv_weight_gen`` (lane 23,557, rate decay 13,156, state memory
       14,548, logarithms 1,245, VOQ key selection 9,117)
     - 61,623
     - 7,918
   * - ``mv_voq_mgr``
     - 29,146
     - 3,899
   * - ``mv_admission`` (free list 4,297, reference counts 4,607)
     - 18,716
     - 2,536
   * - ``mv_ingress`` (elastic buffer 8,280)
     - 11,432
     - 1,654
   * - ``mv_cell_buffer`` (8 ``fakeram7_64x256``)
     - 3,310
     - 12,472
   * - ``mv_replicator``, ``mv_cell_read`` and the wrapper
     - 121
     - 19
   * - total
     - 124,348
     - 28,498

The laid-out units hold slightly different counts, because each is mapped
flat on its own, and the ingress block adds the replicator and the group
table.

Constraints
~~~~~~~~~~~

The SDC of every laid-out block creates ``core_clock`` on ``clk`` with a period
of 2,083 ps. Every other port, ``rst_n`` included, has these delays:

.. list-table::
   :header-rows: 1

   * - ports
     - maximum (ps)
     - minimum (ps)
   * - inputs
     - 416.6 (20% of the period)
     - 50
   * - outputs
     - 416.6
     - 0

The delays are taken from the clock at one register of the block
(``-reference_pin``), which stands for the registers of the neighbouring
units on the same clock tree. After clock tree synthesis that register sees
the insertion delay of the tree, so a port path is timed like a path between
two registers of the switch. No timing exception is set. The reference
registers are these:

.. list-table::
   :header-rows: 1

   * - block
     - reference register
   * - ``egress``
     - ``sent_q``
   * - ``sched``
     - ``match_valid_q[0]``
   * - ``xbar``
     - ``commit_valid_q`` of slice 0
   * - ``ingress``
     - ``in_cell_q`` of ``u_ingress``
   * - ``admission``
     - ``answer_valid_q``
   * - ``voq``
     - ``voq_len_q``
   * - ``weight``
     - ``voq_key_q``
   * - ``cellread``
     - ``out_valid_q`` of ``u_cell_read``

If the pattern of a reference register matches no pin, OpenSTA stops the
flow when it reads the SDC, so a renamed register cannot pass unnoticed.

The first attempt took the delays from the ideal clock edge. The egress and
crossbar runs then stopped in the clock tree step, because the resizer reached
its buffer limit after 8,383 and 9,981 hold buffers. Every input path had to
be delayed by the whole insertion delay of the capturing clock, which reaches
379 ps at the slow corner and 270 ps at the fast corner at the egress macros.
In the egress unit the beat data goes from ``in_data`` straight to the write
data pins of the macros, so 1,024 macro pins needed that delay.

The flow runs at 40% core utilization and a placement density of 0.55, with a
macro halo of 2 um. The ``cellread`` block has a floorplan of its own,
described with its results below. Timing is taken at two corners: ``WC`` (SS, 0.63 V,
100 C) and ``BC`` (FF, 0.77 V, 25 C). The macros have one Liberty view for
both corners.

Sign-off check
~~~~~~~~~~~~~~

``syn/pnr/signoff.tcl`` runs at the end of the final report step of the flow
and writes ``6_signoff.rpt`` with the worst slack and the number of failing
endpoints for setup and hold at each corner, the number of signal nets
without a wire, and the cell and macro counts (fill and tap cells excluded).
``syn/pnr/check_pnr.py`` reads that report, the last violation count of the
detailed router (``5_2_route.log``) and the design area line of
``6_report.log``. It also gives the run time of the flow, the sum of the
elapsed times of its steps, and its peak memory, the largest peak of any
step, from the step logs. A block passes with every net routed, no router
violation, no negative setup slack at ``WC`` and no negative hold slack at
``BC``. The check fails on a missing report, a missing figure, a step log
without its time and memory line, or a line that it cannot parse.

Results
~~~~~~~

The egress unit, the scheduler and the crossbar pass ``make pnr-check``. Each run was
started with ``syn/pnr/run_pnr.sh <block> <work directory>``, the command
that ``make pnr-layout`` runs for each block, as the only layout on the
shared machine beside synthesis runs and simulations of other work, the
egress unit with 5 threads and the scheduler and the crossbar with 4
(``NUM_CORES``). The
figures are those of ``make pnr-check`` on their reports.

.. list-table::
   :header-rows: 1

   * - figure
     - ``egress``
     - ``sched``
     - ``xbar``
   * - size
     - small build, 256-bit beats, 64 cells
     - small build, 8 ports, 3 engines
     - small build, 8 slices of 256 bits
   * - cells (fill and tap cells excluded)
     - 36,819 and 16 macros
     - 30,482
     - 47,779
   * - area
     - 8,793 um2
     - 3,697 um2
     - 6,726 um2
   * - utilization
     - 41%
     - 42%
     - 42%
   * - unrouted nets
     - none of 38,097
     - none of 32,396
     - none of 49,532
   * - router violations
     - 0
     - 0
     - 0
   * - worst setup slack at ``WC``
     - +33.6 ps, no failing endpoint
     - +380.3 ps, no failing endpoint
     - +1,091.7 ps, no failing endpoint
   * - worst hold slack at ``BC``
     - +17.1 ps, no failing endpoint
     - +48.3 ps, no failing endpoint
     - +43.8 ps, no failing endpoint
   * - run time
     - 1.56 h in the steps (5,679 s wall), of which detailed routing
       3,790 s
     - 0.66 h in the steps (2,410 s wall), of which detailed routing
       1,694 s
     - 0.97 h in the steps (3,503 s wall), of which detailed routing
       2,294 s
   * - peak memory
     - 13.7 GB, in detailed routing
     - 10.0 GB, in detailed routing
     - 15.1 GB, in detailed routing
   * - make target
     - ``make pnr-layout`` and ``make pnr-check``
     - ``make pnr-layout`` and ``make pnr-check``
     - ``make pnr-layout`` and ``make pnr-check``

The worst setup path of the egress unit at ``WC`` runs from ``cfg_active``
(a class tier, 417 ps input delay) to the read address of a beat buffer
macro, and the worst path between registers from a class cell count
(``count_q``) to the same address (+304.3 ps). The worst hold path at
``BC`` runs from ``in_data`` to the write data of a macro, and the worst
between registers has +25.0 ps. At the other corners the worst hold slack
is +98.7 ps (``WC``) and the worst setup slack +810.9 ps (``BC``). The clock
tree step inserted 243 hold buffers. The detailed router left 12,286
violations after its first pass and none at its end.

The worst setup path of the scheduler at ``WC`` runs from the engine step
counter (``u_scheduler/step``) to the first stage of a grant arbiter
(``u_grant`` ``group_q``), the path that also limits its synthesis run, and
the worst hold path at ``BC`` from the first to the second stage of an
accept arbiter (``group_q`` to ``win_valid``). At the other corners the
worst hold slack is +104.1 ps (``WC``) and the worst setup slack +901.7 ps
(``BC``). The detailed router left 9,862 violations after its first pass
and none at its end.

The worst setup path of the crossbar at ``WC`` runs from the source
select register of a slice (``select_src_q``) to its staged data
(``stage_data_q``), and the worst hold path at ``BC`` from ``stage_last_q``
to ``out_last`` of a slice. At the other corners the worst hold slack is
+89.1 ps (``WC``) and the worst setup slack +1,446.8 ps (``BC``). The
detailed router left 9,941 violations after its first pass and none after
its fifth. The three runs were made on the current RTL of their blocks.

The five units of the input tile, at the layout build, also pass ``make
pnr-check``. The first three were run with 4 threads beside a CI run on two
other cores, the first two also beside the large-build cases. The cell
buffer with the cell read was run with 5 threads and the weight generator
with 4, beside the large-build cases and unit builds.

.. list-table::
   :header-rows: 1

   * - figure
     - ``ingress``
     - ``admission``
     - ``voq``
     - ``cellread``
     - ``weight``
   * - cells (fill and tap cells excluded)
     - 11,966
     - 17,452
     - 27,893
     - 5,990 and 8 macros
     - 53,323
   * - area
     - 1,831 um2
     - 2,511 um2
     - 3,964 um2
     - 13,167 um2
     - 7,541 um2
   * - utilization
     - 42%
     - 41%
     - 41%
     - 58%
     - 41%
   * - unrouted nets
     - none of 12,186
     - none of 17,547
     - none of 28,335
     - none of 8,315
     - none of 53,356
   * - router violations
     - 0 (2,256 after the first pass)
     - 0 (3,725 after the first pass)
     - 0 (8,813 after the first pass)
     - 0 (3,428 after the first pass)
     - 0 (13,651 after the first pass)
   * - worst setup slack at ``WC``
     - +853.7 ps, a beat register of ``u_ingress`` to ``head_ok_q``
     - +643.5 ps, ``alloc_class`` to ``head_q`` of ``u_admission``
     - +41.1 ps, ``phase`` to a next-pointer flop of bank 2 of
       ``u_voq_mgr``
     - +432.3 ps, ``read_beat_q`` of ``u_cell_buffer`` to ``xbar_data``
     - +39.2 ps, ``power_q`` to ``share`` in the rate decay of the lane
   * - worst hold slack at ``BC``
     - +46.7 ps
     - +30.7 ps
     - +46.6 ps
     - +11.6 ps, ``cbuf_wr_data`` to the write data of a bank
     - +23.2 ps
   * - other corners
     - hold +63.2 ps at ``WC``, setup +1,104.9 ps at ``BC``
     - hold +50.0 ps at ``WC``, setup +1,158.4 ps at ``BC``
     - hold +59.4 ps at ``WC``, setup +875.6 ps at ``BC``
     - hold +77.6 ps at ``WC``, setup +1,076.6 ps at ``BC``
     - hold +48.4 ps at ``WC``, setup +1,017.5 ps at ``BC``
   * - run time
     - 0.25 h in the steps (931 s wall)
     - 0.81 h in the steps (2,970 s wall), of which detailed routing
       2,410 s
     - 0.61 h in the steps (2,225 s wall), of which detailed routing
       1,515 s
     - 0.32 h in the steps (1,180 s wall), of which detailed routing
       920 s
     - 2.17 h in the steps (7,497 s wall), of which detailed routing
       5,046 s
   * - peak memory
     - 4.9 GB
     - 6.4 GB
     - 9.7 GB
     - 6.8 GB
     - 16.6 GB

The queue manager has the least setup margin of the three. Its worst path
starts at ``phase`` with the 417 ps input delay and ends in a next-pointer
flop, which the layout build keeps in flops rather than a macro. In the
switch ``phase`` leaves a register of the slot counter. Its worst path
between registers (``walk_cls_q`` to the flush pointer) has +349.3 ps.

The weight generator passes on its second layout run. Its first run (6
threads, 0.82 h of steps, 17.0 GB) routed every net with no router
violation but failed setup at ``WC`` by 110.3 ps on 36 endpoints, all on
the paths from ``class_len`` (417 ps input delay) to ``voq_key_q`` of VOQ 0,
through the length checks and a three-level tree of key comparisons. The
VOQ key selection now compares every pair of class keys in parallel with
the length checks, so a length only gates the selection (``doc/formal.rst``
gives the proof that the result is unchanged). The worst path of the second
run, between registers in the rate decay, is the one that limited the first
run between registers (+49.0 ps there). The second run took longer in
detailed routing, with 4 threads on a machine loaded by simulations.

The units of the input tile were first taken to the end of the floorplan step only
(``syn/pnr/run_pnr.sh <block> <work directory> floorplan``), to check their
configurations and constraints. Their worst setup slack there, before
placement and with wire load models, is:

.. list-table::
   :header-rows: 1

   * - block
     - slack (ps)
     - worst path
   * - ``ingress``
     - +921.0
     - a beat register of ``u_ingress`` to ``head_ok_q``
   * - ``admission``
     - +774.9
     - ``cfg_active`` to a reserve register (``reserve_a_q``)
   * - ``voq``
     - +766.7
     - ``link_fenced`` to a next-pointer flop
   * - ``weight``
     - +31.8, and +120.1 with the pairwise key selection
     - ``class_len`` to ``voq_key_q``, now ``power_q`` to ``share``
   * - ``cellread``
     - +1,333.9
     - the beat register of ``u_cell_buffer`` to ``xbar_data``

The ``cellread`` block is not laid out at the common utilization. Each of
its eight banks (``fakeram7_64x256``, 33.25 by 46.8 um) has all 521 signal
pins on one edge in metal 4, and the read and write data buses take every
metal 4 track of their part of that edge. Every data bit reaches all eight
banks, through the write data and the read multiplexer. An earlier run let
the macro placer pack the banks with the 2 um halo at 41% utilization
(13,114 um2), and its global router was still removing overflow after 21 of
its 30 extra iterations and 30 minutes when it was stopped.

The banks are now placed by ``syn/pnr/cellread/macros.tcl`` in two columns
of four. The left column is mirrored, so the pin edges of every pair face a
32.4 um channel, which also holds the standard cells. The die is set to
112.32 by 216 um (``DIE_AREA`` and ``CORE_AREA``) in place of
``CORE_UTILIZATION``, with margins of 4.32 um around the banks. The ports
are kept off the left and right edges (``PLACE_PINS_ARGS``), because metal 4
is blocked over the banks.

With this floorplan the design area after clock tree synthesis is 13,167
um2 at 58% utilization, and the clock tree step inserted 1,150 hold buffers.
The global router removed all overflow in its first extra iteration, and
the detailed router ended without violations at 6.8 GB on 5 threads. An
earlier run of the same configuration on one thread was stopped in the
second pass to keep the memory of the machine for another layout.

Earlier runs
~~~~~~~~~~~~

The runs below were made before the egress unit went to the small build's
beat, and no figure of them holds for the current runs. The first three are
the second attempt at each block, with the constraints above, started side
by side with ``syn/pnr/run_pnr.sh`` on the shared machine with 3 threads
each. The egress unit was then at the large build's size. The figures come
from the reports of the last finished step of each run and are before
detailed routing. Slack is the worst over both corners.

.. list-table::
   :header-rows: 1

   * - block
     - last finished step
     - area (um2)
     - utilization
     - setup slack (ps)
     - setup and hold violations
   * - ``egress`` (large build)
     - global route
     - 9,298
     - 41%
     - +88.0
     - none
   * - ``sched``
     - global route
     - 3,602
     - 42%
     - +280.0
     - none
   * - ``xbar``
     - clock tree
     - 6,726
     - 42%
     - +1,097.3
     - none

The clock tree of the egress unit needed 416 hold buffers, and those of the
scheduler and the crossbar needed none. The detailed router of the
scheduler left 7,996 violations after its first pass. In its second pass it
reached 9.0 GB and was ended by the kernel when the machine ran out of
memory. The crossbar run was stopped after its clock tree step to leave
memory to the other two, and the egress run was stopped in its first
detailed routing pass at 10 GB.

A third run of the large-build egress unit, with ``make pnr-layout`` alone
(3 threads, beside top-level cases and proofs on the other cores), passed
global routing with 9,246 um2 at 41% utilization, a worst setup slack of
+1.18 ps over both corners and no setup or hold violation, after 440 hold
buffers in the clock tree step. The first pass of its detailed router took
70 minutes and left 12,189 violations at a peak of 13.2 GB, and the run was
stopped in its second pass. The scheduler and the crossbar had earlier RTL
in these runs.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make pnr-gate`` runs two checks on the synthesized netlist of the
scheduler, the crossbar, the egress unit and the five units of the input
tile (``1_2_yosys.v`` of each layout run). Neither runs in CI.

In the first, the netlist takes the place of the unit's RTL in the switch,
which then runs one top-level case of the C++ testbench (``make
pnr-gate-test-<block>``). The platform's ASAP7 cell models and the macro
models of ``syn/ram/sim`` are used. A stand-in module under
``dv/gate/<block>/`` carries the interfaces of the unit to the flat ports of
its netlist. The bound checkers of every other unit stay in, and the crossbar
checker also binds to the crossbar stand-in, so it checks the crossbar
netlist. The egress netlist was mapped for output 0 and serves that output
of the small build only. The other 7 outputs keep the RTL, which the build
copies under the name ``mv_egress_rtl``.

The platform's model of the flip-flop (``DFFHQx4_ASAP7_75t_R``, the only
sequential cell in these netlists) is a table primitive, which updates its
output in the active region of a Verilator model. RTL flops on the same edge
then read the new value, and the crossbar checker (``a_source_reads``)
failed in the first slot that carried cells. The Verilator build therefore
uses ``dv/gate/DFFHQx4_ASAP7_75t_R.v``, a model of the same function that
updates with the RTL flops.

In the second, Icarus runs the netlist alone from unknown values in every flop
and memory (``make pnr-gate-reset-<block>``). Reset is held for 8 cycles with
idle inputs and a running slot phase, and every control output must be known
from the first edge in reset through 64 slots after it.

.. list-table::
   :header-rows: 1

   * - block
     - top-level case
     - control outputs checked in Icarus
   * - ``sched``
     - ``on_off_mixed_small``
     - ``match_valid``, ``commit_valid``, ``src_valid``
   * - ``xbar``
     - ``on_off_mixed_small``
     - ``out_valid``, ``out_first``, ``out_last``
   * - ``egress``
     - ``on_off_mixed_small``
     - ``tx_tvalid``, ``tx_tlast``, ``credit_return``, ``served``,
       ``discarded``, ``egress_busy``
   * - ``ingress``
     - ``on_off_mixed_pnr``
     - ``rx_tready``, ``alloc_req``, ``cbuf_wr_en``, ``enq_valid``,
       ``init_valid``, ``release_valid``, ``arrival_valid``,
       ``arrival_dropped``, ``peer_rsp_valid``, ``group_rd_valid``,
       ``sweep_done``, ``stats_malformed``, ``stats_accepted``,
       ``stats_dropped``
   * - ``admission``
     - ``on_off_mixed_pnr``
     - ``alloc_rsp_valid``, ``alloc_rsp_ok``, ``link_fenced``,
       ``link_inject_valid``, ``link_inject_double``, ``err_dbe``,
       ``tile_fenced``, ``stats_lossless_drop``, ``xoff``
   * - ``voq``
     - ``on_off_mixed_pnr``
     - ``dec_valid``, ``flush_valid``, ``read_valid``, ``link_dbe``,
       ``stats_flushed``, ``head_change``, ``ext_cand``, ``tile_busy``,
       ``voq_len``
   * - ``weight``
     - ``on_off_mixed_pnr``
     - ``class_key``, ``voq_key``
   * - ``cellread``
     - ``on_off_mixed_pnr``
     - ``xbar_valid``

The units of the input tile are mapped at the layout build for row 0 of a
tile, which is the row every tile of the switch uses, and their checks run at
that build (``make pnr-gate-tile``). Their case, ``on_off_mixed_pnr``, has
the options of ``on_off_mixed_small`` and is checked against the reference
model at the same size, and ``make pnr-gate-rtl`` runs it on the RTL first.
All four tiles run on the netlist of the admission unit, the queue manager,
the weight generator or the cell buffer and reader. The ingress netlist also
holds the group table, so input 0 runs its ingress and replicator on it, the
other inputs keep the RTL and look up on its peer ports, and the build removes
the switch's own table (``dv/gate/ingress/*.sed``). Every tile-unit netlist
passes both checks, and the case gives the same results on each of them as on
the RTL (4,000 slots, 4,063 cells, no drop). With one copy of output 0 dropped
from multicast cells in a copy of the replicator, the same case fails on the
RTL with the missing departures reported by the model.

The scheduler and crossbar netlists of the results below were synthesized
from the current RTL by the test target itself (``syn/pnr/run_pnr.sh <block>
build/pnr/<block> synth``), because none was present in the build
directory. The egress netlist is the one of the current egress layout run,
copied into the build directory, and its synthesis time is that of the
layout run's synthesis step. The netlists of the tile units were
synthesized one after the other with the same command on two cores. Each
target ran once, one at a time, on the shared machine with at most two build
jobs.

.. list-table:: Gate-level netlists
   :header-rows: 1

   * - block
     - cells
     - area (um2)
     - synthesis (s)
   * - ``sched``
     - 29,460
     - 3,540
     - 85
   * - ``xbar``
     - 46,056
     - 6,343
     - 26
   * - ``egress``
     - 37,278 (16 macros)
     - 8,590
     - 77
   * - ``ingress``
     - 11,855
     - 1,734
     - 54
   * - ``admission``
     - 18,253
     - 2,464
     - 148
   * - ``voq``
     - 28,785
     - 3,876
     - 311
   * - ``weight``
     - 54,975
     - 7,404
     - 267
   * - ``cellread``
     - 3,344 (8 macros)
     - 12,476
     - 34

.. list-table:: Gate-level results
   :header-rows: 1

   * - make target
     - result
     - case wall / CPU (s)
     - target wall / CPU (s)
   * - ``pnr-gate-test-sched``
     - passes ``on_off_mixed_small`` (4,000 slots, 8,213 cells, no drop)
     - 33.5 / 33.4
     - 333 / 458
   * - ``pnr-gate-test-xbar``
     - passes ``on_off_mixed_small`` (4,000 slots, 8,213 cells, no drop)
     - 55.6 / 55.4
     - 271 / 393
   * - ``pnr-gate-test-egress``
     - passes ``on_off_mixed_small`` (4,000 slots, 8,213 cells, no drop)
     - 21.0 / 7.5
     - 280 / 210, with the reset check
   * - ``pnr-gate-reset-sched``
     - passes, control outputs known for 512 cycles after reset
     -
     - 11.6 / 11.4
   * - ``pnr-gate-reset-xbar``
     - passes, control outputs known for 512 cycles after reset
     -
     - 19.8 / 19.4
   * - ``pnr-gate-reset-egress``
     - passes, control outputs known for 512 cycles after reset
     -
     - in the figure above
   * - ``pnr-gate-rtl``
     - passes ``on_off_mixed_pnr`` (4,000 slots, 4,063 cells, no drop)
     - 13.2 / 4.3
     - 290 / 116
   * - ``pnr-gate-test-ingress``
     - passes ``on_off_mixed_pnr``
     - 9.8 / 5.8
     - 342 / 219
   * - ``pnr-gate-test-admission``
     - passes ``on_off_mixed_pnr``
     - 7.7 / 3.2
     - 337 / 149
   * - ``pnr-gate-test-voq``
     - passes ``on_off_mixed_pnr``
     - 9.4 / 7.2
     - 325 / 160
   * - ``pnr-gate-test-weight``
     - passes ``on_off_mixed_pnr``
     - 7.8 / 6.5
     - 318 / 221
   * - ``pnr-gate-test-cellread``
     - passes ``on_off_mixed_pnr``
     - 7.1 / 6.2
     - 90 / 78
   * - ``pnr-gate-reset-ingress``
     - passes, control outputs known for 512 cycles after reset
     -
     - 4.7 / 2.0
   * - ``pnr-gate-reset-admission``
     - passes, control outputs known for 512 cycles after reset
     -
     - 7.5 / 2.6
   * - ``pnr-gate-reset-voq``
     - passes, control outputs known for 512 cycles after reset
     -
     - 10.4 / 4.4
   * - ``pnr-gate-reset-weight``
     - passes, control outputs known for 512 cycles after reset
     -
     - 9.7 / 8.7
   * - ``pnr-gate-reset-cellread``
     - passes, control outputs known for 512 cycles after reset
     -
     - 2.6 / 0.9

The weight generator's netlist above is that of its current RTL, taken from
the synthesis step of its second layout run, and the cell read's netlist is
that of its layout run. Both passed both checks again on those netlists
(``make pnr-gate-weight`` and ``make pnr-gate-cellread``), with the case in
21.1 s (8.2 s CPU) and 14.6 s (3.4 s CPU). The other rows of the table are
from the earlier run.

The target times of the top-level cases include the Verilator build of the
switch around the netlist, and those of the scheduler and the crossbar also
the synthesis of the netlist. The tile-unit targets found their netlists in
place, and their largest process used 1.1 GB (``weight``) or less. The
ingress switch is verilated flat, because input 0's tile differs from the
others. The egress figures are for ``make
pnr-gate-egress``, both checks in one run, whose largest process used
0.8 GB. Its case took 21.0 s of wall time for 7.5 s of CPU time on the loaded
machine. An earlier egress netlist of the large build passed
``unicast_short_large`` (300 slots, 5,750 cells, no drop) and the reset check
for 256 cycles.

Icarus prints three messages that it does not support the ``ifnone`` timing
paths of ``DFFASRHQNx1_ASAP7_75t_R``. That cell is in none of the netlists,
whose only sequential cell is ``DFFHQx4_ASAP7_75t_R``.

The first egress netlist left ``tx_tlast`` unknown after reset for as long
as no beat had been written, because it was the last mark of the entry at
the head of the output beat store (``out_q`` in ``mv_egress``), which is not
reset. ``tx_tlast`` is now low while ``tx_tvalid`` is low, and both gate-level
checks pass on a netlist of that RTL.

Not run
-------

* ``make pnr`` was not run as one command. Each block was laid out by the
  command that ``make pnr-layout`` runs for it, one or two at a time, and
  checked by ``make pnr-check`` on its own reports.
* The blocks are laid out at the small build's or the layout build's size.
  The whole switch, the control and statistics unit and the large build's
  units were not laid out, so no path between units was placed and routed.
  The egress unit at the large build's 512-bit beat did not finish its
  detailed routing in two attempts (Earlier runs).
* The gate-level checks run on the synthesized netlists of the layout runs,
  not on the routed ones.
* ``make synth-crossing`` was not run again after the change of the VOQ key
  selection. The key still leaves the tile from ``voq_key_q``, so the
  crossing paths start at the same registers.
* The gate-level case of the input tile's units runs at the layout build
  only, at a mean offered load of 0.25, and ends with at most 3 of the 64
  buffer cells of an input in use. No admission threshold, ``xoff`` or full
  buffer is reached in it.
* The slot inputs (``slot_start``, ``phase``, ``slot_count``), the
  scheduler's ``out_enable`` and the tile's ``cfg_active`` keep the 417 ps
  input delay in every run, including the crossing runs, although they come
  from registers in the design (``out_enable`` through one gate).
