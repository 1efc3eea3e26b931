Class-queue weights
===================

Each input has a weight generator that turns the events of its class queues
into the 19-bit class keys used for class choice and the VOQ keys used for
scheduling. A class queue (output j, class c) keeps an offered-rate estimate,
a drop backlog, a head-wait timestamp and an age override. The generator has
ceil(N/8) lanes, and each lane owns up to 8 outputs by 8 classes, so E = 64
queues per lane (E = 32 in the formal build). A lane visits one queue per
cycle. Phase 0 of every slot is kept for a refresh visit that steps through
the lane's queues in order, and the other S-1 cycles visit queues with
pending events in rotating order. The refresh visit does not move the
rotating position, and the rotation continues from the last queue visited
in those S-1 cycles.

A visit is in flight from the cycle after it through its state write, eight
cycles after it. The refresh, the rotation and phase 1 all pass over a queue
in flight. The rotation takes such a queue on its next round and the refresh
in its next period, so a queue is never read before its last write.

In phase 1 a queue with a waiting head change is visited ahead of the
rotation. A head change waits from the cycle after it reaches the lane until
its queue is visited, or until a visit of the queue that is in flight
samples the class length, because that visit already sees the new length.
Phase 1 goes to the queue whose head change has waited since the earliest
slot, and among the queues of that slot to the first at or after the
rotating position. The rotating position does not move. Without this the
key of a served queue can be a whole event lag old, and the input keeps
winning grants on it for that long. Taking the oldest head change first
keeps a queue behind the rotating position from being passed over by later
head changes ahead of it.

The phase 1 choice is formed in phase 0 and registered. In phase 0 only the
refresh visits, so the queues that will be waiting and not in flight in
phase 1 are known without the visit search, and the slot of each waiting
head change is kept in six bits per queue.

Events
------

Events are counted per queue in flops and folded in at the next visit.

.. list-table::
   :header-rows: 1

   * - event
     - source
     - effect
   * - arrival
     - ``arrival.valid`` with the output in ``arrival.bitmap`` and class
       ``arrival.cls``
     - adds one to the pending-arrival count p
   * - drop
     - an arrival with ``arrival.dropped`` set
     - adds one to p and to the pending-drop count q
   * - head change
     - ``weight.head_change[j][c]``
     - records the low six bits of the slot count and restarts the head wait

Both counts are 6 bits and saturate, which the lag bound below never lets
happen. A queue with a nonzero count or a recorded head change is visited
before any queue without events. A visit takes every event that reaches the
lane up to and including its own cycle. The replicator reports arrivals only
in ``PhEnqueue``, so a visit in that cycle takes the arrivals of its slot.

Rate and drop backlog
---------------------

The estimates follow the per-slot recurrences

.. math::

   r_t = r_{t-1} + (a_t - r_{t-1})\,2^{-k}, \qquad
   b_t = b_{t-1}\,(1 - 2^{-k}) + d_t

where a_t is 1 when the queue had an offered arrival (admitted or dropped)
in slot t, d_t is 1 when that arrival was dropped at admission, and k is
``RATE_CFG[3:0]``. Arrivals are dated by the slot in which the replicator
reports them.

A visit brings the queue from its stored slot to the effective slot e, the
last slot whose arrivals the visit has taken. It is the current slot count
in ``PhEnqueue`` and the phases after it, and the count minus one in phase 0,
before the slot's arrivals. A pending arrival is therefore never later than
e. With n = e - stamp slots since the last visit,
f the slot of the first of the p pending arrivals and m = e - f + 1 the
span of those arrivals,

.. math::

   D = (1 - 2^{-k})^n, \qquad
   T = \begin{cases}
       2^{-k}\,(1 - 2^{-k})^{m-1} & p = 1 \\
       \left(1 - (1 - 2^{-k})^m\right) / m & p \ge 2
       \end{cases}

   r \leftarrow r\,D + p\,T, \qquad b \leftarrow b\,D + q\,T\,2^{k}

and the stamp becomes e. For k = 0, D is 0 for every n of 1 or more. The
result equals the recurrences exactly for a single arrival, and for several
arrivals when they were spread evenly over their span. Spreading them over
the whole interval instead would place an arrival that was visited
promptly in the middle of a long interval, and the next refresh would then
decay the rate below the model. The slot f is kept per queue as the low six
bits of the slot count, which is unambiguous because a queue with a pending
arrival is visited within the event lag. The backlog has 16 integer and 8
fraction bits and saturates.

The rate is stored as a 24-bit fraction of one cell per slot and saturates
at 0xFFFFFF. The key and the floor comparison use it rounded to nearest to
16 bits, saturating at 0xFFFF, and this rounded value is registered with the
state write. The eight low bits must be kept in the state because a visit
changes the rate by less than half a unit of 2^-16 once the rate is close to
its final value. With k = 12 and two arrivals per visit that happens above a
rate of about 0.98, and a state rounded to 16 bits would stay there instead
of reaching the model rate.

Each power of 1 - 2^-k is computed as 2^(-j x) with exponent j (n, m or
m - 1) and x = -log2(1 - 2^-k) from a 16-entry table with 28 fraction
bits. The fraction of j x is looked up in a 64-entry table of 2^(-i/64)
with linear interpolation. 1/m comes from a
128-entry table. n never exceeds E + 3 and m never exceeds n, which the
checker asserts.

D and T take four cycles: the exponent products, the table lookup with the
interpolation product, the interpolation sum with the shift by the whole
part of the exponent, and T. The constant x is looked up from k in the
cycle after the visit and registered ahead of the exponent products. The
case k = 0 and the factor 2^k of the backlog use the same sample of k, so
every visit is computed with a single k, also when an apply changes it.

Age override
------------

The head wait is w = (now - head_since) mod 2^16, where head_since is the
slot of the last head change. A visit sets the override when w exceeds
``AGE_LIMIT``, or when the previous visit saw w of 2^15 or more and this one
sees less, which can only happen when the wait wrapped past 2^16 slots. The
override stays set until the next head change, so the wrap of the 16-bit
timestamps never clears it.

A head change clears the override bit of the class key in the cycle after it
reaches the lane, without waiting for the visit that it causes. A visit whose
queue was captured before the head change writes its key without the
override, because its wait belongs to the cell that left. The stored state
keeps its override until that next visit.

Key
---

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 18
     - age override
   * - 17:15
     - ``CLASS_TIER[c]``
   * - 14:0
     - L, log2 of the normalised length, 5.10 fixed point

The length term is the class length capped at the normalised-length
ceiling 2^w slots (w is ``RATE_CFG[8:4]``, reset 8), so it never exceeds the
number of cells that arrive at the queue's rate in 2^w slots. The drop
backlog is added after the cap. With the denominator R = max(r,
``RATE_FLOOR``, 1) in units of 2^-16 cells per slot, the numerator in units
of 2^-8 cells is

.. math::

   m = \min\left(\ell \cdot 2^{8},\; \left\lfloor R \cdot 2^{w-8} \right\rfloor\right) + b_8

where l is the class length and b_8 is the backlog with its 8 fraction
bits, and

.. math::

   L = \min\left(2^{15} - 1,\; \max\left(0,\; \left\lfloor 1024 \log_2 \frac{m \cdot 2^{8}}{R} \right\rfloor\right)\right)

and L = 0 when m = 0. A queue whose length reaches the ceiling has L = 1024 w
plus the drop backlog's part, whatever its rate, so queues that are all past
the ceiling and drop nothing tie, and the scheduler's rotating pointers share
the output among them equally. Once they drop, the backlog over the rate,
which tends to 2^k times the dropped fraction of the offered rate, orders
them, so each is served in proportion to its offered rate. Without the cap
a queue held at its class limit would weigh the limit over its rate, which
favours the queues of the lowest rate, and the noise of the rate estimate
would move the shares of equal queues by the length times the estimate's
error. A queue that never had an arrival has r = 0 and meets the floor, and
a zero floor is taken as one unit.

For w of 8 or more the cap is R shifted left, so a capped numerator and R
have the same bits below their leading ones and their logarithms differ by
exactly w - 8. With b = 0 the key is then exactly 1024 w. For w below 8 the
cap drops the low 8 - w bits of R, and capped queues tie exactly only when
their denominators agree above those bits.

Each logarithm is a leading-one detect plus a 32-entry table of
log2(1 + i/32) with linear interpolation, kept to 14 fraction bits. The
difference is truncated to 10 fraction bits. The class length is sampled
from ``weight.class_len`` eight cycles after the visit, in the cycle of the
state write, and the key of a queue is written fourteen cycles after its
visit. The floor, the cap, the minimum, the numerator sum, the leading-one
detect of the numerator and its table each take one cycle from the cycle of
the state write on, and a last cycle adds the logarithms and writes the key.
The denominator's logarithm is taken while the cap and the sum are formed.

The VOQ key ``sched.voq_key[i][j]`` is the largest class key among the
classes of VOQ (i, j) whose exact length is nonzero, and zero when every
class is empty. It is registered one cycle after the class keys.

Lag and tolerance
-----------------

An arrival reaches the lane in ``PhEnqueue`` (phase 1) of its slot. A visit
made before it is in flight for at most seven cycles after it, so the queue
is a candidate for the rotation from cycle 9 of the arrival's slot on
(phase 1 of the second slot after it in the large build, of the next slot in
the small and formal builds) until it is visited. The rotation takes one
queue in each of phases 2 to S-1, because phase 0 is kept for the refresh
and phase 1 can go to a head change. It never passes over a candidate, so
it reaches the queue within E of those cycles, S-2 of them a slot. A queue
with a pending arrival is therefore visited within
floor(9/S) + ceil(E/(S-2)) - 1 slots of the arrival's slot. The VOQ key
changes 16 cycles after the visit, so it reflects every arrival and drop at
most

.. list-table::
   :header-rows: 1

   * - build
     - E
     - S
     - event lag (slots)
     - age lag (slots)
   * - large
     - 64
     - 4
     - 37
     - 69
   * - small
     - 64
     - 8
     - 13
     - 67
   * - formal
     - 32
     - 8
     - 8
     - 35

slots old (floor(9/S) + ceil(E/(S-2)) - 1 + ceil(16/S)). ``make formal``
proves the visit bound by k-induction in each of the three builds
(``formal/mv_weight.sby``, tasks ``prove``, ``prove_small`` and
``prove_large``). The age lag,
E + 1 + ceil(16/S), bounds how long after w
passes ``AGE_LIMIT`` the override appears in the key, because a queue
without events is visited only by the refresh. This holds under line-rate
fanout-N multicast with a head change on every queue in every slot. The
refresh of a queue is skipped while a visit of the same queue is in flight,
so a visit just before w passes the limit can put the override one refresh
period after it. ``make test-weight`` measures the lag at every alignment
of the head change against the refresh, with and without such a visit, and
finds at most 68 slots in the large build and 34 in the formal build.

The head wait starts in the slot in which the head change reaches the lane.
The queue manager registers the change, so a head left by a dequeue in
``PhDequeue`` is stamped in the next slot in the large build (S = 4) and in
the same slot in the small build.

A head change reaches the lane one cycle after the dequeue, in the same
cycle as the new class length, and makes the queue a candidate for phase 1
from the next cycle. The class length is sampled eight cycles after the
visit, the class key holds the new value 15 cycles after the visit and the
VOQ key 16 cycles after it. When no other head change of the lane waits,
the visit is made in the first phase 1 after the head change, c cycles
after it (c is 1 in the large build and 5 in the small and formal builds),
or earlier by a visit in flight. For a dequeue in slot t the length is then
sampled in phase 1 of slot t+3 in the large build and of slot t+2 in the
small build, and the VOQ key changes in phase 1 of slot t+5 and of slot t+3.

Every other queue of the lane whose head change waits from an earlier slot,
or reaches the lane in the same slot, can take one phase 1 first. With P
such queues the VOQ key of a served queue changes at most c + 16 + S x P
cycles after its head change, and the class key one cycle earlier. The
event lag caps this, because a queue with a waiting head change is also
pending for the rotation. The last of the F queues of a multicast cell in
one lane is thus visited up to F - 1 slots after the first. While the lane
then gets a head change in every slot, each of those waits as long, until a
slot without a head change or a visit by the rotation takes up the
difference.

.. list-table::
   :header-rows: 1

   * - build
     - c (cycles)
     - class key, P = 0 (cycles)
     - VOQ key, P = 0 (cycles)
     - each further queue (cycles)
   * - large
     - 1
     - 16
     - 17
     - 4
   * - small and formal
     - 5
     - 20
     - 21
     - 8

``make test-weight`` measures the served keys while every queue of the lane
has pending arrivals. In the first case a queue is served alone and the
head change is presented in the ``PhDequeue`` cycle, so c is 2 and 6
there. In the second a fanout-2 cell leaves one of its queues just behind
the rotating position, the other queue is served again two slots later,
and one unicast cell per slot follows from a queue ahead of the rotation.
Each served queue is checked against its own bound, and the VOQ key one
cycle after the class key.

.. list-table::
   :header-rows: 1

   * - case
     - build
     - latest class key (cycles)
     - least margin to the bound (cycles)
   * - queue served alone
     - large
     - 17
     - 0
   * - queue served alone
     - formal
     - 18
     - 3
   * - fanout-2 cell, then one unicast cell per slot
     - large
     - 20
     - 0
   * - fanout-2 cell, then one unicast cell per slot
     - formal
     - 18
     - 3

A model should compare against the recurrences above as follows. For
arrivals at a steady rate, the rate behind a key lies within 1% (plus 2
units of 2^-16) of the model rate at some slot of the last event-lag
window, the backlog lies within 1% of the model backlog in the same window,
and L lies within 3 units of 2^-10 of the exact logarithm of those values.
The rate written by each visit lies within the same tolerance of the model
rate at its stamp, however long the run, also as the rate approaches one
cell per slot.
A queue whose arrivals are further apart than the event lag is seen between
them only by the refresh, so for it the window is the last age lag.
Several arrivals that are uneven within their span are averaged over it.

Between visits a key holds the rate of the last visit while the model rate
decays, so the rate behind a key is, on average over time, above the model
rate. The excess grows with the gap between visits relative to the time
constant 2^k. The table gives the ratio of the time averages measured by
``make test-weight`` in the large build (one lane of 8 outputs, one class
per output in use) with 6,000 slots per case. In every case the rates
written by the visits sum to within 0.05% of the model rates at their
stamps. The spread between
periodic queues of different arrival phase is below 0.2%, so the hold does
not depend on the phase of the arrivals against the refresh.

.. list-table::
   :header-rows: 1

   * - k
     - Bernoulli 0.04 per slot
     - one arrival in 25 slots
     - one arrival in 31 slots
   * - 4
     - 1.95 (queues 1.85 to 2.10)
     - 1.80
     - 2.00
   * - 6
     - 1.24 (queues 1.22 to 1.25)
     - 1.17
     - 1.21
   * - 8
     - 1.06 (queues 1.055 to 1.064)
     - 1.04
     - 1.05
