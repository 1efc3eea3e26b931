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
| `formal` | bounded SymbiYosys checks of the admission unit, its free list and the scheduler on the formal build (`doc/formal.rst`) |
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
| large build, 31 backlogged inputs into one output at equal rates: each share within 5% of 1/31 | not met: 0.0260 to 0.0409 against 1/31, worst error 26.8%, every input backlogged (Bernoulli arrivals at 0.04, k = 10). With periodic arrivals at the same rate: met, worst error 3.2% (`share31_periodic_large`) | `make test-top-large` (`target_share31_large`) |
| large build, 1:2:4 rates within 10% of proportional | not met: group shares 0.713, 0.157 and 0.130 against 0.155, 0.282 and 0.563, measured at k = 4 before the reset value changed | `make test-top-large` (`target_share124_large`) |
| large build, a lossless class loses nothing while a lossy class floods the same inputs | met at the lossless `ALPHA` 0 with the line card reacting after 12 slots: 6,293 lossless cells over 10,000 slots, none lost, `xoff` high on 209,365 input slots, 279,479 of 316,411 flood cells dropped. Not met at the longest reaction time that `HEADROOM` covers: 1,257 of 14,379 lossless cells lost in the small build (`flow_reaction_max_small`, listed in `dv/known_issues.txt`) | `make test-top-large` (`target_lossless_large`), `make test-top` (`flow_reaction_max_small`) |
| small build, 25% multicast with fanouts 2 to 8 at 80% output load: 99th-percentile top-class latency under 40 slots | met: 15.4 slots for class 7 (8,130 cells, mean 8.2) | `make test-top` (`target_mcast_latency_small`) |
| 480 MHz (2,083 ps) at the ASAP7 slow corner, synthesized netlist before placement | scheduler met on the paths timed again (+348.3 ps register to register, +486.0 ps from the inputs, output paths not timed again, 459,777 cells, 53,036 um2); crossbar: every path class reported positive slack (worst +1,447.6 ps, 1,396,992 cells, 146,145 um2), but the timing step was killed for memory before its summary; egress unit met (+135.6 ps); input tile not met (-734.7 ps, weight generator). See `doc/synthesis.rst` | `make synth`, `make synth-egress`, `make synth-tile`, `make synth-xbar` |

Small-build twins of the share targets run in `make test-top`. With 7 inputs
into one output at equal rates the worst share error is 2.8% with Bernoulli
arrivals (`share7_small`) and 0.2% with periodic arrivals
(`share7_periodic_small`). The small lossless target passes with `xoff`
raised on 36,617 input slots and no lossless cell lost
(`target_lossless_small`).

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

- The large build is not in `make test`, because it cannot be built within
  the ten-minute budget. Its Verilator model is 287 MB of C++. On a shared
  machine with two jobs the clean build took 48 minutes with the flags of
  `dv/top.mk`, and 38 minutes (1,051 CPU seconds) with every file at `-O0`
  in eight output groups, which also runs the simulation at least 3.7
  times slower. Hierarchical verilation is refused at the input tile because
  of its modports. The figures are in `doc/verification.rst` (Running).
- The large-build equal-share target is not met with Bernoulli arrivals.
  At the reset rate time constant (k = 10, raised from 4 because the rate
  term of the key swung by octaves between sparse arrivals) the shares
  ranged from 0.0260 to 0.0409 against 1/31, a worst error of 26.8%, with
  every input shown backlogged (`target_share31_large`). Periodic arrivals
  at the same rate meet it (3.2%, `share31_periodic_large`), and the
  small-build twin meets it with Bernoulli arrivals (2.8%, `share7_small`).
  Raising k further helps but does not close it (worst error 13.5% at
  k = 12 and 10.7% at k = 14, same case with `rate_k`), so the noise of the
  rate estimate is only part of the cause.
- The 1:2:4 share target is not met. The weight is the log of queue length
  plus drop backlog over the offered rate. While every queue sits at its
  admission limit, the length term favours the light group, and the drop
  backlog, which decays with the rate's time constant, does not outweigh it.
  In the small build the groups offering 0.25, 0.5 and 1.0 cells per slot
  got 0.752, 0.230 and 0.019 of the output against 0.200, 0.267 and 0.533
  (`share124_small`), and in the large build 0.713, 0.157 and 0.130 against
  0.155, 0.282 and 0.563 at k = 4 (`target_share124_large`).
- `flush_fenced_small` reports cells of inputs that are not fenced, queued
  for the flushed output, as never transmitted, and `ecc_double_nextptr_small`
  finds the flushed and discarded counters at 0 where the model expects up
  to 9 cells of the fenced input. Both are listed in `dv/known_issues.txt`.
  Whether the model or the design is wrong is not settled yet.
- The large-build figures above were taken on the design as it stood
  before the VOQ-key tree and the empty-queue age fix, and with the
  testbench before its last fixes. That run of `make test-top-large` passed
  unicast, multicast, malformed cells, registers, reset in mid-traffic,
  group rewrite, disable in mid-reception, the lone fanout-2 cell, the
  periodic equal-share case, the full-load counter case and the flush
  cases of a unicast output, a partly served multicast cell, a group
  rewrite and a flush beside service of one cell. `flush_tx_stalled_large`
  fails on its counters (accepted 3 and dropped 1 where the model expects 4
  and 0, cause not settled), and is listed in `dv/known_issues.txt`.
  `flow_lossy_lossless_large`, run again at a lossless load that reaches
  the class limit, passes with `xoff` high on 62,595 input slots and no
  lossless cell lost. Its other flush, flow-control, error and
  starvation cases had not finished when these results were taken.
- The input tile misses 480 MHz before placement. The worst path (-734.7 ps)
  runs from the rate floor through `max(rate, floor)` and the logarithm of a
  weight lane in one cycle. The second path (-693.8 ps), the VOQ key as a
  chain of eight key comparisons, has since been rewritten as a tree of
  three levels, which has not been synthesized again. The tile and egress
  figures were taken on the design before the output flush, flow control
  and counters were added. The scheduler-to-tile crossing has not been
  timed, and the register-to-output paths of the scheduler were not timed
  again on the current design (`doc/synthesis.rst`). The group table is not
  synthesized.
- `make coverage` and `make pnr` are not set up and fail when run.
- `make formal` runs bounded checks only (admission to depth 48, free list
  to depth 23, scheduler to depth 96). Full proofs with abc pdr were
  undecided after 10 to 20 minutes. The admission bounded check takes about
  20 minutes since the flush decrements were added. The formal target is not
  part of CI yet.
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
- The top-level testbench does not check `xoff` on a fenced input, which
  shows the active lossless marks until reset (Flow control in
  `doc/interface.rst`). Only `test-admission` checks it.
