Synthesis and timing
====================

The switch is synthesized unit by unit with the OpenROAD flow on the ASAP7
PDK against the 480 MHz core clock (2,083 ps). The large build's units are
timed at the slow corner before placement, and reduced builds are laid out
and signed off after routing at the slow and fast corners.

Flow
----

Each block has a directory under ``syn/`` or ``syn/pnr/`` with its
``config.mk``, its SDC and a wrapper that brings the unit's own row of each
interface out as flat ports, row 0 standing for its own input. Yosys reads
the sources through slang with the RAM wrappers replaced by their synthesis
views, and its output stays in ``build/``. ``make synth-arb`` maps one
32-way two-stage key arbiter, ``make pnr`` runs ``pnr-layout``,
``pnr-check`` and ``pnr-gate`` on the blocks of ``PNR_BLOCKS``, and the
other targets are described with their blocks.

Every block but the egress unit is mapped module by module
(``SYNTH_HIERARCHICAL``). ``syn/fold.tcl`` folds identical instances of the
scheduler and the crossbar into one module before mapping
(``MV_FOLD_MODULES``), so the 64 key arbiters, the 5 engines and the 32
crossbar slices are each mapped once, and stops if two instances differ.
``syn/report.tcl`` times each netlist with one timing update, paths from an
input in their own group (``from_inputs``) so that each kind of path has its
own endpoints. It also gives the worst path to each output bus, the worst
slack through each input bus and, for ``synth``, the worst endpoint of each
register group of ``syn/synth.mk``.

Constraints
-----------

The synthesis SDC creates ``core_clock`` on ``clk`` with a 2,083 ps period,
an input and output delay of 20% of the period (417 ps) on every data port
and a false path from ``rst_n``, whose net is unbuffered until placement.
Timing uses an ideal clock and no wire load, so every synthesis slack is
optimistic by the wires and clock skew of layout. The slot inputs
(``slot_start``, ``phase``, ``slot_count``), the scheduler's ``out_enable``
and the ``cfg_active`` of the tile and the egress unit (the shadowed
configuration) keep the 417 ps delay in every run, although they come from
registers in the design (``out_enable`` through one gate).

The layout SDC has the same clock, a maximum delay of 416.6 ps on every
input and output, ``rst_n`` included, a minimum of 50 ps on the inputs and 0
on the outputs, and no timing exception. The delays are taken from the clock
at one register of the block (``-reference_pin``), which stands for the
neighbouring units' registers on the same clock tree, so after clock tree
synthesis a port path is timed like one between two registers and no input
needs the whole insertion delay in hold buffers. A reference pattern that
matches no pin stops the flow when OpenSTA reads the SDC.

=============  ================================  =============  ===============================
block          reference register                block          reference register
=============  ================================  =============  ===============================
``egress``     ``sent_q``                        ``admission``  ``answer_valid_q``
``sched``      ``match_valid_q[0]``              ``voq``        ``voq_len_q``
``xbar``       ``commit_valid_q`` of slice 0     ``weight``     ``voq_key_q``
``ingress``    ``in_cell_q`` of ``u_ingress``    ``cellread``   ``out_valid_q`` of ``u_cell_read``
=============  ================================  =============  ===============================

Layout runs at 40% core utilization, a placement density of 0.55 and a macro
halo of 2 um, apart from the ``cellread`` floorplan (Layout). Timing is
signed off at ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C), and
the macros have one Liberty view for both corners.

Memories and reduced sizes
--------------------------

The synthesis views of ``mv_ram_sp`` and ``mv_ram_1r1w`` in ``syn/ram/``
build a memory of 4,096 bits or fewer from flops, because the flow refuses a
larger flop array. A larger single-port memory (the cell buffer) uses
columns of ``fakeram7_2048x39``, or of ``fakeram7_64x256`` in the layout
build (``MV_RAM_SP_64X256``), and a larger one-read one-write memory
``fakeregfile_64x64`` columns up to 64 words and banks of
``fakeregfile_128x64`` above, selected by the upper address bits. ``make
synth-ram-check`` checks the views against a reference memory on the macro
simulation models.

The requirements lay a block of more than 40,000 cells out at a reduced size
or unit by unit. The layout build (``MV_BUILD_PNR``, ``rtl/pnr.f``) has 4
ports of 256 bits, 64 buffer cells per input on one ``fakeram7_64x256`` per
beat bank, 8 egress cells and 16 groups. It is the smallest useful build of
the whole switch and still maps to 668,986 cells, and one input tile to
124,348, above the roughly 60,000 cells that one layout run can take in the
23 GB of the machine.

Layout
------

``make pnr-layout`` lays the blocks out one after the other (3 threads
unless ``NUM_CORES`` is set) into ``build/pnr/``, and ``make pnr-check``
(``syn/pnr/check_pnr.py``) reads ``6_signoff.rpt`` of
``syn/pnr/signoff.tcl`` with the last violation count of the detailed
router, the design area, and the run time and peak memory of the step logs.
A block passes with every net routed, no router violation, and no negative
setup or hold slack and no failing endpoint at either corner (``WC`` and
``BC``). The check fails on a missing report or figure or a line it cannot
parse. Every laid-out block
passes.

The scheduler (8 ports, 3 engines) and the crossbar (8 slices of 256 bits)
are laid out at the small build's size, the egress unit at its 256-bit beat
with 64 cells on 16 macros, and the input tile unit by unit in the layout
build, each unit mapped flat, so its counts differ slightly from the tile's
modules. The ingress block holds the ingress, the replicator and the group
table, which serves the other three inputs through its ``peer_`` ports, and
``cellread`` the cell buffer (8 macros) and the cell read unit. Cell counts
exclude fill and tap cells. The netlist and gate rows are from ``make
pnr-gate``, and the floorplan row from ``syn/pnr/run_pnr.sh <block> <work
directory> floorplan`` (before placement, with wire load models).

=====================  =========  =========  =========  ==========  ==========  ==========  =========  =========
figure                 sched      xbar       egress     ingress     admission   voq         weight     cellread
=====================  =========  =========  =========  ==========  ==========  ==========  =========  =========
netlist cells          29,460     46,056     37,278     11,956      18,912      28,785      54,975     3,344
netlist area um2       3,540      6,343      8,590      1,745       2,544       3,876       7,404      12,476
netlist synthesis, s   85         26         77         30          97          311         267        34
cells after layout     30,482     47,779     36,819     12,065      18,109      27,893      53,323     5,990
area um2               3,697      6,726      8,793      1,842       2,596       3,964       7,541      13,167
utilization            42%        42%        41%        42%         41%         41%         41%        58%
nets, none unrouted    32,396     49,532     38,097     12,284      18,198      28,335      53,356     8,315
router first pass      9,862      9,941      12,286     2,390       3,762       8,813       13,651     3,428
router at the end      0          0          0          0           0           0           0          0
setup at WC, ps        +380.3     +1,091.7   +33.6      +771.1      +614.2      +41.1       +39.2      +432.3
hold at BC, ps         +48.3      +43.8      +17.1      +47.5       +27.5       +46.6       +23.2      +11.6
hold at WC, ps         +104.1     +89.1      +98.7      +61.0       +50.0       +59.4       +48.4      +77.6
setup at BC, ps        +901.7     +1,446.8   +810.9     +1,064.3    +1,172.9    +875.6      +1,017.5   +1,076.6
floorplan setup, ps                                     not re-run  not re-run  not re-run  +120.1     +1,333.9
threads                4          4          5          3           3           4           4          5
steps, h               0.66       0.97       1.56       1.64        2.11        0.61        2.17       0.32
wall, s                2,410      3,503      5,679      6,007       7,709       2,225       7,497      1,180
detailed routing, s    1,694      2,294      3,790      4,029       4,886       1,515       5,046      920
peak memory, GB        10.0       15.1       13.7       4.6         6.1         9.7         16.6       6.8
gate case, s           33.5/33.4  55.6/55.4  21.0/7.5   28.7/8.8    17.3/5.7    9.4/7.2     21.1/8.2   14.6/3.4
gate test target, s    333/458    271/393    280/210    untimed     untimed     325/160
gate reset target, s   11.6/11.4  19.8/19.4             untimed     untimed     10.4/4.4               2.6/0.9
=====================  =========  =========  =========  ==========  ==========  ==========  =========  =========

The ingress and admission blocks were laid out side by side on 3 threads
each while the machine carried about twice its cores in other work, so
their run times are longer than an idle run would give.

The worst setup paths at ``WC`` run from ``u_scheduler/step`` to a grant
arbiter's first stage (sched), ``select_src_q`` to ``stage_data_q`` (xbar),
``cfg_active`` to a beat buffer read address (egress, +304.3 ps between
registers from ``count_q``), a beat register of ``u_ingress`` to
``head_ok_q`` (ingress), ``alloc_class`` to ``lossy_q`` (admission),
``phase`` to a next-pointer flop of bank 2, which the layout build keeps in
flops (voq, +349.3 ps between registers from ``walk_cls_q`` to the flush
pointer), ``power_q`` to ``share`` in the rate decay (weight) and
``read_beat_q`` to ``xbar_data`` (cellread). The worst hold paths at ``BC``
run from accept ``group_q`` to ``win_valid`` (sched), ``stage_last_q`` to
``out_last`` (xbar), ``in_data`` to macro write data (egress, +25.0 ps
between registers, 243 hold buffers) and ``cbuf_wr_data`` to the write data
of a bank (cellread). The weight generator's VOQ key selection compares
every pair of class keys in parallel with the length checks, so a length
only gates the selection (``doc/formal.rst`` proves the result unchanged).
The weight run needs the machine to itself, and its figures are of its
second run.

Each bank of the ``cellread`` block (``fakeram7_64x256``, 33.25 by 46.8 um)
has all 521 signal pins on one edge in metal 4, and the data buses take
every metal 4 track of their part of that edge while every data bit reaches
all eight banks, so with the macro placer and the 2 um halo the global
router did not clear its overflow. ``syn/pnr/cellread/macros.tcl`` places
the banks in two columns of four, the left one mirrored, so that the pin
edges of every pair face a 32.4 um channel that also holds the standard
cells. The die is 112.32 by 216 um (``DIE_AREA``, ``CORE_AREA``) with
margins of 4.32 um around the banks, and the ports are kept off the left and
right edges (``PLACE_PINS_ARGS``), because metal 4 is blocked over the
banks. The clock tree step inserts 1,150 hold buffers.

``make pnr-gate`` checks the synthesized netlist (``1_2_yosys.v``) of every
laid-out block twice. ``pnr-gate-test-<block>`` runs one top-level case with
the netlist in place of the unit's RTL, the ASAP7 cell models and the macro
models of ``syn/ram/sim``, a stand-in under ``dv/gate/<block>/`` carrying
the unit's interfaces to the netlist's flat ports and the other units'
checkers staying in. The platform's flip-flop model
(``DFFHQx4_ASAP7_75t_R``, the only sequential cell in these netlists)
updates in the active region, where RTL flops on the same edge would read
the new value, so the build uses ``dv/gate/DFFHQx4_ASAP7_75t_R.v``, which
updates with them. ``pnr-gate-reset-<block>`` runs the netlist alone in
Icarus from unknown values in every flop and memory, holds reset for 8
cycles with idle inputs and a running slot phase, and requires every control
output named in ``dv/gate/<block>/mv_<block>_reset_tb.sv`` to be known from
the first edge in reset through 64 slots after it (512 cycles). Every block
passes both checks.

The scheduler, crossbar and egress netlists pass ``on_off_mixed_small``
(4,000 slots, 8,213 cells, no drop), the egress netlist serving output 0 and
the other outputs keeping ``mv_egress_rtl``. The tile netlists, mapped for
row 0, run ``on_off_mixed_pnr`` (``on_off_mixed_small`` in the layout build)
in all four tiles, except that input 0 alone runs the ingress netlist and
the others keep the RTL and look up on its peer ports. Every unit passes
with 4,000 slots, 4,063 cells and no drop, as on the RTL. ``make
pnr-gate-rtl`` runs the case on the RTL first (case 13.2 / 4.3 s, target
290 / 116 s), and a replicator copy that dropped one copy of output 0 from
multicast cells failed it there.

The tile netlists also run ``load_paths_pnr`` (``doc/verification.rst``, Tests),
which reaches the admission limits, ``xoff``, a full buffer, a flush and the
memory-error paths that ``on_off_mixed_pnr`` never does, and ``make
pnr-gate-rtl`` runs it on the RTL beside ``on_off_mixed_pnr``.

The gate rows give wall / CPU seconds of the case and the whole target of
``pnr-gate-test-<block>`` and of ``pnr-gate-reset-<block>``, the case of
egress, weight and cellread and the egress target coming from
``pnr-gate-egress`` (both checks, 0.8 GB), ``pnr-gate-weight`` and
``pnr-gate-cellread``. Each target ran once, one at a time, with at most two
build jobs. Its time includes the Verilator build of the switch, and for the
scheduler and the crossbar the synthesis of the netlist
(``syn/pnr/run_pnr.sh <block> build/pnr/<block> synth``). The tile-unit
targets found their netlists in place, and their largest process used 1.1 GB
(``weight``) or less.

Scheduler
---------

``make synth`` maps the large build's scheduler (5 engines, 64 two-stage key
arbiters of 20-bit ranked keys, the age hold).

====================  ======================================================================================
figure                result
====================  ======================================================================================
cells, area           507,615, 58,640 um2, the 64 key arbiters with their ranked-key logic 34,622 um2 (59%)
worst slack           +323.0 ps, total negative slack 0, no failing endpoint
register to register  +323.0 ps, 32 cells, ``u_scheduler/step`` through the grant issue decode into a grant
                      arbiter's first stage (``u_grant`` ``group_q``)
input to register     +410.1 ps, 24 cells, ``voq_key`` through the accept key (bit 18 gated by the claim bit
                      and the hold) into the first accept stage
register to output    +724.1 ps, 19 cells, ``pend_out`` of ``u_reserve`` to ``src``
input to output       +451.9 ps, 17 cells, ``voq_len`` through ``u_extend`` to ``src``
output buses          slack, arrival, cells, start: ``match_valid`` +733.4, 933.0, 12, ``out_enable``.
                      ``match_out`` +702.7, 963.7, 13, ``out_enable``. ``commit_valid`` +1,002.5, 663.9, 6,
                      ``phase``. ``commit_bitmap`` +544.0, 1,122.4, 15, ``voq_len``. ``src_valid`` +603.2,
                      1,063.2, 13, ``voq_len``. ``src`` +451.9, 1,214.5, 17, ``voq_len``
input buses           ``voq_key`` +410.1, ``voq_len`` +451.9, ``out_enable`` +702.7, ``phase`` +732.1,
                      ``fenced`` +852.1, ``credit_return`` +1,343.5, ``slot_count`` +1,419.4, ``ext_cand``
                      +1,567.5
register groups       grant first stage +323.0 (32 cells), accept first stage +410.1 (24), credits +732.6
                      (20), reservations +791.5 (24), committed bitmap +891.9 (17), match +955.1 (15),
                      engine state +996.1 (14), second stages +1,101.7 (22), extension candidates +1,264.6
                      (9), step +1,297.9 (9), pointers +1,304.7 (15)
run                   2,190 s under a load of 10 to 16, and 2,461 s in a second run with 2.8 GB in Yosys.
                      The first timing update takes 1,364 s of the report (OpenSTA, one thread, 2.0 GB)
====================  ======================================================================================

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

Every output's worst path starts at an input with the 417 ps delay, although
the tile's keys also leave registers, and ``slot_start`` and the upper bits
of ``slot_count`` have no load. A 32-way key arbiter in two register stages
fits the cycle with 323 ps to spare, so an iteration takes 5 cycles and a
matching 17 (``EngineCycles``), and with one matching started every slot 5
engines are in flight in the large build (4-cycle slot) and 3 in the small
build (8-cycle slot), which is ``NumEngines``. The small build's scheduler
is not synthesized on its own, but its arbiters are 8-way and its cycle
budget is the same.

Input tile
----------

``make synth-tile`` maps input tile 0 (``mv_input_tile``) of the large build
with its memories on macros, 524,524 cells and 373,936 um2 in 1,426 s. It
meets timing with +145.3 ps between registers (``clearing_q`` of lane 1 into
``oldest_q``, 41 cells), +397.2 ps from the inputs (``cfg_active`` to the
next-pointer macros) and a total negative slack of 0, with no path through
the pairwise VOQ key selection among the worst. Its cells by module were not
taken on the current RTL, and the table gives the layout build's tile
(``make pnr-synth-tile``, 955 s, 0.6 GB).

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

Scheduler and tile crossing
---------------------------

The scheduler presents ``match_valid`` and ``match_out`` in ``PhMatch`` and
``commit_valid`` and ``commit_bitmap`` in ``PhCommit`` straight from its
logic, into the queue manager's bind and dequeue logic. ``make
synth-crossing`` times these paths in three steps. The tile netlist gives
the arrival of each tile output and the time each tile input needs before
the clock edge (slack plus input delay, ``build/crossing/from_tile.sdc``).
The scheduler netlist is timed with those as its port delays, so its
input-to-output paths span a tile register to a tile register, and writes
its own (``build/crossing/from_sched.sdc``) for timing the tile again. Every
other port keeps the 417 ps delay. Its last run used the tile netlist before
the pairwise VOQ key selection, which keeps ``voq_key`` on the same output
registers.

Crossbar
--------

``mv_crossbar`` is built from 32 identical slices (``mv_xbar_slice``), each
holding its committed and selected source, 4 first-stage beats of 512 bits
(one 8-to-1 selection per bundle of 8 inputs) and the output beat. ``make
synth-xbar`` maps one slice and uses it for all 32. Before placement the
select register of a slice drives 2,048 selections through a buffer tree of
six levels without wire load, and the selection itself is four cells deep.

====================  ======================================================================================
figure                result
====================  ======================================================================================
cells, area           slice 43,656 cells and 4,567 um2 (2,580 flip-flops, 940 um2), crossbar 1,396,992 cells
                      and 146,145 um2
worst slack           +1,447.6 ps, total negative slack 0, no failing endpoint
register to register  +1,633.6 ps, 10 cells, ``select_src_q`` through its fanout tree and the 8-to-1
                      selection into ``stage_data_q``
input to register     +1,447.6 ps, 6 cells, ``phase`` to ``select_src_q``
register to output    +1,567.1 ps, 0 cells, ``out_data_q`` to ``out_data``. No path runs from input to
                      output
input buses           ``phase`` +1,447.6, ``in_valid`` +1,467.0, ``in_data`` +1,497.1, ``src`` and
                      ``src_valid`` +1,567.1
run                   Yosys 91 s and 0.3 GB, synthesis step 185 s, 3.4 GB when OpenROAD reads the netlist,
                      report 325 s and 4.3 GB in OpenSTA
====================  ======================================================================================

Egress
------

``make synth-egress`` maps egress unit 0 (``mv_egress``) of the large build
with its 256-by-512-bit beat buffer on 16 ``fakeregfile_128x64``.

====================  ======================================================================================
figure                result
====================  ======================================================================================
cells, area           39,833 cells, 9,010 um2, the macros 4,403 um2 and 3,013 flip-flops 1,100 um2
worst slack           +125.3 ps, total negative slack 0, no failing endpoint
register to register  +413.3 ps, 20 cells, ``count_q`` through the top-tier selection, the turn arbiter of
                      ``u_drr`` and the drop of the chosen cell to the read address of the beat buffer
input to register     +125.3 ps, 20 cells, ``cfg_active`` (a class tier) along the same path
register to output    +1,182.0 ps, 9 cells, ``drop_pending_q`` to ``egress_busy``
input to output       +1,081.1 ps, 4 cells, ``in_valid`` to ``egress_busy``
input buses           ``cfg_active`` +125.3, ``flushing`` +738.6, ``tx_tready`` +864.7, ``in_first`` +988.2,
                      ``in_valid`` +1,057.4, ``in_last`` +1,107.7, ``in_data`` +1,562.8
run                   498 s
====================  ======================================================================================

The read address depends on the offer in the cycle of a drop, so the worst
paths end at the macros, where one gate drives the same address bit of all
16 macros before placement. The address and read enable are formed without
the fit tests of the picker and without the room left after the drop, so a
read may be wasted but never missed.

The egress unit at the large build's 512-bit beat did not finish its
detailed routing in two attempts. The better one passed global routing with
9,246 um2 at 41% utilization, a worst setup slack of +1.18 ps over both
corners and no setup or hold violation after 440 hold buffers, and its
detailed router left 12,189 violations after a first pass of 70 minutes at a
peak of 13.2 GB before the run was stopped in its second pass.

Group table
-----------

``make synth-group`` maps the group table (``mv_group_table``) of the large
build with its eight lookup copies and the copy that serves register reads.
Every copy holds 4,096 x 32 bits on 32 ``fakeregfile_128x64`` banked by the
upper five group bits and registers its own write (``mv_group_copy``), so
each write register drives the 32 macros of one copy. Flattened, Yosys would
merge the nine write registers into one, so every module is kept
(``SYNTH_MINIMUM_KEEP_SIZE`` 0). ``make synth-ram-check`` checks the view of
this shape (16,345 reads, no mismatch). The read address of a copy drives 32
macro pins from one gate, which takes 540 ps of the first two paths before
placement.

====================  ======================================================================================
figure                result
====================  ======================================================================================
cells, area           20,413 cells, 81,458 um2, the 288 macros 79,254 um2 and the logic 2,203 um2 (892
                      flip-flops)
worst slack           +889.9 ps, no failing endpoint
register to register  +1,212.4 ps, 5 cells, ``turn_q`` through the read selection of copy 4 to its read
                      address
input to register     +889.9 ps, 5 cells, ``lookup_req`` through the read selection of copy 0 to its read
                      address
register to output    +1,217.8 ps, 6 cells, macro read data of copy 1 through the bank selection to
                      ``lookup_rsp_bitmap``. No path runs from input to output
other ports           ``lookup_group`` +980.9, ``cfg_rd_group`` +1,426.5, ``cfg_rd_req`` +1,469.2, write
                      port +1,510.1 or more, ``cfg_rd_bitmap`` +1,263.1
run                   Yosys about 80 s, timing under 30 s
====================  ======================================================================================

Whole switch
------------

``make pnr-synth-switch`` and ``make pnr-synth-tile`` run the synthesis step
of the layout flow on the layout build and keep the hierarchy. Modules below
1,000 NAND2 equivalents (``SYNTH_MINIMUM_KEEP_SIZE``) are flattened into
their parents, and ``syn/pnr/switch/fold.tcl`` folds every set of modules of
one name that elaborated alike, so the four tiles and the four crossbar
slices are each mapped once. Each egress unit drives the whole of the shared
statistics, credit and flush bundles with x on the other rows, so the script
turns those drivers into open wires and flattens the egress units into
``mv_switch``, keeping their beat buffers and deficit round robin as
modules. The switch run took 835 s and 3.6 GB.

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

The rest of ``mv_switch`` is the egress units, replicators, cell read units,
group table, slot timer, flush control and crossbar selection. The 48 macros
take 52,226 um2, and the four input tiles hold 498,796 cells in their kept
modules, 75% of the switch. The statistics counters (62,594 cells), the
weight lane's state memory (14,548 cells) and the queue manager's next
pointers are flops in this build, because each holds 4,096 bits or fewer.

Not run
-------

* ``make pnr`` was not run as one command. Each block was laid out by the
  command that ``make pnr-layout`` runs for it, one or two at a time, and
  checked by ``make pnr-check`` on its own reports. The ingress and
  admission layouts and their gate-level checks are of the current RTL.
  The other blocks were laid out before congestion marking was added, on
  commits whose RTL of those blocks is the release's, so the crossbar,
  egress, queue manager and cell read columns do not include the marking
  logic.
* ``make synth`` and ``make synth-group`` ran on earlier commits whose RTL
  of those blocks is the release's and the current one. The figures of
  ``make synth-egress``, ``make synth-xbar``, ``make synth-tile`` and
  ``make synth-crossing`` given here are of the release RTL. All four ran
  again with congestion marking, and only their summary figures were kept.
  The README gives them with the RTL each ran on. No figures of ``make
  synth-arb`` are recorded.
* The whole switch, the register block and the large build's units were not
  laid out, so no path between units was placed and routed.
* The gate-level checks run on the synthesized netlists, not on the routed
  ones. The scheduler, crossbar and egress netlists run only
  ``on_off_mixed_small``, so no admission threshold, ``xoff``, full
  buffer, flush or memory-error path runs with them.
