Known issues
============

Each line is a missed target, a failing or missing check, or a feature that
is not built yet, with its reason.

Design
------

* Timing is not closed. The EDD choice, the admission checks, the discard
  choice and the head windows now come from registered keys, registered
  compare results, all-pairs compare matrices and one level of position
  compares, but two parts of the slot loop are not yet within one compare
  level per cycle:

  * The walker serves the class with the fewest held entries through a
    serial chain in ``sqm_departure_fetch`` (-600.2 ps from its inputs in a
    unit run, +463.3 ps between its registers).
  * When a pushed-out head has no next packet and its flow gets an admission
    in the same slot, the new head's bucket is derived in the removal's
    cycle.

  The unit runs of ``sqm_virtual_time``, ``sqm_departure_apply``,
  ``sqm_admission`` and ``sqm_head_window`` fail on input-to-output paths
  (-423.2 ps, -444.9 ps, -198.4 ps and -853.2 ps) that only the full run can
  confirm. In ``sqm_head_window`` these end at ``o_head_source``,
  ``o_head_valid_next``, ``o_append_hit`` and ``o_append_base``, and every
  path into its registers meets the period. ``sqm_calendar``, synthesized
  alone at 4 classes and 1,024 buckets per zone, fails by 288.8 ps on the
  probe path from ``i_probe_class`` to ``o_probe_set``, also from input to
  output. The bit per bucket half added one 2:1 level to that read (-221.9 ps
  with one list per bucket). Its paths from registers have +1,629.7 ps.
* A weight write changes the products only of packets transferred from two
  cycles before the write completes (see Flow-table writes in
  ``doc/interface.rst``). Packets that are buffered or wait in the input
  queue keep the products of the old weight, because each product is formed
  at the lookup and stored with its descriptor. The architecture asks for
  every stamp computed from a fixed number of cycles after the write to use
  the new weight, including the products held in the head windows and those
  of waiting descriptors. A flow whose weight is changed while it is
  backlogged therefore takes the new rate only after its buffered packets
  have left.
* The discard counter stays within -max(LW, 1.0) to LW. For a loss weight
  below 1.0 it can reach below -LW (down to -1.0), so the requirement's
  invariant (within one loss weight of zero) holds only for LW of 1.0 or more.
  The testbench checks the wider range.
* The walker's ability to keep every class head in its window at one removal
  per slot is shown by tests and two assertions (``a_head_present`` and
  ``a_walker_idle``), and proved for a short bound only. ``walker_contention``
  passes seeds 201 to 320 at the minimum size with 20,000 packets. Other sizes
  and longer runs of that test have not been run. ``make formal`` proves
  ``a_head_present`` at the smallest size for 34 steps, which takes in the
  slot after the first departure that leaves its class a packet.
  ``make formal-deep`` proves it for 60 steps on bmc3, which takes in two
  flows of one class. Its cover run did not reach a pushout up to step 47
  and was stopped. The proof configures two flows, so contention for the
  walker and a full window are out of its reach at any depth.
* The RTL does not check ``NUM_CELLS`` against the full mark. Below 135 cells
  the full mark lies under the 63 cells that a length can give, and the
  admission's prepared full compare (``occupancy > FULL_MARK - cells``) wraps.
  Below 108 cells this changes the full decision for legal packets, and at
  80 cells ``a_prepared`` fires in simulation. The shipped range starts at
  2,048 cells, where the compare is exact.
* Pushouts of a class are not shared among its flows in proportion to their
  rates, which the requirement wants within 5 %. Every flow gets its
  weight's share of removals (transmits and pushouts together), but the
  split between the two is skewed. In ``make loss`` the worst flow of every
  point misses its rate share by 52 % to 478 %. The runs match the reference
  model packet for packet, so the behaviour follows the specification. The
  likely cause, inferred from the per-flow counts and not traced, is that
  EDD sends a class when its head packet is the oldest, so a flow with a
  short queue holds the head while its class waits and takes more of the
  class's pushouts.
* With 4 delay classes the loss rates of the classes of one loss priority
  spread by more than the 10 % that the requirement allows at three points
  of ``make loss`` (16.9 % and 11.5 % at target 128 and mix 3, and at mix 0.3
  15.8 % at target 8 and 13.8 % at target 128). The cause has not been traced.
* At target 128 and mix 1, which the bound allows, the loss-rate ratio reaches
  42.3 with 2 delay classes and 91.2 with 4. The low-priority classes must
  lose 128 of every 129 packets there, so they are often without a head when
  a full discard wants low priority, and the discard falls back to high
  priority.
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
  ``dv/tests/cases/known_failures.txt`` with the check. The regression runs
  one of them (``min loss_ratio 1``) with every check and a second point
  without the flow-share check, so that it still guards the loss ratio, the
  class spread and the loss weight. The flow-share check is made for every
  flow with 200 or more pushouts, where the sampling spread alone is about
  7 % of the share.
* The departure unit testbench plays the admission unit, so it never sends
  an invalid descriptor, a threshold pushout or a candidate that waits for
  room. It runs one build of 8 classes with 1,024 buckets per zone and one of
  4 classes with 4,096.
* ``cp_product_refresh`` no longer sees a product being replaced, because
  products travel with the descriptors. It counts a weight write that reaches
  a held entry whose next packet already has its product, which the
  specification allows to keep the old weight.
* ``make coverage`` misses two cover points of the test plan, an insert
  behind the window that the walker must fetch (``cp_search_missed_insert``)
  and a calendar search racing a clear (``cp_search_clear_race``). They are
  listed in ``dv/coverage/known_shortfalls.txt``, which the target reports
  but does not fail on. The race cannot happen at the top level, because the
  head windows request a search in phase A only and the walker clears
  buckets in phase B only. The calendar unit test reaches it.
  ``window_insert_behind`` aims at the missed insert with many flows of one
  class at full load, but a coverage build of the minimum size with seeds 5
  and 6 did not reach it. ``walker_contention`` seed 221 reached it at the
  minimum size only while its run failed. Since the walker queues an insert
  behind a search that has ended, prints added to a scratch copy of the RTL
  show that seeds 221, 225 and 230 of that test and ``window_insert_behind``
  seed 5 no longer reach the branch.
* One mutant is waived, m046, which changes the reason field of a transmit
  entry. The top level drops that field, because the transmit stream carries
  no reason, so no test at the ports can kill it, and the equivalence script
  proves mutants inside their own unit, where the field is an output. Its
  reason is in ``dv/mutants/known_survivors.txt``.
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
* The conservation proof in ``make formal`` is bounded at 34 steps, which
  reaches only the first packets that leave the block. k-induction does not
  converge. No pushout, class restart by a pushout, departure and pushout in
  consecutive slots or full discard lies within the bound. A discard runs
  only in a slot without a departure, so the 8 transmit credits must be spent
  first, which puts these events near step 50 at 16 cells. A full discard
  needs at least 135 cells (see Design), where the sweep alone takes 136
  cycles and simulation of the harness puts the earliest of the events at
  steps 168 to 171. ``make formal-deep`` asks for 56 steps at 16 cells and
  175 at 136 cells, each with a cover run. None of them has run to the end.
  At 16 cells bmc3 reported no failure in frames 0 to 32 and was stopped in
  frame 33, and the cover run gave no answer at step 50 after 7 minutes. At
  136 cells bmc3 was stopped after frame 9 and the cover run gave no answer
  at step 170 after 32 minutes.
* ``make long`` was run on this RTL for its 20 acceptance seeds (all pass).
  The 16 lines of ``dv/tests/cases/params.txt`` last ran (all pass) on the
  RTL before the head window fix of ``walker_contention``, the split of the
  head window and the departure into smaller modules, the merged first-set
  search of the calendar and the simpler meter and loss weight reads. The 10
  further seeds without resets were not run on either.

Sign-off
--------

* ``make synth`` of the full-size build has not finished in two attempts.
  ABC ran out of memory after 53 minutes on a shared machine the first time
  and was stopped after 60 minutes the second, both while mapping the
  calendar, which enters ABC as about 926,000 generic gates (the departure
  as 446,000). No cell count or slack of the full-size build exists. The
  per-unit figures of ``make synth UNIT=...`` in the README are the best
  figures.
* ``make pnr`` does not exist. The block, with its bitmaps in flip-flops, is
  far above the 40,000 cells that one layout takes, so layout must go unit by
  unit or at reduced sizes.
