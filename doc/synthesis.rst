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

Synthesis times were taken on a machine shared with other builds. The timing
step takes from 1 minute (egress) to over 30 minutes (scheduler).

Scheduler
---------

``make synth`` maps the whole scheduler of the large build (5 engines, 64
two-stage key arbiters of 20-bit ranked keys). It holds 459,777 cells and
53,036 um2.

.. list-table:: Scheduler area by module
   :header-rows: 1

   * - module
     - instances
     - cells
     - area (um2)
   * - ``mv_sched_max_arb``
     - 64
     - 297,472
     - 33,583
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
     - 44,751
     - 5,408
   * - ``mv_sched_extend``
     - 1
     - 30,490
     - 2,977
   * - ``mv_scheduler`` (selection, match and commit registers)
     - 1
     - 38,465
     - 4,855

The 64 key arbiters with their ranked-key logic take 33,902 um2 (64%) and
the rest of the scheduler 19,134 um2 (36%).

The scheduler meets timing on the synthesized netlist. Its worst
register-to-register path has +348.3 ps over 34 cells. It starts at the
engine step counter (``u_scheduler/step``), decodes the grant issue cycle,
selects the issuing engine's requests and runs the first stage of a grant
arbiter (an 8-way maximum of ranked keys) into ``u_grant`` ``group_q``.
About 860 ps of it are spent before the arbiter. With the base port delays
the worst path overall is ``out_enable`` to the crossbar source ``src``
through the fanout-extension arbiters, with +311.9 ps over 21 cells. The
keys from the tiles (``voq_key``) reach the first stage of the grant and
accept arbiters with +486.0 ps over 26 cells at the base input delay of
417 ps. The tile's keys leave their registers after 98 ps.

The architecture's budget holds on this figure: a 32-way key arbiter in two
register stages fits the 2,083 ps cycle with margin, so an iteration of 5
cycles, a matching of 17 cycles and 5 engines in flight stand. The margin
is taken before placement, and wires across 64 arbiters will use part of it.

Input tile
----------

``make synth-tile`` maps input tile 0 of the large build with its memories on
the macros listed above. The last completed run was made before the weight
key was pipelined. It held 402,199 cells and 358,528 um2, of which the 144
macros took 310,183 um2 and the logic 48,345 um2, and every one of its 932
failing endpoints was in the weight generator, on two paths:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - slack (ps)
     - cells
     - cause
   * - ``u_voq_mgr`` ``weight.class_len`` (flop)
     - ``u_weight_gen`` ``voq_key_q`` (flop)
     - -693.8
     - 53
     - The VOQ key is the largest of eight class keys among the non-empty
       classes, and the comparisons were one ripple chain.
   * - ``cfg_active.rate_floor`` (input, 417 ps)
     - ``g_lane[l].u_lane`` ``denominator_log_q`` (flop)
     - -734.7
     - 51
     - ``max(rate, floor)`` (a 16-bit ripple comparison of 15 majority
       cells, 630 ps) fed the leading-one detect and table of
       ``u_denominator_log`` in the same cycle.

The key is now formed in its own register stages (see the weight
document): the floor selection, the cap, the minimum, the numerator sum,
the leading-one detect and the table of each logarithm, and the final sum.
The VOQ key is a tree of three levels of prefix comparisons. The run of
``make synth-tile`` on this RTL had not finished when this was written, so
the tile's slack, cell count and area are not yet measured on it.

In the last completed run the register-to-output paths passed with 1,250 ps
or more under the base constraints, and the read data of the cell buffer
(``xbar_data``) left the tile through the bank multiplexer with 1,342 ps of
slack.

Scheduler and tile crossing
---------------------------

The scheduler presents ``match_valid`` and ``match_out`` in ``PhMatch`` and
``commit_valid`` and ``commit_bitmap`` in ``PhCommit`` straight from its
logic, and the queue manager's bind and dequeue logic starts from them. The
commit bitmap itself depends on ``voq_len`` from every tile through the
fanout-extension arbiters. ``make synth-crossing`` times these paths on the
netlists of ``synth`` and ``synth-tile`` in three steps:

#. The tile netlist gives the arrival time of each tile output and, with a
   zero input delay, the time that each tile input needs before the clock
   edge (``build/crossing/from_tile.sdc``).
#. The scheduler netlist is timed with those figures as its input and output
   delays. Its in-to-out paths are then the whole crossing from a tile
   register through the scheduler to a tile register. This step writes the
   scheduler's output arrivals (``build/crossing/from_sched.sdc``).
#. The tile netlist is timed again with the scheduler's figures.

The tile side, from step 1:

.. list-table::
   :header-rows: 1

   * - tile port
     - direction
     - figure (ps)
   * - ``voq_len``
     - out
     - arrives 108.8 after the clock edge
   * - ``voq_key``
     - out
     - arrives 98.0
   * - ``ext_cand``
     - out
     - arrives 98.0
   * - ``fenced``
     - out
     - arrives 131.2
   * - ``match_out``
     - in
     - needs 897.4 before the next edge
   * - ``match_valid``
     - in
     - needs 368.0
   * - ``commit_bitmap``
     - in
     - needs 780.1
   * - ``commit_valid``
     - in
     - needs 42.2

The scheduler must therefore deliver ``match_out`` within 1,186 ps of the
clock edge and ``commit_bitmap`` within 1,303 ps, wires included. The tile
outputs are registered and leave at least 1,950 ps for the scheduler's side.

Steps 2 and 3 had not finished when this document was written, so the
slack of the crossings themselves is not yet measured.

Crossbar and egress
-------------------

``make synth-egress`` maps egress unit 0 of the large build with its
256-by-512-bit beat buffer on 16 ``fakeregfile_128x64``. It holds 36,881
cells and 8,663 um2 (4,403 um2 of macros) and meets timing. The worst path
runs from the configured DRR quantum (``cfg_active``, 417 ps input delay) to
the deficit counters of ``u_drr`` with +135.6 ps over 33 cells. The worst
register-to-register path, from the class cell count ``count_q`` to the same
deficit counters, has +451.5 ps over 34 cells.

Not run
-------

* ``make synth-xbar`` gave no result. ``mv_crossbar`` is one module of
  about 500,000 multiplexer gates, so it is mapped flat. The first run used
  the flow's speed script, finished abc after 50 minutes and was killed for
  memory in the check that follows (peak 3.8 GB). A second run with the area
  script (``ABC_AREA=1``) was killed inside abc at 8.3 GB. Both ran on a
  machine shared with other builds. The 32 output slices of the crossbar are
  identical, so a crossbar built from one slice module per output could be
  mapped hierarchically and folded like the scheduler's arbiters.
* The group table (9 copies of 4,096 x 32 bits) was not synthesized.
* ``make synth-tile`` on the RTL with the pipelined weight key had not
  finished when this was written.
* No placement, routing or fast-corner (hold) timing was run. Every figure
  is before placement at the slow corner.
* The slot inputs (``slot_start``, ``phase``, ``slot_count``) and
  ``cfg_active`` keep the 417 ps input delay in every run, including the
  crossing runs, although they come from registers in the design.
