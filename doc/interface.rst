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
     - last beat of a cell, sampled only in a cycle in which a beat is
       accepted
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
counter starts at the first cycle after reset, which follows the last rising
edge of ``clk`` at which ``rst_n`` is low. In each slot each output takes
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
     - 4
     - ECT: the cell's flow reacts to congestion marks
   * - 0
     - 5
     - CE: congestion experienced
   * - 0
     - 7:6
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
cell carries all 256 bytes, and every byte is transmitted unchanged, except
that a marked copy leaves with CE set and its check bytes changed to match
(Congestion marking). The ingress accepts ECT and CE in any combination.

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

The first four checks look at the header alone, and a cell that fails one of
them is never offered to admission. A cell that passes them is offered to
admission at its first beat and may take a buffer cell there. When such a cell
is then found malformed (byte qualifier, line error, early end or late end),
it is discarded, and it counts only as one malformed cell of its input. It
counts neither as accepted nor as dropped, whatever admission decided at its
first beat. This holds when the fault is on the first beat too.

The buffer cell of an admitted cell that is found malformed is released at
its last beat. Let t be the cycle in which its last beat is accepted and a
the cycle in which its first beat was accepted. The admission counts of its
input, and ``BUF_USED``, leave the cell out from cycle max(t + 3, a + 6)
on, unless the input is fenced before then (Memory errors). The second term is
the later one only when the last beat is accepted fewer than three cycles
after the first, which takes a cell that ends early. Which decisions see the
release is given under Admission.

Admission
~~~~~~~~~

A cell whose header passes the first four checks is offered to admission at
its first beat. Admission counts the buffer cells of each input by class, from
allocation until the cell's last copy leaves its queues. A multicast cell is
one cell whatever its fanout, and it is admitted or dropped whole.

For each input, ``use[c]`` is the number of buffer cells of class c and
``head[c]`` the part of it charged to the headroom of class c. The shared use
of class c is ``shared[c] = max(0, use[c] - head[c] - RESERVED_MIN[c])`` and
``S`` is the sum of the shared use of every class. The shared pool is

``P = max(0, C - sum of RESERVED_MIN[c] - sum of HEADROOM[c] over lossless c)``

and the free pool is ``F = max(0, P - S)``. The limit of class c is
``alpha[c] x F`` with ``alpha[c] = 2^(ALPHA[c] - 6)``, so alpha runs from
1/64 to 512. A cell of class c, offered while the buffer has a free cell and
the input is not fenced, is taken by the first rule that holds:

.. list-table::
   :header-rows: 1

   * - rule
     - condition
     - charge
   * - reserved
     - ``use[c] - head[c] < RESERVED_MIN[c]``
     - ``use[c]`` rises
   * - shared
     - ``64 x shared[c] < F x 2^ALPHA[c]``
     - ``use[c]`` rises
   * - headroom
     - class c is lossless and ``head[c] < HEADROOM[c]``
     - ``use[c]`` and ``head[c]`` rise
   * - drop
     - otherwise, or the buffer is full, or the input is fenced
     - none

When a cell of class c is freed, ``use[c]`` falls, and ``head[c]`` falls
with it while ``head[c]`` is above zero. A dropped cell's beats are accepted
and thrown away. It counts as dropped for its input and class and as an
offered arrival for the rate estimate of every queue it was headed to. A
lossless cell that is dropped also sets ``INT_STATUS[3]``.

The decision for a cell uses the counts left by every earlier cell of the
same input, because the first beats of two cells are at least S cycles apart.
An admitted cell that is found malformed (Header checks and malformed cells)
is left out of the counts from its release. The decision for a cell whose
first beat is accepted 4 or more cycles after the last beat of the malformed
cell, and 7 or more cycles after its first beat, uses counts without the
malformed cell. The decision for any other cell that follows the malformed
cell uses counts that still hold it.

The buffer has a free cell for a decision when fewer than C of its cells are
held. A cell is held from its admission until its buffer cell can be handed
out again, which comes after the cell has left the counts. The decision for
a cell is made two cycles after its first beat. A buffer cell freed from its
queues, or released because its destination set was empty, can be handed
out by a decision S or more cycles after the first cycle in which
``BUF_USED`` leaves it out. A discarded malformed cell can be handed out by
a decision S + 2 or more cycles after that cycle, which is the decision for
a cell whose first beat is accepted in cycle max(t + S + 3, a + S + 6) or
later, with t and a as in Header checks and malformed cells. These bounds
are exact when no other buffer cell of the input leaves the counts within
eight cycles before or after it. Otherwise each such cell can hold it back
by one more cycle. A decision made while C cells are held drops the cell.

A decision in the slot of an apply uses either the old or the new
configuration, each whole, and every decision from the next slot start uses
the new one. Changing ``HEADROOM``, ``ALPHA`` or ``LOSSLESS`` moves no cell
between charges, so ``head[c]`` only falls as cells are freed.

Destinations
~~~~~~~~~~~~

A unicast cell's destination set is its output. A multicast cell's
destination set is the group bitmap held in the group table when its first
beat was accepted. A cell is queued in the first slot that starts at least D
cycles after its last beat (D = 8 in the large build, 8 in the small build
and 8 in the formal build), and its destination set is masked by the outputs
enabled in that slot. A cell whose last beat is accepted in phase p of slot t
is therefore queued in slot t + 2 when p = 0 and in slot t + 3 otherwise in
the large build, and in slot t + 1 when p = 0 and in slot t + 2 otherwise in
the small build. A cell whose masked set is empty is dropped, counted as
dropped and its buffer is released. Otherwise the cell is queued once on
every output in the set and its buffer is released after the last copy has
been served.

A group rewritten while cells for it are queued changes no queued cell. The
group table is shared by several inputs in turn, so the bitmap is read up to
S + 3 cycles after the first beat. A cell whose first beat is accepted 1 to
S + 3 cycles before the cycle in which a write to its group completes may
therefore see the old or the new bitmap. Earlier cells see the old one
and later cells the new one. A cell whose first beat is accepted in the cycle
in which the write completes sees the new bitmap.

Queues and service
------------------

Every input keeps one queue per output and class. Cells of one input, output
and class leave in the order in which they arrived. No order is kept between
classes, outputs or inputs.

In each slot the scheduler matches inputs to outputs by weight. The weight of
a class queue grows with its length plus a decaying count of the cells
admission dropped for it, divided by the queue's offered arrival rate, so
inputs sharing an output are served in proportion to their offered load.
Every output and every input keeps a rotating pointer, which is 0 after
reset. Among equal weights an output grants the first input at or after its
pointer, wrapping to input 0, and an input accepts the first output at or
after its own pointer in the same way. In the first iteration of a matching,
an output whose grant is accepted moves its pointer to one past the input
that accepted, and an input that accepts moves its pointer to one past the
output it accepted. A grant that is not accepted moves no pointer. A
queue whose head cell has waited longer than ``AGE_LIMIT`` slots wins over
every queue without such a cell. Within a matched input and output the class
served is chosen by the same order: age first, then tier, then normalised
length, then the lower class number. The class of a cell sent in slot s is
chosen from the class weights as they stood in the commit cycle of slot s-1
(phase 2), before the cells of that commit left their queues, and among the
classes that still hold a cell after they left. A class of which that commit
sent a cell from the same input to the same output is ranked without its
age, because the next cell of that class has only just reached the head.

The age override counts for one grant of its head cell. A matching claims a
VOQ when one of its outputs grants that VOQ on its aged key, and it claims
only the VOQ that it grants. A VOQ that loses a grant keeps its age for the
next grant. Once a matching has claimed a VOQ, or holds it matched, the other
matchings rank that VOQ by tier and normalised length alone, both where an
output grants and where an input accepts, until the served cell's head
change has reached the key. The matching that claimed the VOQ accepts it by
age. The grants of two matchings can overlap in the scheduler pipeline, and
a grant that starts before the claim of the other is known still ranks the
VOQ by age, but its input then accepts that VOQ by tier and normalised
length alone. An aged head cell therefore takes one slot of its output, and
the cells behind it are served by weight.

A multicast cell served on one output is also sent, in the same slot, to
every other unmatched enabled output whose queue has the same cell at its
head, when that output's egress buffer has room. These outputs are given out
in a rotating input priority that advances by one input each slot. The
commit of slot t gives the first turn to input t mod N, then to the inputs
above it and round to input 0, with t counted from 0 in the first slot after
reset. An output
is not added for an input that another matching in flight holds matched to
that output. The cell then stays at the head of that queue and is sent to
that output by the commit of the other matching, in a later slot.

The age override is the starvation guard. A head cell whose wait at the head
of its queue passes ``AGE_LIMIT`` leaves its input no later than
``AGE_LIMIT`` + 80 slots after it reached the head of its queue. This holds
while its output is enabled, the egress buffer of the output has at least L
free cells, and no other queue of the same output or the same input has had
an aged head cell in the last 30 slots. An aged cell of a low tier can then
still wait in the egress buffer behind cells of higher tiers. A cell reaches
the head in the slot in which it is queued (see Destinations) when its queue
is empty in that slot, and otherwise in the slot in which the cell ahead of
it leaves.

A queued cell leaves its input no earlier than the slot after the one in
which it was queued. A cell whose queues held no cell of any class on every
output of its set when it was queued leaves no earlier than L slots after it
was queued. A scheduler grant reserves a queue of one input and output, not a
cell, so a grant made before the cell arrived can send it sooner when its
queue held a cell of another class.
No fixed bound is given for a cell behind the head of its queue. It waits
for every cell ahead of it, and the bound above holds for each of them only
while no other queue of the same output or input has an aged head cell, which
depends on the traffic of the other inputs.

``RATE_CFG`` sets the three terms of the weight. The offered arrival rate of
a class queue is an exponential average with a time constant of 2^k slots
(k in [3:0]). The normalised length is capped at the number of cells that
arrive at the queue's rate in 2^w slots (w in [8:4]). The rate floor
([31:16], in units of 2^-16 cells per slot) is the smallest rate that the
length is divided by, so a queue with no measured arrivals gets a finite
weight. The recurrences and the key format are given in the class-queue
weights document (``doc/weights.rst``).

Transmit
--------

Each output has an egress buffer of E cells. The scheduler never sends a cell
to an output whose buffer is full.

An output transmits whole cells of S beats with ``tx_tkeep`` all ones and
``tx_tlast`` on beat S-1. Once ``tx_tvalid`` is high it stays high, with data
unchanged, until ``tx_tready`` is sampled high. A port with ``tx_tready``
held high carries one beat per cycle.

When several classes hold cells, the highest tier with a waiting cell is
served first. Classes of equal tier share the output by deficit round robin:
each class in turn adds its quantum ``DRR_QUANTUM[c]`` to its deficit and
sends head cells while their payload length fits in the deficit, subtracting
each one. A class whose queue empties loses its deficit. Classes are visited
in increasing class number, starting after the class of the same tier
served last, so every tier keeps its own turn. After reset, and after a
flush of the output, the turns of every tier start at class 0. An apply of ``DRR_QUANTUM`` leaves every deficit as it stands. The
new quantum is added from the first turn that starts in the slot of the copy
or later, and the deficit left by a cell charged before the copy is kept.

The next cell is chosen from the cells that the egress buffer holds when it
is needed, and a cell is charged to its class when its first beat is
presented on ``tx_tvalid``. A cell whose first beat is on ``tx_tvalid``
keeps its place whatever arrives later. A cell waits in the egress buffer
from the cycle in which its last beat reaches the buffer until its first
beat is presented. The arrival lead is K = 3 cycles, and a cell whose last
beat reached the buffer in cycle t has waited for the lead from cycle t + K.

Cells leave back to back. Outside a flush, in the cycle after a last beat is
accepted, ``tx_tvalid`` is high whenever a waiting cell has waited for the
lead. This
holds while, in that cycle and the K - 1 cycles before it, the payload
length of every waiting cell of the highest waiting tier is at most the
``DRR_QUANTUM`` of its class. Smaller quanta can leave gaps of up to 15
cycles between cells.

A cell of a higher tier that has waited for the lead when the first beat of
a lower-tier cell is presented leaves before that cell. A cell presented in
the first cycle in which a copy of changed ``CLASS_TIER`` values is in
effect, or in either of the two cycles after it, may instead be ordered by
the tiers before the copy.

Congestion marking
------------------

A copy of a cell with ECT set can leave with CE set when it met congestion on
its way through the core. The core sets CE only on copies that have ECT set
and never clears it. Each copy of a multicast cell is marked on its own, so
the copies of one cell can leave with different CE bits. A copy is marked at
its input, when it leaves its queue, or at its output, when it is presented.
Marking changes no admission, scheduling or ordering decision. With
``MARK_ENABLE`` and ``EGRESS_MARK`` at their reset value of zero no copy is
marked and every byte leaves as it arrived.

Input-side mark
~~~~~~~~~~~~~~~

A copy of class c leaves its queue (i, j, c) in the dequeue cycle of the slot
whose commit sends it, and the mark is decided in that cycle. Let L be the
length of the queue in that cycle, counting the copy that leaves and every
copy queued in the same slot (Destinations), and take the active values of
class c: ``MIN = MARK_MIN[c]``, ``SPAN = min(MARK_SPAN[c], 12)``, ``PEXP =
MARK_PEXP[c]`` and ``B = min(SPAN + PEXP, 16)``. When ``MARK_ENABLE[c]`` is
set the copy is marked when any of these holds:

.. list-table::
   :header-rows: 1

   * - rule
     - condition
   * - above the ramp
     - ``L >= MIN + 2^SPAN``
   * - in the ramp
     - ``MIN <= L`` and ``L - MIN > r mod 2^B``, with r the random number of
       output j in this slot
   * - admission limit
     - class c of input i was at its admission limit in the cycle before the
       dequeue cycle

Inside the ramp a copy is therefore marked with probability ``(L - MIN) /
2^B``, which rises from 0 to nearly ``2^-PEXP`` across the 2^SPAN cells of
the ramp. A class whose ``MARK_ENABLE`` bit is clear is never marked at its
input.

A lossless class is at its admission limit while ``xoff[i][c]`` is high. A
lossy class is at its admission limit while ``use[c] - head[c] >=
RESERVED_MIN[c]`` and ``64 x shared[c] >= F x 2^ALPHA[c]`` (Admission), so
that its next cell would be dropped, judged on counts that hold every earlier
admission but may leave out the frees of the last three cycles. In the slot
of an apply the limit, and whether the class is lossless, may be judged on
the previous configuration, as for ``xoff`` (Flow control).

Every input has one random generator with a 521-bit state ``X``. Bit k of the
state after reset is bit (k mod 31) of 0x2B5C39E7. The state is the running
window of the sequence ``a(n + 521) = a(n + 32) xor a(n)``, so that bit k of
the state in slot s is ``a(521 x s + k)``, where slot 0 is the slot that
starts in the first cycle after reset. The state advances by 521 positions
at each slot start:

``X'[k] = X[k] xor X[k + 32]`` for k < 489, and ``X'[k] = X[k] xor X'[k -
489]`` for 489 <= k < 521.

The random number of output j in slot s is bits 16j + 15 to 16j of the state
in slot s, bit 16j the lowest. The polynomial x^521 + x^32 + 1 is primitive,
so the sequence repeats only after 2^521 - 1 positions. The numbers of one
output in two slots, and of two outputs in one slot, are sums of disjoint
sets of sequence positions and therefore independent to within the
sequence's own statistics. Every input starts from the same state. Two copies
of one output never leave in the same slot, so inputs that share an output
never draw the same number.

A copy leaves its queue no earlier than the bounds of Queues and service,
and its first beat is presented on ``tx_tvalid`` no
earlier than S + 4 cycles after its dequeue cycle.

Output-side mark
~~~~~~~~~~~~~~~~

An egress buffer holds a cell from the cycle after its last beat reaches the
buffer up to and including the cycle in which its last beat is accepted on
the transmit port, or in which it is discarded by a flush. A copy of class c
whose first beat is first presented on ``tx_tvalid`` in cycle p is marked at
its output when ``EGRESS_MARK`` is not zero and, in cycle p - 1, the buffer
held at least ``EGRESS_MARK`` cells whose class tier is at or above the tier
of class c, the copy itself included. The tiers and ``EGRESS_MARK`` are the
active values of cycle p - 1. A zero ``EGRESS_MARK`` turns the output-side
mark off, and a value above E never marks.

Header rewrite
~~~~~~~~~~~~~~

A copy marked at its input, at its output or at both leaves with CE set when
it arrived with ECT set and CE clear. Bit 5 of byte 0 is then set and the
check bytes are changed by XOR with 0x9DCF (byte 14 with 0x9D and byte 15
with 0xCF), which is the check of the same header with CE set. Over the
fixed 14 bytes a one-bit change changes the check by the check with zero
initial value of that change alone, so no check is recomputed. No other byte
changes. A marked copy that arrived with ECT clear or with CE already set
leaves unchanged. Each copy that leaves with CE set by the core counts once
in the marked counter of its output and class (Statistics) in the cycle in
which it counts as served.

Registers
---------

All registers are 32 bits. Unlisted addresses return ``pslverr`` and read as
zero. An address that is not a multiple of 4 is unlisted. A write to a
read-only register returns ``pslverr`` and changes nothing, and so does a
refused write (a zero ``DRR_QUANTUM``, or an apply or a ``LOSSLESS`` or
``RESERVED_MIN`` write refused under Flow control). Every access completes
with ``pready`` in the cycle after ``penable`` rises, except the group-table
accesses and ``STAT_LOW`` reads noted below. Bits outside the listed fields
read as zero and are ignored on writes. Except for ``STAT_LOW``
(Statistics), a read returns the value that the register holds in the cycle
in which ``penable`` rises. A read of a write-only register returns zero
without ``pslverr``.

Configuration registers marked *shadow* are written to a shadow copy and read
back from it. A field whose value takes effect clipped reads back as
written, and only the active set holds the clipped value. Writing 1 to ``CTRL.APPLY`` copies every shadow register to the
active set in the first cycle after the write completes in which a slot
starts. A write of 1 while an apply is pending makes no second copy, also
when its ``pready`` falls in the slot-start cycle of that copy.
``CTRL.APPLY`` and ``STATUS[1]`` read 1 until the copy is made, and
0 in a read whose ``penable`` rises in the slot-start cycle of the copy or
later. The active set is what
the datapath uses. Reset sets both copies to the reset values.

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
     - [0] APPLY, write 1 to copy the shadows at the next slot start, reads
       1 while the copy is pending, [1] STAT_CLEAR, write 1 to clear every
       statistics counter, reads 1 until the clear is done
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - [0] group-table sweep done, [1] apply pending, [2] a flush is
       running, [3] counter clear running
   * - 0x018
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] uncorrectable memory error, [1] corrected memory error, [2]
       malformed cell, [3] lossless cell dropped, [4] flush done
   * - 0x01C
     - ``INT_ENABLE``
     - RW
     - 0
     - [4:0] enable per ``INT_STATUS`` bit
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
     - 0x0040_008C
     - [3:0] rate time constant k, [8:4] normalised-length ceiling
       exponent w, [31:16] rate floor
   * - 0x030
     - ``AGE_LIMIT``
     - shadow
     - 512
     - [15:0] head wait in slots that sets the age override
   * - 0x034
     - ``XON_HYST``
     - shadow
     - 8
     - [11:0] hysteresis of the XON point in cells, a value above 2C - 1
       takes effect as 2C - 1
   * - 0x038
     - ``ALPHA``
     - shadow
     - 0x6666_6666
     - [4c+3:4c] ALPHA[c], the dynamic-threshold factor of class c is
       2^(ALPHA[c] - 6)
   * - 0x040 + 4c
     - ``RESERVED_MIN[c]``
     - shadow
     - C/64
     - [11:0] reserved cells of class c, per input, a value above 2C - 1
       takes effect as 2C - 1
   * - 0x060 + 4c
     - ``DRR_QUANTUM[c]``
     - shadow
     - 256
     - [11:0] deficit round robin quantum of class c in bytes, a write of
       0 is refused with ``pslverr`` and changes nothing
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
     - corrected single-bit errors, saturating at 0xFFFF_FFFF, kept by
       ``STAT_CLEAR``
   * - 0x09C
     - ``ERR_INJECT``
     - WO
     - 0
     - [0] flip two bits instead of one, [9:8] memory, [20:16] input, reads
       as zero
   * - 0x0A0 + 4c
     - ``HEADROOM[c]``
     - shadow
     - C/64
     - [11:0] headroom cells of class c, per input, used while the class is
       lossless, a value above 2C - 1 takes effect as 2C - 1
   * - 0x0C0
     - ``OUT_ACTIVE``
     - RO
     - all ones
     - [N-1:0] output in service
   * - 0x0C4
     - ``FLUSH_BUSY``
     - RO
     - 0
     - [N-1:0] output being flushed
   * - 0x0D0
     - ``STAT_SELECT``
     - RW
     - 0
     - [3:0] counter set, [12:8] port, [18:16] class or memory
   * - 0x0D4
     - ``STAT_LOW``
     - RO
     - 0
     - bits 31:0 of the selected counter, latches bits 47:32
   * - 0x0D8
     - ``STAT_HIGH``
     - RO
     - 0
     - [15:0] bits 47:32 latched by the last ``STAT_LOW`` read
   * - 0x0E0
     - ``MARK_ENABLE``
     - shadow
     - 0
     - [7:0] class c is marked at its input
   * - 0x0E4
     - ``EGRESS_MARK``
     - shadow
     - 0
     - [6:0] held cells of the copy's tier or above at which the egress
       marks, 0 off
   * - 0x180 + 4c
     - ``MARK_CFG[c]``
     - shadow
     - 0x0004_0010
     - [11:0] ``MARK_MIN[c]`` in cells, a value above 2C - 1 takes effect
       as 2C - 1, [19:16] ``MARK_SPAN[c]``, a value above 12 takes effect as
       12, [27:24] ``MARK_PEXP[c]``
   * - 0x100 + 4i
     - ``BUF_USED[i]``
     - RO
     - 0
     - [15:0] buffer cells in use at input i in the cycle in which
       ``penable`` rises, counting an admitted cell from the third cycle
       after its first beat. An admitted cell found malformed is no longer
       counted from the third cycle after its last beat, or from the sixth
       cycle after its first beat when that is later

A write to ``GROUP_DATA`` stores the bitmap in every copy of the group table
in one cycle. A read of ``GROUP_DATA`` returns the stored bitmap. Both hold
``pready`` low until the group-table sweep has ended, and a read holds it low
for up to 8 more cycles. A group index of G or more addresses group index
modulo G. Bits of a bitmap at and above N are ignored and read as zero.

Memory numbers in ``ECC_FIRST`` and ``ERR_INJECT`` are 0 for the free list,
1 for the reference counts and 2 for the next pointers. A write to
``ERR_INJECT`` flips bit 0 (and bit 1 when [0] is set) of the next word
written to that memory of that input, after its check bits are computed.
Each memory of each input holds one pending flip. A second write to the same
memory and input before the flip is used leaves one flip, with [0] of the
later write. A write naming memory 3 or an input of N or more completes
without ``pslverr`` and flips nothing. When one enqueue writes next pointers
for several outputs, the flip goes to the word of the lowest-numbered of
them. A flipped word that is not read before it is written again is never
found.

A free-list word is written when a cell is freed and read when its pointer
is handed out again, which happens only after every one of the C pointers has
been handed out once since reset. A reference count is written when its cell
is queued and at every decrement, and read at the next decrement, which
writes it back corrected. A next pointer is written when a cell is queued
on an output whose queue of its class already holds two or more cells, and
read when a copy leaves that queue while it holds four or more cells.

``irq`` is high in exactly the cycles in which some bit is set in both
``INT_STATUS`` and ``INT_ENABLE``. It has no lag behind either register, so
after a write to ``INT_STATUS`` or ``INT_ENABLE`` it takes its new level in
the cycle in which ``pready`` is high. Each bit of ``INT_STATUS`` is set in
the cycle given below and stays set until a write of 1 clears it.

.. list-table::
   :header-rows: 1

   * - bit
     - set by
     - first cycle in which the bit reads 1
   * - 0
     - a double-bit error
     - one cycle after bit 1 would be set by a single-bit error in the same
       word (Memory errors)
   * - 1
     - a single-bit error
     - the fourth cycle after the first beat of the cell that takes a
       free-list word, and for a reference count or next pointer read at
       service no later than the cycle in which the first beat of the served
       copy is presented on ``tx_tvalid``
   * - 2
     - a malformed cell
     - the ninth cycle after its last beat, or after the cycle S-1 cycles
       after its first beat when that is later
   * - 3
     - a lossless cell refused at admission, also at a fenced input
     - the fifth cycle after the cell's first beat
   * - 4
     - a completed flush
     - the cycle after ``FLUSH_BUSY[j]`` falls, which is the third cycle of
       the slot at whose start the flush is done

A lossless cell dropped because its destination set is empty does not set
``INT_STATUS[3]``. The bit is set by the refusal at admission, so a refused
lossless cell that is later found malformed, and counts only as malformed,
sets it too.

Memory errors
-------------

The free list, reference counts and next pointers of every input carry
SECDED check bits. A single-bit error is corrected, counted in
``ECC_CORRECTED`` and in its statistics counter, and sets ``INT_STATUS[1]``.
Every corrected word counts once, also when several are read in one cycle,
and a word is never read twice without being written in between, so each
corrupted word counts once. A double-bit error sets
``INT_STATUS[0]``, records the first such error in ``ECC_FIRST`` and fences
its input until reset. The cell whose allocation reads a free-list word with
a double-bit error is dropped and counts as dropped, and a lossless one sets
``INT_STATUS[3]``. A fenced input accepts and drops every cell, its
queues are no longer scheduled, and no buffer of it is freed again. It holds
``xoff`` high for its lossless classes (Flow control). Every
other input and every output go on as before. Cells of the fenced input that
were queued are never transmitted, except those already committed in the
slot the error was found. Recovery is by reset.

Two errors are found in the same cycle when, as single-bit errors, both
would set ``INT_STATUS[1]`` in the same cycle.

When double-bit errors are found in the same cycle at several inputs,
``ECC_FIRST`` records the one at the lowest-numbered input, and ``FENCED``
shows every one of them. When several memories of one input find
double-bit errors in the same cycle, ``ECC_FIRST`` records the free list
ahead of the reference count ahead of the next pointer, and the
uncorrectable counter of each of those memories counts one. The address
field of ``ECC_FIRST`` depends on the memory:

.. list-table::
   :header-rows: 1

   * - memory
     - address field
   * - 0, free list
     - position of the word in the input's free list, which is the number of
       cells freed at the input before the cell whose pointer the word holds,
       modulo C
   * - 1, reference counts
     - pointer of the cell whose count was read
   * - 2, next pointers
     - pointer of the cell whose link to the next cell was read, which is the
       cell that became the head of its queue

A cell pointer is the cell's place in the buffer. After reset admission hands
out pointers 0 to C - 1 in order and then reuses them in the order in which
cells were freed.

``ECC_CORRECTED`` counts a corrected word from the second cycle after the
cycle in which the word sets ``INT_STATUS[1]`` (Registers), so a read whose
``penable`` rises in that cycle or later includes it. For a free-list word
taken by a cell whose first beat was accepted in cycle t, that is cycle t + 6.
``INT_STATUS[0]``, ``FENCED`` and ``ECC_FIRST`` show a double-bit error in the
cycle after the one in which ``INT_STATUS[1]`` would show a single-bit error
in the same word, which is cycle t + 5 for that free-list word.

Flow control
------------

A class marked in ``LOSSLESS`` is paused instead of dropped. Input i raises
``xoff[i][c]`` when lossless class c reaches its limit, that is when
``use[c] - head[c] >= RESERVED_MIN[c]`` and ``64 x shared[c] >= F x
2^ALPHA[c]``, so that the next cell of the class would be charged to the
headroom. ``xoff[i][c]`` falls when ``use[c]`` is at or below

``max(RESERVED_MIN[c] + floor(F x 2^ALPHA[c] / 64) - XON_HYST, floor(RESERVED_MIN[c] / 2))``

and ``head[c]`` is zero, and stays low until the limit is reached again.
When both conditions hold at once, the limit wins and ``xoff`` stays high.
The second term keeps a drained class from staying paused when the free pool
is empty. The headroom condition makes every pause start with the whole
headroom of the class free. Without it, a rising free pool could lower
``xoff`` while cells from the last pause were still charged to the headroom,
and the cells in flight after the next rise could find it short. ``xoff``
is low for every lossy class.

An admission of any class that brings lossless class c to its limit raises
``xoff[i][c]`` in the cycle after its decision, which is the third cycle
after the cell's first beat. The limit is judged here on counts that hold
every earlier admission but may leave out the frees of the last three
cycles, so a pause can start while a cell freed in those cycles keeps the
class just below its limit. Such a pause ends by the XON rule above. In the
slot of an apply the limit may be judged on the previous configuration, as
the decision may. ``xoff`` follows a free within two slots.

On an input that is not fenced, an apply that clears ``LOSSLESS[c]`` lowers
``xoff[i][c]`` in the fourth cycle (phase 3) of the slot that starts with the
copy. An apply that sets ``LOSSLESS[c]`` while class c is at its limit under
the new configuration raises ``xoff[i][c]`` in the same cycle, without
waiting for an admission. Any other apply re-judges the limit and the XON
rule of every lossless class with the new configuration from phase 3 of the
slot that starts with the copy, without waiting for an admission or a free.

A line card must stop starting cells of a paused class within the reaction
time that its headroom covers. Let R be the number of cycles from the first
cycle in which ``xoff[i][c]`` is high to the last cycle in which the line
card may still start a cell of class c, and h = ``HEADROOM[c]``. Cells start
at least S cycles apart, so at most ``floor((R + 3) / S)`` cells start after
the cell whose admission reached the limit and before the line card stops.
The headroom therefore covers

``R <= (h + 1) x S - 4``

cycles. A line card that reacts within h slots (R = h x S - 1) is covered in
every build.

Cells that arrive while ``xoff`` is high are admitted by the rules above, so
they take the shared pool while it has room and the headroom after that. A
lossless cell is lost only when the headroom of its class is full, which sets
``INT_STATUS[3]``. A multicast lossless cell that arrives while its class is
paused takes one headroom cell and is queued on every output of its set.

While input i is fenced (Memory errors), ``xoff[i][c]`` is high for every
class c that is lossless in the active set and low for every other class,
whatever the counts. A fenced input drops every cell and frees none, so its
counts would otherwise hold ``xoff`` wherever the fence found it. ``xoff[i]``
shows the lossless marks from the first cycle in which ``FENCED[i]`` is set
until reset. After an apply that changes ``LOSSLESS`` while the input is
fenced, each bit holds its old or its new mark until the last cycle of the
slot that starts with the copy, and the new mark from that cycle on.

A write of 1 to ``CTRL.APPLY`` is refused with ``pslverr``, and no copy is
made, while the shadow ``LOSSLESS`` marks a class whose shadow
``RESERVED_MIN`` is zero. While an apply is pending (``STATUS[1]`` is set in
the cycle in which the access phase begins), a write to ``LOSSLESS`` or
``RESERVED_MIN[c]`` that would leave a class marked lossless with a zero
reserved minimum in the shadow set is refused with ``pslverr`` and changes
nothing. ``STATUS[1]`` is clear in the slot-start cycle of the copy, so such
a write whose ``penable`` rises in that cycle is accepted and left for the
next apply. The same write is accepted when no apply is pending, and every
apply is then refused until the rule holds again. A lossless class without a
reserved minimum never reaches the active set.

Output flush
------------

An output is in service while it is enabled in ``OUT_ENABLE`` and no flush
of it is running. ``OUT_ACTIVE`` shows the outputs in service and
``FLUSH_BUSY`` the outputs being flushed.

An apply that clears ``OUT_ENABLE[j]`` takes output j out of service at the
slot start at which the copy is made, and starts its flush there.
``OUT_ACTIVE[j]`` reads 0 from that slot-start cycle, and ``FLUSH_BUSY[j]``
reads 1 from the cycle after it. From that slot no cell is queued for output j (the destination set of every later
enqueue is masked), no cell is scheduled to it, and matchings in flight drop
it. Every input that is not fenced removes its queued copies for the output
from the heads of its queues, at least one copy per slot for all outputs
being flushed together, and counts each as flushed for its input and class.
A cell whose last copy is removed is freed. A cell whose copy is flushed in
the same slot as another copy is served is freed exactly once, and a cell
that still has copies queued for other outputs stays in the buffer.

The egress buffer of the output discards every cell it holds and every cell
that reaches it during the flush, counting each as discarded for its output
and class. A cell first presented on ``tx_tvalid`` in the slot-start cycle
of the copy or earlier is sent whole and counted as served, and no cell is
first presented after that cycle until the output returns to service. The
flush does not wait for the cell being sent, so a port that holds
``tx_tready`` low does not hold up the flush.

The flush is done at the first slot start, at least 4 slots after it began, at
which every input that is not fenced holds no copy for the output and the
egress buffer holds no cell other than the one being sent. ``FLUSH_BUSY[j]``
then falls, and ``OUT_ACTIVE[j]`` rises for an output that returns to service,
in the second cycle of that slot, and ``INT_STATUS[4]`` is set in the third. A
fenced input does not hold up the flush. Its copies for the output are counted
as flushed when the flush starts, or when the fence rises if that is later in
the flush, its buffers are not freed, and its queues stay out of service.

An apply that sets ``OUT_ENABLE[j]`` while the flush of output j runs is held
pending, and the output returns to service at the slot start at which the
flush is done. Otherwise it returns at the slot start of the apply. An apply
that clears ``OUT_ENABLE[j]`` again before that flush is done cancels the held
enable. The running flush then ends once, with one ``INT_STATUS[4]``, no
second flush starts, and output j stays out of service. The first cell sent
after the return starts on a new cell boundary, after any cell that was being
sent.

Statistics
----------

Counters are 48 bits, wrap at 2^48, and are reached through ``STAT_SELECT``,
``STAT_LOW`` and ``STAT_HIGH``. A read of ``STAT_LOW`` returns bits 31:0 of
the selected counter and latches bits 47:32 into ``STAT_HIGH``, so the two
reads form one value. A read of ``STAT_LOW`` holds ``pready`` low for at most
64 cycles. It returns every event that happened at least 16 slots before it,
and may include later events up to its ``pready``.
Writing 1 to ``CTRL.STAT_CLEAR`` sets every counter to zero. It reads 1 until
the clear is done, at most 72 cycles after the write, and events during the
clear may or may not be counted. The clear covers every set, 6 to 8 included,
but not ``ECC_CORRECTED``, ``ECC_FIRST``, ``FENCED`` or the upper half held in
``STAT_HIGH``. A write of 1 while a clear runs is accepted and either joins
that clear or starts another one after it, and ``STAT_CLEAR`` reads 1 until
every counter has been cleared after the later write, at most 72 cycles after
it. A ``STAT_LOW`` read while a clear runs returns either the count before the
clear or a count that the clear restarted from zero, and ``STAT_HIGH`` latches
the upper half of the same value. Counters are not cleared by a read. Reset
sets every counter to zero without showing a clear in ``CTRL`` or ``STATUS``.

.. list-table::
   :header-rows: 1

   * - set
     - counter
     - port field
     - class field
     - counts
   * - 0
     - accepted
     - input
     - class
     - cells queued on at least one output
   * - 1
     - dropped
     - input
     - class
     - well-formed cells dropped at admission, at a fenced input, or with an
       empty destination set
   * - 2
     - flushed
     - input
     - class
     - copies removed by an output flush, and copies of a fenced input for a
       flushed output
   * - 3
     - malformed
     - input
     - ignored
     - malformed cells of every kind
   * - 4
     - served
     - output
     - class
     - cells whose last beat was sent
   * - 5
     - discarded
     - output
     - class
     - cells discarded by the egress buffer during a flush
   * - 6
     - corrected
     - input
     - memory
     - single-bit errors corrected
   * - 7
     - uncorrectable
     - input
     - memory
     - double-bit errors found, one for each memory that finds one in a cycle
   * - 8
     - marked
     - output
     - class
     - cells sent with CE set by the core

Every event is counted, whatever the load. Every cell received counts exactly
once, as accepted, as dropped or as malformed (Receive). A set number above
8, a port of N or more or a memory above 2 reads as zero.

Reset
-----

There is one clock domain with one synchronous reset, so a reset is always a
reset of the whole block. While ``rst_n`` is low, ``rx_tready``,
``tx_tvalid``, ``xoff`` and ``pready`` are low. ``irq`` comes from a flop,
so it is low from the first rising edge of ``clk`` at which ``rst_n`` is low. Every cell held in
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
   * - ``CTRL.APPLY`` written while an apply is pending, also with ``pready``
       in the slot-start cycle of its copy
     - one copy is made
   * - a shadow write while an apply is pending
     - copied by that apply if ``pready`` comes before the slot start of the
       copy, otherwise left for the next apply, and a ``LOSSLESS`` or
       ``RESERVED_MIN`` write that would leave a lossless class without a
       reserved minimum is refused
   * - a shadow write whose ``pready`` is in the slot-start cycle of the copy
     - left for the next apply, and refused as above, because the apply is
       still pending while ``penable`` is high
   * - a group write completing 1 to S + 3 cycles after a cell's first beat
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
   * - double-bit errors at several inputs in one cycle
     - ``ECC_FIRST`` records the lowest-numbered input, and every one is
       fenced
   * - double-bit errors in several memories of one input in one cycle
     - ``ECC_FIRST`` records the free list ahead of the reference counts
       ahead of the next pointers, and the uncorrectable counter of every
       one of those memories counts one
   * - a second ``ERR_INJECT`` write to one memory and input before its flip
       is used
     - one flip is made, with [0] of the later write
   * - a service and a flush removal of copies of one cell in the same slot
     - both count, and the cell is freed exactly once
   * - an apply that enables an output whose flush runs
     - the enable is held until the flush is done
   * - flushes of several outputs at one input
     - they share the walk, at least one copy per slot in all
   * - a fence that rises during a flush
     - the input's remaining copies for the output count as flushed then
   * - the conditions for ``xoff`` to rise and to fall in the same cycle
     - ``xoff`` stays high
   * - a fence on an input with a lossless class paused or not paused
     - ``xoff`` of the input shows the active lossless marks until reset
   * - an apply that changes ``LOSSLESS`` while an input is fenced
     - ``xoff`` of the input takes the new marks by the last cycle of the
       slot of the copy
   * - a ``STAT_LOW`` read while counters are being updated
     - every event at least 16 slots old is included, and later events up
       to ``pready`` may be
   * - events during a ``STAT_CLEAR``
     - they may or may not be counted
   * - ``STAT_CLEAR`` written while a clear runs
     - the counters are cleared after the later write, within 72 cycles of
       it
   * - an apply that disables an output whose enable is held by a flush
     - the held enable is cancelled and the flush ends once
   * - a higher-tier cell reaching the egress buffer while a lower-tier cell
       is about to be presented
     - the higher-tier cell leaves first if it has waited for the arrival
       lead K when the lower-tier cell would be presented, otherwise either
       may leave first, and in both cases the cells leave back to back
   * - an apply that changes ``CLASS_TIER`` while a cell is about to be
       presented
     - a cell presented in the first cycle of the new tiers or in the two
       cycles after it may be ordered by the old tiers
   * - an apply of ``MARK_ENABLE`` or ``MARK_CFG`` while copies leave their
       queues
     - a copy that leaves in the slot of the copy or later is judged by the
       new values, an earlier one by the old values
   * - a copy marked at both its input and its output
     - CE is set once and the copy counts once as marked
   * - copies of one multicast cell leaving one input in one slot
     - each copy is judged on its own queue length and on the random number
       of its own output
   * - a copy marked at its input and discarded by a flush at its egress
     - nothing is sent and nothing counts as marked
