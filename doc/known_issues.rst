Known issues
============

Each line is a missed target, a failing or missing check, or a feature that
is not built yet, with its reason.

Design
------

* Timing is not closed. Phase A of a slot chains the EDD choice, the admission
  decision and the discard choice across three units, and phase B chains the
  stamp, the bucket of the new finish time and the window insert. Neither is
  pipelined for 384 MHz yet. ``make synth`` has not produced a timing report
  of the full-size build (see Sign-off).
* Within a bucket, flows leave in insertion order. This allows close to two
  bucket widths of unfairness where the requirement allows one (review R13).
  Two lists per bucket, chosen by the finish-time bit below the bucket index,
  are not built.
* A weight written while a descriptor of the flow waits in the input queue for
  more than eight slots can leave the flow's later restamps on the old weight
  until the walker fetches the flow again. The specification requires the new
  weight for packets transferred 16 cycles after the write.
* The discard counter stays within -max(LW, 1.0) to LW. For a loss weight
  below 1.0 it can reach below -LW (down to -1.0), so the requirement's
  invariant (within one loss weight of zero) holds only for LW of 1.0 or more.
  The testbench checks the wider range.
* A flow-table access over APB waits for a cycle in which neither the
  admission lookup nor the walker uses the table's read port. Under one
  enqueue per slot it can wait until the traffic stops (seen in the ``min``
  build with 64-byte packets at 400 % load).
* The walker's ability to keep every class head in its window at one removal
  per slot is shown by tests and an assertion, not proved.
* The calendar bitmaps are flip-flops (about 70,000 bits at full size), which
  makes the block far larger than the 40,000 cells that the layout flow takes
  whole.

Verification
------------

* The acceptance runs of the requirements (20 seeds of 200,000 packets with
  MAC stalls and reset under traffic) are not run. A list of longer runs is in
  ``dv/tests/cases/long.txt`` but has no make target yet.
* The fairness check on every departure, the loss-accuracy grid and the rate
  measurements of the requirements are not built.
* ``sqm_departure`` has no unit testbench.
