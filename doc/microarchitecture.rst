Slushy-QM microarchitecture
===========================

This page describes how the RTL implements the slot order of the interface
specification. You need it to work on the RTL, not to use the block.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``sqm_admission``
     - input queue, enqueue ready, flow-table lookup, checks, cells, due
       time and product of each descriptor, occupancy and H, which discard is
       due
   * - ``sqm_loss_calib``
     - load meters, loss-weight divider, CNT, deficits, priority and victim
       class of a discard
   * - ``sqm_virtual_time``
     - per-class V, Z and E, the 14 x 25 multipliers, stamps of newly
       backlogged flows and restamps, bucket and zone of a finish time
   * - ``sqm_calendar``
     - per-class bucket bitmaps of both zones with three levels of 16-way
       summaries, masked first-set search
   * - ``sqm_queue_mem``
     - every table in RAM behind the wrappers, write-to-read forwarding,
       free-descriptor list, initialization sweep, slot phase
   * - ``sqm_departure``
     - per-class head windows and the walker that refills them, EDD choice,
       transmit queue and credits, removal of a class head
   * - ``sqm_pushout``
     - discard queue and credits, pushout and invalid-descriptor entries
   * - ``sqm_regs``
     - APB slave, registers, counters, cycle counter, flow-table access
   * - ``sqm_top``
     - connects the units

RAMs sit behind ``sqm_ram_1r1w`` (one read and one write port, one-cycle
read latency, a read of the address written in the same cycle returns the
old data) and ``sqm_ram_1rw``. Small queues use ``sqm_fifo``.

Slot phase
----------

``sqm_queue_mem`` runs the initialization sweep after reset and then drives
``slot_phase``. Phase A (``slot_phase = 0``) is cycle ``S(k)`` and phase B is
``S(k) + 1``.

Phase A decides the slot:

1. ``sqm_departure`` computes the EDD keys of the class heads in its windows
   and picks the departure when a transmit credit is free. It drives the
   step-1 removal (valid, class, cells, loss priority) and, per class,
   whether the class still holds packets after step 1.
2. ``sqm_admission`` decides from the step-1 result whether the candidate at
   the head of the input queue is admitted, discarded as invalid or held. It
   then decides whether a full or threshold discard is due and asks
   ``sqm_loss_calib`` for the priority and victim class.
3. ``sqm_departure`` turns a due discard into a pushout of the victim class
   when step 1 removed nothing.

Every decision is registered at the end of phase A. Phase B applies it.
``sqm_virtual_time`` updates the class state and computes the restamp of the
removed flow and the stamp of a newly backlogged flow. ``sqm_departure``
places both inserts into the head windows (or leaves them to the walker) and
resolves the case where the admitted packet is the new head of the victim
class. The RAM writes of the slot are issued from phase B on. Forwarding in
``sqm_queue_mem`` makes every write of slot k visible to every read issued
from ``S(k + 1)`` on.

Interfaces between units
------------------------

Admission candidate
~~~~~~~~~~~~~~~~~~~

``sqm_admission`` drives ``adm_cand_t`` from a register. In phase A it
describes the oldest descriptor of the input queue when that descriptor is
eligible in the slot, and ``valid`` is low otherwise. The flow-table lookup
for a descriptor is issued in a phase-B cycle on the lookup port of
``sqm_queue_mem``, and its data returns in the next cycle.

Phase-A decision
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``step1_valid``, ``step1_class``, ``step1_cells``
     - departure
     - admission
     - step-1 departure of this slot
   * - ``nonempty_after_step1[c]``
     - departure
     - admission
     - class c holds a packet after step 1
   * - ``disc_credits``
     - pushout
     - admission
     - free discard credits at the start of the slot
   * - ``take``, ``admit``, ``invalid_discard``
     - admission
     - departure
     - what step 2 does with the candidate
   * - ``discard_due``, ``discard_reason``, ``victim_class``,
       ``discard_high``
     - admission and loss calibration
     - departure
     - step 3 request; departure runs it only when step 1 removed nothing

Phase-B result
~~~~~~~~~~~~~~

``sqm_departure`` reports the removed packet (class, cells, whether it was a
pushout) in phase B, and ``sqm_admission`` updates occupancy and H at the end
of phase B. ``slot_events_t`` carries the slot's events to the counters in
``sqm_regs``.

Flow-table access
~~~~~~~~~~~~~~~~~

``sqm_regs`` registers a flow-table access in its first access-phase cycle,
together with nine times the written weight, and checks a write against the
bucket shift of its class in the next cycle. ``sqm_queue_mem`` takes the
request in the next phase B and reads the APB copy of the flow configuration
and the flow state there. The core reads the flow state in phase A only, and
the APB copy has no other reader, so the request is never held. The following
phase A decides the refusal, writes both configuration copies and sends the
new weight to ``sqm_departure``, and ``o_pready`` follows one cycle later. A
write that fails the static checks is sent to the table as a read, so it
changes nothing and completes after the same wait.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``sqm_regs``
     - ``sqm_queue_mem``
   * - a
     - access phase begins, request registered
     -
   * - a + 1 (or a + 2)
     - static checks, request valid
     - request taken in phase B, APB copy and flow state read
   * - next cycle (phase A)
     - response registered
     - refusal, configuration write, weight broadcast, clear bit set
   * - next cycle
     - ``o_pready``
     -

A write that enables a flow or changes its class clears the flow's previous
finish. The flow state table has no write port to spare for it under full
load, so the write sets the flow's bit in the previous-finish clear table
instead. The admission's phase-A read of the flow state also reads this bit
and masks the previous finish while it is set, and the admission's phase-B
write of the flow state clears it. A busy flow gets no bit, because the
removal of its last packet sets its previous finish again.

Calendar
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``set[0..1]``
     - set the bit of (class, zone, bucket)
   * - ``clear``
     - clear the bit of (class, zone, bucket)
   * - ``search``
     - find the first set bucket at or after a start position in the zone
       order of a class, given its current zone; one search per cycle, result
       two cycles later
   * - ``probe[0..1]``
     - read the bit of (class, zone, bucket) from the registered bitmap
   * - ``nonempty[c]``
     - class c has a set bit

A search sees every set and clear issued before it, and every set issued
while it is in flight. The start position is masked at all three summary
levels, so a walker can step past buckets whose flows it already holds.

Tables
------

Each table is one ``sqm_ram_1r1w`` and serves one read and one write per
cycle, so two reads and two writes per slot. Sizes are given for the default
build.

.. list-table::
   :header-rows: 1

   * - Table
     - Index
     - Contents
     - Bits
   * - flow configuration
     - flow
     - enable, class, inverse weight
     - 29
   * - flow configuration (APB copy)
     - flow
     - the same, written identically, for APB
     - 29
   * - previous-finish clear
     - flow
     - previous finish cleared by APB since the flow's last admission
     - 1
   * - flow state
     - flow
     - busy, tail descriptor, previous finish, its epoch, valid bit
     - 80
   * - descriptor
     - descriptor
     - handle, length, due time
     - 66
   * - descriptor link
     - descriptor
     - next descriptor of the flow, its length and a valid bit
     - 29
   * - free list
     - position
     - free descriptor numbers
     - 14
   * - timing queue entry
     - flow
     - finish time, head descriptor
     - 62
   * - timing queue link
     - flow
     - next flow of the bucket
     - 14
   * - bucket first
     - class, zone, bucket
     - first flow of the bucket
     - 14
   * - bucket last
     - class, zone, bucket
     - last flow of the bucket, for appends
     - 14
   * - bucket last (walker copy)
     - class, zone, bucket
     - the same, written identically, for the walker
     - 14

The end of a bucket's list is found by comparing a flow with the bucket's last
flow, so links are never cleared. A removal never writes bucket first,
because the walker reads bucket first only when it enters a bucket by search,
and every flow of a bucket that it has entered before is held or already
removed.

.. list-table:: Reads and writes per slot
   :header-rows: 1

   * - Table
     - Reads
     - Writes
   * - flow configuration
     - admission lookup, walker fetch
     - APB, sweep
   * - flow configuration (APB copy)
     - APB
     - APB, sweep
   * - previous-finish clear
     - admission append or stamp
     - APB, admission, sweep
   * - flow state
     - admission append or stamp, APB check
     - admission, removal
   * - descriptor
     - walker fetch, next-packet prefetch
     - admission
   * - descriptor link
     - walker fetch, next-packet prefetch
     - admission append
   * - free list
     - admission allocate
     - removal return
   * - timing queue entry
     - walker fetch (two)
     - restamp insert, new-flow insert
   * - timing queue link
     - walker fetch (two)
     - restamp append, new-flow append
   * - bucket first
     - walker entering a bucket (two)
     - insert into an empty bucket (two)
   * - bucket last
     - restamp append
     - restamp insert, new-flow insert
   * - bucket last (walker copy)
     - walker fetch, new-flow append
     - restamp insert, new-flow insert

Head windows
------------

Each class keeps a window of ``HEAD_WINDOW_DEPTH`` entries in schedule order.
An entry carries the flow, its finish time, bucket and zone, the head packet
(descriptor, handle, length, due time), the next packet of the flow when it is
known (descriptor, handle, length, due time and the product of its length
and the flow's weight), and whether the flow is the last of its bucket. The
walker fetches entries in schedule order: it follows the timing queue link of
the last fetched flow while that flow is not the bucket's last, and otherwise
searches the calendar from the next bucket. A fetch determines the flow's
successor before the entry can be removed, so the walker never resumes from a
removed flow.

The window and the fetches in flight form the frontier of the class. An
insert before the frontier's end is placed into the window at its position.
If the window overflows, its last entry is dropped, the fetches in flight are
cancelled, and the walker resumes from the new last entry. An insert at or
after the frontier's end is left to the walker, which finds it through the
tables and the calendar. An append to the bucket of an entry that the walker
has already found to be the bucket's last lands right behind it, so it is
placed into the window and clears that entry's last flag.

The admission candidate carries the product of the packet but not the weight.
``sqm_departure`` therefore keeps a short queue of looked-up weights that runs
in step with the input queue, so that a newly backlogged flow's window entry
has the weight for its restamps. A flow-table write of a weight is also sent
to every held entry and fetch in flight of that flow, and their products of
the next packet are computed again.

An insert's table writes are issued in the slot after its stamp, the first
insert in phase A and the second in phase B. The walker does one table fetch
and one calendar search per slot, shared by every class, and serves first the
class that holds the fewest entries.
