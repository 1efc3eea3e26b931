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
| layout | 4 | 256 bits | 8 cycles | 64 cells | 16 | 3 | `rtl/pnr.f` (synthesis trial of the whole switch for `make pnr-synth-switch`) |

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
| `mutants` | the deliberate faults of `dv/mutants/table.tsv`, each applied to a copy of the repository and run against its test, one build and seed or test at a time, up to the first failure |
| `test-top-large` | every large-build top-level test (outside `make test`) |
| `test-top-large-short` | the large-build cases tagged `@test` in `dv/tests/cases/top_tests.txt` (`unicast_short_large`) |
| `coverage` | `make test`, then the line and branch figures per RTL unit and the cover points of `doc/verification.rst` (section Coverage) from the data of that run (`coverage-report` alone reads the data of an earlier run). It fails under 90% lines or branches, on a missed cover point or on missing data |
| `formal` | SymbiYosys on the formal build: full proofs of the free list, the reference counts, scheduler booking and ingress record readiness, the queue order of the queue manager bounded to depth 20, and the cover tasks (`doc/formal.rst`) |
| `formal-deep` | the longer bounded checks outside CI: queue order to depth 36, the admission unit to depth 48 and the reference count unit |
| `synth` | synthesis and static timing of the whole scheduler of the large build on ASAP7 |
| `synth-arb` | synthesis and static timing of one 32-way two-stage key arbiter |
| `synth-tile`, `synth-egress`, `synth-xbar` | synthesis and static timing of one large-build input tile (memories on ASAP7 macros), one egress unit and the crossbar |
| `synth-group` | synthesis and static timing of the large-build multicast group table (9 copies of 4,096 x 32 bits on ASAP7 macros) |
| `synth-crossing` | timing of the scheduler and tile netlists against each other |
| `synth-ram-check` | the RAM synthesis views against a reference memory |
| `pnr` | layout of the scheduler and crossbar at small-build size and of the large-build egress unit on ASAP7, one after the other (`pnr-layout`), the sign-off figures from the flow reports (`pnr-check`), and the gate-level checks of each unit's netlist (`pnr-gate`): one top-level case with the netlist in place of the unit, and a reset from unknown state in Icarus. Outside CI |

SciPy is installed from PyPI into a virtual environment outside the
repository (`MV_VENV`, by default `/tmp/mv-venv`). Where ccache is
installed, the model builds compile through it (`OBJCACHE=` turns it off),
and `.ci/run` installs it and keeps its cache outside the repository
(`CCACHE_DIR`, by default `/tmp/mv-ccache`). The register map for software
is `sw/mv_regs.h`. The specification is `doc/interface.rst`, the
unit contracts are in `doc/microarchitecture.rst`, the weight rules in
`doc/weights.rst`, the synthesis runs in `doc/synthesis.rst`, and the test
plans in `doc/verification.rst` and `doc/verification_scheduler.rst`.

## Features

- AXI4-Stream receive with header decode, CRC-16 header check and discard of
  every malformed-cell kind, one header per slot even for short frames. A
  cell counts exactly once, as accepted, dropped or malformed.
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
  the header and masked by the outputs in service in the enqueue slot, the
  first slot that starts at least eight cycles after the cell's last beat.
- Per-output, per-class linked lists with a two-entry head cache, class
  binding only among exactly non-empty classes, and one dequeue from every
  list of a multicast commit in one slot.
- Output flush on port down: every input walks the output's lists one copy
  per slot with the ECC check on every read, service and flush decrements of
  one cell merge so that a multicast cell is freed exactly once, the egress
  buffer discards all but a cell already on the bus, and a re-enable waits
  for the flush to finish.
- Per-class-queue offered-rate estimates with lazy decay, drop backlog, age
  override and log-scaled normalised-length keys without a divider. The
  length term is capped at a programmable number of slots of the queue's
  own rate, so that overloaded queues tie and share by the rotating
  pointers, or in proportion to their offered rates once they drop.
- Scheduler with 5 (large) or 3 (small) interleaved engines on shared
  two-stage grant and accept arbiters, three iterations, VOQ and output
  reservations, egress credits and the fanout-extension pass. An aged key
  counts for one grant of its head cell: a grant stage claims only the pair
  it grants, an accept ranks by age only in the engine that claimed the
  pair, and the extension leaves a pair that another engine holds matched.
- Crossbar with one buffer read per input per slot, egress buffers of 64
  cells with strict priority and byte-deficit round robin, and AXI4-Stream
  transmit with backpressure. A ready port sends cells back to back
  whenever a complete cell has been in the buffer for three cycles, also
  when a higher-tier cell passes the chosen one.
- APB register block with shadow configuration applied at a slot boundary,
  group-table access, error records, five interrupt sources, and 48-bit
  statistics counters (accepted, dropped, flushed, malformed, served,
  discarded, corrected and uncorrectable errors) fed through per-source
  accumulators so that no event is lost at full load.

## Measured results

| requirement target | result | make target |
|---|---|---|
| small build, 95% uniform Bernoulli unicast, 50,000 slots: no drops, every VOQ under 64 cells | met: no drops, longest VOQ 13 cells, largest `BUF_USED` 34 | `make test-top` (`target_uniform95_small`) |
| scheduler alone, 10,000 random full-size weight matrices: mean matched weight at least 85% of maximum | met: 92.94% (worst matrix 81.32%) | `make test-sched` |
| large build, 31 backlogged inputs into one output at equal rates: each share within 5% of 1/31 | met: 0.0322 to 0.0324 against 1/31, worst error 0.4%, every input backlogged (Bernoulli arrivals at 0.04, k = 10, ceiling w = 8). Periodic arrivals: worst error 0.2% (`share31_periodic_large`) | `make test-top-large` (`target_share31_large`) |
| large build, 1:2:4 rates within 10% of proportional | met at k = 12 (`target_share124_k12_large`): the groups get 0.158, 0.281 and 0.561 against 0.155, 0.282 and 0.563, worst input error 6.5%, every input backlogged. Not met at k = 10: 0.182, 0.287 and 0.531, worst 22.8% (see Known issues). With no head ageing (`share124_k12_age_max_large`) the worst input error is 7.2% | `make test-top-large` (`target_share124_k12_large`, `target_share124_large`) |
| large build, a lossless class loses nothing while a lossy class floods the same inputs | met: `target_lossless_large` at the lossless `ALPHA` 0 with the line card reacting after 12 slots: 6,293 lossless cells over 10,000 slots, none lost, `xoff` high on 1,284,589 input slots, 279,321 of 317,709 flood cells dropped. At the longest reaction time that `HEADROOM` covers (127 cycles) and `ALPHA` 15 (`flow_reaction_max_large`): 14,258 lossless cells, none lost, the longest pause 32 cells. The small-build twins lose none | `make test-top-large` (`target_lossless_large`, `flow_reaction_max_large`), `make test-top` (`target_lossless_small`, `flow_reaction_max_small`) |
| small build, 25% multicast with fanouts 2 to 8 at 80% output load: 99th-percentile top-class latency under 40 slots | met: 15.4 slots for class 7 (8,130 cells, mean 8.1) | `make test-top` (`target_mcast_latency_small`) |
| coverage: 90% of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover points | met: 100.0% of lines (2,015) and 100.0% of branches (717) after 263 lines and 251 decision arms excluded with their reasons in `dv/coverage/exclusions.tsv`, nearly all of them constant-table entries of the weight generator that Verilator cannot count (88.8% and 74.3% without exclusions). All 50 cover points hit, the five corner cases of the requirements among them. Unit, scheduler and small-build top-level tests only | `make coverage` |
| 480 MHz (2,083 ps) at the ASAP7 slow corner, synthesized netlist before placement | scheduler met: +383.8 ps worst (register to register +383.8 ps, inputs to registers +483.8 ps, registers to outputs +705.4 ps, inputs to outputs +404.9 ps), no failing endpoint, 491,859 cells, 57,573 um2, of which the 64 key arbiters take 59%. Input tile met: +289.1 ps worst, no failing endpoint, 454,863 cells, 365,333 um2 with its memories on ASAP7 macros. Scheduler to tile crossing met in all three steps: +49.3 ps worst, from `slot_count` (default 417 ps input delay) through the extension arbiters to `commit_bitmap`, no failing endpoint. Egress unit met: +521.7 ps worst (from the class tiers at 417 ps input delay to the deficit counters), no failing endpoint, 40,590 cells, 9,090 um2 with its beat buffer on ASAP7 macros. Crossbar met: +1,447.6 ps worst, no failing endpoint, 1,396,992 cells, 146,145 um2. Group table met: +889.9 ps worst, no failing endpoint, 20,413 cells, 81,458 um2 of which its 288 macros take 79,254 um2. See `doc/synthesis.rst` | `make synth`, `make synth-tile`, `make synth-crossing`, `make synth-egress`, `make synth-xbar`, `make synth-group` |

Small-build twins of the share targets run in `make test-top`. With 7 inputs
into one output at equal rates the worst share error is 3.0% with Bernoulli
arrivals (`share7_small`), 1.5% with periodic arrivals
(`share7_periodic_small`) and 0.0% when no input drops
(`share7_nodrop_small`). The 1:2:4 twin meets its target at k = 10 (worst
input error 6.8%, `share124_small`) and k = 12 (3.4%, `share124_k12_small`).
The large-build figures come from one run of `make test-top-large` on the
current design, in which every large case passed apart from the listed
`target_share124_large`.

`dv/mutants/table.tsv` holds 43 deliberate one-line test faults: the 30
drawn first, less four whose lines are gone, two later draws of eight rows
each and one of one row from the lines changed since. Two are waived with a
reason in `dv/mutants/waivers.tsv`. A whole-table run of `make mutants`
inside `.ci/run` on the current design gave 31 killed, 10 proved equivalent
(9 by eqy on the formal build of their unit, with the memories and
arithmetic blocks they do not touch as black boxes, and M42 by the ingress
proof of `make formal` run on its mutated copy) and the 2 waived survivors.

## Known issues

- `make test` took 20 minutes wall and 47.7 CPU minutes in one
  `make -j2 test` from an empty build folder on the shared eight-core
  machine (load average 8 to 11 from other jobs), against an aim of ten
  minutes on two cores. The same run took 69 minutes wall and 52.5 CPU
  minutes before the builds were reworked (Test time in
  `doc/verification.rst`). The 49 small-build top-level cases alone need
  about 17 CPU minutes, so the aim cannot be met without shortening cases
  whose figures are reported. The large model build for the short
  large-build case (`test-top-large-short`) takes 8.5 of the CPU minutes.
- The 1:2:4 share target is met only at k = 12. At k = 10
  (`target_share124_large`) the worst input error is 22.8%. A slot model of
  the specified weight with the large build's grant lag of 5 slots misses at
  k = 10 by 18% to 23%, so the rate time constant is too short there. Two
  earlier causes are fixed: an aged key now counts for one grant of its
  head cell instead of one in every engine in flight (40.6% at k = 10 and
  37.0% at k = 12 before), and the rate state keeps 24 fraction bits, so
  the rate of a queue offered one cell every slot no longer stops at 0.984.
- The scheduler-to-tile crossing meets timing by only +49.3 ps before
  placement (`make synth-crossing`), on the path from `slot_count`, which
  keeps the default 417 ps input delay although it comes from a register,
  through the rotating start of the fanout extension to `commit_bitmap`.
  Wires will use part of that margin. Taking the rotating start from a
  register loaded in `PhBind`, as the free outputs now are, would remove
  the path and has not been done.
- The review of the later changes (`doc/design_review.rst`, rows L1 to L5)
  found five faults from the documents. The three in the scheduler's age
  hold and fanout extension (L1 to L3) are fixed and covered by
  `make test-sched` and the `age_claim_l1_*` and `age_accept_l2_*` cases.
  A VOQ that two engines hold matched in consecutive slots is still bound
  from the class keys of the first commit, so the second commit can take
  the cell behind an aged head on that head's age (`age_bind_voq_small`
  and `age_bind_voq_large` fail and are listed). In the egress a
  higher-tier cell that passes a chosen cell can leave a one-cycle gap on a
  ready port, against the back-to-back rule (L4), and the three-cycle tier
  rule has no clause for tiers applied while a cell is about to be
  presented (L5).
- The top-level `xoff` check can prove that a class is at its limit only
  where one input sends the lossless class alone (`flow_xoff_lone_*`).
  Where the lossless class shares its input with the flood, a late `xoff`
  shows only as a lost cell.
- For a ceiling exponent w below 8 the cap drops low bits of the rate, so
  capped queues of different rates do not tie exactly (`doc/weights.rst`).
- `make pnr` is not set up and fails when run.
- `make coverage` reaches its figures with 263 lines and 251 decision arms
  excluded. Nearly all are case arms of the weight generator's constant
  tables and two `if` arms that end in `return`, which Verilator 5.052
  never counts although they run, so those entries are not measured.
  Without exclusions the run gives 88.8% of lines and 74.3% of branches.
  Verilator measures procedural code and conditional operators only, so the
  rest of the continuous assignments is not measured, and the large-build
  top-level cases are not in the run. It took 50 minutes with
  `COVERAGE_JOBS=2` on the shared machine. The exclusions name lines by
  number, so an edit above an excluded line fails the report until the row
  is moved.
- Apart from the ingress proof of record readiness, `make formal` runs
  bounded checks only (admission to depth 48, free list to depth 23,
  scheduler to depth 96, ingress to depth 24). Full proofs of the other
  units with abc pdr were undecided after 10 to 20 minutes. The admission
  bounded check takes about 20 minutes since the flush decrements were
  added. The formal target is not part of CI yet.
- `make elab` reads the small and formal builds only, because Yosys takes
  over 20 minutes to flatten and check the large build. The large build is
  linted by Verilator and slang, and Verilator's lint of it needs about
  6.5 GB.
- Between visits a key holds the rate of the queue's last visit, so the
  time-averaged rate behind the key of a queue with sparse arrivals is above
  the per-slot model, by a factor of up to 2.10 at k = 4 for one arrival in
  25 to 31 slots, up to 1.064 at k = 8, and less at the reset value k = 12
  (`doc/weights.rst`, measured by `make test-weight`).
- Engines already in flight keep granting an output that has just left
  service until they commit, and the pair is then dropped, so a disable can
  waste one match per engine.
- The spec leaves open whether a cell found malformed after its first beat
  also counts as dropped. The testbench accepts either.
