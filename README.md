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
| `formal-deep` | the longer bounded checks outside CI: queue order to depth 36, the admission unit to depth 48, and deeper bounded runs of the free list, reference count, scheduler and ingress harnesses |
| `synth` | synthesis and static timing of the whole scheduler of the large build on ASAP7 |
| `synth-arb` | synthesis and static timing of one 32-way two-stage key arbiter |
| `synth-tile`, `synth-egress`, `synth-xbar` | synthesis and static timing of one large-build input tile (memories on ASAP7 macros), one egress unit and the crossbar |
| `synth-group` | synthesis and static timing of the large-build multicast group table (9 copies of 4,096 x 32 bits on ASAP7 macros) |
| `synth-crossing` | timing of the scheduler and tile netlists against each other |
| `synth-ram-check` | the RAM synthesis views against a reference memory |
| `pnr` | layout of the scheduler and crossbar at small-build size and of the large-build egress unit on ASAP7, one after the other (`pnr-layout`), the sign-off figures from the flow reports (`pnr-check`), and the gate-level checks of each unit's netlist (`pnr-gate`): one top-level case with the netlist in place of the unit, and a reset from unknown state in Icarus. Outside CI |

SciPy is installed from PyPI into a virtual environment outside the
repository (`MV_VENV`, by default `$TMPDIR/mv-venv`, or `/tmp/mv-venv` without `TMPDIR`). Where ccache is
installed, the model builds compile through it (`OBJCACHE=` turns it off),
and `.ci/run` installs it and keeps its cache outside the repository
(`CCACHE_DIR`, by default `$TMPDIR/mv-ccache`, or `/tmp/mv-ccache`). The register map for software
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
  when a higher-tier cell passes the chosen one, while every waiting cell
  of the highest waiting tier fits its class's `DRR_QUANTUM`. Smaller
  quanta can leave gaps of up to 15 cycles (Transmit in
  `doc/interface.rst`).
- APB register block with shadow configuration applied at a slot boundary,
  group-table access, error records, five interrupt sources, and 48-bit
  statistics counters (accepted, dropped, flushed, malformed, served,
  discarded, corrected and uncorrectable errors) fed through per-source
  accumulators so that no event is lost at full load.

## Measured results

Every row is at the reset register settings (`RATE_CFG` k = 12, ceiling
w = 8), apart from the k = 10 row of the 1:2:4 target, which is kept for
comparison.

| requirement target | result | make target |
|---|---|---|
| small build, 95% uniform Bernoulli unicast, 50,000 slots: no drops, every VOQ under 64 cells | met: no drops, longest VOQ 14 cells, largest `BUF_USED` 39 | `make test-top` (`target_uniform95_small`) |
| scheduler alone, 10,000 random full-size weight matrices: mean matched weight at least 85% of maximum | met: 92.94% (worst matrix 81.32%) | `make test-sched` |
| large build, 31 backlogged inputs into one output at equal rates: each share within 5% of 1/31 | met: 0.0322 to 0.0324 against 1/31, worst error 0.4%, every input backlogged, no drops (Bernoulli arrivals at 0.04). Periodic arrivals: worst error 0.2% (`share31_periodic_large`) | `make test-top-large` (`target_share31_large`, `share31_periodic_large`) |
| large build, 1:2:4 rates within 10% of proportional | met at the reset k = 12 (`target_share124_k12_large`): the groups get 0.161, 0.280 and 0.559 against 0.155, 0.282 and 0.563, worst input error 7.2%, every input backlogged. Not met at k = 10 (`target_share124_large`): 0.177, 0.291 and 0.532, worst 22.1% (see Known issues) | `make test-top-large` (`target_share124_k12_large`, `target_share124_large`) |
| large build, a lossless class loses nothing while a lossy class floods the same inputs | met: `target_lossless_large` at the lossless `ALPHA` 0 with the line card reacting after 12 slots: 6,293 lossless cells over 10,000 slots, none lost, `xoff` high on 1,286,270 input slots, 279,318 of 317,709 flood cells dropped. At the longest reaction time that `HEADROOM` covers (127 cycles) and `ALPHA` 15 (`flow_reaction_max_large`): 14,258 lossless cells, none lost, the longest pause 32 cells. The small-build twins lose none (7,972 and 14,379 lossless cells) | `make test-top-large` (`target_lossless_large`, `flow_reaction_max_large`), `make test-top` (`target_lossless_small`, `flow_reaction_max_small`) |
| small build, 25% multicast with fanouts 2 to 8 at 80% output load: 99th-percentile top-class latency under 40 slots | met: 15.1 slots for class 7 (8,130 cells, mean 7.9) | `make test-top` (`target_mcast_latency_small`) |
| coverage: 90% of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover points | met: 100.0% of lines (2,043) and 100.0% of branches (732) after 263 lines and 251 decision arms excluded with their reasons in `dv/coverage/exclusions.tsv`, nearly all of them constant-table entries of the weight generator that Verilator cannot count (88.9% and 74.7% without exclusions). All 51 cover points hit, the five corner cases of the requirements among them. Unit, scheduler and small-build top-level tests, from the run of `make test` | `make coverage` (inside `.ci/run`) |
| 480 MHz (2,083 ps) at the ASAP7 slow corner, synthesized netlist before placement | scheduler met: +323.0 ps worst (register to register +323.0 ps, inputs to registers +410.1 ps, inputs to outputs +451.9 ps), no failing endpoint, 507,615 cells, 58,640 um2. Input tile met: +192.5 ps worst (a decay product of the weight lane), no failing endpoint, 461,868 cells, 366,180 um2 with its memories on ASAP7 macros. Scheduler to tile crossing met in all three steps: +241.5 ps worst, from `out_enable` (default 417 ps input delay) to `match_out`, no failing endpoint. Egress unit met: +125.3 ps worst (from the class tiers through the picker to the buffer read address), no failing endpoint, 39,833 cells, 9,010 um2 with its beat buffer on ASAP7 macros. Crossbar met: +1,447.6 ps worst, no failing endpoint, 1,396,992 cells, 146,145 um2. Group table met: +889.9 ps worst, no failing endpoint, 20,413 cells, 81,458 um2 of which its 288 macros take 79,254 um2. See `doc/synthesis.rst` | `make synth`, `make synth-tile`, `make synth-crossing`, `make synth-egress`, `make synth-xbar`, `make synth-group` |
| formal: reference counts, free list and no double booking proved on a four-port build | met: full proofs by k-induction of the free list (depth 2), the reference counts with merged service and flush decrements (depth 2) and scheduler booking (depth 8), beside the proof of ingress record readiness. The queue order of the queue manager is bounded to depth 20 (see Known issues). The whole target took 441 s wall on two cores of the loaded machine (`taskset -c 2-3 make formal`, before the per-memory double-bit mask) | `make formal` |

Small-build twins of the share targets run in `make test-top`. With 7 inputs
into one output at equal rates the worst share error is 3.4% with Bernoulli
arrivals (`share7_small`), 2.1% with periodic arrivals
(`share7_periodic_small`) and 0.0% when no input drops
(`share7_nodrop_small`). The 1:2:4 twin gives a worst input error of 3.4%
at k = 12 (`share124_k12_small`) and 6.8% at k = 10 (`share124_small`).

The small-build rows, `test-sched` and the coverage figures come from the
two-core `.ci/run` of the current design (`doc/verification.rst`, CI run),
in which `test-top` gave 54 passed, with `age_bind_voq_small` failing as
listed. The large-build rows come from one run of the `make test-top-large`
runner on the current design (`dv/run_tests.py --builds large --jobs 6
--timeout 5400` on the model of `make topdv-large`, 4,289 s wall and 5.2
CPU hours on six cores of the shared machine): 43 of the 46 cases passed
and `target_share124_large` and `age_bind_voq_large` failed as listed.
`flush_reenable_large` failed there because its `FLUSH_BUSY` check took
each read at its `pready` cycle, which in the large build's four-cycle slot
left no slot start between the last high and the first low read. With the
reads taken at their `penable` cycles, as the interface states, it passes
in both builds (383 CPU seconds in the large build). Each large case
takes 35 to 1,502 CPU seconds.

`dv/mutants/table.tsv` holds 53 deliberate one-line test faults: the 30
drawn first, less four whose lines are gone, and later draws from the lines
changed since (the last two from the per-memory double-bit mask of the
admission unit). Two are waived with a reason in `dv/mutants/waivers.tsv`,
and eleven are proved equivalent (`dv/mutants/equivalent.tsv`): nine by a
yosys `equiv_simple` proof of the whole unit, M38 by eqy and M42 by
SymbiYosys. A proved row does not run its test. In the two-core CI run of the current design the whole table gave 40 killed, 11 proved equivalent and the 2 waived survivors, and no other row survived.

## Known issues

- The requirement's aim of half an hour for CI is not met. A two-core run of `.ci/run` of the current design (`taskset -c 0,1`,
  clean clone, empty `HOME` and `TMPDIR`) passed in 77.1 minutes on the
  shared machine, 2.1 minutes over the 75 minutes that the project allows, and a run of
  the design before the double-bit mask in 71.8 minutes (`doc/verification.rst`,
  CI run). The 55 small-build cases with coverage counters take 25.7 minutes
  of it and the mutants about 20. With the default jobs the CI service ran
  the design before the checker change in 1,700 s.
- The 1:2:4 share target at k = 10 (`target_share124_large`) misses with a
  worst input error of 22.1%, so `RATE_CFG` now resets to k = 12, where the
  target is met. The rate time constant of 1,024 slots at k = 10 is too
  short for the large build's grant lag of 5 slots.
- A VOQ committed in two consecutive slots is bound from the class keys of
  the first commit's cycle, so the second commit can send the cell behind an
  aged head on that head's age (`age_bind_voq_small` and
  `age_bind_voq_large`, listed). The specification states this exception.
  Reading the keys of the bind's own cycle would put the class order, the
  head compare and the extension candidates in one cycle across the tile
  link.
- The weight lane's served-first visit (`doc/weights.rst`) lengthens the
  event lag bound to 37 slots in the large build. It has not had a design
  review.
- `make formal` proves the free list, the reference counts, scheduler
  booking, ingress record readiness and the weight lanes' visit bound in
  full, but the queue order of the
  queue manager only to depth 20 (36 in `make formal-deep`, which was not
  run to its end). k-induction was undecided after 23 minutes and abc pdr
  after 29. The bounded check covers service pops only, and the order of
  the flush walk is checked only by a concurrent assertion in simulation.
  The admission unit's own properties are bounded (depth 48, outside CI).
- `make pnr` has laid out no block to its end. The whole switch at the
  layout build's size (4 ports, 256 bits, 64 buffer cells) gives 535,078
  gates to the mapper, far past 40,000 cells, so the scheduler (29,460
  cells) and the crossbar (46,056) are laid out at small-build size and
  the egress unit (39,833) at full size, and the input tile is not laid
  out. The egress unit on the current RTL passed global routing with
  +1.18 ps setup slack over both corners, no hold violation and 41%
  utilization, and the first pass of its detailed router left 12,189
  violations at a peak of 13.2 GB (the second pass was running when these
  figures were written). The scheduler (global routing,
  +280 ps) and the crossbar (clock tree, +1,097 ps) were last run on
  earlier RTL and stopped for memory before detailed routing. Routing, DRC
  and the final slacks at both corners are therefore not known for any
  block. The gate-level case passes on the scheduler and crossbar netlists
  of the current RTL (`on_off_mixed_small`) and on the egress netlist
  (`unicast_short_large`), and all three netlists leave reset from unknown
  state with every control output known (`make pnr-gate`). The netlists of
  the five units of the input tile pass both checks at the layout build
  (`on_off_mixed_pnr`, `make pnr-gate-tile`).
- The top-level `xoff` check can prove that a class is at its limit only
  where one input sends the lossless class alone (`flow_xoff_lone_*`).
  Where the lossless class shares its input with the flood, a late `xoff`
  shows only as a lost cell.
- Six rows of Where requests meet in `doc/interface.rst` have no test of
  their own: two writes to one shadow register before an apply,
  `CTRL.APPLY` while an apply is pending, an `INT_STATUS` write in the cycle
  an event sets the bit, a double-bit and a single-bit error on one input
  in one cycle, `xoff` conditions rising and falling in one cycle, and
  events during a `STAT_CLEAR`. Outcomes with no test of their own are
  also: a second `ERR_INJECT` before the first flip is used, `ECC_FIRST`
  with two inputs in one cycle, the exact cycle of `INT_STATUS` bits 0, 1
  and 3, a `DRR_QUANTUM` apply on a running deficit, and the clipping of
  cell-count registers above 2C - 1 in the small and formal builds.
- Some top-level checks are weaker than their names. `registers_shadow`
  injects double-bit errors naming memory 3 and (small build) input N, and
  only a wrong flip into input 1's reference counts would show, because the
  case never reads input 1's free list or next pointers. Its deficit round
  robin case after reset cannot tell one turn per tier from one turn shared
  by every tier, because class 7 sits alone in its tier. `stat_read` shows
  that its second `STAT_CLEAR` and its `STAT_LOW` read fall inside the
  clear, but with the block idle a restarted count and a cleared count both
  read zero. `ecc_single_large` runs one repeat, so only the read at t + 5
  (before `ECC_CORRECTED` counts the word) runs in the large build. In the
  weight bench `test_drop_behind_rotation` reaches 35 of the 37 slots of
  the large build's event lag and 7 of the 8 of the formal build. `make
  formal` proves the visit bound behind both, but no stimulus that reaches
  either lag has been found, and none has been shown impossible.
- For a ceiling exponent w below 8 the cap drops low bits of the rate, so
  capped queues of different rates do not tie exactly (`doc/weights.rst`).
- `make coverage` reaches its figures with 263 lines and 251 decision arms
  excluded. Nearly all are case arms of the weight generator's constant
  tables and two `if` arms that end in `return`, which Verilator 5.052
  never counts although they run, so those entries are not measured.
  Without exclusions the run gives 88.9% of lines and 74.7% of branches.
  Verilator measures procedural code and conditional operators only, so the
  rest of the continuous assignments is not measured, and the large-build
  top-level cases are not in the run.
- `make elab` reads the small and formal builds only. Without `flatten`,
  Yosys was still in its SystemVerilog frontend for the large build after
  ten minutes and 4.8 GB, and was stopped. The large build is linted by
  Verilator and slang, and Verilator's lint of it needed 6.9 GB.
- Between visits a key holds the rate of the queue's last visit, so the
  time-averaged rate behind the key of a queue with sparse arrivals is above
  the per-slot model, by a factor of up to 2.10 at k = 4 for one arrival in
  25 to 31 slots, up to 1.064 at k = 8, and less at the reset value k = 12
  (`doc/weights.rst`, measured by `make test-weight`).
- Engines already in flight keep granting an output that has just left
  service until they commit, and the pair is then dropped, so a disable can
  waste one match per engine.
