Mafra-VOQ interface specification
==================================

Mafra-VOQ is an input-queued cell switch core. Line cards send fixed 256-byte
cells on one AXI4-Stream receive port per input. Each input stores its cells
once in a shared buffer and queues a pointer to the cell on every output the
cell goes to. A scheduler matches inputs to outputs once per slot, and the
matched cells cross to per-output egress buffers, which transmit on one
AXI4-Stream port per output. An APB slave holds the configuration, the
multicast group table and the error records.

Everything in this document is seen at the ports of ``mv_switch``. It is the
reference from which the transaction-level model and the tests are written.

Builds
------

One RTL source serves every build. The build is chosen by a define in the
file list (``rtl/large.f``, ``rtl/small.f``, ``rtl/formal.f``).

.. list-table::
   :header-rows: 1

   * - parameter
     - large
     - small
     - formal
   * - ports N (inputs and outputs)
     - 32
     - 8
     - 4
   * - data width W (bits)
     - 512
     - 256
     - 256
   * - beats per cell, S (cycles per slot)
     - 4
     - 8
     - 8
   * - cells of buffer per input, C
     - 2,048
     - 1,024
     - 16
   * - multicast groups, G
     - 4,096
     - 1,024
     - 16
   * - egress buffer per output (cells), E
     - 64
     - 64
     - 8
   * - scheduling engines in flight, L
     - 5
     - 3
     - 3

The core runs on one clock, specified at 480 MHz. The large build then
carries 245.76 Gb/s per port and the small build 122.88 Gb/s per port. The
formal build is used by the proofs and does not ship.

Ports
-----

Vector ports are packed, with port ``i`` in slice ``[i]``. A byte lane ``k``
of a beat is ``tdata[8k+7:8k]``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - core clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``rx_tvalid``
     - in
     - N
     - receive beat valid, per input
   * - ``rx_tready``
     - out
     - N
     - receive beat accepted, per input
   * - ``rx_tdata``
     - in
     - N x W
     - receive beat data
   * - ``rx_tkeep``
     - in
     - N x W/8
     - receive byte qualifiers, must be all ones
   * - ``rx_tlast``
     - in
     - N
     - last beat of a cell
   * - ``rx_tuser``
     - in
     - N
     - line error on this beat
   * - ``xoff``
     - out
     - N x 8
     - pause request per input and class, level
   * - ``tx_tvalid``
     - out
     - N
     - transmit beat valid, per output
   * - ``tx_tready``
     - in
     - N
     - transmit beat accepted
   * - ``tx_tdata``
     - out
     - N x W
     - transmit beat data
   * - ``tx_tkeep``
     - out
     - N x W/8
     - always all ones while ``tx_tvalid`` is high
   * - ``tx_tlast``
     - out
     - N
     - last beat of a cell
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control
   * - ``paddr``
     - in
     - 12
     - APB byte address, 32-bit aligned
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB transfer complete
   * - ``pslverr``
     - out
     - 1
     - APB error, valid with ``pready``
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

Slots
-----

A slot is S cycles, the time one cell takes on a W-bit datapath. A slot
counter starts at the first cycle after reset. In each slot each output takes
at most one cell from the crossbar, and each input sends at most one
distinct cell, which may go to several outputs at once.

Cell format
-----------

A cell is exactly S beats, 16 header bytes followed by 240 payload bytes. The
header is bytes 0 to 15 of the first beat.

.. list-table::
   :header-rows: 1

   * - byte
     - bits
     - field
   * - 0
     - 2:0
     - class, 0 to 7
   * - 0
     - 3
     - multicast: 1 when the destination is a group
   * - 0
     - 7:4
     - reserved, zero
   * - 1
     - 7:0
     - destination bits 7:0
   * - 2
     - 3:0
     - destination bits 11:8
   * - 2
     - 7:4
     - reserved, zero
   * - 3
     - 7:0
     - payload length in bytes, 1 to 240
   * - 4, 5
     - 15:0
     - flow hash, byte 4 low, carried unchanged
   * - 6 to 13
     -
     - reserved, zero
   * - 14
     - 7:0
     - header check bits 15:8
   * - 15
     - 7:0
     - header check bits 7:0

The header check is CRC-16 with polynomial 0x1021, initial value 0xFFFF, no
reflection and no final XOR, computed over bytes 0 to 13 in order, each byte
most significant bit first. The check value of the ASCII string "123456789"
is 0x29B1. A unicast class-5 cell to output 3 with 240 payload bytes and flow
hash 0x1234 has bytes 0 to 5 equal to 05 03 00 F0 34 12, and its check bytes
are 0x47 and 0x04.

The payload length is used only for deficit accounting at the egress. Every
cell carries all 256 bytes, and every byte is transmitted unchanged.

Receive
-------

A cell on a receive port is the run of accepted beats from the first beat
after reset or after a beat with ``rx_tlast`` up to and including the next
beat with ``rx_tlast``. A beat is accepted in a cycle with ``rx_tvalid`` and
``rx_tready`` both high. Gaps of any length may occur between beats.

``rx_tready`` is high except in these cases:

* while ``rst_n`` is low, and after reset until the group-table sweep ends
  (G cycles plus at most 4);
* for the first beat of a cell, until S cycles have passed since the first
  beat of the previous cell was accepted. A cell that ends early therefore
  never lets two cells start in one slot.

The port never stalls inside a cell. Beats of a cell that is discarded or
dropped are accepted and thrown away.

Header checks and malformed cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cell is malformed when any of these holds:

.. list-table::
   :header-rows: 1

   * - kind
     - condition
   * - header check
     - bytes 14 and 15 differ from the CRC-16 of bytes 0 to 13
   * - reserved field
     - any reserved bit of the header is one
   * - destination range
     - a unicast destination of N or more, or a group of G or more
   * - payload length
     - the payload length is 0 or above 240
   * - byte qualifier
     - ``rx_tkeep`` is not all ones on any beat
   * - line error
     - ``rx_tuser`` is high on any beat
   * - early end
     - ``rx_tlast`` on a beat before beat S-1
   * - late end
     - beat S-1 without ``rx_tlast``; every beat up to and including the next
       ``rx_tlast`` belongs to the malformed cell

A malformed cell is discarded whole. It is not transmitted, takes no buffer
once it ends, counts as one malformed cell of its input and does not count as
an offered arrival. The next cell on the port is received normally.

Admission
~~~~~~~~~

A cell whose header passes the first four checks is offered to admission at
its first beat. Admission counts the buffer cells of each input by class, from
allocation until the cell's last copy leaves its queues. A multicast cell is
one cell whatever its fanout.

Each class c has a reserved minimum ``RESERVED_MIN[c]``. The shared pool of
an input is C minus the sum of the reserved minimums. A class's use above its
reserved minimum is its shared use. A cell of class c is admitted when the
buffer has a free cell and either the class is below its reserved minimum or
the sum of all classes' shared use is below the shared pool. Otherwise it is
dropped, and its beats are accepted and thrown away. A dropped cell counts as
dropped for its input and class and as an offered arrival for the rate
estimate of every queue it was headed to. A cell whose input is fenced after
a memory error is dropped in the same way. When the reserved minimums add up
to more than C, the shared pool is zero.

Dynamic thresholds, headroom and XOFF are specified under Flow control
and are not built yet. Until they are, ``xoff`` is held low.

Destinations
~~~~~~~~~~~~

A unicast cell's destination set is its output. A multicast cell's
destination set is the group bitmap held in the group table when its first
beat was accepted. The set is then masked by the outputs enabled in the slot
in which the cell is queued, one slot after its last beat. A cell whose
masked set is empty is dropped, counted as dropped and its buffer is
released. Otherwise the cell is queued once on every output in the set and
its buffer is released after the last copy has been served.

A group rewritten while cells for it are queued changes no queued cell. The
group table is shared by several inputs in turn, so the bitmap is read up to
S + 3 cycles after the first beat. A cell whose first beat is accepted fewer
than S + 4 cycles before the cycle in which a write to its group completes
may therefore see the old or the new bitmap. Earlier cells see the old one
and later cells the new one.

Queues and service
------------------

Every input keeps one queue per output and class. Cells of one input, output
and class leave in the order in which they arrived. No order is kept between
classes, outputs or inputs.

In each slot the scheduler matches inputs to outputs by weight. The weight of
a class queue grows with its length plus a decaying count of the cells
admission dropped for it, divided by the queue's offered arrival rate, so
inputs sharing an output are served in proportion to their offered load. A
queue whose head cell has waited longer than ``AGE_LIMIT`` slots wins over
every queue without such a cell. Within a matched input and output the class
served is chosen by the same order: age first, then tier, then normalised
length, then the lower class number.

A multicast cell served on one output is also sent, in the same slot, to
every other unmatched enabled output whose queue has the same cell at its
head, when that output's egress buffer has room. These outputs are given out
in a rotating input priority that advances by one input each slot.

A queued cell leaves its input no earlier than L slots after it was queued.
While its output transmits with ``tx_tready`` held high and carries less than
one cell per slot on average, every cell leaves within a bounded time.

Transmit
--------

Each output has an egress buffer of E cells. The scheduler never sends a cell
to an output whose buffer is full.

An output transmits whole cells of S beats with ``tx_tkeep`` all ones and
``tx_tlast`` on beat S-1. Once ``tx_tvalid`` is high it stays high, with data
unchanged, until ``tx_tready`` is sampled high. A port with ``tx_tready``
held high carries one beat per cycle, so cells leave back to back.

When several classes hold cells, the highest tier with a waiting cell is
served first. Classes of equal tier share the output by deficit round robin:
each class in turn adds its quantum ``DRR_QUANTUM[c]`` to its deficit and
sends head cells while their payload length fits in the deficit, subtracting
each one. A class whose queue empties loses its deficit. Classes are visited
in increasing class number, starting after the class served last.

Registers
---------

All registers are 32 bits. Unlisted addresses return ``pslverr`` and read as
zero. A write to a read-only register returns ``pslverr`` and changes
nothing. Every access completes with ``pready`` in the cycle after
``penable`` rises, except the group-table accesses noted below.

Configuration registers marked *shadow* are written to a shadow copy and read
back from it. Writing 1 to ``CTRL.APPLY`` copies every shadow register to the
active set in the next cycle in which a slot starts. ``CTRL.APPLY`` reads 1
until the copy is made. The active set is what the datapath uses. Reset sets
both copies to the reset values.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D56_5130
     - identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [7:0] N, [15:8] S, [31:16] C
   * - 0x008
     - ``BUILD2``
     - RO
     - build
     - [15:0] G, [23:16] E, [27:24] L
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] APPLY, write 1 to copy the shadows at the next slot start
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - [0] group-table sweep done, [1] apply pending
   * - 0x018
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] uncorrectable memory error, [1] corrected memory error
   * - 0x01C
     - ``INT_ENABLE``
     - RW
     - 0
     - enable per ``INT_STATUS`` bit
   * - 0x020
     - ``OUT_ENABLE``
     - shadow
     - all ones
     - [N-1:0] output enabled
   * - 0x024
     - ``CLASS_TIER``
     - shadow
     - tier c = c
     - [3c+2:3c] tier of class c, 7 highest
   * - 0x028
     - ``LOSSLESS``
     - shadow
     - 0
     - [7:0] class is lossless
   * - 0x02C
     - ``RATE_CFG``
     - shadow
     - 0x0040_0004
     - [3:0] rate time constant k, [31:16] rate floor
   * - 0x030
     - ``AGE_LIMIT``
     - shadow
     - 512
     - [15:0] head wait in slots that sets the age override
   * - 0x040 + 4c
     - ``RESERVED_MIN[c]``
     - shadow
     - C/64
     - [11:0] reserved cells of class c, per input
   * - 0x060 + 4c
     - ``DRR_QUANTUM[c]``
     - shadow
     - 256
     - [11:0] deficit round robin quantum of class c in bytes, a class
       with quantum 0 is never served
   * - 0x080
     - ``GROUP_INDEX``
     - RW
     - 0
     - [11:0] group addressed by ``GROUP_DATA``
   * - 0x084
     - ``GROUP_DATA``
     - RW
     - 
     - [N-1:0] port bitmap of group ``GROUP_INDEX``
   * - 0x090
     - ``FENCED``
     - RO
     - 0
     - [N-1:0] input fenced after an uncorrectable error
   * - 0x094
     - ``ECC_FIRST``
     - RO
     - 0
     - first uncorrectable error: [31] valid, [29:28] memory, [24:20]
       input, [15:0] address
   * - 0x098
     - ``ECC_CORRECTED``
     - RO
     - 0
     - corrected single-bit errors, saturating
   * - 0x09C
     - ``ERR_INJECT``
     - WO
     - 0
     - [0] flip two bits instead of one, [9:8] memory, [20:16] input
   * - 0x100 + 4i
     - ``BUF_USED[i]``
     - RO
     - 0
     - [15:0] buffer cells in use at input i

A write to ``GROUP_DATA`` stores the bitmap in every copy of the group table
in one cycle. A read of ``GROUP_DATA`` returns the stored bitmap. Both hold
``pready`` low until the group-table sweep has ended, and a read holds it low
for up to 8 more cycles. A group index of G or more addresses group index
modulo G. Bits of a bitmap at and above N are ignored and read as zero.

Memory numbers in ``ECC_FIRST`` and ``ERR_INJECT`` are 0 for the free list,
1 for the reference counts and 2 for the next pointers. A write to
``ERR_INJECT`` flips bit 0 (and bit 1 when [0] is set) of the next word
written to that memory of that input, after its check bits are computed.

``irq`` is high while any bit of ``INT_STATUS`` and the same bit of
``INT_ENABLE`` are both set.

Memory errors
-------------

The free list, reference counts and next pointers of every input carry
SECDED check bits. A single-bit error is corrected, counted in
``ECC_CORRECTED`` and sets ``INT_STATUS[1]``. A double-bit error sets
``INT_STATUS[0]``, records the first such error in ``ECC_FIRST`` and fences
its input until reset. A fenced input accepts and drops every cell, its
queues are no longer scheduled, and no buffer of it is freed again. Every
other input and every output go on as before. Cells of the fenced input that
were queued are never transmitted, except those already committed in the
slot the error was found. Recovery is by reset.

Flow control
------------

This section is not built yet. Each lossless class keeps a headroom reserved
outside the shared pool. A lossless class may take shared cells while its
shared use is below alpha times the free shared pool, with alpha a
programmable power of two. At that limit the class raises ``xoff`` for its
input and class, and a cell that arrives at or over the limit is charged to
the headroom. A lossless cell is dropped only when the headroom is full, and
such a drop raises an interrupt. ``xoff`` falls when the class's use is at
or below the larger of the limit minus the hysteresis and half the class's
reserved minimum. Every lossless class must have a reserved minimum of at
least one cell. A lossy class drops at its limit.

Output flush
------------

This section is not built yet. Until it is, cells queued for an output that
is disabled stay queued and leave once the output is enabled again.

Disabling an output takes effect at a slot boundary. No cell is scheduled to
it from that slot, and every input removes its queued copies for it, one per
slot, counting each as flushed. A cell whose last copy is flushed is freed.
A multicast cell served on other outputs in the same slot is freed exactly
once. The egress buffer discards its cells, except a cell whose first beat
has been presented on ``tx_tvalid``, which is sent whole. The flush is done
when every queue for the output is empty at every input that is not fenced
and nothing for it is in flight, not counting the cell still being sent. A
fenced input does not hold up the flush, and its queues for the output stay
out of service after the output is enabled again. Enabling an output whose
flush is not done is held pending until the flush is done.

Reset
-----

There is one clock domain with one synchronous reset, so a reset is always a
reset of the whole block. While ``rst_n`` is low, ``rx_tready``,
``tx_tvalid``, ``xoff``, ``pready`` and ``irq`` are low. Every cell held in
the block is lost, and a transmit in progress stops without its last beat.

After ``rst_n`` rises every buffer is free, every queue is empty and every
register holds its reset value. Register accesses other than to
``GROUP_DATA`` complete from the first cycle after reset. The group table is
cleared to empty bitmaps by a sweep of G cycles, during which
``rx_tready`` stays low and ``GROUP_DATA`` accesses wait.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - two writes to one shadow register before an apply
     - the later write is copied
   * - ``CTRL.APPLY`` written while an apply is pending
     - one copy is made
   * - a group write completing fewer than S + 4 cycles after a cell's first
       beat
     - either bitmap may be used for that cell
   * - an output disabled while a cell for it is being received
     - the output is masked when the cell is queued
   * - several inputs with equal weight for one output
     - the output's rotating pointer decides, so service alternates
   * - several unmatched outputs take one multicast cell
     - all of them are served in that slot
   * - a write to ``INT_STATUS`` in the cycle an event sets the same bit
     - the bit stays set
   * - a double-bit error on an input with a single-bit error in the same
       cycle
     - both are recorded
