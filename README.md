# Mafra-VOQ

Mafra-VOQ is an input-queued cell switch core in SystemVerilog. Each input
keeps one shared cell buffer with a reference count per cell and per-output,
per-class linked lists of cell pointers (multicast virtual output queues). A
pipelined weighted request-grant-accept scheduler matches inputs to outputs
once per slot and extends each multicast match to further free outputs whose
queues hold the same head cell. Matched cells cross a crossbar into
per-output egress buffers that transmit by strict priority and deficit round
robin.

```
            +-------------------- mv_input_tile (per input) --------------------+
 rx[i] ---->| mv_ingress -> mv_replicator -> mv_voq_mgr <-> mv_weight_gen       |
 xoff[i] <--| mv_admission (free list, counts)   mv_cell_buffer -> mv_cell_read  |
            +-----------------------------------------------|--------------------+
                   ^ mv_group_table      voq_len, keys      | beats
                   |                          v              v
 APB <--> mv_csr --+                    mv_scheduler --> mv_crossbar
          (counters)   mv_flush_ctrl          ^              |
                                     credits  |              v
                                         mv_egress (per output) ----> tx[j]
```

## Builds

| build | ports | datapath | slot | buffer per input | groups | engines | file list |
|---|---|---|---|---|---|---|---|
| large | 32 | 512 bits | 4 cycles | 2,048 cells | 4,096 | 5 | `rtl/large.f` |
| small | 8 | 256 bits | 8 cycles | 1,024 cells | 1,024 | 3 | `rtl/small.f` |
| formal | 4 | 256 bits | 8 cycles | 16 cells | 16 | 3 | `rtl/formal.f` (proofs only) |
| layout | 4 | 256 bits | 8 cycles | 64 cells | 16 | 3 | `rtl/pnr.f` (synthesis of the whole switch and layout of the input tile's units) |

The core clock is specified at 480 MHz. `rtl/sources.f` lists the design and
`rtl/checkers.f` the bound assertion checkers.

## Use

The test command is:

```
make -j"$(nproc)" lint test elab formal coverage mutants
```

`.ci/run` installs what the run needs and runs this command.

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the large, small and formal builds |
| `test` | the unit testbenches (`test-admission`, `test-voq`, `test-weight`, `test-ingress`, `test-egress`), the scheduler testbench (`test-sched`), the small-build top-level tests (`test-top`) and the short large-build case (`test-top-large-short`). Every model but the large top level has coverage counters, and every run leaves its coverage data in `build/coverage/data` |
| `elab` | Yosys reads the small and formal builds and checks for latches, combinational loops and undriven or multiply driven nets |
| `mutants` | the deliberate test faults of `dv/mutants/table.tsv`, each applied to a copy of the repository and run against its test up to the first failure |
| `test-top-large` | every large-build top-level test (outside `make test`) |
| `coverage` | `make test`, then the line and branch figures per RTL unit and the cover points of `doc/verification.rst` from the data of that run. It fails under 90% lines or branches, on a missed cover point or on missing data |
| `formal` | SymbiYosys on the formal build: full proofs of the free list, the reference counts, scheduler booking and ingress record readiness, the queue order bounded to depth 20, and the cover tasks (`doc/formal.rst`) |
| `formal-deep` | the longer bounded checks outside CI |
| `synth`, `synth-tile`, `synth-egress`, `synth-xbar`, `synth-group`, `synth-arb` | synthesis and static timing on ASAP7 of the large-build scheduler, one input tile (memories on ASAP7 macros), one egress unit, the crossbar, the group table and one key arbiter |
| `synth-crossing` | timing of the scheduler and tile netlists against each other |
| `pnr` | layout on ASAP7 of the blocks of `PNR_BLOCKS` one after the other (`pnr-layout`), their sign-off figures from the flow reports (`pnr-check`), and the gate-level checks (`pnr-gate`). Outside CI |
| `pnr-synth-switch`, `pnr-synth-tile` | synthesis of the whole switch and of one input tile of the layout build, cells by module |

SciPy is installed from PyPI into a virtual environment outside the
repository (`MV_VENV`, by default `$TMPDIR/mv-venv`). Where ccache is
installed, the model builds compile through it (`OBJCACHE=` turns it off)
with its cache outside the repository (`CCACHE_DIR`, by default
`$TMPDIR/mv-ccache`). The register map for software is `sw/mv_regs.h`. The
specification is `doc/interface.rst`, the unit contracts are in
`doc/microarchitecture.rst`, the weight rules in `doc/weights.rst`, the
synthesis and layout runs in `doc/synthesis.rst`, the design review in
`doc/design_review.rst`, and the test plans in `doc/verification.rst` and
`doc/verification_scheduler.rst`.

## Features

- AXI4-Stream receive with header decode, CRC-16 header check and discard of
  every malformed-cell kind, one header per slot even for short frames. A
  cell counts exactly once, as accepted, dropped or malformed. An admitted
  cell found malformed leaves the admission counts from the third cycle
  after its last beat, or the sixth after its first when that is later, so
  a cell of its input whose first beat comes 4 or more cycles after that
  last beat, and 7 or more after that first beat, is decided without it.
- Admission with per-class reserved minimums and a dynamic threshold of
  alpha times the free shared pool (alpha a power of two from 1/64 to 512).
  Lossless classes have their own headroom outside the pool and a per-class
  `xoff` with hysteresis toward the line card. It rises in the cycle after
  the admission that reaches the limit, so a headroom of h cells covers a
  line card that reacts within (h + 1) x S - 4 cycles, falls only once the
  class's headroom is empty, and stays high on a fenced input. Free list
  and reference counts carry SECDED, with error injection and a fence of
  the input on any uncorrectable error.
- Multicast groups in replicated group-table copies, membership captured at
  the header and masked by the outputs in service in the enqueue slot.
- Per-output, per-class linked lists with a two-entry head cache, class
  binding only among exactly non-empty classes, and one dequeue from every
  list of a multicast commit in one slot. A VOQ committed in two
  consecutive slots ranks the class served by the first commit without its
  age, because its new head has not waited.
- Output flush on port down: every input walks the output's lists one copy
  per slot with the ECC check on every read, service and flush decrements of
  one cell merge so that a multicast cell is freed exactly once, the egress
  buffer discards all but a cell already on the bus, and a re-enable waits
  for the flush to finish.
- Per-class-queue offered-rate estimates with lazy decay, drop backlog, age
  override and log-scaled normalised-length keys without a divider. Each
  weight lane visits the head change that has waited longest first, so a
  served queue's key shows its dequeue within a bounded number of cycles.
- Scheduler with 5 (large) or 3 (small) interleaved engines on shared
  two-stage grant and accept arbiters, three iterations, VOQ and output
  reservations, egress credits and the fanout-extension pass. An aged key
  counts for one grant of its head cell.
- Crossbar with one buffer read per input per slot, egress buffers of 64
  cells with strict priority and byte-deficit round robin, and AXI4-Stream
  transmit with backpressure, back to back while every waiting cell of the
  highest waiting tier fits its class's `DRR_QUANTUM`.
- Congestion marking in the cell header (ECT and CE in byte 0). A copy of an
  ECT cell is marked at its input when it leaves a class queue whose length
  is in or above the class's ramp (`MARK_CFG`), with a probability drawn from
  a 521-bit leap-forward generator per input, or while its class is at its
  admission limit, and at its output when the egress buffer held
  `EGRESS_MARK` cells of its tier or above. The egress sets CE and updates
  the header check by a constant XOR, copies are marked on their own per
  destination, and marked copies are counted per output and class. With the
  marking registers at reset every byte leaves unchanged.
- APB register block with shadow configuration applied at a slot boundary,
  group-table access, error records, five interrupt sources, and 48-bit
  statistics counters fed through per-source accumulators so that no event
  is lost at full load.

## Release 1.0

This is release 1.0. The figures of this section and of Measured results
were taken on its RTL, apart from the runs that the list below names.

| check | result on the release RTL |
|---|---|
| `.ci/run` | passed on a clean clone under `taskset -c 0,1` with empty `HOME` and `TMPDIR` in 3,489 s (58.2 minutes, 6,775 CPU seconds), beside a second CI run on the other six cores: lint of the three builds, every unit bench, `test-sched`, the 71 small-build cases and `test-top-large-short`, `elab`, `formal`, `coverage` and `mutants` |
| `make formal` | inside `.ci/run`: full proofs of the free list, the reference counts, scheduler booking, ingress record readiness and the weight lane's visit bound; the queue order bounded to depth 20; every cover task reached |
| `make coverage` | inside `.ci/run`: 100.0% of 2,086 lines and 751 branches after the exclusions of `dv/coverage/exclusions.tsv`, all 51 cover points hit |
| `make mutants` | inside `.ci/run`: 62 rows: 47 killed, 13 proved equivalent, 2 waived survivors |
| `make test-top-large` | 58 cases in 7,022 s: 57 passed and `target_share124_large` (k = 10) failed, as listed. Three large lossless cases at the reset settings were added after that run and run alone on the same RTL: `target_lossless_paused_reset_large` and `flow_reaction_max_reset_large` passed, and `target_lossless_reset_large` fails as listed |
| `make pnr` | every block passes `make pnr-check`: the scheduler, the crossbar and the egress unit at the small build's size, and the five units of the input tile at the layout build's size. The egress unit at the large build's 512-bit beat is listed as a miss after two attempts. Every block's synthesized netlist passes `make pnr-gate` |

Not run on the release RTL:

- `make pnr` as one command. Each block was laid out by the command that
  `make pnr-layout` runs for it and checked by `make pnr-check` on its own
  reports. The scheduler, crossbar, egress, ingress, admission and queue
  manager layouts and their gate-level checks were made on earlier commits
  whose RTL of those blocks is the release's.
- `make formal-deep` (the admission unit's bounded check and the queue
  order to depth 36).
- `make synth`, `make synth-egress`, `make synth-xbar`, `make synth-group`
  and `make synth-crossing`. Their figures in Measured results come from
  earlier runs (`doc/synthesis.rst`), and the crossing ran with the tile
  before the pairwise VOQ key selection. `make synth-tile`,
  `make pnr-synth-tile` and `make pnr-synth-switch` ran on the release RTL.
- The large-build cases other than `test-top-large-short` and the six
  register, error and flush cases named in `doc/verification.rst` with the
  stronger model checks.

## Since release 1.0

Congestion marking has been added to the RTL, the register map and
`sw/mv_regs.h`. It is not a release yet: the layouts of the queue manager,
the egress unit, the crossbar and the cell read have not been made with
marking, and CI on two cores is over its budget. Since then an admitted cell
found malformed gives its buffer cell back from its end (Features) instead
of from its enqueue slot. These checks ran on the current RTL:

| check | result on the current RTL |
|---|---|
| `.ci/run` | passed on a clean clone of commit 2e54839 (later commits change documents only) under `taskset -c 0,1` with empty `HOME` and `TMPDIR`, on the eight-core machine otherwise idle, in 4,846 s (80.8 minutes): lint, every bench, 85 small cases (84 passed, `target_lossless_reset_small` failed with exactly its two listed messages), `test-top-large-short`, `elab`, `formal`, `coverage` (100.0% of lines and branches, 54 cover points) and `mutants` (78 rows: 59 killed, 17 proved equivalent, 2 waived) |
| malformed-cell release | `malformed_release_small` and the sweeps `malformed_release_{keep,user,early,late}_small` (every kind, next first beat from one, or two after an early end, to 21 cycles after the last beat, `BUF_USED` read on both sides of the release cycle) pass in `make test-top` and fail on the RTL before the change. `malformed_release_large` and `malformed_release_sweep_large` pass. `test-ingress` and `test-admission` check the discard cycle of every kind and its meeting with a release |
| `make mutants` (discard) | M76 to M83 drawn from the changed lines: seven killed, M83 proved equivalent |
| `make pnr-layout`, `make pnr-check`, `make pnr-gate` (ingress, admission) | both blocks pass at both corners (table above and `doc/synthesis.rst`), and both netlists pass `on_off_mixed_pnr`, `load_paths_pnr` and the reset check |
| `make test-voq`, `make test-egress` | every input-side mark predicted exactly from the specification's generator and rule, the mark-after-mark rate and the rates of two outputs in one slot at a chance of 1/16 over 8,192 slots within 5 standard deviations of independence, every output-side mark predicted exactly, rewritten check bytes recomputed |
| small-build marking cases | `mark_ramp`, `mark_egress_stall`, `mark_lossless_flood`, `mark_multicast`, `mark_flush_fence`, `mark_registers`, `mark_timing`, `mark_apply` and `mark_random` pass in `make test-top` (about 97 CPU seconds together). `mark_closed_loop_small` (`make test-top-long`, 20,000 slots, `MARK_MIN` 8, span 3, PEXP 2, each input halving its rate on a marked copy) loses nothing, with the longest VOQ 19 cells and the mean 5.95 at output load 0.98 |
| large-build marking cases | `mark_ramp`, `mark_fan_in` (31 inputs into one output, marked fractions 0.04 to 0.23 beside the shares), `mark_egress_stall`, `mark_lossless_flood`, `mark_multicast`, `mark_apply`, `mark_flush_fence` and `mark_timing` pass. `mark_random_large` fails as listed |
| `make mutants` | eight new rows drawn from the changed lines (M68 to M75): five killed, three proved equivalent |
| `make synth`, `make synth-group` | scheduler +323.0 ps, 507,615 cells, 58,640 um2, group table +889.9 ps, 20,413 cells, both as in release 1.0 |
| `make synth-egress` | +17.1 ps worst (a tier field of the active configuration to the read address), 43,485 cells, 9,439.3 um2 |
| `make synth-xbar` | one crossbar slice +1,440.6 ps, 39,628 cells, 4,311.2 um2 |
| `make test-top-large` | all 72 cases on the current RTL (the runner's cases split over three runner processes to use the machine, each case on the model of `make topdv-large`; five cases whose runner was stopped to hand its list on were judged from their logs with `dv/known.py`): 67 passed, `target_share124_large`, `target_lossless_reset_large` and `mark_random_large` failed with exactly their listed messages, and `registers_large` and `flush_tx_stalled_large` failed. `registers_large` tested `MARK_CFG[0]` as an unlisted address, and passes with the testbench corrected. `flush_tx_stalled_large` is listed (Known issues). The three 1:2:4 share cases ran on the model before its per-class egress slack, and their figures equal the release's. Every large-build target figure of Measured results was taken again and is unchanged |

Two checks of the input tile have not run on the current RTL. `make
synth-tile` and `make synth-crossing` last ran on the RTL of commit
cb18328, whose tile RTL is that of the congestion-marking merge, before the
ingress and admission units took the discard path: the tile met timing at
+3.4 ps worst (a weight lane's oldest-wait pick), 534,354 cells, 375,100
um2, and every crossing step met with the scheduler side at +275.2 ps. That
synthesis top has no `xbar_mark` output, so the input-side mark logic was
left out of the netlist (see Known issues). `make pnr-gate-tile`, with
`load_paths_pnr` beside `on_off_mixed_pnr`, passed on the five tile unit
netlists of the RTL before congestion marking. The ingress and admission
netlists of the current RTL pass both cases (`make pnr-gate`, table above).

## Measured results

Every row is at the reset register settings (`RATE_CFG` k = 12, ceiling
w = 8), apart from the k = 10 row of the 1:2:4 target and the lossless
target's figure at `ALPHA` 0, which are kept for comparison. The lossless
cases also set `LOSSLESS`, which defines the lossless class.

| requirement target | result | make target |
|---|---|---|
| small build, 95% uniform Bernoulli unicast, 50,000 slots: no drops, every VOQ under 64 cells | met: no drops, longest VOQ 12 cells, largest `BUF_USED` 37 | `make test-top` (`target_uniform95_small`) |
| scheduler alone, 10,000 random full-size weight matrices: mean matched weight at least 85% of maximum | met: 92.94% (worst matrix 81.32%) | `make test-sched` |
| large build, 31 backlogged inputs into one output at equal rates: each share within 5% of 1/31 | met: 0.0322 to 0.0324 against 1/31, worst error 0.4%, every input backlogged, no drops (Bernoulli arrivals at 0.04). Periodic arrivals: worst error 0.2% (`share31_periodic_large`) | `make test-top-large` (`target_share31_large`, `share31_periodic_large`) |
| large build, 1:2:4 rates within 10% of proportional | met at the reset k = 12 (`target_share124_k12_large`): the groups get 0.161, 0.280 and 0.559 against 0.155, 0.282 and 0.563, worst input error 7.2%, every input backlogged. Not met at k = 10 (`target_share124_large`): 0.177, 0.291 and 0.532, worst 22.1%. Not met over the first 10,000 slots from an empty switch (see Known issues) | `make test-top-large` (`target_share124_k12_large`, `target_share124_large`) |
| large build, a lossless class loses nothing while a lossy class floods the same inputs | met at the reset settings: `target_lossless_paused_reset_large` (15% load to the flooded output, line card reacting after 12 slots) offers 47,889 lossless cells over 10,000 slots and loses none, with `xoff` rising 1,233 times and high on 1,426,095 input slots, the longest pause 12 cells, and 271,341 of 301,665 flood cells dropped. Its small twin (30% load) loses none of 24,051. At the lower loads of `target_lossless_reset_large` (2%) and `target_lossless_reset_small` (10% to random outputs) no cell is lost but `xoff` never rises, so both fail and are listed (see Known issues). With the lossless `ALPHA` at 0, `target_lossless_large` loses none of 6,293 cells | `make test-top-large` (`target_lossless_paused_reset_large`, `target_lossless_reset_large`, `target_lossless_large`), `make test-top` (`target_lossless_paused_reset_small`, `target_lossless_reset_small`) |
| small build, 25% multicast with fanouts 2 to 8 at 80% output load: 99th-percentile top-class latency under 40 slots | met: 15.1 slots for class 7 (8,130 cells, mean 7.9) | `make test-top` (`target_mcast_latency_small`) |
| coverage: 90% of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover points | met: 100.0% of lines (2,086) and 100.0% of branches (751) after 263 lines and 251 decision arms excluded with their reasons in `dv/coverage/exclusions.tsv`, nearly all of them constant-table entries of the weight generator that Verilator cannot count. All 51 cover points hit | `make coverage` (inside `.ci/run`) |
| 480 MHz (2,083 ps) at the ASAP7 slow corner, synthesized netlist before placement | scheduler met: +323.0 ps worst, no failing endpoint, 507,615 cells, 58,640 um2. Input tile met: +145.3 ps worst (between registers, the oldest-wait pick of a weight lane), +397.2 ps from the inputs, no failing endpoint, 524,524 cells, 373,936 um2 with its memories on ASAP7 macros. Scheduler to tile crossing met: +244.6 ps worst, from `out_enable` (default 417 ps input delay) to `match_out`, with the tile before the pairwise VOQ key selection. Egress unit met: +125.3 ps worst, 39,833 cells. Crossbar met: +1,447.6 ps worst, 1,396,992 cells. Group table met: +889.9 ps worst, 20,413 cells. See `doc/synthesis.rst` | `make synth`, `make synth-tile`, `make synth-crossing`, `make synth-egress`, `make synth-xbar`, `make synth-group` |
| 480 MHz after layout: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | met for the scheduler, the crossbar and the egress unit at the small build's size, each with every net routed, no router violation and no failing endpoint at either corner (setup given at the slow corner and hold at the fast one, the tighter of each pair, and all four in `doc/synthesis.rst`): egress unit at 256-bit beats (36,819 cells and 16 macros, setup +33.6 ps, hold +17.1 ps), scheduler (30,482 cells, setup +380.3 ps, hold +48.3 ps) and crossbar (47,779 cells, setup +1,091.7 ps, hold +43.8 ps). The five units of the input tile at the layout build's size also pass: the ingress with the replicator and group table (12,065 cells, setup +771.1 ps, hold +47.5 ps), the admission unit with its free list and reference counts (18,109 cells, setup +614.2 ps, hold +27.5 ps), the queue manager (27,893 cells, setup +41.1 ps, hold +46.6 ps), the weight generator (53,323 cells, setup +39.2 ps, hold +23.2 ps, on its second run) and the cell buffer with the cell read (5,990 cells and 8 macros, setup +432.3 ps, hold +11.6 ps). The egress unit at the large build's 512-bit beat did not finish in two attempts (see Known issues). The ingress and admission layouts are of the current RTL and the others of RTL before congestion marking. See `doc/synthesis.rst`, Layout | `make pnr-layout`, `make pnr-check` |
| formal: reference counts, free list and no double booking proved on a four-port build | met: full proofs by k-induction of the free list, the reference counts with merged service and flush decrements and scheduler booking, beside the proofs of ingress record readiness and of the weight lane's visit bound in all three builds. The queue order of the queue manager is bounded to depth 20 (see Known issues) | `make formal` |

The share rows measure 10,000 slots after a warm-up that lets the rate
estimates settle. Beside them every share case prints the shares over the
first 10,000 slots after every input became backlogged from an empty
switch (`from_empty`), which the targets do not judge.

| test | warm-up | worst error | worst error from empty |
|---|---|---|---|
| `share7_small` | 2,000 slots | 3.4% | 2.6% |
| `share7_periodic_small` | 2,000 slots | 2.1% | 4.2% |
| `share7_nodrop_small` | 2,000 slots | 0.0% | 0.0% |
| `share124_small` (k = 10) | 8,000 slots | 6.8% | 21.1%, outside 10% |
| `share124_k12_small` | 21,000 slots | 3.4% | 33.2%, outside 10% |
| `target_share31_large` | 2,000 slots | 0.4% | 0.4% |
| `share31_periodic_large` | 2,000 slots | 0.2% | 0.2% |
| `target_share124_k12_large` | 22,500 slots | 7.2% | 75.2%, outside 10% |
| `share124_k12_age_max_large` | 22,500 slots | 7.2% | 87.2%, outside 10% |
| `target_share124_large` (k = 10) | 10,500 slots | 22.1%, outside 10% | 38.9%, outside 10% |

The small-build rows, `test-sched` and the coverage figures come from the
two-core `.ci/run` of the release (`doc/verification.rst`, CI run), in
which every test passed or failed as listed. The large-build rows come from
the run of `make test-top-large` on the release RTL, with the testbench
before the stronger model checks of the register settings, `STAT_CLEAR`,
the ECC counts, the egress order and the fenced and flushed counters
(`doc/verification.rst`, Large-build results).
The large lossless cases at the reset settings were run alone on the same
RTL by its runner.

`dv/mutants/table.tsv` holds 62 deliberate test faults (one-line changes
applied to a copy of the repository, never to the design). In that run
they gave 47 killed, 13 proved equivalent (`dv/mutants/equivalent.tsv`: eleven by a yosys `equiv_simple` proof of the whole unit, one by eqy and one by SymbiYosys) and the 2 survivors waived with a reason in
`dv/mutants/waivers.tsv`. `doc/verification.rst` (Checks against planted faults)
lists further faults planted in scratch copies to show that the newer checks
fail on the fault each is meant to catch.

## Known issues

- CI on two cores is over its budget of 60 minutes. `.ci/run` of the
  current RTL passed in 80.8 minutes under `taskset -c 0,1` (clean clone,
  empty `HOME` and `TMPDIR`, machine otherwise idle), against 58.2 minutes
  at release 1.0. The marking and malformed-release cases, bench checks
  and mutant rows were added between the two runs, and no work has been
  taken out of the run since.
- The layouts of the queue manager and the egress unit have not been redone
  with marking. The queue manager's run was ended by the kernel in detailed
  routing when the machine ran out of memory, so it is no attempt.
- `syn/tile/mv_tile_synth_top.sv` does not bring out `xbar_mark`, so
  `make synth-tile` drops the input-side mark logic. A run with the output
  added gave +143.5 ps worst, 535,096 cells and 375,203 um2, with the mark
  register at +616.8 ps, but that top is not in the repository.
- `mark_random_large` fails its own check: it needs a one-slot dequeue
  window for an isolated copy, and in the large build every such copy has
  two. All 1,280 of its copies were judged with no wrong mark. The small
  twin passes. The final mark model (the pause rule in the slot of an
  apply) ran on four small marking cases only, and the large marking cases
  ran on an earlier form of the model.
- The gate-level reset bench of the weight generator passes the width of
  the configuration of release 1.0, which grew with the marking fields,
  and was not run again.

- The requirement's aim of half an hour for CI is not met. The two-core
  `.ci/run` of the release (`taskset -c 0,1`, clean clone, empty `HOME`
  and `TMPDIR`) passed in 58.2 minutes (6,775 CPU seconds) beside a second
  CI run on the other six cores, close to the budget of 60 minutes. The
  same run on six cores took 26.4 minutes.
- The 1:2:4 share target at k = 10 (`target_share124_large`) misses with a
  worst input error of 22.1%, so `RATE_CFG` resets to k = 12, where the
  target is met. The rate time constant of 1,024 slots at k = 10 is too
  short for the large build's grant lag of 5 slots.
- From an empty switch the 1:2:4 shares take longer than 10,000 slots to
  settle. Over the first 10,000 slots after every input is backlogged, the
  worst input error against the target's 10% is 75.2% in
  `target_share124_k12_large` (the reset k = 12, whose rate time constant
  is 4,096 slots) and 33.2% in its small twin, and 38.9% and 21.1% at
  k = 10. The lightest group gets too little (0.040 of the output against
  0.155 in the large build) until its rate estimate and drop backlog build
  up. The equal-rate shares are within 5% from empty (0.4% in
  `target_share31_large`).
- At the reset `ALPHA` of 6, the lossless target's own cases
  (`target_lossless_reset_large` and `target_lossless_reset_small`) never
  raise `xoff` in 10,000 slots, so they fail their check that the class
  was paused. They also fail the model's check that `xoff` was compared
  against the limit at least once, because the model's bounds never put
  the class surely at its limit. Both are listed in `dv/known_issues.txt`
  with these two messages. Beside a flood
  at its own limit, the lossless class reaches its limit only when its
  shared use is near a third of the pool (about 587 cells in the large
  build), and the cases' lossless cells for the flooded output (2% load in
  the large build, an eighth of 10% in the small) build far less. Neither
  case loses a cell. At 15% (large) and 30% (small) load to the flooded
  output the class is paused at the reset settings and still loses nothing
  (`target_lossless_paused_reset_large` and its small twin).
- `flush_tx_stalled_large` fails: two flushed counters read one below
  the lower bound of the model's check of every counter under traffic,
  which this case met in the large build for the first time. Whether the
  bound or the RTL is wrong has not been found. The case has no malformed
  cell, and its small twin passes.
- `make formal-deep` has not been run to its end on the current RTL. Its
  admission check (depth 48) found no failure up to step 38 and was
  stopped after an hour. That the admission unit's free queue, which now
  takes three frees per cycle, never overflows is asserted in every
  simulation and in that bounded run, but not proved.
- `make formal` proves the free list, the reference counts, scheduler
  booking and ingress record readiness in full, but the queue order of the
  queue manager only to depth 20 (36 in `make formal-deep`). k-induction
  was undecided after 23 minutes and abc pdr after 29. The admission
  unit's own properties are bounded (depth 48, outside CI).
- Layout covers blocks at reduced sizes only. The whole switch of the
  layout build maps to 668,986 cells (`make pnr-synth-switch`) and one
  input tile to 124,348 (`make pnr-synth-tile`), far past the 40,000 cells
  above which a block is laid out at reduced size or unit by unit, so the
  scheduler, the crossbar and the egress unit are laid out at the small
  build's size and the tile unit by unit. The egress unit at the large
  build's 512-bit beat did not finish its detailed routing in two attempts
  (best: global routing +1.18 ps, 12,189 violations after the first pass
  at 13.2 GB). The gate-level checks run on the synthesized netlists of
  the blocks, not on the routed ones.
- The top-level model predicts nothing from `RATE_CFG` and `AGE_LIMIT`,
  so an apply of them under traffic is checked for loss, order and counts
  only. The egress order is checked against strict priority in every case,
  but the deficit round robin is not checked where the specification
  leaves the turn open: a turn that passes several classes while a cell of
  its tier may join it, a lower tier whose turn may pass on while a higher
  tier is served, and the turns after a change of `CLASS_TIER`. In
  `drr_traffic_small` that left 8,888 of 13,208 presentations unchecked.
- The gate-level cases of the tile units (`on_off_mixed_pnr` and
  `load_paths_pnr`) run on the synthesized netlists of the layout build, not
  on the routed ones, and the ingress netlist serves input 0 only, with the
  other inputs on RTL using its group table. `load_paths_pnr` checks one
  double-bit error, in the free list, and bounds the flushed count of its
  flush stage rather than predicting it exactly.
- The weight lane's event lag bound of 37 slots in the large build is
  proved by k-induction (`make formal`, `mv_weight.sby` task
  `prove_large`), but no stimulus of the weight bench reaches it: the
  longest lag found is 35 slots (7 of 8 in the formal build). The proof
  covers arrivals and drops. A head change that reaches a large-build lane
  in phase 2 or 3 while its queue is in flight can wait up to 34 slots for
  the next visit, and its length reaches the key through the visit in
  flight. The unit checker's visit-bound assertion counts from a
  registered copy of the pending flag, so it would fire one slot early on
  a visit at the very end of the bound, which no test has reached.
- The clipping of cell-count registers above 2C - 1 is tested in the small
  build only (`clip_cells_small`), because no top-level case runs in the
  formal build.
- For a ceiling exponent w below 8 the cap drops low bits of the rate, so
  capped queues of different rates do not tie exactly (`doc/weights.rst`).
- `make coverage` reaches its figures with 263 lines and 251 decision arms
  excluded. Nearly all are case arms of the weight generator's constant
  tables and two `if` arms that end in `return`, which Verilator 5.052
  never counts although they run. Without exclusions the run gives about
  89% of lines and 75% of branches. Verilator measures procedural code and
  conditional operators only, and the large-build top-level cases are not
  in the run.
- `make elab` reads the small and formal builds only. Without `flatten`,
  Yosys was still in its SystemVerilog frontend for the large build after
  ten minutes and 4.8 GB. The large build is linted by Verilator and slang.
- Between visits a key holds the rate of the queue's last visit, so the
  time-averaged rate behind the key of a queue with sparse arrivals is above
  the per-slot model, by a factor of up to 2.10 at k = 4 for one arrival in
  25 to 31 slots, up to 1.064 at k = 8, and less at the reset value k = 12
  (`doc/weights.rst`, measured by `make test-weight`).
- Engines already in flight keep granting an output that has just left
  service until they commit, and the pair is then dropped, so a disable can
  waste one match per engine.
