Known issues
============

Each line is a missed target, a failing or missing check, or a feature that
is not built yet, with its reason.

Design
------

* Timing is not closed. The EDD choice, the admission checks, the discard
  choice, the walker's grants and the head windows now come from registered
  keys, registered compare results, all-pairs compare matrices and one level
  of position compares, but two parts of the slot loop are not yet within one compare
  level per cycle:

  * When a pushed-out head has no next packet and its flow gets an admission
    in the same slot, the new head's finish time and bucket are derived in
    the removal's cycle, from the candidate's product, which is ready only in
    that phase B.
  * The sum after a removal (the next finish time plus the product of the
    packet after it) and its bucket are formed in the removal's phase B and
    written into the restamped entry. This path has not been synthesized.

  The unit runs of ``sqm_virtual_time``, ``sqm_departure_apply``,
  ``sqm_admission`` and ``sqm_head_window`` fail on input-to-output paths
  (-423.2 ps, -444.9 ps, -198.4 ps and -853.2 ps) that only the full run can
  confirm. So does ``sqm_departure_fetch``, by -90.1 ps from ``i_bucket_shift``
  to the bucket of a next finish time (``o_place``) and by -45.9 ps from the
  held counts to the granted fetch. In ``sqm_head_window`` these end at ``o_head_source``,
  ``o_head_valid_next``, ``o_append_hit`` and ``o_append_base``, and every
  path into its registers meets the period. The probe path of
  ``sqm_calendar``, which failed by 288.8 ps in a unit run, is gone with its
  probe ports. The calendar without them has not been synthesized. A run of
  ``syn/run_synth.sh`` at 4 classes and 1,024 buckets per zone was stopped
  in ABC after 75 minutes on a loaded machine.
* The discard counter stays within -max(LW, 1.0) to LW. For a loss weight
  below 1.0 it can reach below -LW (down to -1.0), so the requirement's
  invariant (within one loss weight of zero) holds only for LW of 1.0 or more.
  The testbench checks the wider range.
* The walker's ability to keep every class head in its window at one removal
  per slot is shown by tests and two assertions (``a_head_present`` and
  ``a_walker_idle``), not proved. ``walker_contention`` passes seeds 201 to
  320 at the minimum size with 20,000 packets. Other sizes and longer runs of
  that test have not been run.
* ``make loss`` has not been rerun since the EDD key of a class became the
  oldest due time of its admissions (see Earliest due date in
  ``doc/interface.rst``). The ``make loss`` figures below were measured on
  the RTL that took the key from the head packet.
* The descriptor table and every head window entry still carry the due time
  of each packet (32 bits in each of 16,384 descriptor words and in each
  entry), although the EDD key no longer reads it. The due link table holds
  the same values again.
* Pushouts of a class were not shared among its flows in proportion to their
  rates, which the requirement wants within 5 %. In ``make loss`` the worst
  flow of every point missed its rate share by 52 % to 478 %. A model-only
  trace with three flows at rates 1:2:4 in each of two low-priority classes
  showed the cause. A flow whose queue is short for its rate has a young
  head packet, so while it was the head its class lost the EDD choice to
  older heads, and the pushouts of the class fell on it. With one class
  alone the shares were fair. The new key does not depend on the head flow.
  What remains is the spread of which removals of a flow are pushouts. A
  flow whose removals are pushed out with probability q has a relative spread
  of about sqrt((1 - q) / d) after d discards, which is 6.7 % at d = 200 and
  q = 0.1 (a high-priority class at target 8). The 5 % figure is therefore
  expected to be missed on some flows with a few hundred discards, whichever
  key is used.
* With 4 delay classes the loss rates of the classes of one loss priority
  spread by more than the 10 % that the requirement allows at three points
  of ``make loss`` (16.9 % and 11.5 % at target 128 and mix 3, and at mix 0.3
  15.8 % at target 8 and 13.8 % at target 128). Model-only runs of the mix
  0.3 points gave the same spread with both keys. At mixes of 0.5 and below
  the window closes within about one load-meter interval, while the deficits
  follow meters that average about four intervals, so the spread is that of
  the offered counts in the window. The target 128, mix 3 point was not
  reproduced in the model-only runs.
* At target 128 and mix 1, which the bound allows, the loss-rate ratio
  reached 42.3 with 2 delay classes and 91.2 with 4. With the old key the
  low-priority classes won the EDD choice often enough to drain, so full
  discards that wanted low priority often found no low-priority packet
  buffered at all, or only flows that were not yet visible, and fell back
  to high priority. A rule that lets such a discard wait for a hidden flow
  was tried in the model and changed nothing measurable, so the fallback rule
  is unchanged. With the new key the model-only run of this point reached the
  target without a fallback.
* ``sqm_calendar.sv`` (about 630 lines that are neither blank nor comments)
  and ``sqm_top.sv`` (about 690) are longer than the 600 lines of logic after
  which a module is split.
* The calendar bitmaps are flip-flops (about 135,000 bits at full size, one
  for each half of a bucket), which makes the block far larger than the
  40,000 cells that the layout flow takes whole.

Verification
------------

* At two-to-one overload the loss-rate ratio cannot exceed 2 / (1 - m) for a
  low-to-high mix m below 1. The ``make loss`` points at mixes 0.3 and 0.5
  for targets 8, 32 and 128, and at mix 0.8 for targets 32 and 128, lie at or
  above that bound (2.86, 4 and 10). They run and report the ratio that they
  reach against the requirement's figure.
* The ``make loss`` points that fail a check are listed in
  ``dv/tests/cases/known_failures.txt`` with the check, from the last run on
  the RTL with the old key. The regression runs one point with every check at
  2 delay classes (``min loss_ratio 1``) and one at 4 (``flows_max
  loss_ratio 3``), and a second point at 2 delay classes without the
  flow-share check, so that it still guards the loss ratio, the class spread
  and the loss weight. With the new key in the RTL, ``min loss_ratio 1``
  still fails the flow-share check, by 6.4 % on a flow with 372 discards
  (279 % with the old key), and its line gives that figure. ``flows_max
  loss_ratio 3`` fails the same check by 5.4 % on a flow with 225 discards,
  while its loss ratio (7.91) and class spreads (5.8 % low, 1.9 % high) are
  within their limits. The flow-share check is made for every flow with 200 or more
  pushouts, and each run prints the discards of its worst flow.
* The departure unit testbench plays the admission unit, so it never sends
  an invalid descriptor, a threshold pushout or a candidate that waits for
  room. It runs one build of 8 classes with 1,024 buckets per zone and one of
  4 classes with 4,096.
* ``make coverage`` misses two cover points of the test plan, an insert
  behind the window that the walker must fetch (``cp_search_missed_insert``)
  and a calendar search racing a clear (``cp_search_clear_race``). They are
  listed in ``dv/coverage/known_shortfalls.txt``, which the target reports
  but does not fail on. The race cannot happen at the top level, because the
  head windows request a search in phase A only and the walker clears
  buckets in phase B only. The calendar unit test reaches it.
  The missed insert is placed when the walker holds no lister and no found
  bucket and its search has ended or starts after the insert. The ended
  search cannot be the cause, because ``a_walker_idle`` checks at the end of
  every slot that an idle walker holds every flow of its class, and an insert
  into such a class is placed earlier by the branch for a class whose flows
  are all held. A search that starts after the insert needs a slot whose
  removal empties the window while the walker still searches for a flow
  further on, with the insert landing in the removed head's bucket half or
  before it. That happens only while other classes take the walker's searches,
  and no test has been built to aim at it. ``window_insert_behind`` (seeds 5
  and 6) and ``walker_contention`` (seeds 221, 225 and 230) missed it in
  coverage builds or with prints in a scratch copy of the RTL. The seeds of
  ``make walker-seeds`` were run on builds without coverage, so whether they
  reach it is not known.
* ``.ci/run`` limited to two cores (``time taskset -c 0,1 .ci/run``) takes
  84 minutes (5,021 s, 156 minutes of user CPU time, every target passing),
  under the 100 minutes asked for but by 16 minutes only. Most of its CPU
  time goes to the 124 simulations of the regression on coverage builds, the two coverage
  builds of the testbench and the mutant copies. Coverage builds simulate
  more slowly than plain ones, largely because of the line counters of the
  calendar's per-word registers (see Simulation speed in ``dv/README.md``),
  and they stay at ``-Os`` because they ran slower at ``-O2``. The mutant
  baselines also run the calendar, departure and loss-calibration unit tests
  a second time beside ``make test``. A run on all eight cores was not
  measured on this release, only one on six (27 minutes).
* The conservation proof is bounded at 34 cycles, which reaches only the
  first packets that leave the block. k-induction does not converge. Full
  discards are not reached at that size, because the full mark lies below
  zero cells.
* On the RTL with the class due queues, the departure unit test (39 runs),
  every ``min`` line of the regression (67 pass, ``min loss_ratio 1`` a
  known failure), ``flows_max loss_ratio 3`` and 13 ``default`` lines
  (``bound_change``, the scheduling tests, ``one_class``, ``all_classes 5``,
  ``overload 1``, ``reset 1`` and ``due_wrap 1``) were run on plain builds.
  The other ``default`` lines, the coverage builds of ``make test``, ``make
  formal``, ``make mutants``, ``make long`` and ``make loss`` were not run on
  it, and the figures below that name ``this RTL`` predate it.
* ``make long`` was run on this RTL for its 20 acceptance seeds (all pass).
  The 16 lines of ``dv/tests/cases/params.txt`` last ran (all pass) on the
  RTL before the head window fix of ``walker_contention``, the split of the
  head window and the departure into smaller modules, the merged first-set
  search of the calendar and the simpler meter and loss weight reads. The 10
  further seeds without resets were not run on either.
* The calendar without probe ports (a flow list table for empty lists, and
  the links of the inserts a cycle later) came after the figures above. On
  it, the calendar unit test (6 runs), ``make formal-calendar``, the
  departure unit test (37 runs), ``make lint``, ``make elab`` and all 125
  lines of ``dv/tests/cases/regress.txt`` (69 ``min``, 56 ``default``) were
  run, with ``dv/run_regress.sh`` on plain builds. They pass, except the
  known ``loss_ratio`` line. ``make long``, the lines of ``params.txt``,
  ``make coverage``, ``make mutants`` and the conservation proofs were not
  run on it.

Sign-off
--------

* ``make synth`` of the full-size build has not finished in two attempts.
  ABC ran out of memory after 53 minutes on a shared machine the first time
  and was stopped after 60 minutes the second, both while mapping the
  calendar as it was then, with its probe ports and the read of the cleared
  word, which entered ABC as about 926,000 generic gates (the departure as
  446,000). The calendar without those reads has not been run at full size.
  No cell count or slack of the full-size build exists. The
  per-unit figures of ``make synth UNIT=...`` in the README are the best
  figures.
* ``make pnr`` does not exist. The block, with its bitmaps in flip-flops, is
  far above the 40,000 cells that one layout takes, so layout must go unit by
  unit or at reduced sizes.
