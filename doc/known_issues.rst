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
  are not built. ``fairness_bucket_order`` and ``fairness`` fail for this
  reason and are listed in ``dv/tests/cases/known_failures.txt``. In
  ``fairness_bucket_order`` two flows of equal weight drift apart by 1.65 times
  the bound (466,944 virtual bytes against 282,624 at the default size).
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

* The loss-accuracy grid is not built.
* ``sqm_departure`` has no unit testbench.
* ``make coverage`` misses 90 % line coverage in ``sqm_head_window.sv``
  (88.9 %) and two cover points of the test plan, a missed insert behind the
  window and a calendar search racing a clear. They are listed in
  ``dv/coverage/known_shortfalls.txt``, which the target reports but does not
  fail on.
* Eight of the 30 mutants survive their tests and have neither a killing
  test nor an equivalence proof yet. They are listed with their reasons in
  ``dv/mutants/known_survivors.txt``, which ``make mutants`` reports but does
  not fail on.
* The conservation proof is bounded at 34 cycles, which reaches only the
  first packets that leave the block. k-induction does not converge. Full
  discards are not reached at that size, because the full mark lies below
  zero cells.
* The ``make long`` figure was measured before the last RTL change (the reset
  of the multiplier's valid pipe).

Sign-off
--------

* ``make synth`` of the full-size build did not finish: ABC mapping of about
  1.65 million generic gates ran for more than an hour and was stopped. No
  cell count or slack of the full-size build exists yet.
* ``make pnr`` does not exist. The block, with its bitmaps in flip-flops, is
  far above the 40,000 cells that one layout takes, so layout must go unit by
  unit or at reduced sizes.
* ``sqm_departure.sv`` holds about 680 lines of logic, above the 600-line
  guide for one file.
