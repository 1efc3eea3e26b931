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
                                              ^              |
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
| `mutants` | the 30 deliberate faults of `dv/mutants/table.tsv`, each applied to a copy of the repository and run against its test |
| `test-top-large` | the large-build top-level tests (outside `make test`, see Known issues) |
| `formal` | bounded SymbiYosys checks of the admission unit, its free list and the scheduler on the formal build (`doc/formal.rst`) |
| `synth` | synthesis and static timing of the scheduler at full size on ASAP7 |
| `synth-arb` | synthesis and static timing of one 32-way two-stage key arbiter on ASAP7 |

SciPy is installed from PyPI into a virtual environment outside the
repository (`MV_VENV`, by default `/tmp/mv-venv`). The register map for
software is `sw/mv_regs.h`. The specification is `doc/interface.rst`, the
unit contracts are in `doc/microarchitecture.rst`, and the test plans are in
`doc/verification.rst` and `doc/verification_scheduler.rst`.

## Features

- AXI4-Stream receive with header decode, CRC-16 header check and discard of
  every malformed-cell kind, one header per slot even for short frames.
- Admission with per-class reserved minimums and a shared pool, free list
  and reference counts with SECDED, error injection, and a fence of the
  input on any uncorrectable error.
- Multicast groups in replicated group-table copies, membership captured at
  the header and masked by the enabled outputs in the enqueue slot.
- Per-output, per-class linked lists with a two-entry head cache, class
  binding only among exactly non-empty classes, and one dequeue from every
  list of a multicast commit in one slot.
- Per-class-queue offered-rate estimates with lazy decay, drop backlog, age
  override and log-scaled normalised-length keys without a divider.
- Scheduler with 5 (large) or 3 (small) interleaved engines on shared
  two-stage grant and accept arbiters, three iterations, VOQ and output
  reservations, egress credits and the fanout-extension pass.
- Crossbar with one buffer read per input per slot, egress buffers of 64
  cells with strict priority and byte-deficit round robin, and AXI4-Stream
  transmit with backpressure.
- APB register block with shadow configuration applied at a slot boundary,
  group-table access and error records.

## Measured results

| requirement target | result | make target |
|---|---|---|
| small build, 95% uniform Bernoulli unicast, 50,000 slots: no drops, every VOQ under 64 cells | met: no drops, longest VOQ 15 cells, largest `BUF_USED` 39 | `make test-top` (`target_uniform95_small`) |
| scheduler alone, 10,000 random full-size weight matrices: mean matched weight at least 85% of maximum | met: 94.17% (worst matrix 84.15%) | `make test-sched` |
| large build, 31 backlogged inputs into one output at equal rates: each share within 5% of 1/31 | not met: shares 0.0227 to 0.0405, worst error 29.6%, every input backlogged | `make test-top-large` (`target_share31_large`) |
| large build, 1:2:4 rates within 10% of proportional | not met: group shares 0.713, 0.157 and 0.130 against 0.155, 0.282 and 0.563 | `make test-top-large` (`target_share124_large`) |
| scheduler arbiter at 480 MHz (2,083 ps), ASAP7 slow corner | one 32-way two-stage arbiter of 20-bit keys: 5,368 cells, 769 um2, worst setup slack +745 ps on the synthesized netlist before placement | `make synth-arb` |
| large build, lossless class loses nothing under a lossy flood | not measured, flow control not built | |
| small build, 25% multicast at 80% load: 99th-percentile top-class latency under 40 slots | met: 15.4 slots for class 7 (8,130 cells, mean 8.2, largest 22.4) | `make test-top` (`target_mcast_latency_small`) |

The mutant run (`make mutants`) kills 22 of the 30 deliberate faults with the
unit tests. Six survivors are proved equivalent to the design by eqy on the
formal build of their unit, and two are waived with a reason in
`dv/mutants/waivers.tsv`. M21 (the event loop of the weight lane run one
step past its last output) only writes past the end of the event vectors.
Its check keeps the decay unit, the logarithms and the state memory of the
weight generator, which the mutant does not touch, as black boxes on both
sides, because their multipliers and memory keep the full check running for
hours.

## Known issues

- The large build is not in `make test`, because it cannot be built within
  the ten-minute budget. Its Verilator model is 287 MB of C++. On a shared
  machine with two jobs the clean build took 48 minutes with the flags of
  `dv/top.mk`, and 38 minutes (1,051 CPU seconds) with every file at `-O0`
  in eight output groups, which also runs the simulation at least 3.7
  times slower. Hierarchical verilation is refused at the input tile because of
  its modports. The figures are in `doc/verification.rst` (Running).
- The large-build share target (31 inputs into one output at equal rates)
  is not met. With every input shown backlogged, the shares ranged from
  0.0227 to 0.0405 against 1/31 (0.0323), a worst error of 29.6%
  (`target_share31_large`). With periodic arrivals at exactly equal rates
  the worst error falls to 5.4%, still past the limit
  (`share31_periodic_large`). The small-build twin misses with Bernoulli
  arrivals (worst error 7.2%, `share7_small`) but passes with periodic
  arrivals at the same rate (1.4%, `share7_periodic_small`).
- The 1:2:4 share target is not met. In the small build the groups
  offering 0.25, 0.5 and 1.0 cells per slot got 0.759, 0.222 and 0.019 of
  the output against 0.200, 0.267 and 0.533 (`share124_small`), so the
  lightest group is served at its full rate while the heaviest starves.
- A tier-0 cell arriving at a class queue that has stood empty for longer
  than `AGE_LIMIT` slots wins its output at once, ahead of a saturating
  higher tier (`age_idle_queue_small`). Cells that have reached the head of
  a recently used queue are held back as specified and are sent within
  `AGE_LIMIT` + 80 slots (`starvation_*` tests).
- The large-build top-level tests other than the share targets pass from
  random initial state in `make test-top-large`: unicast, multicast,
  malformed cells, registers, reset in mid-traffic, group rewrite, disable
  in mid-reception and the lone fanout-2 cell.
- The lossless-versus-lossy target is not measured yet.
- Not built yet: dynamic thresholds, lossless headroom and XOFF (`xoff` is
  held low), output flush (a disabled output keeps its queued cells until it
  is enabled again), and the statistics counters. Their rules are in
  `doc/interface.rst`.
- `make coverage` and `make pnr` are not set up and fail when run.
- `make formal` runs bounded checks only (admission to depth 48, free list
  to depth 23, scheduler to depth 96). Full proofs with abc pdr were
  undecided after 10 to 20 minutes, and the admission harness reaches a
  recycled pointer only past its bound, so recycled pointers are checked by
  the free-list harness alone. The formal target is not part of CI yet.
- `make elab` reads the small and formal builds only, because Yosys takes
  over 20 minutes to flatten and check the large build. The large build is
  linted by Verilator and slang.
- `make synth` of the whole scheduler at full size did not finish: its
  technology mapping ran for over two hours (about 650,000 generic gates
  before mapping) and stopped without a result. Only one arbiter has been
  timed (`make synth-arb`), so the engine count and the scheduler's other
  paths are unconfirmed by synthesis.
- Between visits a key holds the rate of the queue's last visit, so the
  time-averaged rate behind the key of a queue with sparse arrivals is above
  the per-slot model, by a factor of about 2 at the reset time constant
  (k = 4) for one arrival in 25 to 31 slots and 1.04 to 1.06 at k = 8
  (`doc/weights.rst`, measured by `make test-weight`).
- Several single-bit next-pointer errors found in one cycle are reported as
  one, so `ECC_CORRECTED` can undercount.
- The scheduler drives `match_out` and `commit_bitmap` to the tiles
  combinationally within their phase, and the queue manager's bind and
  dequeue paths start from them. These cross-unit paths are untimed.
- A class with a DRR quantum of 0 is never served, and an egress port whose
  waiting top-tier classes all have a quantum of 0 stalls.
