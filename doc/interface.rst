Slushy-QM interface specification
=================================

Slushy-QM is the egress queue manager of one 100 GbE port. Descriptors arrive
from the switch fabric, wait in per-flow queues that share a buffer of cells,
and leave either to the MAC scheduler or, as discards, to the packet buffer
manager. Flows of one class are served by self-clocked fair queueing, the
classes by earliest due date, and discards follow self-calibrating pushout.
The algorithms follow *A Generalized Priority Queue Manager for ATM Switches*,
sections II, III and V and the appendix.

This page specifies everything that is seen at the ports and registers. You
can build a reference model from it alone. Where two requests can meet on one
flow, descriptor, bucket, class or register, the outcome is given here, or the
page says that the outcome is free.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_FLOWS``
     - 16384
     - 1024 to 16384, power of two
     - flow queues
   * - ``NUM_CELLS``
     - 16384
     - 2048 to 16384, power of two
     - buffer cells of 256 bytes, also the number of descriptors
   * - ``NUM_DELAY_CLASSES``
     - 4
     - 2 to 4
     - delay classes, each with two loss priorities
   * - ``BUCKETS_PER_ZONE``
     - 4096
     - 1024 to 4096, power of two
     - calendar buckets in each of the two zones of a class

``sqm_top`` has one more parameter, ``HEAD_WINDOW_DEPTH`` (default 8), the
number of head window entries of each class (see the microarchitecture). It
is an implementation parameter that this page does not depend on, and only 8
is built and tested.

The number of classes is ``NUM_CLASSES = 2 * NUM_DELAY_CLASSES``. A class
number is ``2 * delay class + loss priority``. Loss priority 0 is low, so even
classes are low-loss-priority classes (they are discarded first) and odd
classes are high-loss-priority classes. Delay class 0 has the highest delay
priority.

The constants below are fixed for every build.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``INIT_CYCLES``
     - max(``NUM_FLOWS``, ``NUM_CELLS``)
     - length of the initialization sweep
   * - ``ENQ_LATENCY``
     - 6
     - cycles from an enqueue transfer to the first slot that can take it
   * - ``CREDIT_LATENCY``
     - 2
     - cycles from an output transfer to the first slot that can use its
       credit
   * - ``TX_DEPTH``
     - 8
     - transmit credits
   * - ``DISC_DEPTH``
     - 8
     - discard credits
   * - ``IN_DEPTH``
     - 8
     - input queue entries
   * - ``FULL_MARK``
     - ``NUM_CELLS`` - 72
     - occupancy above which a full discard is due
   * - ``INTERVAL``
     - 65536
     - cycles in one load-meter interval (32768 slots)
   * - ``LW_LOAD_DELAY``
     - 32
     - slots from an interval end to the loss-weight load
   * - ``VISIBLE_LATENCY``
     - 2
     - slots from the admission that makes a flow backlogged to the first
       slot in which the flow can be a class head
   * - ``WEIGHT_LATENCY``
     - 2
     - slots from slot j, where a weight write completes in cycle
       ``S(j) + 1``, to the first slot whose stamps use the new inverse
       weight

Ports
-----

Every port is synchronous to ``i_clk``. Field widths do not depend on the
parameters, so a flow ID above ``NUM_FLOWS - 1`` can be sent and is refused.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_clk``
     - 1
     - in
     - clock, 384 MHz target
   * - ``i_rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``i_enq_valid``
     - 1
     - in
     - enqueue descriptor valid
   * - ``o_enq_ready``
     - 1
     - out
     - enqueue ready
   * - ``i_enq_flow``
     - 14
     - in
     - flow ID
   * - ``i_enq_length``
     - 14
     - in
     - packet length in bytes
   * - ``i_enq_handle``
     - 20
     - in
     - buffer handle, opaque to the block
   * - ``o_tx_valid``
     - 1
     - out
     - transmit descriptor valid
   * - ``i_tx_ready``
     - 1
     - in
     - MAC scheduler ready
   * - ``o_tx_handle``
     - 20
     - out
     - handle
   * - ``o_tx_length``
     - 14
     - out
     - length in bytes
   * - ``o_tx_flow``
     - 14
     - out
     - flow ID
   * - ``o_tx_class``
     - 3
     - out
     - class number
   * - ``o_disc_valid``
     - 1
     - out
     - discard descriptor valid
   * - ``i_disc_ready``
     - 1
     - in
     - buffer manager ready
   * - ``o_disc_handle``
     - 20
     - out
     - handle
   * - ``o_disc_length``
     - 14
     - out
     - length in bytes
   * - ``o_disc_flow``
     - 14
     - out
     - flow ID
   * - ``o_disc_class``
     - 3
     - out
     - class number (0 for an unknown flow)
   * - ``o_disc_reason``
     - 3
     - out
     - discard reason, see below
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - 1 each
     - in
     - APB4 control
   * - ``i_paddr``
     - 18
     - in
     - APB byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - 32
     - in
     - APB write data
   * - ``i_pstrb``
     - 4
     - in
     - APB write strobes (a write with any strobe low is refused)
   * - ``i_pprot``
     - 3
     - in
     - ignored
   * - ``o_prdata``
     - 32
     - out
     - APB read data
   * - ``o_pready``
     - 1
     - out
     - APB ready
   * - ``o_pslverr``
     - 1
     - out
     - APB error, only with ``o_pready``

.. list-table:: Discard reasons
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``PUSHOUT_FULL``
     - pushed out because occupancy was above the full mark
   * - 1
     - ``PUSHOUT_THRESHOLD``
     - pushed out by the threshold on high-loss-priority cells
   * - 2
     - ``UNKNOWN_FLOW``
     - flow ID at or above ``NUM_FLOWS``
   * - 3
     - ``DISABLED_FLOW``
     - flow not enabled
   * - 4
     - ``BAD_LENGTH``
     - length below 64 or above 9216

Handshakes
----------

The three streams use valid/ready. A transfer takes place in a cycle where
both are high at the rising edge. Once valid is high, the payload is held and
valid stays high until the transfer. The block never waits for ready before it
raises valid. The environment may hold ``i_tx_ready`` and ``i_disc_ready`` low
for any number of cycles.

``o_enq_ready`` is high in a cycle only when initialization is done, the global
enable bit is set, the input queue has room, and no transfer took place in the
previous cycle, so at most one descriptor is taken every two cycles.
``o_enq_ready`` can depend on nothing else, and it does not depend on
``i_enq_valid``. A descriptor that leaves the input queue in step 2 of slot k
frees its entry from cycle ``S(k) + 1``. The byte rate is not limited, so
descriptors of any length can be sent at one every two cycles.

APB follows APB4. Register accesses complete in their first access-phase
cycle. A flow-table access (``FLOW[f]``, read or write, accepted or refused)
whose access phase begins in cycle a completes in cycle a + 3 or a + 4,
whatever the traffic on the streams, so ``o_pready`` is low for at most four
cycles. An access phase that begins during the initialization sweep completes
in cycle ``INIT_CYCLES + 3``. An access to a ``FLOW`` address at or above
``NUM_FLOWS`` is an unmapped register access, so it completes in its first
access-phase cycle.

Cycles and slots
----------------

Cycle 0 is the first cycle in which ``i_rst_n`` is sampled high after a reset,
and cycle n follows it by n clock periods. A transfer "in cycle n" is sampled
at the rising edge that ends cycle n.

Cycles 0 to ``INIT_CYCLES - 1`` are the initialization sweep. It disables every
flow, empties every flow queue and fills the free-descriptor list. During the
sweep ``o_enq_ready``, ``o_tx_valid`` and ``o_disc_valid`` are low. After it,
the core works in slots of two cycles: slot k occupies cycles
``S(k) = INIT_CYCLES + 2k`` and ``S(k) + 1``.

The cycle counter is a 32-bit register. Its value in cycle n is n modulo 2^32,
until software writes it. A write that completes in cycle w gives the counter
the written value in cycle w + 1, and it counts up by one per cycle from there.
``now(k)`` is the counter value in cycle ``S(k)``.

A configuration write that completes in cycle w is in force from cycle w + 1.
Configuration "in force in cycle n" means the value that the last write
completed before cycle n left. Slot k uses ``THRESHOLD`` and
``TARGET_RATIO`` as in force in cycle ``S(k)``, and ``BUCKET_SHIFT`` as in
force in cycle ``S(k) + 1``. A write that completes in ``S(k)`` therefore
first acts in slot k + 1 for the threshold and the target ratio, and in slot k
for the bucket shift.

Slot order
----------

In every slot the core performs three steps in this order, as if each were
atomic. Each step sees the full effect of every earlier step, in this slot and
in earlier ones.

1. **Departure.** If a transmit credit is free and some class has a head,
   the class with the smallest EDD key is chosen (ties to the lowest class
   number), and the head packet of that class is removed and sent to the
   transmit queue. One credit is used.
2. **Admission.** The oldest descriptor in the input queue is considered if it
   was transferred in a cycle t with ``t + ENQ_LATENCY <= S(k)``.

   * If its flow ID is at or above ``NUM_FLOWS`` (reason ``UNKNOWN_FLOW``), or
     its flow is disabled (``DISABLED_FLOW``), or its length is below 64 or
     above 9216 (``BAD_LENGTH``), it is invalid. The checks are made in that
     order and the first that fails gives the reason. An invalid descriptor is
     discarded when a discard credit is free. It then leaves the input queue
     and uses one credit. Without a credit it stays at the head of the input
     queue.
   * A valid descriptor needs ``cells = ceil(length / 256)`` cells. It is
     admitted when ``occupancy + cells <= NUM_CELLS``, with the occupancy left
     by step 1. Otherwise it stays at the head of the input queue, which holds
     back every later descriptor.
3. **Discard.** If step 1 removed nothing and a discard credit is left after
   step 2, a full or threshold discard may be due (see Discards). If one is,
   the head packet of the victim class is removed and sent to the discard
   queue with reason ``PUSHOUT_FULL`` or ``PUSHOUT_THRESHOLD``. It is never
   the packet admitted in step 2, because a flow is not a head in the slot
   that makes it backlogged (see Visible flows).

One slot therefore has at most one removal, a departure or a pushout, and at
most one admission or invalid discard.

Credits
-------

The transmit queue holds decided departures until the MAC takes them. In slot
k the number of free transmit credits is::

   TX_DEPTH - (departures in slots before k)
            + (transmit transfers in cycles t with t + CREDIT_LATENCY <= S(k))

counting from the end of the last reset. The discard credits follow the same
rule with ``DISC_DEPTH``, every discard entry (pushouts and invalid
descriptors) and the discard transfers. Entries leave each queue in the order
in which their slots decided them. The first entry that a slot decides can be
seen at the output in cycle ``S(k) + 4`` at the earliest. The latencies to the
outputs are otherwise free, because an entry waits behind earlier entries.

Admission and the buffer
------------------------

A packet of length L occupies ``ceil(L / 256)`` cells, 1 to 36. The block keeps
two counters. Occupancy counts the cells of every buffered packet. H counts
the cells of buffered packets of high-loss-priority (odd) classes. Admission
adds the packet's cells, and a departure or pushout takes them away. A packet
is buffered from its admission until its removal.

The due time of a packet is the cycle counter in the cycle of its enqueue
transfer plus the delay bound of its class in force in that cycle, modulo
2^32. The flow-table entry that checks a descriptor and gives its class is
the entry in force for its transfer cycle (see Flow-table writes). The
inverse weight of its stamps is taken later, when each stamp is computed.

Flow-table writes
~~~~~~~~~~~~~~~~~

A flow-table access completes in the second cycle of a slot. A write that
completes in cycle ``w = S(j) + 1`` takes effect between slots j - 1 and j:

* It is checked against the state after slot j - 1. A class change or a
  disable (see Registers) is refused when the flow then holds packets, or when
  a descriptor of the flow that was transferred in cycle ``S(j) - 2`` or
  earlier has not yet left the input queue by step 2 of slot j - 1. A
  descriptor leaves the input queue when it is admitted or discarded as
  invalid.
* An accepted write is in force for the checks and the class of every
  descriptor transferred in cycle ``S(j) - 1`` or later. A descriptor
  transferred in cycle ``S(j) - 2`` or earlier keeps the enable bit and class
  in force for its own transfer cycle, so it can be discarded as
  ``DISABLED_FLOW`` after its flow was enabled. Its class is never changed
  under it, because such a write is refused.
* The entry in force for a transfer in cycle t is therefore the one left by
  the accepted writes that complete in cycle ``t + 2`` or earlier.

The inverse weight follows its own rule. A stamp is computed in the slot that
removes the flow's head (a restamp) or in the slot that makes the flow
backlogged, and it uses the inverse weight in force for stamps of that slot.
An accepted write that takes effect between slots j - 1 and j is in force for
stamps from slot ``j + WEIGHT_LATENCY`` on. Every stamp of the flow computed
in slot ``j + WEIGHT_LATENCY`` or later uses the new inverse weight, and every
stamp computed in an earlier slot uses the weight that was in force before.
The inverse weight for stamps of slot m is therefore the one left by the
accepted writes that complete in cycle ``S(m - WEIGHT_LATENCY) + 1`` or
earlier. This holds for every packet of the flow, whether it was buffered,
next in line behind the head or still waiting in the input queue when the
write took effect.

A finish time that has been computed is never changed, so the new weight
first shows in the first stamp of the flow computed in slot j + 2 or later.
For example, let the head of a flow have finish time F and its next packet
length L, and let the write change w to w' between slots j - 1 and j. If the
head is removed in slot j or j + 1, the next packet is stamped
``F + L * w``. If it is removed in slot j + 2 or later, the next packet is
stamped ``F + L * w'``.

Scheduling
----------

Finish times
~~~~~~~~~~~~

Finish times and virtual times are 48-bit unsigned numbers in units of 1/256
virtual byte and wrap modulo 2^48. A flow's inverse weight w is a 25-bit
number in the same units per byte (17 integer bits and 8 fraction bits), so a
packet of length L adds exactly ``L * w``.

Only the head packet of a backlogged flow carries a finish time F. Each class
c has a virtual time ``V[c]``, a current-zone bit ``Z[c]``, a 16-bit epoch
``E[c]``, all zero after reset, and a bucket shift ``K[c]`` from the register
map. Each flow keeps a previous finish ``Fp``, the epoch ``Ep`` that it was
taken in, and a valid bit ``Pv``, which is clear after reset.

A flow that becomes backlogged (a packet is admitted while it holds none) is
stamped::

   d    = (Fp - V[c]) mod 2^48
   base = Fp    if Pv = 1 and Ep = E[c] and d < 2^K[c]
                and (Fp >> K[c]) = (V[c] >> K[c])
          V[c]  otherwise
   F    = (base + L * w) mod 2^48

Because ``Fp`` must lie in the bucket of ``V[c]``, compared over all 48 bits,
a stamp taken from it never maps ahead of that bucket in calendar order, even
with a step of one zone.

When the head packet of a flow is removed, by departure or pushout, with
finish time F:

1. If ``zone(F) != Z[c]``, ``Z[c]`` takes ``zone(F)``.
2. ``V[c] = F``.
3. If the flow still holds packets, its next packet becomes its head and is
   restamped ``F' = (F + L' * w) mod 2^48``, with L' its length. It is
   inserted into the calendar as below.
4. Otherwise ``Fp = F``, ``Ep = E[c]`` and ``Pv = 1``.
5. If the class now holds no packet, ``V[c] = 0``, ``Z[c] = 0`` and
   ``E[c] = (E[c] + 1) mod 2^16``.

A flow-table write that enables a disabled flow or changes the class of a
flow clears its ``Pv``. A write that leaves an enabled flow enabled in its
class keeps ``Pv``. In both formulas w is the inverse weight in force for
stamps of the slot that computes the stamp (see Flow-table writes).

Visible flows
~~~~~~~~~~~~~

A flow that becomes backlogged in slot k is visible from slot
``k + VISIBLE_LATENCY`` on, and stays visible until it holds no packet. A flow
that stays backlogged after a removal stays visible, so its restamped head
takes part in the next slot. Only visible flows can be class heads. A class
has a head when it has a visible flow, except in the slot after a pushout
that passed a new flow (see below). A flow that is not yet visible still
counts as packets of its class, so the class does not restart under it
(step 5 of a removal).

Removals of the class can pass over a flow that is not yet visible and carry
``V[c]`` beyond its stamp. Its finish time F is therefore checked once, at the
end of slot ``k + VISIBLE_LATENCY - 1``, after the removal of that slot::

   F = V[c]   if (F - V[c]) mod 2^48 >= 2^47
   F          otherwise

A raised stamp is never behind the virtual time of its class, so neither the
flow nor the flows stamped after it gain or lose service from the wait. The
flow is placed in the list of the bucket and half of this finish time, raised
or not, in the insertion order of step 2 of slot k. It is therefore behind
every flow appended to that list before that step and ahead of every flow
appended after it, and it is only skipped as a head until it is visible.

Step 3 follows step 2, so a pushout can pass over a flow in the slot that
makes it backlogged. When step 3 of slot k removes the head of class c and
step 2 of slot k made a flow of class c backlogged, class c has no head in
slot k + 1. It takes part in neither step 1 nor step 3 of that slot, and it
counts as a class without a head in every check of that slot that asks for
one. A new flow is therefore passed over by one removal at most before it is
visible, as if it had arrived while that packet was being sent.

Calendar order
~~~~~~~~~~~~~~

With ``B = BUCKETS_PER_ZONE`` and ``b = log2(B)``, a finish time F of class c
lies in::

   bucket(F) = (F >> K[c]) mod B
   zone(F)   = (F >> (K[c] + b)) mod 2
   half(F)   = (F >> (K[c] - 1)) mod 2   if K[c] >= 1
               0                         if K[c] = 0

Each bucket holds two first-in, first-out lists of flows, the lower half
(``half(F) = 0``) and the upper half. A stamped flow is appended at the tail
of the list of its bucket and half. The head of a class is the first visible
flow in this order: buckets of zone ``Z[c]`` by rising bucket number, then
buckets of the other zone by rising bucket number, within a bucket the lower
half before the upper half, and within a half the order of insertion. The
head packet of a class is the head packet of that flow.

Earliest due date
~~~~~~~~~~~~~~~~~

The EDD key of a class that has a head is::

   key = clamp(signed32(D - now(k)), -2^30, 2^30 - 1)

where D is the due time of the head packet of the class. Step 1 picks the
class with the smallest key, and ties go to the lowest class number, so the
head packet that leaves is the one that is due first.

Discards
--------

Discard state
~~~~~~~~~~~~~

The loss weight ``LW`` and the discard counter ``CNT`` are fixed-point numbers
with 16 fraction bits. LW is unsigned, from 0 to ``LW_MAX = 2^31 - 1``
(32767.99998), and resets to 1.0 (``0x0001_0000``). CNT is signed 32 bits and
resets to 0. Each class c has a load meter ``M[c]`` (24 bits, unsigned) and a
deficit ``D[c]`` (28 bits, signed), both zero after reset. ``S[p]`` is the
sum of the meters of the classes of loss priority p, in force in the slot.

Which discard is due
~~~~~~~~~~~~~~~~~~~~

Both checks of step 3 use occupancy and H as left by steps 1 and 2.

* A full discard is due when occupancy is above ``FULL_MARK``. Nothing is
  latched. The check is made afresh in every slot.
* Otherwise, a threshold discard is due when step 2 admitted a descriptor, H
  is above the threshold TH, ``CNT + 1.0 <= LW``, and some low-loss-priority
  class has a head.

Step 3 runs a due discard only when step 1 removed nothing and a discard
credit is left after step 2.

Priority choice
~~~~~~~~~~~~~~~

A class is eligible when it has a head after step 2. Because step 3 runs
only in a slot in which step 1 removed nothing, and step 2 never makes a
head, these are the classes that have a head at the start of the slot. A
threshold discard is low priority. For a full discard, the wanted priority
is low when ``CNT + 1.0 <= LW`` and high otherwise. If no class of the
wanted priority is eligible, the other priority is used and the discard is a
fallback discard.

A low discard adds 1.0 to CNT and a high discard subtracts LW. After a
fallback discard, CNT is then clamped to the range -LW to LW. The sum is
computed exactly before the clamp. An ordinary discard is never clamped.
CNT therefore stays within -max(LW, 1.0) to LW, and while both priorities
hold packets an ordinary discard keeps it above -1.0 once it is there.

Victim class
~~~~~~~~~~~~

For a discard of priority p, every class c of priority p first gets
``D[c] = D[c] + M[c]``. The eligible class of priority p with the largest
deficit is the victim, ties to the lowest class number. Then
``D[victim] = D[victim] - S[p]``. Every deficit of priority p is finally
clamped to the range ``-S[p]`` to ``S[p]``. Deficits of the other priority are
unchanged. The victim's head packet is pushed out with the full effect of a
removal (see Finish times).

Load meters and the loss weight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Interval j covers slots 32768 j to 32768 (j + 1) - 1. ``N[c]`` counts the
descriptors admitted into class c during the interval. At the start of slot
``32768 (j + 1)``, before its steps, every meter is updated::

   M[c] = M[c] - (M[c] >> 2) + N[c] * 64

and the counts restart at zero. The loss weight is computed from the new
meters and the target ratio TR in force at that slot (16 bits, 8 fraction
bits)::

   SL = sum of M[c] over low-loss-priority classes
   SH = sum of M[c] over high-loss-priority classes
   LW = LW_MAX                                     if SH = 0
        min(LW_MAX, floor(TR * SL * 256 / SH))     otherwise

It is loaded at the start of slot ``32768 (j + 1) + LW_LOAD_DELAY``, before
that slot's steps, and CNT is clamped to the range -LW to LW at the same time.

Reset and initialization
------------------------

``i_rst_n`` resets the whole block, which has one clock domain. While it is
low, ``o_enq_ready``, ``o_tx_valid``, ``o_disc_valid`` and ``o_pready`` are
low, so no port takes a transfer. The APB master must hold ``i_psel`` low
while ``i_rst_n`` is low, so the setup phase of the first access can fall in
cycle 0 at the earliest. Packets buffered before a reset are forgotten, and
so are the entries of the transmit and discard queues. The environment resets the packet buffer manager with the
block.

During the sweep (cycles 0 to ``INIT_CYCLES - 1``) register accesses complete
normally and flow-table accesses wait. After it, the status bit ``INIT_DONE``
reads 1. Every register returns to its reset value.

Registers
---------

Registers are 32 bits wide at word addresses. A read of a reserved bit
returns 0. A read of an unmapped address returns 0 with ``o_pslverr`` and
sets ``ERROR``. A write to a read-only register or to an unmapped address is
refused. A write ignores the bits outside the writable fields of its register
(bit 0 of ``STATUS`` among them), but ``BUCKET_SHIFT`` and ``DELAY_BOUND``
compare the whole written value with their limits, so 0x8000_0005 is a bucket
shift above 31.

A refused write returns ``o_pslverr``, changes nothing and sets the sticky
``ERROR`` bit of ``STATUS``. These writes are refused:

* an unmapped address, a read-only register, or a write with a strobe low;
* a flow-table write with enable set whose class is at or above
  ``NUM_CLASSES``, whose inverse weight is zero, or whose largest step
  ``9216 * w`` is above ``B * 2^K[class]``;
* a flow-table write with the enable bit clear, or with a class other than
  the entry's, while the flow holds packets or has a descriptor waiting in
  the input queue (see Flow-table writes for the cycles). This holds for a
  flow that is already disabled too;
* a bucket shift write above 31, or for a class that holds packets after the
  last slot that ended before the write completes (a write that completes in
  ``S(k)`` or ``S(k) + 1`` is refused when the class held packets after slot
  k - 1), or one that lowers the bucket shift of a class that has an enabled
  flow (raising it is always safe, because it only widens the zone);
* a delay bound of 2^30 or more.

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x5351_4D01
     - block identifier and version
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``: allows enqueue transfers
   * - 0x0008
     - ``STATUS``
     - RO, W1C
     - 0
     - bit 0 ``INIT_DONE`` (RO), bit 1 ``ERROR`` (sticky, write 1 to clear)
   * - 0x000C
     - ``PARAMS``
     - RO
     - build
     - bits 4:0 log2(``NUM_FLOWS``), 12:8 log2(``NUM_CELLS``), 18:16
       ``NUM_DELAY_CLASSES``, 28:24 log2(``BUCKETS_PER_ZONE``)
   * - 0x0010
     - ``THRESHOLD``
     - RW
     - ``NUM_CELLS``
     - bits 15:0 TH in cells
   * - 0x0014
     - ``TARGET_RATIO``
     - RW
     - 0x0800
     - bits 15:0 TR, 8 fraction bits
   * - 0x0018
     - ``CYCLE``
     - RW
     - 0
     - cycle counter
   * - 0x001C
     - ``OCCUPANCY``
     - RO
     - 0
     - buffered cells
   * - 0x0020
     - ``HIGH_CELLS``
     - RO
     - 0
     - H
   * - 0x0024
     - ``DISCARD_COUNT``
     - RO
     - 0
     - CNT, signed, 16 fraction bits
   * - 0x0028
     - ``LOSS_WEIGHT``
     - RO
     - 0x0001_0000
     - LW, 16 fraction bits
   * - 0x0040 + 4c
     - ``METER[c]``
     - RO
     - 0
     - M[c]
   * - 0x0060 + 4c
     - ``DEFICIT[c]``
     - RO
     - 0
     - D[c], sign-extended
   * - 0x0080 + 8c
     - ``DELAY_BOUND[c]``
     - RW
     - 0
     - bits 29:0 delay bound in cycles
   * - 0x0084 + 8c
     - ``BUCKET_SHIFT[c]``
     - RW
     - 20
     - bits 4:0 K[c]
   * - 0x0100 + 32c
     - ``ADMITTED[c]``
     - RO
     - 0
     - packets admitted into class c
   * - 0x0104 + 32c
     - ``TRANSMITTED[c]``
     - RO
     - 0
     - packets of class c sent to the transmit queue
   * - 0x0108 + 32c
     - ``PUSHED_OUT[c]``
     - RO
     - 0
     - packets of class c pushed out
   * - 0x010C + 32c
     - ``DISCARD_DISABLED[c]``
     - RO
     - 0
     - descriptors of class c discarded as ``DISABLED_FLOW``
   * - 0x0110 + 32c
     - ``DISCARD_LENGTH[c]``
     - RO
     - 0
     - descriptors of enabled flows of class c discarded as ``BAD_LENGTH``
   * - 0x0300
     - ``DISCARD_UNKNOWN``
     - RO
     - 0
     - descriptors discarded as ``UNKNOWN_FLOW``
   * - 0x10000 + 4f
     - ``FLOW[f]``
     - RW
     - 0
     - bits 24:0 w, bits 27:25 class, bit 31 enable

Counters are 32 bits and wrap. Registers of classes at or above
``NUM_CLASSES`` and flow entries at or above ``NUM_FLOWS`` are unmapped.
Because the checks are made in order, a descriptor of a disabled flow with a
bad length counts as ``DISCARD_DISABLED``. A descriptor of a disabled flow
carries the class of the flow's entry on ``o_disc_class``. A write with the
enable bit clear can leave a class at or above ``NUM_CLASSES`` there, and
such a discard is then counted in no register.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Departure and admission on one flow in one slot
     - The departure comes first. If it removed the flow's last packet, the
       admitted packet makes the flow newly backlogged and is stamped from
       ``max`` as in Finish times, which takes ``Fp`` because ``d = 0``. The
       flow is visible again from slot ``k + VISIBLE_LATENCY``.
   * - Departure empties a class and admission into it in one slot
     - The class restarts first (V, Z and E), then the admitted flow is
       stamped from V = 0.
   * - Admission into an empty class and a due discard in one slot
     - The admitted flow is not a head yet, so the class is not eligible. A
       full discard takes the other priority's victim (a fallback discard) or,
       when no class has a head, none runs.
   * - Pushout of a class head while a flow that is not yet visible is the
       only other flow of the class
     - The class holds a packet after the removal, so it does not restart.
       V takes the pushed-out finish time, and the waiting flow's stamp is
       raised to V if it then lies behind (see Visible flows).
   * - Pushout in slot k and departure in slot k + 1 on one class
     - Two removals in order. The second takes the next head. When step 2
       of slot k made a flow of that class backlogged, the class has no head
       in slot k + 1, and the second removal waits (see Visible flows).
   * - Departure from a class and admission into it in one slot
     - When the class held one packet, it has no head until the admitted
       packet's flow is visible.
   * - Invalid descriptor and pushout competing for the last discard credit
     - The invalid descriptor of step 2 takes it, and step 3 has none.
   * - Several flows in one half of a bucket
     - Served in insertion order, including flows inserted after the half's
       first flow was served.
   * - A restamp and an admission landing in one half of a bucket in one slot
     - The restamp (step 1) is appended first.
   * - Cycle counter write and an enqueue transfer in one cycle
     - The descriptor takes the counter value before the write.
   * - Delay bound or bucket shift write and an enqueue transfer of an
       affected class within 8 cycles of each other
     - Free. Either the old or the new value is used. Otherwise a stamp uses
       the bucket shift in force for the slot that computes it.
   * - Flow-table write and an enqueue transfer of the flow
     - Exact, as Flow-table writes gives. A transfer in cycle ``w - 2`` or
       later, where the write completes in cycle w, is checked and classed
       with the new entry.
   * - Weight write to a flow that has packets buffered or waiting
     - Exact. Stamps computed from slot ``j + WEIGHT_LATENCY`` on use the new
       weight, for buffered, waiting and later packets alike, where the write
       completes in cycle ``S(j) + 1``. Finish times computed earlier are
       kept.
   * - Class change or disable of a flow that has a descriptor in the input
       queue
     - Refused with ``o_pslverr``, as for a flow that holds packets.
   * - Delay bound write while the class holds packets
     - Applies to packets transferred after the write. Stored due times are
       kept, so a lower bound reaches the key of the class only when a
       packet transferred after the write is its head packet.
   * - Reads of counters and status
     - A read returns the value at the end of the slot before the access
       completes, or at most one slot later. The order is free within that
       window. In the slot that loads LW, a ``DISCARD_COUNT`` read can also
       return CNT after the load's clamp and before that slot's discard.
