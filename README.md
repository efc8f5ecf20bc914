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
  from the packet last removed, exact products with no rounding.
* Two calendar zones of buckets per class with three levels of 16-way
  summaries and a masked first-set search.
* EDD across classes on clamped keys, so due-time wrap cannot hang the choice.
* Full-mark and threshold pushout from the head of the victim class, with a
  self-calibrating loss weight from per-class load meters and a sequential
  divider.
* APB4 registers, per-class counters and a flow table. The C header is
  `sw/sqm_regs.h`.

The ports, the slot order and the registers are specified in
`doc/interface.rst`. The unit split and the tables are in
`doc/microarchitecture.rst`, and the review of the plan in
`doc/design_review.rst`.

## Using the repository

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and minimum builds, Verible format check |
| `make elab` | Yosys reads the default build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit tests and the top-level regression against the reference model |
| `make formal` | SymbiYosys proofs of the calendar search and of conservation |
| `make coverage` | line and branch coverage of the regression and the test plan's cover points |
| `make mutants` | runs each deliberate one-line fault of `dv/mutants/mutants.tsv` on a copy against its test |
| `make long` | the 20-seed acceptance runs of the exact schedule (outside CI) |
| `make synth` | ASAP7 synthesis and timing of the default build with the OpenROAD flow (outside CI) |

CI runs `.ci/run`, which checks for the tools and calls `make lint elab test
formal coverage mutants`, about 50 minutes on 8 cores. The test summary is
its last line.
Verilator 5.052, slang, Yosys with `read_slang`, Verible, SymbiYosys and the
OpenROAD flow must be on `PATH`. They are not Debian packages here, so
`.ci/run` stops with a message when one is missing.

## Measured results

Each figure names the make target that measured it. All were run on this
machine, on the RTL of this repository.

| Result | Figure | Target |
|---|---|---|
| Top-level regression, every transmit and discard compared in order with the reference model, default and minimum builds | 78 runs, 0 mismatches | `make test` |
| Unit tests of the calendar and the loss calibration, conservation assertions in simulation | 6, 4 and 10 runs pass | `make test` |
| Exact schedule at the default build: 20 seeds of 150,000 to 200,000 packets, inverse weights from 1/256 to above 100,000, random MAC stalls, 10 seeds with three resets under traffic | 20 of 20 pass, 0 mismatches | `make long` |
| Removals per slot, one backlogged flow of 64-byte packets, MAC always ready | 1.0000 (10,000 in 20,000 cycles) | `make test` (`lone_flow_rate`) |
| Removals per slot, one flow per bucket in every class | 1.0000 | `make test` (`one_flow_per_bucket`) |
| Calendar search returns the earliest set bucket in zone order, 64 buckets, 2 classes | proved, unbounded (k-induction) | `make formal` |
| Handle conservation and per-flow order at 16 flows, 16 cells, 1 delay class, 64 buckets | bounded proof, 34 cycles | `make formal` |
| Line and branch coverage of the RTL | 99.1 % of lines, 98.2 % of branches, 36 of 38 cover points | `make coverage` |
| Mutants (deliberate one-line faults on copies) | 21 of 30 killed, 1 proved equivalent, 8 open | `make mutants` |
| Enqueues and departures per cycle, 64-byte packets offered in every cycle, MAC at 148.8 Mpps, buffer held at the full mark by pushouts, 100,000 cycles | 0.50000 and 0.38753 (148.81 Mpps), 11,247 pushouts, both builds | `make test` (`rate_pushout`) |
| Removals per slot, one flow of 64-byte packets above the full mark, MAC at 148.8 Mpps with short stalls | 1.0000, about 2,000 pushouts between two departures in 10,000 slots | `make test` (`lone_flow_pushout`) |
| Fairness bound checked on every removal, 64 flows of one class spanning 1:1000 | broken, up to 1.64 times the bound (known issue) | `make test` (`fairness`) |

The `make long` figure was taken before the reset of the multiplier's valid
pipe was added. That change only affects the cycles after a reset of one or
two cycles, which the long runs do not use.

The rate and fairness figures were taken on the RTL before the visibility
latency of newly backlogged flows (`VISIBLE_LATENCY`) was built, against the
model with that constant set to 0.

Not measured yet: the loss-ratio grid and timing of the full-size build
(`make synth` has not finished a run).

## Known issues

See `doc/known_issues.rst`.
