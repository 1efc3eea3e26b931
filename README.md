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

The core clock is specified at 480 MHz. `rtl/sources.f` lists the design and
`rtl/checkers.f` the bound assertion checkers.

## Use

The test command is:

```
make -j4 lint test elab mutants
```

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the large, small and formal builds |
| `test` | the unit testbenches (`test-admission`, `test-voq`, `test-weight`, `test-ingress`, `test-egress`), the scheduler testbench (`test-sched`) and the small-build top-level tests (`test-top`) |
| `elab` | Yosys reads the small and formal builds and checks for latches, combinational loops and undriven or multiply driven nets |
| `mutants` | the deliberate faults of `dv/mutants/table.tsv`, each applied to a copy of the repository and run against its test |
| `test-top-large` | the large-build top-level tests (outside `make test`, see Known issues) |
| `test-top-large-short` | the large-build cases tagged `@test` in `dv/tests/cases/top_tests.txt` (`unicast_short_large`), outside `make test` until its time on two cores is measured |
| `formal` | bounded SymbiYosys checks of the admission unit, its free list, the scheduler and the ingress on the formal build (`doc/formal.rst`) |
| `synth` | synthesis and static timing of the whole scheduler of the large build on ASAP7 |
| `synth-arb` | synthesis and static timing of one 32-way two-stage key arbiter |
| `synth-tile`, `synth-egress`, `synth-xbar` | synthesis and static timing of one large-build input tile (memories on ASAP7 macros), one egress unit and the crossbar |
| `synth-crossing` | timing of the scheduler and tile netlists against each other |
| `synth-ram-check` | the RAM synthesis views against a reference memory |

SciPy is installed from PyPI into a virtual environment outside the
repository (`MV_VENV`, by default `/tmp/mv-venv`). The register map for
software is `sw/mv_regs.h`. The specification is `doc/interface.rst`, the
unit contracts are in `doc/microarchitecture.rst`, the weight rules in
`doc/weights.rst`, the synthesis runs in `doc/synthesis.rst`, and the test
plans in `doc/verification.rst` and `doc/verification_scheduler.rst`.

## Features

- AXI4-Stream receive with header decode, CRC-16 header check and discard of
  every malformed-cell kind, one header per slot even for short frames.
- Admission with per-class reserved minimums and a dynamic threshold of
  alpha times the free shared pool (alpha a power of two from 1/64 to 512).
  Lossless classes have their own headroom outside the pool and a per-class
  `xoff` with hysteresis toward the line card, which falls only once the
  class's headroom is empty and stays high on a fenced input. Free list and reference
  counts carry SECDED, with error injection and a fence of the input on any
  uncorrectable error.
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
  reservations, egress credits and the fanout-extension pass.
- Crossbar with one buffer read per input per slot, egress buffers of 64
  cells with strict priority and byte-deficit round robin, and AXI4-Stream
  transmit with backpressure.
- APB register block with shadow configuration applied at a slot boundary,
  group-table access, error records, five interrupt sources, and 48-bit
  statistics counters (accepted, dropped, flushed, malformed, served,
  discarded, corrected and uncorrectable errors) fed through per-source
  accumulators so that no event is lost at full load.

## Measured results

| requirement target | result | make target |
|---|---|---|
| small build, 95% uniform Bernoulli unicast, 50,000 slots: no drops, every VOQ under 64 cells | met: no drops, longest VOQ 13 cells, largest `BUF_USED` 38 | `make test-top` (`target_uniform95_small`) |
| scheduler alone, 10,000 random full-size weight matrices: mean matched weight at least 85% of maximum | met: 94.20% (worst matrix 83.81%) | `make test-sched` |
| large build, 31 backlogged inputs into one output at equal rates: each share within 5% of 1/31 | met: 0.0322 to 0.0324 against 1/31, worst error 0.4%, every input backlogged (Bernoulli arrivals at 0.04, k = 10, ceiling w = 8). Periodic arrivals: worst error 0.4% (`share31_periodic_large`) | `make test-top-large` (`target_share31_large`) |
| large build, 1:2:4 rates within 10% of proportional | not met at k = 10: group shares 0.202, 0.266 and 0.533 against 0.155, 0.282 and 0.563, worst input error 34.9%, every input backlogged. At k = 12: 0.185, 0.221 and 0.594, worst 34.2% (`target_share124_k12_large`) | `make test-top-large` (`target_share124_large`) |
| large build, a lossless class loses nothing while a lossy class floods the same inputs | met at the lossless `ALPHA` 0 with the line card reacting after 12 slots: 6,293 lossless cells over 10,000 slots, none lost, `xoff` high on 209,365 input slots, 279,479 of 316,411 flood cells dropped (measured before the headroom condition of XON was added). At the longest reaction time that `HEADROOM` covers and `ALPHA` 15: met in the small build (`flow_reaction_max_small`), not met in the large build (99 of 14,258 lossless cells lost, `flow_reaction_max_large`) | `make test-top-large` (`target_lossless_large`, `flow_reaction_max_large`), `make test-top` (`flow_reaction_max_small`) |
| small build, 25% multicast with fanouts 2 to 8 at 80% output load: 99th-percentile top-class latency under 40 slots | met: 15.4 slots for class 7 (8,130 cells, mean 8.2) | `make test-top` (`target_mcast_latency_small`) |
| 480 MHz (2,083 ps) at the ASAP7 slow corner, synthesized netlist before placement | scheduler met on the paths timed again (+348.3 ps register to register, +486.0 ps from the inputs, output paths not timed again, 459,777 cells, 53,036 um2); crossbar: every path class reported positive slack (worst +1,447.6 ps, 1,396,992 cells, 146,145 um2), but the timing step was killed for memory before its summary; egress unit met (+135.6 ps); input tile not met (-734.7 ps, weight generator). See `doc/synthesis.rst` | `make synth`, `make synth-egress`, `make synth-tile`, `make synth-xbar` |

Small-build twins of the share targets run in `make test-top`. With 7 inputs
into one output at equal rates the worst share error is 2.8% with Bernoulli
arrivals (`share7_small`), 2.7% with periodic arrivals
(`share7_periodic_small`) and 0.0% when no input drops
(`share7_nodrop_small`). The 1:2:4 twin meets its target at k = 10 (worst
input error 7.2%, `share124_small`) and k = 12 (5.7%,
`share124_k12_small`). The large-build figures in the table were taken with
`make test-top-large` cases run on the current design, one model build
(`target_share31_large`, `share31_periodic_large`, `target_share124_large`,
`flow_reaction_max_large`, the flush cases and the starvation cases);
`target_lossless_large` was run on the design before the headroom
condition of XON and the fixed enqueue slot.

`dv/mutants/table.tsv` holds 36 deliberate one-line faults: the 30 drawn
first, less two whose lines are gone, and eight drawn from the lines changed
for the output flush, flow control, counters and weight fixes. In the unit
runs made while the table grew, the admission, register, weight and new rows
gave 18 kills, four survivors proved equivalent by eqy on the formal build of
their unit (M21, M36, M37 and M38, each with the memories and arithmetic
blocks it does not touch as black boxes), and M17 survived as waived. M35
survived at first because the scheduler test target let a later passing test
hide a failing one; with that fixed it is killed. Two faults are waived with
a reason in `dv/mutants/waivers.tsv`. A whole-table run of `make mutants`
inside `.ci/run` then gave 26 killed, 8 proved equivalent, the 2 waived
survivors and nothing else.

## Known issues

- The large build is not in `make test`. The top-level model now verilates
  the input tile once as a hierarchical block: the clean large build took
  453 CPU seconds and 0.71 GB (20.4 minutes wall on a loaded machine with
  two jobs), against more than 2,370 CPU seconds and 5.7 GB for the flat
  build, which was stopped unfinished (`doc/verification.rst`, Model build).
  `make test-top-large-short` runs a 300-slot large unicast case in about 30
  seconds, but it is not part of `make test`, because no complete
  `make test` run with it on two cores has been timed, and the whole CI
  run (lint, test, elab and mutants on four jobs) already took 31 minutes
  at the last landing without it.
- The 1:2:4 share target is not met in the large build, after two designs
  of the weight. With the normalised-length ceiling at k = 10 the groups
  get 0.202, 0.266 and 0.533 of the output against 0.155, 0.282 and 0.563,
  a worst input error of 34.9% (`target_share124_large`), where the weight
  without the ceiling gave 0.727, 0.157 and 0.116. The lightest group's
  drop backlog over rate is the noisiest of the three, so it wins the
  maximum more often than its share. The small build meets the target at
  k = 10 and k = 12, and a behavioural model of the weight gives 3% at
  k = 12 in the large build once the backlog has settled, but the large
  build at k = 12 after 22,500 slots of warmup gives 0.185, 0.221 and 0.594,
  a worst input error of 34.2% with the middle group served least
  (`target_share124_k12_large`). The difference between the model and the
  large build has not been traced.
- `flow_reaction_max_large` loses 99 of 14,258 lossless cells with the line
  card reacting 127 cycles after `xoff` rises, which is the 32 slots that
  its `HEADROOM` of 32 covers, at `ALPHA` 15. The worst pause starts 32
  cells. The small-build case passes since `xoff` falls only with the
  headroom empty. Whether the headroom must also cover the slot that `xoff`
  takes to follow an admission is not settled.
- The input tile has not been timed again since its weight key was
  pipelined: `make synth-tile` did not finish. The weight generator alone,
  synthesized outside the make targets with the tile's flow and
  constraints, meets timing in every key stage (worst +299.0 ps, VOQ key),
  but its rate-decay block fails by -247.1 ps (`exponent_q` to `power_q`,
  47 cells) and -261.7 ps from the `rate_shift` configuration, which needs
  one more stage in the decay. The crossbar's timing step was killed for
  memory before its summary, the scheduler's output paths and the
  scheduler-to-tile crossing (`make synth-crossing`) have not been timed on
  the current design, and the group table is not synthesized
  (`doc/synthesis.rst`).
- No mutant rows were drawn for the lines changed by the normalised-length
  ceiling, the key pipeline, the headroom condition of XON, the fixed
  enqueue slot, the register refusal during an apply or the crossbar
  slices.
- For a ceiling exponent w below 8 the cap drops low bits of the rate, so
  capped queues of different rates do not tie exactly (`doc/weights.rst`).
- `make coverage` and `make pnr` are not set up and fail when run.
- `make formal` runs bounded checks only (admission to depth 48, free list
  to depth 23, scheduler to depth 96, ingress to depth 24). Full proofs
  with abc pdr were undecided after 10 to 20 minutes, and the ingress proof
  of record readiness after 30 minutes. The admission bounded check
  takes about 20 minutes since the flush decrements were added. The formal
  target is not part of CI yet.
- `make elab` reads the small and formal builds only, because Yosys takes
  over 20 minutes to flatten and check the large build. The large build is
  linted by Verilator and slang.
- Between visits a key holds the rate of the queue's last visit, so the
  time-averaged rate behind the key of a queue with sparse arrivals is above
  the per-slot model, by a factor of about 2 at k = 4 for one arrival in 25
  to 31 slots, 1.04 to 1.06 at k = 8, and less at the reset value k = 10
  (`doc/weights.rst`, measured by `make test-weight`).
- Engines already in flight keep granting an output that has just left
  service until they commit, and the pair is then dropped, so a disable can
  waste one match per engine.
- The spec leaves open whether a cell found malformed after its first beat
  also counts as dropped. The testbench accepts either.
- The top-level model never proves that a lossless class has reached its
  limit, so in the flood cases a late `xoff` would show only as a lost
  cell.
- The top-level testbench does not check `xoff` on a fenced input, which
  shows the active lossless marks until reset (Flow control in
  `doc/interface.rst`). Only `test-admission` checks it.
