Design review
=============

Each row is a case that broke an earlier form of the design, or that its
documents left undecided, worked step by step through the plan, the
specification or the microarchitecture. The row gives its severity, the fix
or the reason for none, and the test or run that covers it. R1 to R21 were
worked through the plan. R22 to R28 and R30 concern the calendar section of
the microarchitecture and the table ports, R32 to R36 the class due queue of
the specification, and R37 to R39 the weight rule of the specification and
its section of the microarchitecture. R29, R31 and R45 to R48 were found by
tests, and R49 by reasoning. R40 to R44 were worked through the section on paths between units,
the EDD key field and the zone flip rule. The class due queue of R32 to R36 was removed when the key returned to
the head packet, and those rows keep the case that they were written for.

A test named in the last column runs in CI, in ``make test`` (the unit tests,
the reference model's own cases and the regression lists
``dv/tests/cases/regress.txt`` and ``dv/tests/cases/mutant_tests.txt``),
``make coverage`` or ``make formal``. A run that is made outside CI names its
make target and says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The discard counter was clamped at +LW on every discard. With target 8
       and mix 0.3 (LW = 2.4) three low discards fall per high one, so the
       ratio comes out 25 % high.
     - high
     - Low discard when CNT + 1 <= LW, no clamp on ordinary discards, so CNT
       stays in (-1, LW] and the long-run ratio is exactly LW. Clamp only
       after a fallback discard and at an LW load.
     - Loss-calibration unit test (counter rule, fallback clamps and loads
       against its model), ``no_low_packet`` and the ``overload`` runs against
       the reference model. ``loss_ratio`` at target 8 and mix 1.4 in two
       lines of the regression (known failures for their flow shares), and
       at target 8 and mixes 0.3 and 1.4 (LW near 2.4 and 11.2) in
       ``make loss``, which runs outside CI.
   * - R2
     - Every discard added every class's meter to its deficit. The high
       classes saturated during low discards and the lowest class took every
       high discard.
     - high
     - A discard updates only the deficits of its own loss priority, which
       then sum to a constant and saturate only for classes without packets.
     - Loss-calibration unit test (deficits of one priority against its model)
       at 2 and 4 delay classes. ``loss_ratio`` checks the loss-rate spread
       of the classes of each priority at 2 and 4 delay classes, in five
       lines of the regression and over the grid of ``make loss``, which runs
       outside CI.
   * - R3
     - Inserts were placed in the head window only before its last entry. An
       insert behind the last entry but before a fetch in flight was skipped,
       an append behind a held bucket tail left a stale link, and an empty
       window never took a lone flow's restamp.
     - high
     - The window and the fetches in flight form a frontier. Inserts before
       its end go into the window and cancel fetches behind them, appends
       behind a held tail land in the window, and an empty class takes the
       insert directly.
     - ``many_flows_bucket``, ``one_flow_per_bucket``, the regression's window
       cover points (insert before the frontier end, append behind a held tail,
       window overflow) in ``make coverage``, the assertion that every class
       holding packets has its head in the window (``a_head_present``, also
       proved to 34 steps by ``make formal-head_present``), and the departure
       unit cases ``frontier_full``, ``frontier_tail``, ``frontier_flight``
       and ``frontier_empty``.
   * - R4
     - The calendar search always returned the first set bucket of the zone,
       which the window already held, so one flow per bucket fell to about
       one removal every six cycles.
     - medium
     - The search starts from a position masked at all three summary levels,
       and the walker searches from the bucket after its last entry.
     - Calendar unit test (every start-position case, both zones), the
       calendar proof (``make formal-calendar``, unbounded),
       ``one_flow_per_bucket`` (one removal per slot measured), and the
       departure unit case ``masked_search``.
   * - R5
     - Restamping from a monotonic V = max(V, F) lost service inside a bucket,
       and rounding each step to a whole virtual byte drifted by about 0.74
       per packet at w = 257/256.
     - high
     - V is the finish time of the packet last removed, a backlogged flow is
       restamped from its own removed finish, and finish times keep the 8
       fraction bits of the exact product.
     - Every regression run checks the restamp rule against the model, with
       weights that have fraction bits. ``fairness`` checks the bound on every
       removal of 64 flows spanning 1:1000.
   * - R6
     - The per-flow previous finish was dropped. A flow that emptied in a busy
       class and moved to another class was stamped far from the formula.
     - medium
     - The previous finish is kept per flow and used only while it lies less
       than one bucket width ahead of V. A class change or an enable clears
       it.
     - ``class_move`` (a flow that emptied a busy class is moved to another
       class and refilled, refilled within one bucket width, then disabled,
       enabled and refilled).
   * - R7
     - A restamp and an admission into two non-empty buckets needed more than
       two writes per slot on one table.
     - high
     - Links and bucket pointers are tables of their own, and every table
       serves at most two reads and two writes per slot (see Tables in the
       microarchitecture).
     - Port-use assertions on the tables in ``sqm_departure``,
       ``sqm_departure_apply``, ``sqm_walker`` and ``sqm_queue_mem``, the
       ``all_classes`` runs at 400 % load of 64-byte packets, and the
       departure unit case ``restamp_insert``.
   * - R8
     - EDD compared due times pairwise modulo 2^32. Three heads spread around
       the circle beat each other in a cycle and no class won.
     - high
     - The key is (due - now) as a signed number clamped to -2^30 .. 2^30 - 1,
       delay bounds stay below 2^30, and ties go to the lowest class.
     - ``due_wrap`` (CYCLE written near 2^31 and 2^32 between arrivals, and
       bounds near 2^30 in one line), the EDD clamp cover points in
       ``make coverage``, and the
       departure unit cases ``edd_wrap``, ``edd_clamp`` and ``edd_overdue``.
   * - R9
     - "A full discard stays due" and "a full discard is due while occupancy
       is above the mark" gave different traces, and the slot that chose the
       victim was not fixed.
     - medium
     - The full-discard check is made afresh in every slot, nothing is
       latched, and priority, class and victim are chosen in the slot that
       runs the discard.
     - ``mark_recovers``.
   * - R10
     - At two-to-one overload the loss-rate ratio cannot exceed 2 / (1 - m)
       for a low-to-high mix m below 1, so targets 8, 32 and 128 are out of
       reach below mixes of 0.75, 0.9375 and 0.984.
     - high (requirement)
     - No design change. The full grid is run and the unreachable points are
       reported against the requirement with the bound.
     - ``make loss``, outside CI, runs targets 8, 32 and 128 at mixes 0.3 to
       3 and reports the points above the bound with the ratio that they
       reach.
   * - R11
     - A delay bound change could be applied to stored arrival times by the
       RTL and to due times by the model.
     - low
     - The due time is computed at admission and stored with the descriptor,
       so a bound change applies to later packets only.
     - ``bound_change``.
   * - R12
     - A previous finish from before a class restart was used as current. A
       flow that emptied the class 4,095 times carried a finish near one
       bucket width into the restarted class and fell a whole bucket behind
       a fresh flow.
     - high
     - Each class counts its restarts in a 16-bit epoch, stored with the
       flow's previous finish, which is used only while the epochs match.
     - ``restart_prev_finish`` and ``epoch_wrap``.
   * - R13
     - Insertion order within a bucket allows nearly two bucket widths of
       unfairness where the requirement allows one (509,400 against 363,520
       virtual bytes in the worked case).
     - high
     - Two lists per bucket, chosen by the finish-time bit below the bucket
       index, with the lower half served first (see R20). Flows leave in
       insertion order only within a half, so the ordering error stays within
       one bucket width.
     - ``fairness_bucket_order`` (X at inverse weight 100,000 sets the bucket
       width, I and J fill buckets in opposite order of packet size) and
       ``fairness``, both with the fairness check on every removal, on the
       default and minimum builds.
   * - R14
     - An invalid descriptor was discarded without a discard credit, so the
       discard queue could overflow and leak a handle.
     - high
     - Step 2 needs a free discard credit for an invalid descriptor, which
       otherwise waits at the head of the input queue. Step 3 uses the credits
       left after step 2.
     - ``invalid_last_credit`` and the ``invalid`` runs with the discard stream
       stalled.
   * - R15
     - With one next packet held, a lone backlogged flow cannot be removed in
       every slot, because the link read, descriptor read and multiply of the
       packet after it take three cycles.
     - medium
     - A window entry holds the head packet and the next packet with its
       product, and the next one is prefetched as soon as the record is used.
     - ``lone_flow_rate`` (one removal per slot measured) and the assertion
       that a restamp product is ready (``a_restamp_ready``).
   * - R16
     - The timing queue link needed three writes in a slot when a removal had
       to clear the removed flow's link.
     - high
     - Links are never cleared. The walker finds the end of a bucket by
       comparing with its own copy of bucket last, written like the original.
     - ``many_flows_bucket`` and every regression run, whose model keeps real
       bucket lists.
   * - R17
     - A tree of compares for EDD is three compare levels before the admission
       select, and a victim tree over the deficits or a CNT update followed by
       its compare is two. None fits the 2,604 ps clock.
     - high
     - EDD and the victim choice are all-pairs compare matrices on registered
       keys and deficit sums. The admission checks are made for no departure
       and for each class's head departing, and selected by the EDD winner.
       CNT and the deficits are computed for every update that the slot can
       make and only selected in the apply cycle.
     - ``make synth``, outside CI, times the full-size build and lists the
       slack of each unit (see Timing in the README). Its last run misses the
       clock (see the known issues), so no run shows this case closed yet.
       The whole regression runs on the restructured units.
   * - R18
     - With only the next packet held, a lone 64-byte flow needs a link read,
       a descriptor read, the multiply and a 48-bit add after its entry is
       placed, so it gets a removal every two or three slots.
     - high
     - Products are formed at admission and stored with the link. A window
       entry holds its next packet with the finish time and bucket already
       added, and the packet after it with its product, so a removal places
       the restamp by bucket compares alone.
     - ``lone_flow_rate`` and ``one_flow_per_bucket`` (one removal per slot),
       ``lone_flow_pushout``, where pushouts take the lone flow's head
       between departures, and the departure unit case ``lone_flow``.
   * - R19
     - A new flow stamped while its class restarts in the same slot took V
       from the removed head instead of zero, and a full discard in the slot
       that admits into an empty class pushed out a packet that the
       registered decision cannot see.
     - high
     - V after step 1 has three values (unchanged, the removed finish time,
       zero on restart). A flow that becomes backlogged in slot k is a head
       from slot k + 2 (``VISIBLE_LATENCY``). It counts toward its class
       meanwhile, and EDD, eligibility and the fallback and threshold tests see
       visible heads only.
     - ``restart_arrival``, ``empty_class_discard``, ``pushout_restart`` and
       ``same_packet``, the reference model's cases ``restart_and_arrival``,
       ``visible_order``, ``visible_fallback`` and ``visible_pushout``, and
       the assertions that a decision never names a class without a visible
       head (``a_visible_decision``) and that a pushout never removes the
       packet admitted in its slot (``a_pushout_not_admitted``, bound in the
       regression's coverage builds).
   * - R20
     - With two lists per bucket the walker followed the lower list's empty
       link to the next bucket and skipped the upper list, and a removal that
       emptied one half cleared the bucket bit while the other half held a
       flow.
     - high
     - Positions are ordered by zone, bucket and half. The calendar keeps a bit
       per half with the summaries over both halves, so a bucket stays in the
       summaries until both halves are empty. A search returns a half, and the
       walker searches from the upper half of a bucket after its lower list.
     - ``bucket_halves`` and ``halves_drain`` (both halves of one bucket
       behind a full window, then drained), ``halves_one_empty`` (the lower
       half emptied while the upper half holds a flow), the reference model's
       case ``bucket_halves``, the calendar unit test (set and clear of each
       half, a search from an upper half, one half emptied while the other
       holds a flow), the departure unit's ``bucket_halves`` case,
       the calendar proof at the half level, ``fairness_bucket_order`` and
       ``fairness``.
   * - R21
     - Giving APB the admission lookup's port costs an enqueue slot per access
       under full load, and a class change accepted while a descriptor of the
       flow waits in the input queue admits it into the old class.
     - medium
     - APB reads its own copy of the flow configuration, written with the
       first, so every flow-table access ends within four cycles. A write
       takes effect between two slots and applies from the transfer two
       cycles before it completes. The refusal of a class change or disable
       counts the descriptors of the flow in the input queue, found by a
       parallel compare against a flow-ID register per queue entry and
       pipeline stage. The entry is read at the lookup after the transfer.
       A later weight write reaches waiting and buffered packets through the
       admission's queued descriptors and the refresh of held entries (see
       R37 to R39).
     - ``flow_table_load`` (reads and weight writes every 1,000 cycles at
       400 % load, enqueue rate measured), ``flow_table_first_cycle``, and
       ``waiting_weight_change``, ``waiting_class_change`` and
       ``waiting_disable`` (a descriptor waiting for more than eight slots,
       then transfers from S(j) - 4 to S(j) + 1 around a write that
       completes in S(j) + 1). The scoreboard checks the completion cycle of
       every APB access, and the reference model's case
       ``flow_table_timing`` the boundary.
   * - R22
     - Two flows of one half restamped into one empty list in consecutive
       slots. The second reads bucket last in the cycle that the first writes
       it, and if it read the old tail it would also find the list empty,
       write bucket first over the first flow and lose it.
     - high
     - No fault in the RTL, because every table returns a write issued in
       the cycle of the read (``sqm_queue_mem_table``). The calendar section
       did not say so and now does.
     - ``fairness``, ``fairness_bucket_order`` and ``one_flow_per_bucket``
       (equal flows restamped into shared lists), the departure unit test.
   * - R23
     - A flow empties and is admitted again in one slot, and its new stamp
       lands in the list that it has just left. Bucket last of that list names
       the flow itself, and the flow list read returns the entry that the
       flow writes in the same cycle, so the list looked non-empty. The flow
       was linked behind itself and bucket first kept a flow that had left,
       which would be sent again.
     - high
     - An insert whose old tail is its own flow finds its list empty, since
       a flow that is being inserted is in no list. An assertion checks that
       no flow is linked behind itself.
     - ``own_tail_refill`` (one flow alone in its class, refilled in the slot
       that empties it) on the default and minimum builds,
       ``restart_arrival``.
   * - R24
     - A search from the upper half of a bucket in a word that also holds an
       earlier set half would return that earlier half if the located word
       were read whole, and a set racing the search before its start would be
       taken.
     - high
     - No fault in the RTL. The start group is located only through its
       masked word, the located word is masked below the start half, and a
       racing set counts only at or after the start. The calendar section now
       states the masks.
     - Calendar unit test (starts near a set half, starts in an upper half
       that skip the lower one), the calendar proof
       (``make formal-calendar``).
   * - R25
     - The clear of a half relies on the last-of-list flag of the removed
       entry, and the section did not say what keeps the flag exact when an
       insert is appended behind a held or fetched flow.
     - low
     - Stated with the units that keep it: the fetch compares with bucket
       last including pending writes (``sqm_walker``), and an append behind a
       held entry clears its flag (``sqm_head_window_insert``). The calendar
       asserts that every clear names a set half.
     - The assertion in every top-level run, ``halves_drain``,
       ``halves_one_empty``, ``window_insert_behind``.
   * - R26
     - After a class restart, a search from the old start could miss a stamp
       at bucket 0 of zone 0 and leave the class with a flow but no head, and
       a search in the restart slot could return the emptied half.
     - low
     - No fault in the RTL. A restart ends the class's scan, no insert of the
       class falls in that slot, and the next search starts behind the next
       insert, in a later phase A. The section now says so.
     - ``restart_arrival``, ``pushout_restart``, ``own_tail_refill``.
   * - R27
     - The cycle of the invalid flow list entry of a deferred restamp that
       is dropped was not given, so a clash with another flow list write could
       not be ruled out.
     - none
     - It is written in the phase A in which the restamp would have been
       written, which carries no other flow list write. Assertions check one
       write per cycle.
     - ``walker_contention`` (stamps placed before late restamps, six seeds
       in the regression and the seed ranges of ``make walker-seeds`` outside
       CI) and the assertions in every top-level run.
   * - R28
     - One removal per slot with one flow per bucket needs one list found per
       slot, which holds only if a search result starts the next search
       without a cycle in between.
     - low
     - No fault in the RTL. The result registered in phase B gives the start
       of the next search in the following phase A. The section now says so.
     - ``one_flow_per_bucket`` (one removal per slot measured).
   * - R29
     - Found by the departure unit test. Bucket last is not initialized, so
       a list that was never used can name a flow number at or above
       ``NUM_FLOWS``. The flow list read used its low bits, which can be the
       flow being inserted, whose entry is written in the same cycle, so an
       empty list looked non-empty and bucket first was never written.
     - high
     - The flow list returns no list for a flow number past the build's
       flows.
     - Departure unit cases ``restamp_insert`` (8 classes, 1,024 flows) and
       ``random`` seed 4, which failed before the fix, and every run of the
       minimum build.
   * - R30
     - A flow stamped into the current zone while the only visible flow of
       its class lies in the other zone is skipped as a head until it is
       visible. The removal of the visible flow then flips the current zone,
       and the waiting flow falls behind every stamp of the next zone. With a
       bucket shift of 20, a flow of inverse weight 100,000 and a new flow of
       weight 256, the new flow waited for 9 packets of the other, about nine
       times the fairness bound.
     - medium
     - Fixed by R46 and R48. When the flow becomes visible, its stamp is
       raised to the virtual time that the removal of the other zone's flow
       carried past it, so it lies in the new zone and takes its place there.
     - ``zone_hold`` builds the case from the ports in twelve rounds and checks
       the fairness bound on every removal.
   * - R31
     - Found by tracing ``make loss``. The EDD key was the due time of the
       class head. A flow with a short queue has a young head, so its class
       lost the EDD choice while that flow was its head, and the class's
       pushouts fell on it. Flow shares of the discards missed their
       rate shares by 52 % to 478 %. At target 128 and mix 1 the loss ratio
       stopped at 42.3 and 91.2. The same key lets a low-priority head win
       EDD while the high-priority classes have young heads, and every
       low-priority packet transmitted at mix 1 forces a high-priority
       discard, so the ratio is about (1 - t) / t for the share t of
       low-priority packets transmitted, which must stay below 0.78 %.
     - high
     - Open. The key was for a time the oldest due time of the class's
       buffered admissions, which broke the EDD order of the heads (R32). The
       key is the due time of the head packet again, as the requirements ask,
       and both misses are listed in the known issues. The per-flow
       figures of ``loss_ratio`` confirm the case. Over windows of 256,000
       high-priority discards each flow's removals match its arrivals within
       0.3 %, the pushed-out packets of every flow are younger than its
       transmitted ones, and the worst share error is still 40.2 %
       (``min``) and 96.0 % (``flows_max``) against chance errors of 0.35 %
       and 0.53 %. ``min loss_ratio 109`` transmits 2.6 % of its
       low-priority packets and ``flows_max loss_ratio 106`` 0.87 %.
     - The ``loss_ratio`` lines of the regression at 2 and 4 delay classes,
       listed as known failures, and ``make loss`` and ``make loss-share``,
       which run outside CI.
   * - R32
     - With the class key, the head of one class can leave after the head of
       another class that is due earlier. Flows g (due 30,100) and f (due
       30,200) share class 2, f is the head and leaves first, and the key of
       class 2 becomes 30,200 although g's packet is due at 30,100, so a
       class 4 packet due at 30,150 leaves before it.
     - high
     - The key is the due time of the head packet again, which is the rule of
       the requirements. Each window entry carries the due time of its head,
       and a restamped head takes its due time from the descriptor read of
       the removal, so the key of the head that a removal leaves is formed in
       the phase before the decision. The flow shares of R31 are measured
       again and listed in the known issues.
     - ``edd_head_key``, ``class_due_order`` of the model's own test,
       ``bound_change``, ``due_wrap``.
   * - R33
     - The specification gave the key of the slot after a departure and an
       admission into a class of one packet as the admitted packet's due
       time, although the admitted flow is not yet visible and the class has
       no head in that slot.
     - medium
     - The row now says that the class has no head until the admitted flow is
       visible, and that its key is then the admitted packet's due time.
     - ``restart_arrival`` and every top-level run against the model.
   * - R34
     - Reset did not say that the due-time queues are emptied.
     - low
     - Reset and initialization now says so.
     - ``reset`` and ``reset_first_cycle`` against the model.
   * - R35
     - A lower delay bound reaches the key of a class only after the due times
       admitted before the write have been retired, so the class can wait
       behind an old due time while its head packets are overdue.
     - low
     - Kept and stated in the row for bound writes, because stored due times
       are kept under either key.
     - ``bound_change``.
   * - R36
     - The oldest due time can belong to a packet that has left, so it cannot
       be kept in the descriptor that the departure frees.
     - medium
     - The due times live in a table of their own (``sqm_due_queue``), with a
       link and a free list, and the two oldest entries of each class in
       registers.
     - Every top-level run against the model, the departure unit test.
   * - R37
     - The weight rule said that the new weight first shows in the stamp of
       the packet behind the head, but a head removed in slot j + 1 restamps
       its next packet with the old weight, and a flow that becomes backlogged
       in slot j + 2 takes the new weight in its own stamp. The constant's
       row counted from the slot in which the write takes effect, which a
       reader can take as slot j - 1.
     - low
     - The rule names the first stamp computed in slot j + 2 or later, and
       the constant counts from the slot whose second cycle completes the
       write.
     - ``weight_backlog`` (restamp and waiting rounds at slots j + 1 and
       j + 2), ``waiting_weight_change``, and the reference model's case
       ``weight_latency`` (stamps of slots j + 1 and j + 2).
   * - R38
     - The microarchitecture gave five cycles between two flow-table writes
       for one refresh at a time, but a refresh takes six.
     - low
     - Writes are at least three slots apart, and a refresh ends in the phase
       B of slot j + 2. The text now says so.
     - ``flow_table_close_writes`` (bursts of six writes to backlogged
       flows, each completing three slots after the one before) and
       ``flow_table_load`` (a write every 1,000 cycles under load).
   * - R39
     - It was not stated where the products of an entry fetched after a
       weight write come from, so a removal in slot j + 1 could use the new
       weight or one in slot j + 2 the old one.
     - low
     - A fetch reads the weight in phase A of its slot s, the entry can first
       be removed in slot s + 2, and a fetch in flight at the write takes the
       new weight (microarchitecture, Weight writes).
     - ``weight_unfetched`` (a write in every slot from before the walker
       fetches a flow that waits behind 8, 12 or 16 flows of its class to
       after the flow's first restamp, and 40 writes under random traffic at
       105 % load).
   * - R40
     - With set and clear requests registered and each summary kept as a
       registered OR of the word below, the summaries lagged the leaf. A
       clear of the only bucket of a word and a set past the frontier in the
       next cycle left the group bit low for a cycle, and a search then
       returned a bucket about a zone late.
     - high
     - Every summary level is updated at the same edge as the leaf from the
       registered request, the search merges the requests in flight at every
       level that it reads, and a search in flight counts toward the frontier.
     - ``a_group_summary`` and ``a_block_summary`` of
       ``sqm_calendar_plane`` in every run, the calendar unit test and the
       calendar proof (``make formal-calendar``).
   * - R41
     - Holding the zone flip lets a restamp of the other zone alias into the
       current zone, and placing a late stamp at the search position leaves
       its finish time behind V.
     - high
     - A new flow's stamp is raised to V when it becomes visible behind it
       and is placed by the raised value (R46).
     - ``zone_hold``, ``pending_pass_over`` and the departure unit case
       ``raise``.
   * - R42
     - An admission to a flow whose new-flow insert was in flight could not
       reach that insert, so a flow that an idle class took in consecutive
       slots missed removal slots or lost its packet.
     - high
     - The admission is merged into the insert in flight, which carries the
       flow's next packets like a window entry.
     - ``lone_flow_rate`` (one flow from an empty class, an enqueue every two
       cycles, the MAC always ready, one removal per slot against the model).
   * - R43
     - A registered ready of 1 could complete an enqueue or APB transfer at
       the edge that resets the logic behind it.
     - medium
     - One gate with ``i_rst_n`` on each handshake output, and payload from
       registers.
     - ``reset`` and ``reset_first_cycle`` (resets with a descriptor held
       valid and accesses in the first cycle after reset).
   * - R44
     - The key of the class due queue was defined in two ways that gave
       different keys when SCFQ served a later admission first.
     - medium
     - The class due queue is gone, and the key is the due time of the head
       packet (R32).
     - ``edd_head_key`` and ``class_due_order`` of the model's own test.
   * - R45
     - Bucket first was written only by an insert into an empty list, on the
       argument that the walker enters a list by search only once. A flow
       that became visible late was served after flows of a later list, so V
       fell back, new flows were stamped ahead of that list, and each insert
       into the full window dropped its last entry until every held flow of
       the list was gone. The walker then reached the list again by search,
       bucket first still named a flow that had left it, and two flows of the
       list were never fetched while another was sent twice.
     - high
     - Fixed by R46. With raised stamps every insert lands at or after the
       list of the last removal of its class, and an insert into that list is
       appended at its tail, so an overflow never drops the held flows of a
       list whose first flow has left. Two assertions of
       ``sqm_head_window_plan`` check this in every run
       (``a_insert_after_removal``, ``a_search_entry``).
     - ``list_reentry`` (the weights and traffic of the failing mix, on both
       builds), ``walker_contention`` and the two assertions in every
       top-level run.
   * - R46
     - A flow stamped in slot k is a head only from slot k + 2. Between, the
       class served visible flows whose finish times lay far beyond the
       waiting stamp, V took their finish times, and the next new flow was
       stamped from there. The flow that was passed over then took all
       service until its stamps reached V. With H at w = 256,000 and Y and Z
       at 256 the spread of Y and Z reached 127.7 times the fairness bound.
     - high
     - A new flow's stamp is checked at the end of slot k + 1 and raised to V
       when V has passed it, and the flow is placed by the raised value in the
       insertion order of its admission. The compare with each value that V
       can take is made one phase ahead (microarchitecture, Stamps of new
       flows).
     - ``pending_pass_over`` and ``fairness_arrival`` (64 flows arriving at
       random from the start) on both builds, ``zone_hold``, the model's own
       test and the departure unit case ``raise``.
   * - R47
     - A class change refused only because a descriptor of the flow waited in
       the input queue still cleared the flow's previous-finish valid bit, so
       its next packet was stamped from V instead of its previous finish.
     - medium
     - The clear bit is set only by an accepted write.
     - ``refused_class_pv`` (a class change to classes 2 and 1, a disable,
       weight zero, a step above the zone and a strobe low, each refused).
   * - R48
     - With the stamps of R46 raised, a flow made backlogged in slot k could
       still be passed over twice: by the pushout of step 3 in slot k, which
       follows the admission, and by a removal in slot k + 1. A slow flow
       whose one packet nearly fills the fairness bound then sent two packets
       while the new flow waited, and ``zone_hold`` missed the bound by a
       factor of 2.0 in its round with a threshold discard in the admitting
       slot.
     - medium
     - The class of such a pushout has no head in slot k + 1. The new flow is
       then passed over by one removal at most, as if it had arrived while
       that packet was being sent. The hold is formed in phase B of slot k
       and masks the registered head flag of ``sqm_edd``.
     - ``zone_hold`` on both builds (12 rounds, 3 held slots, 0.999 and
       0.995 of the bound), the assertion ``a_hold_kept`` in every top-level
       run, the model's own test and the departure unit cases.
   * - R49
     - A flow empties with ``Fp`` in bucket 0 of zone 1. After its class has
       restarted 65,536 times, so that E is back at ``Ep``, V lies in the last
       bucket of zone 0 less than one bucket width below ``Fp``. The stamp
       takes ``Fp``, and a step of almost one zone places the flow in bucket 0
       of zone 0, ahead of V. The list of the last removal is then no longer
       the first list of its class, so a window overflow can drop its held
       entries and a later search can enter it through a stale bucket first.
     - high
     - ``Fp`` is taken only when ``Fp >> K = V >> K`` over all 48 bits, so a
       stamp from ``Fp`` never maps ahead of V. ``sqm_virtual_time``
       registers ``Fp xor V`` in phase B beside the distance and masks both
       in phase A.
     - ``stamp_other_bucket`` on both builds, which failed with
       ``a_insert_after_removal`` before the fix, the model case
       ``previous_finish_bucket``, and ``a_insert_after_removal`` in every
       top-level run.
