# Slushy-QM verification

The top-level testbench drives `sqm_top` through bus-functional models of the
switch fabric, the MAC scheduler, the packet buffer manager and an APB master.
A transaction-level reference model, written from `doc/interface.rst`, steps
the slots of the specification from the cycles of the port transfers and
predicts every transmit and discard. The scoreboard compares each transfer
with the prediction, in order, and stops at the first difference.

## Running the regression

```
dv/run_regress.sh [list...]
```

The script first builds and runs the model's own directed test, then builds
the testbench once per configuration named in the lists and runs every line in
parallel. The list defaults to `dv/tests/cases/regress.txt`, and `make test`
adds `dv/tests/cases/mutant_tests.txt`. Each run prints
one line, and the script ends with `N passed, N failed`. It exits with 1 when
a run fails that is not listed in `dv/tests/cases/known_failures.txt`. Runs
that are listed there still run and print `KNOWN-FAIL`.

| Variable | Default | Meaning |
|---|---|---|
| `BUILD_DIR` | `build/verif` | build and log folder |
| `JOBS` | `nproc` | parallel runs |
| `RUN_TIMEOUT` | 1200 | seconds before a run is killed |
| `COVERAGE` | 0 | 1 builds with line, branch and cover-point counters and keeps one data file per passing run in `<BUILD_DIR>/coverage/` |
| `STOP_ON_FAIL` | 0 | 1 starts no further run after the first failure, as the mutant runs do |

Logs are written to `<BUILD_DIR>/<config>/logs/<test>.<seed>.log`.

| Configuration | Flows | Cells | Delay classes | Buckets per zone |
|---|---|---|---|---|
| `default` | 16384 | 16384 | 4 | 4096 |
| `min` | 1024 | 2048 | 2 | 1024 |
| `flows_max` | 16384 | 2048 | 4 | 1024 |
| `cells_max` | 1024 | 16384 | 2 | 4096 |

A line of the list holds the configuration, the test, the seed and any
plusargs. You can run one test by hand from the build folder:

```
build/verif/min/obj/tb +test=overload +seed=5 +cycles=120000
```

A run ends with one line, `PASS <test> seed=<n> ...` or `FAIL <test>
seed=<n> cycle=<c> ...` with the expected and the seen value, and a failing
run exits non-zero. An assertion inside the RTL stops the simulator before
the testbench can print its line, so the script then reports the first
`%Error` line of the log instead.

The acceptance runs are listed in `dv/tests/cases/long.txt`. Each of the 20
acceptance seeds runs the `reset` test at the default size with three resets
under traffic and 200,000 packets after the last one, and ten more seeds run
200,000 packets of `all_classes` or `overload` without a reset. A reset
seed sends about 305,000 packets in all. Seed 101, run alone with
`dv/run_regress.sh` on the RTL before the calendar rewrite, had sent 280,000
of them after 14 minutes of CPU time when the 7,200-second limit stopped it
on a machine shared with other jobs, so a whole seed has not been timed yet.
You run them apart from the regression, with `make long` or:

```
BUILD_DIR=build/verif/long RUN_TIMEOUT=7200 dv/run_regress.sh dv/tests/cases/long.txt dv/tests/cases/params.txt
```

The loss-ratio grid of `dv/tests/cases/loss_grid.txt` runs every target
ratio at every mix on the `min` (2 delay classes) and `flows_max` (4 delay
classes) builds. Its last run took 89 minutes on two jobs of a shared 8-core
machine, so `make loss` runs it apart from the regression. Set `JOBS` to
limit the parallel runs.

Two more configurations put `NUM_FLOWS` and `NUM_CELLS` at opposite ends, so
that the sweep length follows the other parameter. Their runs are in
`dv/tests/cases/params.txt`, which `make long` runs together with the
acceptance list.

## Simulation speed

Nearly all of a top-level run is spent evaluating the RTL. A `perf` profile
of `all_classes` seed 1 and `overload` seed 5 on the `min` build split the
time as follows.

| Part | Plain build | Coverage build |
|---|---|---|
| Head windows of `sqm_departure` | 44 % | 34 % |
| `sqm_calendar` | 21 % | 35 % |
| Wide-vector helpers of the Verilator runtime, called from the two above | 11 % | 8 % |
| Other RTL units | 4 % | 5 % |
| Assertion sampling and enable checks | 6 % | 7 % |
| Event scheduler and other runtime | 11 % | 7 % |
| Reference model, scoreboard, BFMs and test tasks | 4 % | 3 % |

In a coverage build the branch counters of the calendar's per-word registers
take the larger share.

Builds without coverage are compiled at `-O2` (`OPT_FAST` and `OPT_GLOBAL`)
instead of Verilator's `-Os`, at which GCC keeps the wide-vector helpers as
calls. Over the runs of `dv/tests/cases/speed.txt` this cut the CPU time from
413 s to 310 s with every log unchanged. Coverage builds, which `make test`
uses, stay at `-Os`, because their code is about a quarter larger at `-O2`,
misses the instruction cache more often and ran about a quarter slower
(`all_classes` seed 1, 41 s against 32 s). Mutant copies also stay at `-Os`,
because they are built far more often than they run.

## Plusargs

| Plusarg | Meaning |
|---|---|
| `+test=NAME` | test to run |
| `+seed=N` | seed of `$urandom` |
| `+packets=N` | descriptors to send before the drain |
| `+cycles=N` | run for N cycles instead of a packet count |
| `+flows=N` | enabled flows of `all_classes` (48 by default) |
| `+resets=N` | resets under traffic in `reset` (1 by default) |
| `+load=N` | offered load of `all_classes` in percent of 100 Gb/s |
| `+length=N` | fixed packet length of `all_classes` |
| `+mac_stall=N`, `+disc_busy=N` | stall draws per 1000 cycles of the MAC and the buffer manager |
| `+threshold=N` | `THRESHOLD` of `all_classes` |
| `+extreme_weights` | every inverse weight is 1 or the largest that passes the check |
| `+extreme_bounds` | delay bounds of 0, 2^30 - 1 and near 2^29 |
| `+extreme_ratio` | `overload` with a threshold near 0 and a target ratio of 0, 0xFFFF or a few units |
| `+watchdog=N` | cycles without a transfer that fail the run (50000) |
| `+max_cycles=N` | longest run in cycles (4000000) |
| `+trace` | print every transfer |
| `+verbose` | print every APB access |
| `+target=N` | `loss_ratio` target ratio, written to `TARGET_RATIO` as N x 256 (8 by default) |
| `+mix_percent=N` | `loss_ratio` low-to-high offered mix in percent (100 by default) |
| `+high_discards=N` | `loss_ratio` high-priority discards that close the window (4000) |
| `+warmup_intervals=N` | `loss_ratio` load intervals before the window opens (3) |
| `+no_share_check` | `loss_ratio` reports the flow-share error without failing on it |
| `+verilator+rand+reset+2` | start from random flop values |

## Tests

| Test | What it does |
|---|---|
| `one_class` | One class. A hand-computed order of 17 packets on weights 1, 1/2 and 1/4 is checked directly, then random traffic with the MAC always ready. |
| `all_classes` | Every class, random bucket shifts, delay bounds, inverse weights from 1/256 to 100000 (integer and with fraction bits), shares spanning 1 to 1000, bursty traffic and random MAC stalls. |
| `random_init` | As `all_classes`, meant to run from random initial state. |
| `overload` | Two-to-one offered load with a stalling MAC, a random threshold and target ratio, and discard backpressure, so that full and threshold pushouts and loss-weight loads happen. |
| `invalid` | A third of the descriptors are invalid for each reason, with the discard stream stalled for long stretches. |
| `reset` | Reset under traffic with the output streams stalled at random, register writes during the sweep, an enqueue in the first cycle after it together with either a waiting flow-table write or a register read whose access phase is that cycle, then traffic again. `+resets=N` repeats the reset. |
| `due_wrap` | The cycle counter is written near 2^32, near 2^31 and at random while packets wait, so that due times wrap and EDD keys clamp. |
| `config_change` | Delay bounds are changed under traffic with the fabric held off for ten cycles on each side, because their timing against an enqueue is free. Weights are rewritten under traffic, classes are changed on drained flows and tried on busy ones, where the refusal must match the model, and drained flows are disabled and enabled again. |
| `full_mark` | Occupancy is brought exactly to the full mark, jumbos are sent on top until the discard credits run out, and the buffer is then filled exactly so that the next descriptor waits. |
| `epoch_wrap` | A flow empties its class, the class restarts 65535 more times until its epoch wraps, and the flow's previous finish is used again, which a hand-computed order checks. |
| `registers` | Reset values, read-back, every kind of refused write, and the sticky `ERROR` bit. |
| `unmapped_read` | Reads of unmapped addresses. |
| `load_read` | Two-to-one overload for four load-meter intervals. At each meter load and each loss-weight load one read of the loaded register (`METER[c]`, or `LOSS_WEIGHT` and `DISCARD_COUNT` in turn) is placed so that its setup phase is the phase B before the load slot, or in the second half of the run the phase A of that slot. The read must complete in the cycle after its setup phase, the scoreboard checks its value, and at least one load must change the value read. |
| `loss_ratio` | Two-to-one overload of fixed 160-byte packets at one target ratio and low-to-high mix (see Loss accuracy). |
| `fairness` | 64 flows of class 0 with inverse weights from about 0.75 to 1,250 (ratio 1:1000, with fraction bits), the smallest bucket shift that takes the slowest flow, largest packets from 64 to 9216 bytes, a paced MAC with short stalls. Each flow is kept backlogged and the fairness check runs on every removal. `+packets=N` sets the number of removals. |
| `fairness_bucket_order` | Flow X at inverse weight 100,000 sets the bucket width, and flows I and J at 1/16384 of that width each fill three buckets with 640-byte packets and three with 64-byte packets, in opposite order. The fairness check runs on every removal. |
| `rate_pushout` | One 64-byte descriptor offered in every cycle over 16 or 32 flows in every class, the MAC paced at 100 Gb/s. After the buffer has filled behind a held MAC, enqueue transfers, departures and pushouts are counted over 100,000 cycles. |
| `restart_arrival` | A lone packet of flow A and then a packet of flow B at gaps of 0 to 11 cycles, so that B's admission meets the departure that empties the class, falls one slot before it, or after it. |
| `empty_class_discard` | The buffer is filled to the full mark with two classes, then one packet is sent into an empty class, so that a full discard falls due in its admission slot. |
| `pushout_restart` | Flow A alone in class 0 with the buffer at the mark, then one cell over the mark and flow B's first packet at gaps of 0 to 5 cycles before or after it, so that a pushout empties the class just before B arrives or finds B not yet visible. |
| `bucket_halves` | Twelve flows fill the head window from bucket 0 of class 0, then eight flows go to each half of bucket 1, alternating and upper first, with falling finish times in the upper half. The class-0 departures must be bucket 0, the lower half and the upper half, each in arrival order. |
| `register_header` | Reads every register at the address that `sw/sqm_regs.h` gives, during the sweep, and checks its reset value. A write and a read back then check each access type of the header: read-only registers refuse the write and set `ERROR`, read-write registers take a write of every bit of the header's field masks and read it back, and `STATUS.ERROR` clears on a write of one. After the sweep, flow entries read as the header's reset value, and three entries are written through its field macros, read back, decoded and given traffic. The testbench's own addresses and the model's discard reasons are compared with the header too. |
| `reset_first_cycle` | Resets under traffic, eight by default (`+resets=N`). Before each reset the MAC is held until packets are buffered behind the transmit queue, and the discard stream is held at random. Each reset is followed by an access whose setup phase is cycle 0: a `CTRL` write or a `THRESHOLD` read, each with a descriptor held valid from cycle 0, or a flow-table write or read. A register access must complete in cycle 1, a flow-table access in cycle `INIT_CYCLES + 3`, and the descriptor must transfer in cycle `INIT_CYCLES`. |
| `lone_flow_pushout` | One flow of 64-byte packets fills the buffer above the mark, then the MAC takes 148.8 Mpps with stalls of 1 to 8 cycles, so that pushouts fall between departures of the flow. It prints removals per slot and how many pushouts fell between two departures in consecutive slots. |
| `halves_drain` | Class 0 at buckets of 256 bytes holds more flows in bucket 0 than the head window's 8 entries, and behind them flows in both halves of bucket 1, each upper-half flow inserted before its lower-half partner. Every flow sends four packets, so restamps spread over later buckets and halves. The MAC then drains the class, and the first packets of the lower half must all leave before any of the upper half. |
| `halves_one_empty` | In 24 rounds, 0 to 12 flows in bucket 0, then 1 to 3 flows in the lower half and one flow in the upper half of bucket 1. The lower half empties by departures, or in the later rounds by restamps out of the bucket, and the upper-half flow must still leave. |
| `window_insert_behind` | 24 to 39 flows of class 0 with inverse weights from 1/4 to 16, on-off arrivals at 110 % load and short MAC stalls, so that new heads and restamps land behind the head window's last entry while the walker searches beyond it. `a_walker_frontier` checks the walker state against which each such insert is placed. |
| `bucket_clear_search` | 32 to 63 flows of class 0, one packet at a time each in a bucket of its own, at 90 % load with the MAC always ready, so that removals clear buckets while the walker searches. It aims at `cp_search_clear_race`, which a coverage run at the minimum size did not reach. |
| `walker_contention` | Every class holds 16 to 47 flows (the last class 4 to 19) of 64-byte packets, each packet one to six buckets after the one before, and the last class also holds one to four flows of which many packets fit in one bucket half. The last class has a delay bound of 0 and the others one random bound below 64. The load is 300 % and the MAC, unpaced, stalls for up to 20 cycles on 100 draws per 1000 cycles, so the buffer fills and pushouts start while the classes compete for the walker's one fetch and one search per slot. Seed 221 at the minimum size places a stamp before a late restamp that the walker lists next (`cp_stamp_before_late_lister`). |
| `walker_starved` | Every class holds 12 to 31 spread flows of 64-byte packets, each packet 1 to S buckets after the one before, where S is drawn from 4 to 31 and capped by the largest inverse weight that passes the check (7 buckets at 1,024 buckets per zone), and one or two dense flows whose packets stay in one bucket half. Each class draws its delay bound from 0, below 64, 64 to 319 or 1,024 to 5,119 cycles. The load is 300 % and the MAC, unpaced, stalls for up to 20 cycles on 100 draws per 1000 cycles (400 in the line of the default build, whose larger buffer fills only then), so pushouts fill the slots that the MAC leaves and the classes take turns at the walker's one search per slot while dense heads restamp into their own half. `+spread=N`, `+dense=N`, `+step_max=N` and `+shift=N` override the draws. It aims at a class whose window shrinks while its search for the flows behind it is still pending, which `a_walker_frontier` and `a_head_present` would report. |
| `own_tail_refill` | One flow alone in class 0 at buckets of 64 bytes, 600 packets of 64 to 127 bytes spaced two to five cycles apart with the MAC always ready, so that a packet is often admitted in the slot that sends the one before. That departure empties the flow and its class, and the new stamp lands in the list that the flow has just left, whose bucket last still names the flow. The test fails if this never happens. |
| `flow_table_load` | 64-byte packets at 400 % load fill the buffer behind a held MAC, which then runs at line rate. Every 1,000 cycles a flow-table read or write is made, and the writes alternate enabled flows between their weight and half of it. Every access must complete within the bound of section Handshakes, and the test prints the waits and the enqueue rate, which must stay at one per slot. |
| `flow_table_first_cycle` | A flow-table write and then a read with their access phase in the first cycle after the sweep, each with an enqueue transfer in that cycle. Then a reset is released so that a `CTRL` write has its access phase in cycle 0, with a descriptor offered from cycle 1 that must transfer in cycle `INIT_CYCLES` and a flow-table read that must complete in cycle `INIT_CYCLES + 3`. |
| `waiting_weight_change`, `waiting_class_change`, `waiting_disable` | With the buffer exactly full behind a held MAC and buffer manager, a descriptor of the flow waits for more than eight slots when its weight, class or enable is written. The class change and the disable must be refused with `PSLVERR` and `ERROR`, the weight change accepted. Then six rounds place the write's completion in cycle w = S(j) + 1 and the flow's transfer in cycle w - 5 to w. Transfers up to w - 3 keep the old entry and make a class change or disable refused, and later ones take the new entry (a class change or a discard as `DISABLED_FLOW`). A transfer from w - 4 on is admitted in slot j + 2 or later, so its stamp takes the new weight, which orders the flow behind a rival flow. |
| `zone_hold` | Class 0 at a bucket shift of 20 holds Y (inverse weight 100,000 at 4,096 buckets per zone, scaled with the zone, and jumbo packets), whose head lies in zone 1, and A, the last flow of zone 0, near its end. A leaves in slot k_A and a 64-byte packet of the idle flow S is admitted in slot k_S, so that S is stamped into zone 0 while Y is the only visible flow. Twelve rounds vary the gap k_S - k_A from -1 to 3 and what meets the case: a departure in slot k_S + 1, a full pushout in step 3 of slot k_S or of slot k_S + 1, and a threshold discard. The fairness check runs on every removal, with each period starting at the admission. The rounds also expect the class to be held while S is not yet visible (design review R30), which the specification and the RTL do not do yet, so the test fails on its fairness check and is a known failure. |
| `weight_backlog` | Four flows of class 0 with inverse weights 256, 256, 512 and 768 are kept backlogged behind a MAC at line rate. The first flow, 200 packets deep, is written to 1024 and then to 128. Its share of the transmitted bytes over 800 transmits before the writes and after each must lie within 0.03 of its 1/w over the sum of 1/w of the four flows. Then 20 writes land at random while the flow holds one or two packets. Six rounds place the removal of its head in slot j to j + 3 around a write that completes in S(j) + 1, eight rounds place the transfer of a descriptor of the idle flow in cycle w - 7 to w, and a last write lands while the buffer is held full with packets of the flow buffered and one waiting. Each round checks against a rival flow that the stamp took the new weight exactly when it was computed in slot j + 2 or later. |
| `weight_unfetched` | One flow of class 0 holds four packets in bucket 1 behind the first packets of 8, 12 or 16 rival flows, so that its entry is not in the head window, while a held MAC keeps every transmit credit. The MAC is then released, so that the class drains one packet per slot, and a weight write to the flow (to 64, 1024 or the largest weight that passes the check) completes in the second cycle of a slot from 4 slots before the release to past the flow's first removal, one slot later in each round. The write therefore falls before, in and after the slot of the walker's fetch of the flow, and before and after its first restamp. The scoreboard checks every stamp of the flow against the model, which applies the new weight from slot j + `WEIGHT_LATENCY` on. The test fails unless the first removal falls before slot j + 1 in some rounds, in slot j + 1 or j + 2 in others, and later in the rest. A last phase sends random traffic of the flow and 16 rivals at 105 % load, with the flow's weight rewritten 40 times. |

## Register header

`dv/tb/sqm_regs_dpi.c` includes `sw/sqm_regs.h` and gives the testbench the
header's addresses, access types, reset values, field masks, flow-entry macros
and discard reasons through DPI-C. `dv/run_regress.sh` compiles it into every
build of the testbench, so the regression, coverage, mutant, `make long` and
`make loss` builds all carry it. The `register_header` test reads the block
through it, and a change to the header that the RTL does not follow fails that
test.

## Checks

The scoreboard checks, on every cycle:

- every transmit and discard against the model (handle, length, flow, class
  and reason);
- every APB write's `PSLVERR` and every read's data against the model, where
  counters and status may read as at the end of either of the two slots that
  the specification allows;
- handle conservation, so that every accepted handle comes back exactly once;
- per-flow order, where a packet may leave on one stream before an older
  packet of its flow that waits on the other stream, but never on the same
  stream;
- the valid/ready rules of the three streams and of APB (as concurrent
  assertions), quiet outputs during reset and during the initialization
  sweep, and the conditions under which `o_enq_ready` may be high;
- that a register access completes in its first access-phase cycle, and a
  flow-table access in cycle a + 3 or a + 4, whichever is the second cycle of
  a slot, or in cycle `INIT_CYCLES + 3` when its access phase began during
  the sweep;
- that no entry is offered before S(k) + 4 of the slot k that decided it, and
  that an entry with nothing ahead of it is offered within 1000 cycles even
  while ready is held low;
- CNT between -max(LW, 1.0) and LW after every slot, in the model, and the
  CNT and LW registers against the model on every read.

## Fairness check

The fairness tests watch the enqueue, transmit and discard ports of the flows
of one class. Each flow's backlog is the number of its valid descriptors taken
in and not yet sent or pushed out. For every pair of flows that are both
backlogged, the check keeps the difference of their normalized service
(bytes times inverse weight, in 1/256 virtual byte, with a pushout counted as
service) and its smallest and largest value since their common backlog began.
On every removal of either flow it checks every interval that ends there:

    |bytes_i * w_i - bytes_j * w_j| <= Lmax_i * w_i + Lmax_j * w_j + 2^K

Lmax is the largest packet of the flow taken in so far and 2^K the bucket
width of the class. A run fails when any interval breaks the bound, and it
prints the number of checks, the largest excess over the bound and the pair
and interval where it occurred.

The ports show a backlog for a descriptor that waits for admission and for an
entry in the transmit queue, so a flow can run dry inside the block while its
port count is above zero. The check therefore also ends a flow's backlog when
the model holds no packet of it, and starts it again at the flow's next
removal. A flow that becomes backlogged starts its periods at its first
removal, except at the start of a test, where every flow is filled behind a
held MAC and all periods start together. The tests keep each flow at a
backlog target and hold the MAC while a flow runs low, so these restarts are
rare, and the count is printed.

`zone_hold` starts the period of a flow in the slot that admits its first
packet instead, because the fault it aims at makes a new flow wait before its
first removal. A removal that was decided before that slot but has not yet
passed the port is then counted as service already given.

A watchdog fails a run in which nothing moves for 50000 cycles while work is
pending. At the end of each test the traffic stops, the block drains, and
every status register and counter is read and checked.

## Loss accuracy

`loss_ratio` offers fixed 160-byte packets at 200 % of what the MAC takes
(0.36 descriptors per cycle, below the limit of one every two cycles). Every
class has three flows at rates 1:2:4 with inverse weights 1024, 512 and 256
(in 1/256 units), delay class d carries d + 1 parts of its loss priority's
load, and the mix sets the low-priority load over the high-priority load. The
MAC is paced at 100 Gb/s without stalls and the buffer manager is always
ready.

After each loss weight load the test reads `LOSS_WEIGHT` and every `METER`
over APB. The weight must equal the model's bit for bit and lie within 2^-10
of TR / 256 x SL / SH computed in double precision from the meters read. The
measurement window opens at the third load, once the buffer is full and the
meters have settled, and closes at the 4,000th high-priority pushout. The
checker `dv/tb/sqm_loss_checker.svh` counts offered packets (enqueue
transfers) and pushouts per class and per flow in the window, and the test
then checks:

| Check | Limit |
|---|---|
| Low-priority loss rate over high-priority loss rate | within 5 % of the target |
| Largest over smallest loss rate among the classes of one loss priority | at most 1.10 |
| Discard share of a flow in its class over its offered share, for every flow with 200 or more pushouts | within 5 % of 1 |
| `LOSS_WEIGHT` at every load | equal to the model's and within 2^-10 of double precision |

With a mix m below 1, the ratio cannot exceed 2 / (1 - m) at two-to-one
overload, because even losing every low-priority packet leaves half of the
offered load to discard. A point whose target lies at or above that bound is
reported as `unreachable` and its ratio does not fail the run. The other three
checks apply at every point. Each run prints one `LOSS` line with the
results before its verdict.

## Unit tests

`make test` also runs the unit testbenches that the `Makefile` lists in
`UNIT_TESTS`. Each one prints its progress and ends with `N passed, N failed`.

| Unit | Command | Runs |
|---|---|---|
| calendar | `dv/unit/calendar/run.sh` | `dv/tests/cases/calendar_unit.txt` |
| departure | `dv/unit/departure/run.sh` | `dv/tests/cases/departure_unit.txt` |
| loss calibration | `make -C dv/unit/loss_calib test` | `dv/tests/cases/loss_calib_seeds.txt` |
| conservation assertions | `formal/conservation/run_sim.sh` | `dv/tests/cases/conservation_seeds.txt` |

The calendar and departure runners take another case list as their argument.
The mutant rows of these two units run shorter lists of one configuration
each, `dv/tests/cases/calendar_mutant.txt` (2 classes, 1,024 buckets per
zone) and `dv/tests/cases/departure_mutant.txt` (8 classes, 1,024 buckets per
zone), so that each mutant builds one configuration instead of four or two.

The departure testbench (`dv/unit/departure/tb_departure.sv`) connects
`sqm_departure` to the real `sqm_queue_mem`, `sqm_calendar` and
`sqm_virtual_time` as `sqm_top` does. It plays the admission unit itself: it
presents one candidate per slot with its class, due time and product, asks
for pushouts of a chosen class, stalls the transmit stream and writes the
cycle counter. Its own model (`departure_model_pkg.sv`), written from the
Finish times, Visible flows, Calendar order and Earliest due date sections of
`doc/interface.rst`, steps every slot. In every slot the testbench compares the
visible heads, the transmit credit and the departure decision with the model,
and it compares every transmit and pushout with the packet the model removed.
Every inverse weight is a multiple of a sixteenth of the bucket width and every
length but one group of `class_restart` a multiple of 16 bytes, so finish times
stay in the lower half of their buckets and the half order never decides a
choice. Each case prints how often the model had to use the half order, and
every case but `bucket_halves` fails when that count is not 0. These cases
therefore pass with one list per bucket and with two.

A line of the list gives the classes, the buckets per zone, the case and the
seed. The script builds each configuration once and runs one simulation per
line (`build/departure/unit/8x1024/sim +case=lone_flow +seed=1`). A failing
line that `dv/tests/cases/known_failures.txt` lists as `departure-8x1024
lone_flow 1 reason` prints `KNOWN-FAIL` and does not fail the run.

Bucket numbers below are those of the build with 1,024 buckets per zone. The
build with 4,096 uses four times the inverse weights, so every finish time
lies at four times the bucket number and the zones are crossed at the same
points.

| Case | What it does |
|---|---|
| `frontier_full` | Twelve flows in one class behind a held MAC, then a new flow placed at each of the first ten positions in turn, so that the window's last entry falls out and the walker resumes. |
| `frontier_tail` | New flows appended to a bucket whose last flow the window holds: in the middle of the window, as its only entry, as the last entry of a full window, behind three flows of one bucket, in a full window that later inserts push the appended flow out of, and while one flow leaves per slot. |
| `frontier_flight` | 24 backlogged flows ten buckets apart leave one per slot while new flows land 40 to 100 buckets ahead, around the end of the window and the walker's fetches. |
| `frontier_empty` | Inserts into an empty class, beside a busy class, at gaps of 0 to 7 slots behind a lone packet, and right after the class empties. |
| `masked_search` | One flow per bucket in 40 buckets, three rounds, at one removal per slot. |
| `lone_flow` | One flow of 64-byte packets at one removal per slot, queued, fed one packet per slot, and shared between departures and pushouts. |
| `restamp_insert` | A removal with a restamp in every slot, with a new flow inserted in the same slot, first in another class, then in the same class. |
| `edd_wrap` | Heads with due times across 2^32, and random traffic while the counter wraps. |
| `edd_clamp` | Heads beyond both clamps and at 2^31, so that tied keys go to the lowest class. |
| `edd_overdue` | Heads left waiting 2^30 + 5000 cycles, then more than 2^31, against a fresh head. |
| `zone_other` | Pushouts move the virtual time to bucket 500, then two flows are stamped into the other zone while the current zone holds a flow. |
| `zone_flip` | Random traffic with steps of 200 to 576 buckets, stalls and pushouts, so that the zone flips many times. |
| `class_restart` | A class that ends in zone 1 restarts, a second flow arrives 0 to 5 slots behind a lone packet, and a flow refills within one bucket of the virtual time so that its previous finish is used. |
| `bucket_halves` | Two flows in the upper half of a bucket and then two in its lower half, behind a full window and in the window, then random lengths of 64 to 207 bytes so that flows share buckets and halves. It fails with one list per bucket and is listed in `known_failures.txt`. |
| `lister_half` | Behind a full window, a departure and a pushout restamp their flow into the bucket half that the walker lists next, once behind one flow of that half and once behind two. Then a pushout's late restamp becomes the walker's lister, and in the next slot a new flow is stamped before it and a second pushout restamps its flow behind it. The testbench counts, from the walker state, second inserts of a slot that land in the lister's half (at least 4, 1 of them behind a late lister) and stamps that go before a late lister (at least 1). |
| `random` | Random traffic over every class with random bucket shifts, due times, MAC stalls and pushouts. |

The 39 runs of the list take about 10 seconds. The two Verilator builds
before them took 4 minutes on three shared cores.

A case that does not reach what it aims at (for example fewer inserts before
the end of a full window than it asks for) fails, and a case that claims one
removal per slot fails when the measured slots hold fewer.

## Gate-level test

`make gate` runs `dv/gate/tb_gate.sv` in Icarus on the netlist of
`make synth BUILD=min`, with the ASAP7 cell models `*RVT*.v` and `empty.v`
from `$FLOW_HOME/platforms/asap7/verilog/stdcell`. It runs synthesis first
when `build/synth/sqm_top_min` holds no netlist. Synthesis fails on negative
slack only after it has written the netlist, so the target then goes on with
that netlist and stops only when none was written. A netlist that exists is
used as it is, so remove the folder after you change the RTL. Another netlist
runs with `make gate GATE_NETLIST=... GATE_RAM_PORTS=...`, and `GATE_MODELS`
can name simulation models of further cells, such as RAM macros. The target
fails when the netlist or a cell model is missing, the compile fails, or the
run does not end with `PASS gate`.

The RAM wrappers are black boxes in the netlist. `dv/gate/run.sh` gives each
one the model `dv/gate/sqm_gate_ram.sv`, sized from the port list that
synthesis writes beside the netlist (`ram_blackboxes.v`). The model returns
the word one cycle after the read, returns the old word when the same word is
written in that cycle, and holds its read data while no read is requested. A
write with an unknown enable or address makes every word that it could reach
unknown.

Every flip-flop and RAM word starts unknown, because the cell models and the
RAM model have no initial values. The testbench holds `i_rst_n` low for eight
cycles and checks in the middle of every cycle:

| Check | When |
|---|---|
| `o_enq_ready`, `o_tx_valid`, `o_disc_valid`, `o_pready` and `o_pslverr` are 0 or 1 | from the first rising edge with `i_rst_n` low to the end of the run |
| `o_enq_ready`, `o_tx_valid`, `o_disc_valid` and `o_pready` are low | while `i_rst_n` is low |
| `o_enq_ready`, `o_tx_valid` and `o_disc_valid` are low | cycles 0 to `INIT_CYCLES` - 1 |
| the payload of a stream is known while its valid is high, and `o_prdata` when a read completes | always |
| a register access completes in its first access-phase cycle, a flow-table access as section Handshakes of `doc/interface.rst` gives | every access |

The test reads `ID` and `STATUS` during the sweep and `STATUS` and `PARAMS`
after it. It sets a bucket shift of 14 for class 0 and a delay bound of
100,000 cycles for class 2, enables four flows and sets `ENABLE`. With the
MAC held, eight 64-byte packets of flow 5 (class 1) take every transmit
credit. Then two 1,500-byte packets of flow 20 (class 2), six 128-byte
packets of flow 10 (class 0, w = 256) and three of flow 11 (class 0,
w = 600) are buffered. When the MAC is released, the transmit order must be
the packets of flow 5, then class 0 in calendar order, then flow 20, whose
due time lies 100,000 cycles ahead. Flow 10 finishes in buckets 2, 4, 6, 8, 10
and 12 and flow 11 in the upper half of bucket 4 and in buckets 9 and 14, all
in zone 0. A descriptor of an unknown flow and one of 40 bytes must then
leave on the discard stream with reasons `UNKNOWN_FLOW` and `BAD_LENGTH`, and
`OCCUPANCY`, `STATUS` and the counters of the three classes are read back.
The run prints each step and each transfer, and ends with `PASS gate` or
`FAIL gate cycle=N` and the difference.

## Reference model

`dv/model/sqm_model_pkg.sv` holds the model. It derives every constant from
the specification and the four build parameters. `dv/model/sqm_model_test.sv`
runs it alone on directed cases whose results were worked out by hand:
fair queueing within one class, arrival order with the MAC always ready,
earliest due date across classes with a tie, a class whose key is the due
time of its oldest admission while a younger flow is its head, invalid
descriptors of every reason, full discards with a fallback, a single
threshold discard, a flow that refills within one bucket and restarts from
its previous finish, a new flow that overtakes a backlogged one only `VISIBLE_LATENCY` slots after its
admission, a class that restarts under an arrival in the same slot, a full
discard that falls back past a flow that is not yet visible, a pushout that
leaves such a flow alone in its class, restamps and stamps of a waiting
descriptor on either side of slot j + `WEIGHT_LATENCY` after a weight write,
and the meters and loss weight of one interval.

The model keeps two lists per bucket and orders a class by zone, bucket and
half, then by insertion. It applies a flow-table write as section Flow-table
writes gives. A descriptor is checked against the entry left by the writes
that complete up to two cycles after its transfer, so a write reclassifies
the descriptors of its flow taken in the two cycles before it, and the
scoreboard updates its per-flow order for them. The model steps slot j in
the cycle before S(j), so a write that completes in S(j) + 1 finds slot j
already applied. Its refusal check therefore also counts a packet of the
flow removed, or a descriptor of the flow taken off the input queue, in
slot j. The APB master records the first access-phase cycle and the
completion cycle of every access (`last_start`, `last_end`).

A stamp does not take its inverse weight from the entry that checked the
descriptor. The model keeps every accepted flow-table write in a list with
the slot j + `WEIGHT_LATENCY` from which stamps use it, and a stamp computed
in slot m takes the weight of the last write listed for slot m or earlier.
This covers restamps after a departure or a pushout and the stamps of flows
that become backlogged.

A flow that is not yet visible stays in its bucket list in insertion order,
and the model skips it when it looks for the class head, so it can overtake
flows that were inserted behind it once it becomes visible.
