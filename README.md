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
            +-------------------- mv_input_tile (per input) -------------------+
 rx[i] ---->| mv_ingress -> mv_replicator -> mv_voq_mgr <-> mv_weight_gen      |
 xoff[i] <--| mv_admission (free list, counts)   mv_cell_buffer -> mv_cell_read |
            +-----------------------------------------------|-------------------+
                   ^ mv_group_table      voq_len, keys      | beats
                   |                          v              v
 APB <--> mv_csr --+                    mv_scheduler --> mv_crossbar
                                              ^              |
                                     credits  |              v
                                         mv_egress (per output) ----> tx[j]
```

## Builds

| build | ports | datapath | slot | buffer per input | groups | file list |
|---|---|---|---|---|---|---|
| large | 32 | 512 bits | 4 cycles | 2,048 cells | 4,096 | `rtl/large.f` |
| small | 8 | 256 bits | 8 cycles | 1,024 cells | 1,024 | `rtl/small.f` |
| formal | 4 | 256 bits | 8 cycles | 16 cells | 16 | `rtl/formal.f` (proofs only) |

The core clock is specified at 480 MHz.

## Use

The test command is:

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on every build, `make test`
runs the unit and top-level tests, and `make elab` has Yosys read every build
and check for latches, loops and undriven or multiply driven nets. `make
synth` synthesizes the scheduler at full size. The software register map is
in `sw/mv_regs.h` and the specification in `doc/interface.rst`.

## Features

## Measured results

## Known issues
