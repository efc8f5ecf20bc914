# Slushy-QM

Slushy-QM is the egress queue manager of one 100 GbE port. Descriptors arrive
from the switch fabric, wait in per-flow queues that share a buffer of cells,
and leave to the MAC scheduler or, as discards, to the packet buffer manager.
Flows of one class are served by self-clocked fair queueing with finish times
on head-of-line packets, the classes by earliest due date, and discards follow
self-calibrating pushout, after *A Generalized Priority Queue Manager for ATM
Switches*.

```
             enqueue                                   transmit
 fabric ---> sqm_admission ---+---> sqm_virtual_time       +---> MAC scheduler
                |             |            |               |
                v             v            v               |
          sqm_loss_calib   sqm_queue_mem <---> sqm_calendar|
                |             ^    |                       |
                v             |    v                       |
           sqm_pushout <--- sqm_departure (head windows, EDD)
                |
                +---> discard ---> packet buffer manager
 APB <---> sqm_regs (configuration, counters, flow table)
```

## Features

| Item | Default build | Range |
|---|---|---|
| Flow queues | 16,384 | 1,024 to 16,384 |
| Buffer cells of 256 bytes | 16,384 | 2,048 to 16,384 |
| Classes (delay x loss priority) | 4 x 2 | 2 x 2 to 4 x 2 |
| Calendar buckets per zone | 4,096 | 1,024 to 4,096 |
| Packet length | 64 to 9,216 bytes | |
| Inverse weight | 25 bits, 8 fraction bits | |
| Finish and virtual time | 48 bits, 8 fraction bits | |

* Finish times stamped on head-of-line packets only, per-class virtual time
  from the packet last removed, exact products with no rounding. A weight
  write reaches every stamp from two slots after it, including packets that
  are buffered or wait in the input queue.
* Two calendar zones of buckets per class, two FIFO lists per bucket chosen
  by the finish-time bit below the bucket index, three levels of 16-way
  summaries kept per word, and a masked first-set search that reads two
  words.
* EDD across classes on clamped keys, so due-time wrap cannot hang the choice.
  The key of a class is the oldest due time of its buffered admissions.
* Full-mark and threshold pushout from the head of the victim class, with a
  self-calibrating loss weight from per-class load meters and a sequential
  divider.
* APB4 registers, per-class counters and a flow table. The C header is
  `sw/sqm_regs.h`, and the `register_header` test reads it through DPI-C.

The ports, the slot order and the registers are specified in
`doc/interface.rst`. The unit split and the tables are in
`doc/microarchitecture.rst`, and the review of the plan in
`doc/design_review.rst`.

## Using the repository

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and minimum builds, Verible format check |
| `make elab` | Yosys reads the default build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit tests and the top-level regression against the reference model, on builds with coverage |
| `make formal` | SymbiYosys proofs of the calendar search, of conservation and of class head presence, one target per proof (`make formal-calendar`) |
| `make formal-deep` | the deeper bounded proofs and their cover runs: conservation at 16 cells (pushouts) and 136 cells (full discards), and head presence to 60 steps (outside CI) |
| `make coverage` | line, branch and cover-point report from the data that `make test` left, which it runs first if a source is newer |
| `make mutants` | runs each deliberate one-line fault of `dv/mutants/mutants.tsv` on a copy against the test that its row names |
| `make long` | the acceptance runs of the exact schedule, 20 seeds with resets under traffic and 10 more without, and the runs of `dv/tests/cases/params.txt` on the `flows_max` and `cells_max` builds, which put the flow and cell counts at opposite ends (outside CI) |
| `make walker-seeds` | `walker_contention` on the seed ranges of `dv/tests/cases/walker_seeds.txt`, 1,000 seeds at the minimum build and 100 at the default build (outside CI, `WALKER_SEEDS_MAX` limits the seeds per build) |
| `make loss` | the loss-ratio grid at two-to-one overload, 2 and 4 delay classes (outside CI) |
| `make synth` | ASAP7 synthesis and timing of the default build with the OpenROAD flow, one row per unit (outside CI) |
| `make gate` | the minimum build's netlist from `make synth BUILD=min` in Icarus with the platform's cell models, from X (outside CI) |
| `make pnr UNIT=sqm_edd` | layout of one unit with the OpenROAD flow on ASAP7, checked for routing, DRC and timing at both corners (outside CI, see `pnr/README.md`) |

Every target runs its independent steps in parallel on `nproc` cores. The
regression runs on Verilator builds with line, branch and cover-point
counters, so `make coverage` merges the counts of the `make test` runs and
builds and runs nothing again. Verilator builds go through ccache
(`build/ccache`), which the mutant copies share. A mutant copy builds the
testbench with each module in files of its own, so it recompiles only the
module that its fault changes.

## Continuous integration

CI runs `.ci/run` on a clean checkout. It installs the Debian packages that
the build uses (make, g++, perl, python3 and ccache), checks that Verilator
5.052, slang, Yosys with `read_slang`, Verible, SymbiYosys and eqy are on
`PATH`, and stops with a message when one is missing, because they are not
Debian packages here. It then runs `make lint`, `make elab`, `make formal`,
`make mutants` and `make test` side by side, each with `make -j $(nproc)`,
and `make coverage` after `make test`. Each log is kept in `build/ci/`, and
the last line is the test summary. No run has been moved out of CI.

| Command | Cores | Wall time |
|---|---|---|
| `time taskset -c 2-7 .ci/run` | 6 | 27 minutes (1,630 s, 147 minutes of user CPU time), every target passing |
| `time taskset -c 0,1 .ci/run` | 2 | 84 minutes (5,021 s, 156 minutes of user CPU time), every target passing |

Both runs were made at the same time on clean clones of one commit with an
empty `HOME`, the two-core run on cores 0 and 1 of the 8-core machine and the
six-core run on cores 2 to 7. A run on all eight cores was not measured on
this release. In the six-core run `make test` took 27 minutes and
`make mutants` 23. In the two-core run the testbench builds shared the two
cores with the mutants, the proofs and elaboration, so the regression's
simulations started close to an hour into the run. Most of the CPU time goes to the 124 simulations of the
regression, the two coverage builds of the testbench (the default size takes
about 11 minutes of CPU time) and the mutant copies.

## Measured results

Each figure names the make target that measured it. All were run on this
machine. The figures of `make test`, `make coverage`, `make long` and
`make loss` were measured on the RTL before the walker grants became all-pairs
compares, the bucket of a packet that takes a pushed-out head's place was
prepared a cycle ahead and the transmit entry lost its reason field. On this
RTL, the departure unit test (39 runs), every `min` line of
`dv/tests/cases/regress.txt` (67 pass, and the listed `loss_ratio` point fails
as before) and its `default` lines of `lone_flow_rate`, `lone_flow_pushout`,
`one_flow_per_bucket`, `rate_pushout`, `fairness` and `fairness_bucket_order`
(6 pass, with the figures below) were run again.

| Result | Figure | Target |
|---|---|---|
| Top-level regression, every transmit and discard compared in order with the reference model, default and minimum builds | 124 runs: 123 pass, 1 known failure (the `loss_ratio` point listed in `dv/tests/cases/known_failures.txt`) | `make test` |
| Unit tests of the calendar and the loss calibration, conservation assertions in simulation | 6, 4 and 10 runs pass | `make test` |
| Departure unit test against its own model, 16 cases on 8 classes with 1,024 buckets per zone and 4 classes with 4,096, one removal per slot where a case claims it | 39 runs pass | `make test` (`dv/unit/departure/run.sh`) |
| Removals per slot, one backlogged flow of 64-byte packets, MAC always ready | 1.0000 (10,000 in 20,000 cycles), both builds | `make test` (`lone_flow_rate`) |
| Removals per slot, one flow per bucket in every class | 1.0000, both builds | `make test` (`one_flow_per_bucket`) |
| Enqueues and departures per cycle, 64-byte packets offered every two cycles, MAC at 148.8 Mpps, buffer held at the full mark by pushouts, 100,000 cycles | 0.50000 and 0.38753 (one every 2.5804 cycles, 148.81 Mpps), 11,247 pushouts, both builds | `make test` (`rate_pushout`) |
| Removals per slot, one flow of 64-byte packets above the full mark, MAC at 148.8 Mpps with short stalls | 1.0000, with 2,029 (default) and 2,001 (minimum) pushouts between two departures in 10,000 slots | `make test` (`lone_flow_pushout`) |
| Fairness bound checked on every removal, 64 flows of one class spanning 1:1000 | met, the worst pair at 0.87 of the bound on both builds (0.83 in `fairness_bucket_order`, the case of review R13) | `make test` (`fairness`, `fairness_bucket_order`) |
| Flow-table reads and weight writes every 1,000 cycles, 64-byte packets at 400 % load, both builds: longest wait for `o_pready`, enqueue rate during the accesses | 4 cycles (30 reads and 30 writes), 1.0000 per slot (29,503 in 59,006 cycles) | `make test` (`flow_table_load`) |
| Calendar search returns the earliest set bucket half in zone order, 64 buckets, 2 classes | proved, unbounded (k-induction) | `make formal` |
| Handle conservation and per-flow order at 16 flows, 16 cells, 1 delay class, 64 buckets | bounded proof, 34 steps (to cycle 30 after reset), first packets out, no pushout within the bound | `make formal` |
| Handle conservation deep enough for pushouts (56 steps at 16 cells) and full discards (175 steps at 136 cells) | not completed: bmc3 was stopped after frame 32 at 16 cells and frame 9 at 136 cells, and the cover runs gave no answer at steps 50 and 170 | `make formal-deep` |
| Class head presence (`a_head_present`) at 16 flows, 16 cells, 1 delay class, 32 buckets | bounded proof, 34 steps (to cycle 30 after reset), which takes in the slot after the first departure that leaves its class a packet | `make formal` |
| Class head presence at the same size on abc bmc3 | bounded proof, 60 steps (to cycle 56 after reset), 33 minutes, which takes in two flows of one class (covered at step 35) | `make formal-deep` |
| Line and branch coverage of the RTL | 99.6 % of lines, 99.4 % of branches (the head window's files `sqm_head_window.sv`, `sqm_head_window_plan.sv` and `sqm_head_window_insert.sv` at 100 %, 100 % and 94.7 % of lines, 100 %, 97.8 % and 98.1 % of branches), 39 of 41 cover points | `make coverage` |
| Mutants (deliberate one-line faults on copies) | 30 rows. In their last runs, made on the RTL before the walker grants became all-pairs compares, 26 were killed and 3 proved equivalent (m012 and m036 by eqy, m043 by a SymbiYosys miter with a checked invariant). m002, m011, m018 and m045 left the table when the head window was rewritten, m015 and m030 when the calendar gained half bits, and m046 to m051 were drawn in their place. m046 left when the transmit entry lost its unused reason field, and m052 was drawn in its place. m052 alone was run on this RTL, on a copy made with the functions of `scripts/mutants/mutants.py` and a build without separate modules, with `STOP_ON_FAIL=1 dv/run_regress.sh dv/tests/cases/mutant_quick.txt`, and `min registers 5` kills it. m005, m049 and m050 moved with their lines when the head window was split into three files. m036 changes the default of a search start that is now an OR over the granted class, so its proof no longer applies, and it was not run again | `make mutants` |
| Registers read at the addresses of `sw/sqm_regs.h` against its reset values and access types, flow entries written through its field macros | 84 registers (default) and 48 (minimum), every value and access type as the header gives | `make test` (`register_header`) |
| Completion of an access whose setup phase is cycle 0 after a reset under traffic, 8 resets per run, both builds | register read or write in cycle 1, flow-table read or write in cycle `INIT_CYCLES` + 3, a descriptor valid from cycle 0 transferred in cycle `INIT_CYCLES` | `make test` (`reset_first_cycle`) |
| Exact schedule at the default build: the 20 acceptance seeds, each with three resets under traffic and 200,000 packets after the last (about 300,000 in all), inverse weights from 1/256 to above 100,000, random MAC stalls | all 20 pass, 0 mismatches, 642 to 1,255 s a seed. The 10 further seeds of the list without resets were not run | `make long` (the 20 reset lines of `dv/tests/cases/long.txt`, split over two runs of `dv/run_regress.sh`) |
| Walker under contention, every class with many flows a bucket or more apart, 300 % load of 64-byte packets, frequent MAC stalls and pushouts, 20,000 packets a seed, every transfer compared with the model | target: all 1,000 seeds of the minimum build and all 100 of the default build pass. 1,000 of 1,000 seeds (1001 to 2000) pass at the minimum build, 1 to 8 s a seed, and 100 of 100 (1001 to 1100) at the default build, 9 to 23 s a seed | `make walker-seeds` (the seeds of `dv/tests/cases/walker_seeds.txt`, run on the binaries of the regression builds with two jobs) |
| Mixed parameter ends, every transfer and register read compared with the model: `flows_max` (16,384 flows, 2,048 cells, 4 delay classes, 1,024 buckets) and `cells_max` (1,024 flows, 16,384 cells, 2 delay classes, 4,096 buckets) | 16 of 16 pass, 8 runs on each build, on the RTL before the head window fix of `walker_contention`, the split of the head window and the departure, the merged first-set search and the simpler meter and loss weight reads | `make long` (`dv/tests/cases/params.txt`), run alone with `dv/run_regress.sh` |


### Timing

`make synth` of the full-size build has not finished (see the known issues).
These are the unit runs of `make synth UNIT=...` on the current RTL at
2,604 ps, slow corner. A path from a unit input gets 20 % of the period in a
unit run, so the paths into outputs, most of which start at inputs, must be
confirmed by the full run. `sqm_calendar` at its default size and
`sqm_departure` did not finish synthesis alone. The calendar row is a run at
the minimum build's size (4 classes, 1,024 buckets per zone), made with
`syn/run_synth.sh` because `make synth` takes a unit with its default
parameters only. The same run with one list per bucket gave 123,250 cells,
+738.7 ps into registers, +1,692.9 ps from register to register and -221.9 ps
into outputs. The rows of `sqm_head_window`, `sqm_departure_apply` and
`sqm_queue_mem` were measured before two lists per bucket added the half to
their positions, and have not been run again. The `sqm_departure_fetch` row is
the current RTL, with the walker's grants formed by all-pairs compares. With
the serial chain that they replace, the same run gave 4,971 cells, +343.2 ps
into registers, +1,433.8 ps from register to register and -706.8 ps into
outputs (from the held counts to the search tag). The
`sqm_head_window` row is the whole window before it was split into
`sqm_head_window`, `sqm_head_window_plan` and `sqm_head_window_insert` and
before the walker fix of `walker_contention`.

| Unit | Cells | Into registers (ps) | Register to register (ps) | Into outputs (ps) |
|---|---|---|---|---|
| `sqm_edd` | 9,838 | +809.3 | +2,288.6 | +728.6 |
| `sqm_admission` | 11,927 | +555.5 | +1,494.4 | -198.4 |
| `sqm_loss_calib` | 24,812 | +897.2 | +1,672.0 | +39.5 |
| `sqm_virtual_time` | 7,751 | +559.1 | +1,626.1 | -423.2 |
| `sqm_head_window` | 35,636 | +37.3 | +980.2 | -853.2 |
| `sqm_departure_fetch` | 4,518 | +918.5 | +1,823.2 | -90.1 |
| `sqm_departure_apply` | 7,866 | +696.6 | +2,027.0 | -444.9 |
| `sqm_queue_mem` | 3,955 and 13 RAMs | +983.7 | +1,852.1 | +61.6 |
| `sqm_regs` | 13,927 | +609.7 | +1,663.0 | +128.9 |
| `sqm_pushout` | 3,254 | +1,246.2 | +2,208.4 | +362.4 |
| `sqm_calendar` (4 classes, 1,024 buckets per zone) | 239,656 | +674.0 | +1,629.7 | -288.8 |

### Loss accuracy

`make loss` runs `loss_ratio` at two-to-one overload of 160-byte packets on
the `min` build (2 delay classes) and the `flows_max` build (4 delay
classes), with three flows per class at rates 1:2:4 (see `dv/README.md`). A
point measures over the window that closes at its 4,000th high-priority
pushout. The bound is 2 / (1 - m) for a mix m below 1, and points at or above
it are unreachable. The class spread is the largest over the smallest loss
rate among the classes of one loss priority, less one. The flow share error is
the largest relative error of a flow's share of its class's pushouts against
its share of the offered packets, over the flows with 200 pushouts or more.
The requirement allows 5 %, 10 % and 5 %. At every load that was checked,
`LOSS_WEIGHT` equalled the reference model's value and lay within 1.6e-5 of
the formula computed in double precision from the meters read over APB. The
grid below was run on the RTL before the head window fix of
`walker_contention` and was not run again after it. It was also run before
the EDD key of a class became the oldest due time of its admissions. On the
RTL with that key, the `min` point at target 8 and mix 1.4 that `make test`
runs gives a worst flow share error of 6.4 % (372 discards), and the point at
target 32 and mix 2.0 passes.

| Target | Mix | Delay classes | Ratio measured | Bound | Ratio check | Class spread, low / high | Worst flow share error | Loss weight loads checked | Run |
|---|---|---|---|---|---|---|---|---|---|
| 8 | 0.3 | 2 | 2.84 | 2.86 | unreachable | 0.2 % / 0.5 % | 111 % | 3 | fail |
| 8 | 0.5 | 2 | 4.09 | 4.00 | unreachable | 0.1 % / 2.8 % | 299 % | 4 | fail |
| 8 | 0.8 | 2 | 7.92 | 10.00 | pass | 2.5 % / 3.8 % | 433 % | 5 | fail |
| 8 | 1.0 | 2 | 8.18 | none | pass | 0.2 % / 2.5 % | 83 % | 6 | fail |
| 8 | 1.4 | 2 | 7.96 | none | pass | 0.4 % / 2.3 % | 181 % | 7 | fail |
| 8 | 2.0 | 2 | 7.98 | none | pass | 0.7 % / 0.7 % | 174 % | 8 | fail |
| 8 | 3.0 | 2 | 8.01 | none | pass | 0.7 % / 1.1 % | 341 % | 11 | fail |
| 32 | 0.3 | 2 | 2.86 | 2.86 | unreachable | 0.1 % / 4.2 % | 123 % | 3 | fail |
| 32 | 0.5 | 2 | 4.01 | 4.00 | unreachable | 0.2 % / 3.6 % | 286 % | 4 | fail |
| 32 | 0.8 | 2 | 10.40 | 10.00 | unreachable | 0.0 % / 0.9 % | 131 % | 6 | fail |
| 32 | 1.0 | 2 | 31.81 | none | pass | 0.7 % / 0.1 % | 394 % | 14 | fail |
| 32 | 1.4 | 2 | 32.14 | none | pass | 1.0 % / 0.9 % | 86 % | 18 | fail |
| 32 | 2.0 | 2 | 32.10 | none | pass | 0.4 % / 0.0 % | 220 % | 24 | fail |
| 32 | 3.0 | 2 | 31.96 | none | pass | 0.0 % / 0.2 % | 148 % | 35 | fail |
| 128 | 0.3 | 2 | 2.90 | 2.86 | unreachable | 0.0 % / 2.1 % | 174 % | 3 | fail |
| 128 | 0.5 | 2 | 4.04 | 4.00 | unreachable | 0.1 % / 1.3 % | 245 % | 4 | fail |
| 128 | 0.8 | 2 | 9.47 | 10.00 | unreachable | 3.6 % / 0.5 % | 136 % | 5 | fail |
| 128 | 1.0 | 2 | 42.31 | none | **fail** | 6.7 % / 3.1 % | 154 % | 17 | fail |
| 128 | 1.4 | 2 | 128.12 | none | pass | 0.2 % / 0.1 % | 66 % | 63 | fail |
| 128 | 2.0 | 2 | 127.98 | none | pass | 1.3 % / 0.2 % | 210 % | 89 | fail |
| 128 | 3.0 | 2 | 128.05 | none | pass | 1.0 % / 0.4 % | 120 % | 132 | fail |
| 8 | 0.3 | 4 | 2.93 | 2.86 | unreachable | 0.0 % / 15.8 % | 203 % | 3 | fail |
| 8 | 0.5 | 4 | 4.00 | 4.00 | unreachable | 0.2 % / 4.2 % | 318 % | 4 | fail |
| 8 | 0.8 | 4 | 7.87 | 10.00 | pass | 3.4 % / 5.1 % | 178 % | 5 | fail |
| 8 | 1.0 | 4 | 7.97 | none | pass | 5.4 % / 4.9 % | 478 % | 6 | fail |
| 8 | 1.4 | 4 | 8.03 | none | pass | 4.1 % / 3.8 % | 458 % | 7 | fail |
| 8 | 2.0 | 4 | 8.04 | none | pass | 1.8 % / 3.1 % | 432 % | 8 | fail |
| 8 | 3.0 | 4 | 7.98 | none | pass | 1.1 % / 3.8 % | 160 % | 11 | fail |
| 32 | 0.3 | 4 | 2.96 | 2.86 | unreachable | 0.4 % / 4.5 % | 198 % | 3 | fail |
| 32 | 0.5 | 4 | 3.94 | 4.00 | unreachable | 0.1 % / 3.3 % | 192 % | 3 | fail |
| 32 | 0.8 | 4 | 10.09 | 10.00 | unreachable | 0.2 % / 1.3 % | 156 % | 6 | fail |
| 32 | 1.0 | 4 | 31.80 | none | pass | 2.9 % / 1.9 % | 86 % | 14 | fail |
| 32 | 1.4 | 4 | 31.84 | none | pass | 2.3 % / 0.8 % | 195 % | 18 | fail |
| 32 | 2.0 | 4 | 31.95 | none | pass | 3.9 % / 1.5 % | 306 % | 24 | fail |
| 32 | 3.0 | 4 | 32.02 | none | pass | 0.5 % / 0.3 % | 78 % | 35 | fail |
| 128 | 0.3 | 4 | 2.85 | 2.86 | unreachable | 0.3 % / 13.8 % | 156 % | 3 | fail |
| 128 | 0.5 | 4 | 4.00 | 4.00 | unreachable | 0.1 % / 4.5 % | 271 % | 4 | fail |
| 128 | 0.8 | 4 | 10.09 | 10.00 | unreachable | 0.0 % / 5.1 % | 170 % | 6 | fail |
| 128 | 1.0 | 4 | 91.16 | none | **fail** | 3.4 % / 1.1 % | 295 % | 33 | fail |
| 128 | 1.4 | 4 | 127.85 | none | pass | 4.1 % / 0.7 % | 235 % | 63 | fail |
| 128 | 2.0 | 4 | 127.85 | none | pass | 9.2 % / 0.8 % | 220 % | 89 | fail |
| 128 | 3.0 | 4 | 128.00 | none | pass | 16.9 % / 11.5 % | 52 % | 133 | fail |

No point passes every check. The loss-rate ratio is met at every reachable
point but target 128 at mix 1, the flow share error misses at every point (52 %
to 478 %), and the class spread misses at three points with 4 delay classes.
The causes are in `doc/known_issues.rst`. A few unreachable points measure up
to 4 % above their bound, which holds for the long run only, because the
packets that are buffered when the window opens are counted when they leave
but not as offered. `make loss` was stopped after its first 12 points, and
the other 30 lines of `dv/tests/cases/loss_grid.txt` were run by
`dv/run_regress.sh` with three jobs (12 minutes on a shared 8-core machine),
on the same RTL.

## Known issues

See `doc/known_issues.rst`.
