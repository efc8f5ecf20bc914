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
* The refusal of a class change or disable tests the flow state read in
  phase B of the slot before the one in which the write completes. That read
  misses a removal that empties the flow in either slot and an admission in
  the second, so the answer can differ from the reference model. Descriptors
  that wait in the input queue do not count as packets of the flow yet. The
  tests change the class of a flow only after it has drained.
* The walker's ability to keep every class head in its window at one removal
  per slot is shown by tests and an assertion, not proved.
* Pushouts of a class are not shared among its flows in proportion to their
  rates, which the requirement wants within 5 %. A pushout takes the class
  head in a slot that the MAC leaves free, while EDD sends a class when its
  head packet is the oldest. A flow with a short queue has a young head
  packet, so its class tends to wait while that flow is the head, and the
  flow takes more of the class's pushouts, which keeps its queue short. Every
  flow still gets its weight's share of removals (transmits and pushouts
  together). The mechanism was inferred from these per-flow counts. In ``make loss`` the worst
  flow of every point misses its rate share by 51 % to 475 %, and the runs
  match the reference model packet for packet, so the behaviour follows the
  specification.
* With 4 delay classes the loss rates of the classes of one loss priority
  spread by more than the 10 % that the requirement allows at three points
  of ``make loss``. At target 128 and mix 3 the low-priority class of delay
  class 0, which has the smallest load and the shortest delay bound, loses
  15.4 % less than the others. It is likely often without a head when a low
  discard falls due, and its deficit saturates at the meter sum meanwhile, so
  the discards that it misses are not made up. This was inferred from the
  counts and not traced. At mix 0.3 (targets 8 and 128, 15.7 % and 13.7 %)
  the spread is among the high-priority classes, where most discards are
  fallbacks and each class has only 400 to 1,600 pushouts in the window.
* At target 128 and mix 1, which the bound allows, the loss-rate ratio reaches
  42.9 with 2 delay classes and 91.3 with 4. There the low-priority classes
  must lose 128 of every 129 packets, so they are often without a head when a
  full discard wants low priority, and the discard falls back to high
  priority.
* The calendar bitmaps are flip-flops (about 70,000 bits at full size), which
  makes the block far larger than the 40,000 cells that the layout flow takes
  whole.

Verification
------------

* The fairness check on every departure and the rate measurement with
  pushout active over 100,000 cycles are not built.
* At two-to-one overload the loss-rate ratio cannot exceed 2 / (1 - m) for a
  low-to-high mix m below 1, because even losing every low-priority packet
  leaves half of the offered load to discard. The ``make loss`` points at
  mixes 0.3 and 0.5 for targets 8, 32 and 128, and at mix 0.8 for targets 32
  and 128, lie at or above that bound (2.86, 4 and 10). They run and report
  the ratio that they reach, which does not fail them.
* The ``make loss`` points that fail a check are listed in
  ``dv/tests/cases/known_failures.txt`` with the check. The regression runs
  one of them (``min loss_ratio 1``) with every check and a second point
  without the flow-share check, so that it still guards the loss ratio, the
  class spread and the loss weight.
* The flow-share check is made at the end of the window for every flow with
  200 or more pushouts. At 200 pushouts the sampling spread alone is about
  7 % of the share, so even a design that shares pushouts exactly by rate
  could miss 5 % on its least-discarded flows.
* The loss-accuracy grid is not built.
* ``sqm_departure`` has no unit testbench.
* ``make coverage`` has not been run on the rebuilt admission, loss
  calibration, EDD, departure, calendar, queue memory and registers. The
  cover points and exclusions follow the rebuilt units and the coverage
  builds compile and run. On a shared machine at three jobs each run of the
  regression takes 150 to 220 seconds, so ``make test`` needs well over an
  hour, and it had not finished when this list was last updated. No figure
  of the current RTL exists yet.
* The last ``make coverage`` run, before the rebuild, missed 90 % line
  coverage in ``sqm_head_window.sv`` (88.9 %) and two cover points of the
  test plan, a missed insert behind the window and a calendar search racing a
  clear. They are listed in ``dv/coverage/known_shortfalls.txt``, which the
  target reports but does not fail on.
* ``cp_product_refresh`` no longer sees a product being replaced, because
  products now travel with the descriptors and a held entry keeps the
  product of its next packet. It counts a weight write that reaches such an
  entry, which the specification allows to keep the old weight.
* Four of the 23 mutants (m002, m007, m018 and m023) survive their tests and
  have neither a killing test nor an equivalence proof yet. They are listed
  with their reasons in ``dv/mutants/known_survivors.txt``, which
  ``make mutants`` reports but does not fail on.
* The mutant table holds 23 live rows, not 30. Seven rows lost their lines:
  four because their old text occurs twice in its file, and three (m008,
  m009 and m010) with the rewrites of the queue memory, the registers and the
  calendar. The refill draw (``scripts/mutants/draw.py --live 30``) waits for
  the rewrite of the scheduling units.
* ``make coverage`` misses 90 % line coverage in ``sqm_head_window.sv``
  (88.9 %) and two cover points of the test plan, a missed insert behind the
  window and a calendar search racing a clear. They are listed in
  ``dv/coverage/known_shortfalls.txt``, which the target reports but does not
  fail on.
* The mutant run of the current table of 30 rows was stopped before it
  finished, because each top-level mutant took 10 to 15 minutes to build and
  run on a shared machine at three tests at once. It reached four rows: m003
  and m014 were killed, and m002 and m005 survived. In
  ``dv/mutants/mutants.tsv`` a row that this run did not reach shows
  ``drawn``, or the status of its last run on earlier RTL.
* m002 (the restart of a head window tied off) survives the quick list. It
  has neither a killing test nor a proof, and ``make mutants`` fails on it.
* m005 (the first-item test of the window's queue check tied to true)
  survives the quick list. It has neither a killing test nor a proof, and
  ``make mutants`` fails on it.
* m018 (the initial value of the window's remaining-entry count) is not
  expected to change the design, because that variable is written before
  every read. Its eqy proof was stopped after 15 minutes without a verdict,
  so the row stays open.
* ``min no_low_packet 5`` and ``min restart_prev_finish 5`` fail on the
  unmutated design, so they are left out of the mutants' quick list
  (``dv/tests/cases/mutant_quick.txt``) until they pass.
* The conservation proof is bounded at 34 cycles, which reaches only the
  first packets that leave the block. k-induction does not converge. Full
  discards are not reached at that size, because the full mark lies below
  zero cells.
* ``make long`` has not been run on its current list, in which each of the
  20 acceptance seeds sends 200,000 packets after the last of three resets
  under traffic. Seed 101 alone was started, on the RTL before the calendar
  rewrite, and the wall-clock limit stopped it after 280,000 of its about
  305,000 packets on a shared machine.
* The CI time on two cores has not been measured. The run was stopped
  before it finished on a machine shared with other jobs (see the README).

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
