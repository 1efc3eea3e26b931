Synthesis and timing
====================

The switch is synthesized unit by unit with the OpenROAD flow on the ASAP7
PDK and timed against the 480 MHz core clock (2,083 ps). The large build's
units are synthesized and timed at the slow corner on their netlists before
placement. Layout is made at reduced sizes, with the scheduler, the crossbar
and the egress unit at the small build's size and the input tile unit by
unit in the layout build, and is signed off after routing at the slow and
fast corners.

Flow
----

Each block has a directory under ``syn/`` or ``syn/pnr/`` with its
``config.mk``, its SDC and a wrapper that brings the unit's interfaces out
as flat ports. A wrapper connects only the unit's own row of each
interface, with row 0 standing for its own input. Yosys reads the sources
through slang with the RAM wrappers replaced by their synthesis views, and
output stays in ``build/``.

=============================  =============================================
make target                    design
=============================  =============================================
``synth``                      ``mv_scheduler``, large build
``synth-tile``                 ``mv_input_tile`` (input 0), large build
``synth-xbar``                 ``mv_crossbar``, large build
``synth-egress``               ``mv_egress`` (output 0), large build
``synth-group``                ``mv_group_table``, large build
``synth-arb``                  one 32-way two-stage key arbiter
``synth-crossing``             ``synth`` and ``synth-tile`` netlists timed
                               against each other
``pnr-synth-switch``,          the whole switch and one input tile of the
``pnr-synth-tile``             layout build, cells by module
``pnr``                        ``pnr-layout``, ``pnr-check`` and ``pnr-gate``
                               on the blocks of ``PNR_BLOCKS``
=============================  =============================================

Every block but the egress unit is mapped module by module
(``SYNTH_HIERARCHICAL``). In the scheduler and the crossbar, identical
instances are folded into one module by ``syn/fold.tcl`` before mapping
(``MV_FOLD_MODULES``), so the 64 key arbiters, the 5 engines and the 32
crossbar slices are each mapped once, and the fold stops with an error if
two instances differ. ``syn/report.tcl`` times each netlist with
one timing update and places paths launched at an input in their own path
group (``from_inputs``), so register to register, input to register,
register to output and input to output each have their own endpoints. It
also gives the worst path to each output bus, the worst slack through each
input bus and, for ``synth``, the worst endpoint of each register group of
``syn/synth.mk``.

Constraints
-----------

The synthesis SDC creates ``core_clock`` on ``clk`` with a period of
2,083 ps, an input and output delay of 20% of the period (417 ps) on every
data port and a false path from ``rst_n``, whose net is unbuffered until
placement. Timing uses an ideal clock and no wire load, so every synthesis
slack is optimistic by the wires and clock skew that layout adds.

The layout SDC has the same clock, a maximum delay of 416.6 ps on every
input and output, ``rst_n`` included, a minimum of 50 ps on the inputs and
0 on the outputs, and no timing exception. The delays are taken from the
clock at one register of the block (``-reference_pin``), which stands for
the registers of the neighbouring units on the same clock tree, so after
clock tree synthesis a port path is timed like a path between two
registers of the switch. Taken from the ideal edge, they would ask for the
whole insertion delay in hold buffers on every input. A reference pattern
that matches no pin stops the flow when OpenSTA reads the SDC.

=============  ================================  =============  ===============================
block          reference register                block          reference register
=============  ================================  =============  ===============================
``egress``     ``sent_q``                        ``admission``  ``answer_valid_q``
``sched``      ``match_valid_q[0]``              ``voq``        ``voq_len_q``
``xbar``       ``commit_valid_q`` of slice 0     ``weight``     ``voq_key_q``
``ingress``    ``in_cell_q`` of ``u_ingress``    ``cellread``   ``out_valid_q`` of ``u_cell_read``
=============  ================================  =============  ===============================

Layout runs at 40% core utilization, a placement density of 0.55 and a
macro halo of 2 um, apart from the ``cellread`` floorplan (Input tile).
Timing is signed off at ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V,
25 C), and the macros have one Liberty view for both corners.

Memories and reduced sizes
--------------------------

The synthesis views of ``mv_ram_sp`` and ``mv_ram_1r1w`` in ``syn/ram/``
build a memory of 4,096 bits or fewer from flops, because the flow refuses
a larger flop array. A larger single-port memory (the cell buffer) uses
columns of ``fakeram7_2048x39``, or of ``fakeram7_64x256`` in the layout
build (``MV_RAM_SP_64X256``). A larger one-read one-write memory uses
``fakeregfile_64x64`` columns up to 64 words and banks of
``fakeregfile_128x64`` above, selected by the upper address bits. ``make
synth-ram-check`` checks the views against a reference memory on the macro
simulation models.

The requirements lay a block of more than 40,000 cells out at a reduced
size or unit by unit. The layout build (``MV_BUILD_PNR``, ``rtl/pnr.f``)
has 4 ports of 256 bits, 64 buffer cells per input on one
``fakeram7_64x256`` per beat bank, 8 egress cells and 16 groups. It is the
smallest useful build of the whole switch and still maps to 668,986 cells,
and one input tile to 124,348, above the roughly 60,000 cells that one
layout run can take in the 23 GB of the machine. The scheduler and the crossbar are therefore laid out
at the small build's size, the egress unit at the small build's 256-bit
beat, and the input tile unit by unit in the layout build.

Layout
------

``make pnr-layout`` lays the blocks out one after the other (3 threads
unless ``NUM_CORES`` is set) into ``build/pnr/``. ``syn/pnr/signoff.tcl``
writes ``6_signoff.rpt`` at the end of the flow, and ``make pnr-check``
(``syn/pnr/check_pnr.py``) reads it with the last violation count of the
detailed router, the design area, and the run time and peak memory of the
step logs. A block passes with every net routed, no router violation, no
negative setup slack at ``WC`` and no negative hold slack at ``BC``, and the
check fails on a missing report or figure or a line it cannot parse. Cell
counts exclude fill and tap cells. Every laid-out block passes ``make
pnr-check``, and its layout figures are in its own table below.

``make pnr-gate`` checks the synthesized netlist of every laid-out block
(``1_2_yosys.v`` of its layout run) twice. ``pnr-gate-test-<block>`` puts the
netlist in place of the unit's RTL in the switch and runs one top-level
case with the ASAP7 cell models and the macro models of ``syn/ram/sim``. A
stand-in under ``dv/gate/<block>/`` carries the unit's interfaces to the
netlist's flat ports, and the bound checkers of the other units stay in.
The platform's flip-flop model (``DFFHQx4_ASAP7_75t_R``, the only
sequential cell in these netlists) updates in the active region of a
Verilator model, where RTL flops on the same edge would read the new value,
so the build uses ``dv/gate/DFFHQx4_ASAP7_75t_R.v``, which updates with the
RTL flops. ``pnr-gate-reset-<block>`` runs the netlist alone in Icarus from
unknown values in every flop and memory, holds reset for 8 cycles with
idle inputs and a running slot phase, and requires every control output to
be known from the first edge in reset through 64 slots after it (512
cycles). The tile units run ``on_off_mixed_pnr`` (the options of
``on_off_mixed_small`` in the layout build), which ``make pnr-gate-rtl``
runs on the RTL first and which failed on the RTL with a replicator copy
that dropped one copy of output 0 from multicast cells.

Each gate-level target was run once, one at a time, on the shared machine
with at most two build jobs. A target's time includes the Verilator build of
the switch around the netlist, and for the scheduler and the crossbar also
the synthesis of the netlist (``syn/pnr/run_pnr.sh <block> build/pnr/<block>
synth``). The tile-unit targets found their netlists in place, and their
largest process used 1.1 GB (``weight``) or less.

=============================  ===================  =========================
make target                    case wall / CPU (s)  target wall / CPU (s)
=============================  ===================  =========================
``pnr-gate-test-sched``        33.5 / 33.4          333 / 458
``pnr-gate-test-xbar``         55.6 / 55.4          271 / 393
``pnr-gate-egress``            21.0 / 7.5           280 / 210, both checks,
                                                    0.8 GB
``pnr-gate-reset-sched``                            11.6 / 11.4
``pnr-gate-reset-xbar``                             19.8 / 19.4
``pnr-gate-rtl``               13.2 / 4.3           290 / 116
``pnr-gate-test-ingress``      9.8 / 5.8            342 / 219
``pnr-gate-test-admission``    7.7 / 3.2            337 / 149
``pnr-gate-test-voq``          9.4 / 7.2            325 / 160
``pnr-gate-weight``            21.1 / 8.2
``pnr-gate-cellread``          14.6 / 3.4
``pnr-gate-reset-ingress``                          4.7 / 2.0
``pnr-gate-reset-admission``                        7.5 / 2.6
``pnr-gate-reset-voq``                              10.4 / 4.4
``pnr-gate-reset-cellread``                         2.6 / 0.9
=============================  ===================  =========================

Scheduler
---------

``make synth`` maps the large build's scheduler (5 engines, 64 two-stage
key arbiters of 20-bit ranked keys, the age hold). The layout is of the
small build (8 ports, 3 engines).

==========================  ===================================================
figure                      result
==========================  ===================================================
cells, area (``synth``)     507,615, 58,640 um2, the 64 key arbiters with their
                            ranked-key logic 34,622 um2 (59%)
worst slack (``synth``)     +323.0 ps, total negative slack 0, no failing
                            endpoint
register to register        +323.0 ps, 32 cells, ``u_scheduler/step`` through
                            the grant issue decode into a grant arbiter's
                            first stage (``u_grant`` ``group_q``)
input to register           +410.1 ps, 24 cells, ``voq_key`` through the accept
                            key (bit 18 gated by the claim bit and the hold)
                            into the first accept stage
register to output          +724.1 ps, 19 cells, ``pend_out`` of ``u_reserve``
                            to ``src``
input to output             +451.9 ps, 17 cells, ``voq_len`` through
                            ``u_extend`` to ``src``
output buses                slack, arrival, cells, start: ``match_valid``
                            +733.4, 933.0, 12, ``out_enable``. ``match_out``
                            +702.7, 963.7, 13, ``out_enable``.
                            ``commit_valid`` +1,002.5, 663.9, 6, ``phase``.
                            ``commit_bitmap`` +544.0, 1,122.4, 15,
                            ``voq_len``. ``src_valid`` +603.2, 1,063.2, 13,
                            ``voq_len``. ``src`` +451.9, 1,214.5, 17,
                            ``voq_len``
input buses                 ``voq_key`` +410.1, ``voq_len`` +451.9,
                            ``out_enable`` +702.7, ``phase`` +732.1,
                            ``fenced`` +852.1, ``credit_return`` +1,343.5,
                            ``slot_count`` +1,419.4, ``ext_cand`` +1,567.5
register groups             grant first stage +323.0 (32 cells), accept first
                            stage +410.1 (24), credits +732.6 (20),
                            reservations +791.5 (24), committed bitmap +891.9
                            (17), match +955.1 (15), engine state +996.1 (14),
                            second stages +1,101.7 (22), extension candidates
                            +1,264.6 (9), step +1,297.9 (9), pointers +1,304.7
                            (15)
run (``synth``)             2,190 s under a load of 10 to 16, and 2,461 s in a
                            second run with 2.8 GB in Yosys. The first timing
                            update takes 1,364 s of the report (OpenSTA, one
                            thread, 2.0 GB)
layout (``pnr-layout``)     29,460 cells after synthesis, 30,482 after layout,
                            3,697 um2, 42%, none of 32,396 nets unrouted, 0
                            router violations (9,862 after the first pass)
setup at ``WC``             +380.3 ps, ``u_scheduler/step`` to a grant
                            arbiter's first stage, no failing endpoint
hold at ``BC``              +48.3 ps, accept ``group_q`` to ``win_valid``
other corners               hold +104.1 ps at ``WC``, setup +901.7 ps at
                            ``BC``
layout run                  4 threads, 0.66 h in the steps (2,410 s wall),
                            detailed routing 1,694 s, 10.0 GB
gate level (``pnr-gate``)   netlist 29,460 cells, 3,540 um2 (85 s). Passes
                            ``on_off_mixed_small`` (4,000 slots, 8,213 cells,
                            no drop), and ``match_valid``, ``commit_valid``
                            and ``src_valid`` are known through reset
==========================  ===================================================

=====================================  =========  =======  =========
module (``make synth``)                instances  cells    area um2
=====================================  =========  =======  =========
``mv_sched_max_arb``                   64         308,800  34,303
``mv_sched_arb_bank`` (ranked keys)    2          3,348    319
``mv_sched_engine``                    5          45,250   5,893
``mv_sched_reserve``                   1          44,956   5,428
``mv_sched_extend``                    1          32,355   3,097
``mv_sched_age_hold``                  1          14,222   2,539
``mv_scheduler`` (the rest)            1          58,683   7,060
=====================================  =========  =======  =========

Every output's worst path starts at an input with the 417 ps delay, while
``phase``, ``slot_count`` and ``out_enable`` come from registers in the
switch and the tile's keys leave registers. ``slot_start`` and the upper
bits of ``slot_count`` have no load. A 32-way key arbiter in two register
stages fits the cycle with 323 ps to spare, so an iteration takes 5 cycles
and a matching 17 (``EngineCycles``), and with one matching started every
slot 5 engines are in flight in the large build (4-cycle slot) and 3 in the
small build (8-cycle slot), which is ``NumEngines``. The small build's
scheduler is not synthesized on its own, but its arbiters are 8-way and its
cycle budget is the same.

Input tile
----------

``make synth-tile`` maps input tile 0 of the large build with its memories
on macros. It meets timing with a worst slack of +145.3 ps between
registers (``clearing_q`` of lane 1 into ``oldest_q``, 41 cells), +397.2 ps
from the inputs (``cfg_active`` to the next-pointer macros) and a total
negative slack of 0. It holds 524,524 cells and 373,936 um2, and its
synthesis took 1,426 s on a machine shared with a CI run and layouts. No
path through the pairwise VOQ key selection is among the worst. Its cells
and area by module were not taken on the current RTL. The layout build's
tile was taken instead (``make pnr-synth-tile``, 955 s, 0.6 GB):

==========================================================  =======  ========
unit                                                        cells    area um2
==========================================================  =======  ========
``mv_weight_gen`` (lane 23,557, rate decay 13,156, state    61,623   7,918
memory 14,548, logarithms 1,245, VOQ key selection 9,117)
``mv_voq_mgr``                                              29,146   3,899
``mv_admission`` (free list 4,297, reference counts 4,607)  18,716   2,536
``mv_ingress`` (elastic buffer 8,280)                       11,432   1,654
``mv_cell_buffer`` (8 ``fakeram7_64x256``)                  3,310    12,472
``mv_replicator``, ``mv_cell_read`` and the wrapper         121      19
total                                                       124,348  28,498
==========================================================  =======  ========

Each unit is laid out on its own, mapped flat, so its counts differ
slightly. The ingress block holds the ingress, the replicator and the group
table, which serves the other three inputs through its ``peer_`` ports, and
the ``cellread`` block the cell buffer and the cell read unit. Every figure
below is from ``make pnr-layout`` and ``make pnr-check``, apart from the
netlist and gate-level rows (``make pnr-gate``, which passes
``on_off_mixed_pnr`` on every unit with 4,000 slots, 4,063 cells and no
drop, as on the RTL) and the floorplan step (``syn/pnr/run_pnr.sh <block>
<work directory> floorplan``, before placement with wire load models).

=====================  ===========  ===========  ===========  ===========  ===========
figure                 ingress      admission    voq          weight       cellread
=====================  ===========  ===========  ===========  ===========  ===========
netlist cells          11,855       18,253       28,785       54,975       3,344
netlist area um2       1,734        2,464        3,876        7,404        12,476
netlist synthesis s    54           148          311          267          34
cells after layout     11,966       17,452       27,893       53,323       5,990
area um2               1,831        2,511        3,964        7,541        13,167
utilization            42%          41%          41%          41%          58%
nets, none unrouted    12,186       17,547       28,335       53,356       8,315
router first pass      2,256        3,725        8,813        13,651       3,428
router at the end      0            0            0            0            0
setup at WC, ps        +853.7       +643.5       +41.1        +39.2        +432.3
hold at BC, ps         +46.7        +30.7        +46.6        +23.2        +11.6
hold at WC, ps         +63.2        +50.0        +59.4        +48.4        +77.6
setup at BC, ps        +1,104.9     +1,158.4     +875.6       +1,017.5     +1,076.6
floorplan setup, ps    +921.0       +774.9       not re-run   +120.1       +1,333.9
threads                4            4            4            4            5
steps, h               0.25         0.81         0.61         2.17         0.32
wall, s                931          2,970        2,225        7,497        1,180
detailed routing, s                 2,410        1,515        5,046        920
peak memory, GB        4.9          6.4          9.7          16.6         6.8
=====================  ===========  ===========  ===========  ===========  ===========

The cell read block has 8 macros. The worst setup paths at ``WC`` are a
beat register of ``u_ingress`` to ``head_ok_q`` (ingress), ``alloc_class``
to ``head_q`` (admission), ``phase`` to a next-pointer flop of bank 2
(voq), ``power_q`` to ``share`` in the rate decay (weight) and
``read_beat_q`` to ``xbar_data`` (cellread), whose worst hold path runs from
``cbuf_wr_data`` to the write data of a bank. The queue manager's worst
path starts at ``phase`` with the 417 ps input delay and ends in a
next-pointer flop, which the layout build keeps in flops. In the switch
``phase`` leaves a register of the slot counter, and the worst path between
registers (``walk_cls_q`` to the flush pointer) has +349.3 ps. The weight
generator's VOQ key selection compares every pair of class keys in
parallel with the length checks, so a length only gates the selection
(``doc/formal.rst`` gives the proof that the result is unchanged). The
weight run needs the machine to itself. The control outputs known through
reset are ``rx_tready``, ``alloc_req``, ``cbuf_wr_en``, ``enq_valid``,
``init_valid``, ``release_valid``, ``arrival_valid``, ``arrival_dropped``,
``peer_rsp_valid``, ``group_rd_valid``, ``sweep_done``,
``stats_malformed``, ``stats_accepted`` and ``stats_dropped`` (ingress),
``alloc_rsp_valid``, ``alloc_rsp_ok``, ``link_fenced``,
``link_inject_valid``, ``link_inject_double``, ``err_dbe``,
``tile_fenced``, ``stats_lossless_drop`` and ``xoff`` (admission),
``dec_valid``, ``flush_valid``, ``read_valid``, ``link_dbe``,
``stats_flushed``, ``head_change``, ``ext_cand``, ``tile_busy`` and
``voq_len`` (voq), ``class_key`` and ``voq_key`` (weight) and
``xbar_valid`` (cellread). The netlists are mapped for row 0 of a tile, and
all four tiles run on the unit's netlist, except that input 0 alone runs
the ingress netlist, the other inputs keeping the RTL and looking up on its
peer ports.

Each bank of the ``cellread`` block (``fakeram7_64x256``, 33.25 by 46.8 um)
has all 521 signal pins on one edge in metal 4, and the data buses take
every metal 4 track of their part of that edge while every data bit reaches
all eight banks. With the macro placer and the 2 um halo the global router
did not clear its overflow, so ``syn/pnr/cellread/macros.tcl`` places the
banks in two columns of four, the left column mirrored, so that the pin
edges of every pair face a 32.4 um channel that also holds the standard
cells. The die is 112.32 by 216 um (``DIE_AREA`` and ``CORE_AREA``) with
margins of 4.32 um around the banks, and the ports are kept off the left
and right edges (``PLACE_PINS_ARGS``), because metal 4 is blocked over the
banks. The clock tree step inserts 1,150 hold buffers.

Scheduler and tile crossing
---------------------------

The scheduler presents ``match_valid`` and ``match_out`` in ``PhMatch`` and
``commit_valid`` and ``commit_bitmap`` in ``PhCommit`` straight from its
logic, and the queue manager's bind and dequeue logic starts from them.
``make synth-crossing`` times these paths in three steps. The tile netlist
gives the arrival of each tile output and the time that each tile input
needs before the clock edge (its slack plus its input delay,
``build/crossing/from_tile.sdc``). The scheduler netlist is timed with
those figures as its port delays, so its input-to-output paths are the
whole crossing from a tile register to a tile register, and writes its own
(``build/crossing/from_sched.sdc``), with which the tile is timed again.
Every other port keeps the 417 ps delay. ``make synth-crossing`` was not
re-run on the current RTL. Its last run used the tile netlist before the
pairwise VOQ key selection, which keeps ``voq_key`` on the same output
registers.

Crossbar
--------

``mv_crossbar`` is built from 32 identical slices (``mv_xbar_slice``), each
holding its committed and selected source, 4 first-stage beats of 512 bits
(one 8-to-1 selection per bundle of 8 inputs) and the output beat. ``make
synth-xbar`` maps one slice and uses it for all 32. The layout is of the
small build (8 slices of 256 bits).

==========================  ===================================================
figure                      result
==========================  ===================================================
cells, area                 slice 43,656 cells and 4,567 um2 (2,580 flip-flops,
                            940 um2), crossbar 1,396,992 cells and 146,145 um2
worst slack                 +1,447.6 ps, total negative slack 0, no failing
                            endpoint
register to register        +1,633.6 ps, 10 cells, ``select_src_q`` through its
                            fanout tree and the 8-to-1 selection into
                            ``stage_data_q``
input to register           +1,447.6 ps, 6 cells, ``phase`` to ``select_src_q``
register to output          +1,567.1 ps, 0 cells, ``out_data_q`` to
                            ``out_data``. No path runs from input to output
input buses                 ``phase`` +1,447.6, ``in_valid`` +1,467.0,
                            ``in_data`` +1,497.1, ``src`` and ``src_valid``
                            +1,567.1
run (``synth-xbar``)        Yosys 91 s and 0.3 GB, synthesis step 185 s, 3.4 GB
                            when OpenROAD reads the netlist, report 325 s and
                            4.3 GB in OpenSTA
layout (``pnr-layout``)     46,056 cells after synthesis, 47,779 after layout,
                            6,726 um2, 42%, none of 49,532 nets unrouted, 0
                            router violations (9,941 after the first pass)
setup at ``WC``             +1,091.7 ps, ``select_src_q`` to ``stage_data_q``
hold at ``BC``              +43.8 ps, ``stage_last_q`` to ``out_last``
other corners               hold +89.1 ps at ``WC``, setup +1,446.8 ps at
                            ``BC``
layout run                  4 threads, 0.97 h in the steps (3,503 s wall),
                            detailed routing 2,294 s, 15.1 GB
gate level (``pnr-gate``)   netlist 46,056 cells, 6,343 um2 (26 s). Passes
                            ``on_off_mixed_small`` (4,000 slots, 8,213 cells,
                            no drop), and ``out_valid``, ``out_first`` and
                            ``out_last`` are known through reset
==========================  ===================================================

Before placement the select register of a slice drives 2,048 selections
through a buffer tree of six levels without wire load, and the selection
itself is four cells deep.

Egress
------

``make synth-egress`` maps egress unit 0 of the large build with its
256-by-512-bit beat buffer on 16 ``fakeregfile_128x64``. The layout is of
the small build's 256-bit beat with 64 cells, and its netlist serves output
0 of the small build in the gate-level case, the other outputs keeping the
RTL (``mv_egress_rtl``).

==========================  ===================================================
figure                      result
==========================  ===================================================
cells, area                 39,833 cells, 9,010 um2, the macros 4,403 um2 and
                            3,013 flip-flops 1,100 um2
worst slack                 +125.3 ps, total negative slack 0, no failing
                            endpoint
register to register        +413.3 ps, 20 cells, ``count_q`` through the
                            top-tier selection, the turn arbiter of ``u_drr``
                            and the drop of the chosen cell to the read
                            address of the beat buffer
input to register           +125.3 ps, 20 cells, ``cfg_active`` (a class tier)
                            along the same path
register to output          +1,182.0 ps, 9 cells, ``drop_pending_q`` to
                            ``egress_busy``
input to output             +1,081.1 ps, 4 cells, ``in_valid`` to
                            ``egress_busy``
input buses                 ``cfg_active`` +125.3, ``flushing`` +738.6,
                            ``tx_tready`` +864.7, ``in_first`` +988.2,
                            ``in_valid`` +1,057.4, ``in_last`` +1,107.7,
                            ``in_data`` +1,562.8
run (``synth-egress``)      498 s
layout (``pnr-layout``)     37,278 cells after synthesis, 36,819 and 16 macros
                            after layout, 8,793 um2, 41%, none of 38,097 nets
                            unrouted, 0 router violations (12,286 after the
                            first pass), 243 hold buffers
setup at ``WC``             +33.6 ps, ``cfg_active`` to a beat buffer read
                            address, +304.3 ps between registers from
                            ``count_q``
hold at ``BC``              +17.1 ps, ``in_data`` to macro write data, +25.0 ps
                            between registers
other corners               hold +98.7 ps at ``WC``, setup +810.9 ps at ``BC``
layout run                  5 threads, 1.56 h in the steps (5,679 s wall),
                            detailed routing 3,790 s, 13.7 GB
gate level (``pnr-gate``)   netlist 37,278 cells with 16 macros, 8,590 um2
                            (77 s). Passes ``on_off_mixed_small`` (4,000
                            slots, 8,213 cells, no drop), and ``tx_tvalid``,
                            ``tx_tlast``, ``credit_return``, ``served``,
                            ``discarded`` and ``egress_busy`` are known
                            through reset
==========================  ===================================================

The read address depends on the offer in the cycle of a drop, so the worst
paths end at the macros, where one gate drives the same address bit of all
16 macros before placement. The address and read enable are formed without
the fit tests of the picker and without the room left after the drop, so a
read may be wasted but never missed. ``cfg_active`` comes from the shadowed
configuration registers, so the worst path has more time in the design than
its input delay gives it.

The egress unit at the large build's 512-bit beat did not finish its
detailed routing in two attempts. The better one passed global routing with
9,246 um2 at 41% utilization, a worst setup slack of +1.18 ps over both
corners and no setup or hold violation after 440 hold buffers, and its
detailed router left 12,189 violations after a first pass of 70 minutes at
a peak of 13.2 GB before the run was stopped in its second pass.

Group table
-----------

``make synth-group`` maps the group table of the large build with its eight
lookup copies and the copy that serves register reads. Every copy holds
4,096 x 32 bits on 32 ``fakeregfile_128x64`` banked by the upper five group
bits and registers its own write (``mv_group_copy``), so each write
register drives the 32 macros of one copy. Flattened, Yosys would merge the
nine write registers into one, so every module is kept
(``SYNTH_MINIMUM_KEEP_SIZE`` 0). ``make synth-ram-check`` checks the view
of this shape (16,345 reads, no mismatch).

==========================  ===================================================
figure                      result
==========================  ===================================================
cells, area                 20,413 cells, 81,458 um2, the 288 macros 79,254 um2
                            and the logic 2,203 um2 (892 flip-flops)
worst slack                 +889.9 ps, no failing endpoint
register to register        +1,212.4 ps, 5 cells, ``turn_q`` through the read
                            selection of copy 4 to its read address
input to register           +889.9 ps, 5 cells, ``lookup_req`` through the read
                            selection of copy 0 to its read address
register to output          +1,217.8 ps, 6 cells, macro read data of copy 1
                            through the bank selection to
                            ``lookup_rsp_bitmap``. No path runs from input to
                            output
other ports                 ``lookup_group`` +980.9, ``cfg_rd_group``
                            +1,426.5, ``cfg_rd_req`` +1,469.2, write port
                            +1,510.1 or more, ``cfg_rd_bitmap`` +1,263.1
run (``synth-group``)       Yosys about 80 s, timing under 30 s
==========================  ===================================================

The read address of a copy drives 32 macro pins from one gate, which takes
540 ps of the first two paths before placement.

Whole switch
------------

``make pnr-synth-switch`` and ``make pnr-synth-tile`` run the synthesis step
of the layout flow on the layout build and keep the hierarchy. Modules below
1,000 NAND2 equivalents (``SYNTH_MINIMUM_KEEP_SIZE``) are flattened into
their parents, and ``syn/pnr/switch/fold.tcl`` folds every set of modules
of one name that elaborated alike, so the four tiles and the four crossbar
slices are each mapped once. Each egress unit keeps its own index and
drives the whole of the shared statistics, credit and flush bundles with x
on the other rows, so the fold script turns those x drivers into open wires
and flattens the egress units into ``mv_switch``, keeping their beat
buffers and deficit round robin as modules. The switch run took 835 s and
3.6 GB on a machine loaded by layouts and simulations.

==================================  ====  ==========  =======  ========
module (``make pnr-synth-switch``)  inst  cells each  cells    area um2
==================================  ====  ==========  =======  ========
``mv_weight_gen`` (one lane)        4     62,063      248,252  31,939
``mv_voq_mgr``                      4     29,027      116,108  15,572
``mv_admission`` with memories      4     18,929      75,716   10,229
``mv_ingress`` with its buffer      4     11,370      45,480   6,601
``mv_cell_buffer`` (8 macros)       4     3,310       13,240   49,887
``mv_csr`` with the counters        1     67,469      67,469   9,630
``mv_egress_drr``                   4     11,862      47,448   5,369
egress beat buffer (4 macros)       4     5           20       3,669
``mv_xbar_slice``                   4     4,489       17,956   2,432
``mv_scheduler``                    1     6,298       6,298    813
``mv_switch`` (the rest)            1     30,999      30,999   4,139
total                                                 668,986  140,282
==================================  ====  ==========  =======  ========

The rest of ``mv_switch`` is the egress units, replicators, cell read
units, group table, slot timer, flush control and crossbar selection. The
48 macros take 52,226 um2, and the four input tiles hold 498,796 cells in
their kept modules, 75% of the switch. The statistics counters (62,594
cells), the weight lane's state memory (14,548 cells) and the queue
manager's next pointers are flops in this build, because each holds 4,096
bits or fewer.

Not run
-------

* ``make pnr`` was not run as one command. Each block was laid out by the
  command that ``make pnr-layout`` runs for it, one or two at a time, and
  checked by ``make pnr-check`` on its own reports. The scheduler,
  crossbar, egress, ingress, admission and queue manager layouts and their
  gate-level checks were made on earlier commits whose RTL of those blocks
  is the release's.
* ``make synth``, ``make synth-egress``, ``make synth-xbar`` and ``make
  synth-group`` ran on earlier commits whose RTL of those blocks is the
  release's. ``make synth-crossing`` was not re-run on the current RTL, and
  no figures of ``make synth-arb`` are recorded.
* The whole switch, the register block and the large build's units were not
  laid out, so no path between units was placed and routed.
* The gate-level checks run on the synthesized netlists, not on the routed
  ones. The tile units' case runs at a mean offered load of 0.25 and uses at
  most 3 of the 64 buffer cells of an input, so no admission threshold,
  ``xoff``, full buffer, flush or memory-error path runs on a netlist.
* The slot inputs (``slot_start``, ``phase``, ``slot_count``), the
  scheduler's ``out_enable`` and the tile's ``cfg_active`` keep the 417 ps
  input delay in every run, although they come from registers in the design
  (``out_enable`` through one gate).
