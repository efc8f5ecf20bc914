# Handle conservation proof

The proof runs the real `sqm_top` from `rtl/sqm.f` at a small size and checks
that every handle the block gives back was accepted first, and only once. It
is a bounded proof (BMC), not a full one. Its depth is given below and in each
`.sby` file.

## Design under proof

| Parameter | Main harness | Narrowed harness |
| --- | --- | --- |
| `NUM_FLOWS` | 16 | 16 |
| `NUM_CELLS` | 16 | 128 |
| `NUM_DELAY_CLASSES` | 1 (two classes) | 1 (two classes) |
| `BUCKETS_PER_ZONE` | 64 | 64 |
| `INIT_CYCLES` | 16 | 128 |

These sizes lie below the ranges of the interface specification, and the
RTL elaborates with them. `NUM_CELLS` must be a power of two, because the
pointers of the free-descriptor list wrap at the next power of two. The full
mark `NUM_CELLS - 72` wraps below 72 cells, so the main harness never has a
full discard due and its pushouts come from the threshold only. Traffic
starts after the sweep of `INIT_CYCLES` queue memory entries. No part of the
design is cut out or replaced.

## Environment

The harness `conservation_proof.sv` wraps `sqm_top` and drives APB itself. It
writes `THRESHOLD`, then `CTRL.ENABLE`, then flows 0 and 1 (enabled, inverse
weights 256 and 512) and then stays idle. The enable bit goes first, so
descriptors can arrive while the flow writes wait for the sweep to end.

| Input | Rule |
| --- | --- |
| Reset | low for the first `RESET_CYCLES` steps, then high |
| Enqueue stream | free, except that valid is held with a stable payload until ready |
| Enqueue flow | 0, 1 (configured), 2 (disabled) or 16 (unknown) |
| Enqueue length | free, so bad lengths are included |
| Watched handles | two different values, fixed per trace, each accepted at most once, the younger never before the older |
| Threshold, flow classes | free, fixed per trace (a class of 2 or more is refused, which leaves the flow disabled) |
| `i_tx_ready`, `i_disc_ready` | free |

## Properties

| Property | Check |
| --- | --- |
| Nothing appears | transmit plus discard transfers never exceed enqueue transfers |
| Watched handle | leaves (transmit or discard) at most once, and only in a cycle after its acceptance |
| Buffered cells | `occupancy` never exceeds the cells of accepted descriptors of legal length that have not left |
| Per-flow order | the older watched handle never leaves after the younger on the same stream when both are of one flow (transmit, and pushout on the discard stream) |
| Output handshakes | transmit and discard valid stay high with a stable handle until the transfer |

Because the watched handles are free, the two watched-handle properties hold
for every handle and every pair of handles. The proof properties are
immediate assertions, as Yosys takes them. The same properties are written
as concurrent assertions in the `else` branch of the `FORMAL` block, and
`run_sim.sh` runs them in Verilator with random stimulus from
`conservation_tb.sv`.

## Cover points

The slot events are read at the step ports of `u_top.u_virtual_time`,
because no port shows which slot removed a packet or whether its class
emptied. Apart from these, only `u_top.u_admission.occupancy_r` is read.

| Cover | Event |
| --- | --- |
| `c_pushout` | a pushout (full or threshold) is transferred on the discard stream |
| `c_full_discard` | a pushout at the full mark is transferred |
| `c_restart_by_pushout` | a pushout removes the last packet of its class, which restarts |
| `c_departure_after_pushout` | a pushout in one slot and a departure in the next, on one class |
| `c_pushout_after_departure` | a departure in one slot and a pushout in the next, on one class |

A discard runs only in a slot without a departure, and a slot departs while
a transmit credit is left and a class has a visible head. Every pushout
therefore comes after the 8 transmit credits are spent with `i_tx_ready` low,
so at least 9 packets must be accepted first. In simulation of the main
harness this puts the first pushout near step 50 at 16 cells.

## Narrowed harness

`conservation_narrow_proof.sv` wraps `conservation_proof` with its
properties and covers unchanged, and narrows the environment so that the
covered events come early. At 128 cells the full mark is 56 cells, and two
jumbo frames (72 cells) pass it.

| Input | Rule |
| --- | --- |
| Reset | low for the first 3 cycles, from a counter in the harness |
| Configuration | threshold 0, flow 0 in class 0 with inverse weight 256, flow 1 in class 1 with 512 |
| Enqueue valid | high in every cycle |
| First five enqueue transfers | 64 bytes, of flows 1, 0, 0, 0 and 1 |
| Later enqueue flows | 0 or 1 |
| Later enqueue lengths | 64 or 9,216 bytes (1 or 36 cells) |
| Enqueue handle, watched handles | as in the main harness |
| `i_tx_ready` | low until 8 slot departures are counted at the virtual time unit, then free |
| `i_disc_ready` | free |

The admission prepares its full compare as `occupancy > FULL_MARK - cells`,
which is exact for both lengths because neither has more cells than the full
mark.

The first 125 cycles (the reset and 122 of the 128 cycles of the sweep) are
simulated with `sim -w` in Yosys, not unrolled, and the state after cycle 125
is the initial state of the proof. No free input acts in them, because
`o_enq_ready` stays low until the sweep ends and the APB writes are fixed.
Registers that are neither reset nor written by then stay free, as at
power-up, and so do the held enqueue payload and the watched handles. Step k
is cycle 125 + k, and the first enqueue transfer can come at step 6.

The five fixed transfers (parameters `LEAD`, `LEAD_FLOWS` and `LEAD_JUMBOS`)
are those of a simulated trace that reached a restart by pushout at its
earliest step. With `WIDE_LENGTHS = 1` the later transfers may have any
length up to 14,336 bytes, bad lengths included. No committed run sets it.

## Fixed-trace covers

`conservation_trace_cover_deep.sby` reaches the same events on two fixed
traces, one task each (`restart` and `departure`), as a shorter check than
the narrowed cover run. Its harness `conservation_trace_proof.sv` adds
assumptions only to `conservation_narrow_proof` at the default parameters,
which are those of `conservation_narrow_deep.sby`. From step 0 they fix
these inputs:

| Input | Rule |
| --- | --- |
| Enqueue transfer i, for i below `TRANSFERS` | flow from bit i of `FLOWS`, 9,216 bytes where bit i of `JUMBOS` is set and 64 bytes elsewhere, handle i |
| `i_tx_ready` and `i_disc_ready` in step k, for k below `STEPS` | bit k of `TX_READY` and of `DISC_READY` |
| Watched handles | the two highest handles, which are never offered |

The assumptions of the narrowed harness stay in force, so each trace here is
a trace of the narrowed harness, and a cover reached before step 44 lies on
a trace on which the narrowed proof checked every assertion. A ready pattern
that broke a rule of the narrowed harness would leave no trace, and the run
would reach no cover. Each trace fixes the first 17 transfers and the ready
patterns of steps 0 to 39. Both come from 23,000 Verilator runs of the
narrowed harness, in which 181 runs reached all five covers by step 39 and
none before it.

## Running

You run the proofs of CI with `make formal`, and the deep runs with
`make formal-deep` (outside CI), or one at a time:

```
cd formal/conservation
sby -f -d ../../build/formal/conservation conservation.sby
sby -f -d ../../build/formal/conservation_short_reset conservation_short_reset.sby
sby -f -d ../../build/formal/conservation_narrow_deep conservation_narrow_deep.sby
sby -f -d ../../build/formal/conservation_narrow_cover_deep conservation_narrow_cover_deep.sby
sby -f --sequential --prefix ../../build/formal/conservation_trace_cover_deep conservation_trace_cover_deep.sby
```

The last file has two tasks, so `sby` takes `--prefix` instead of `-d` and
writes each task to its own directory. Run the tasks with `--sequential` to
keep the two solvers from running at once.

The cover runs of the narrowed harness take the assertions as assumptions
(`chformal -assert2assume`), which is sound because the narrowed proof checks
them at every step up to its depth. They check every step from 0, because a
single query at a skipped-to step gave no answer. They map the memories to
flip-flops (`smtbmc --nomem`), because with SMT arrays bitwuzla took more
than 10 minutes to write each trace.

The short-reset proof is kept because the interface specification sets no
minimum reset length. It alone keeps the satisfiability check of the
assumptions at each step, which the other proofs skip (`--nopresat`).

The simulation runs 20,000 cycles of traffic per seed with a reset in the
middle, then drains and checks that every accepted handle left and that
`occupancy` is 0 (seeds in `dv/tests/cases/conservation_seeds.txt`):

```
formal/conservation/run_sim.sh
```

## Results

The run times are wall-clock times on the shared 8-core machine. The
narrowed runs had every solver under a 6 GB virtual-memory cap, at a load
between 20 and 40, and the main harness ran at a load near 20. Steps of the
narrowed runs are those of the narrowed harness (step k is cycle 125 + k).

| Run (make target) | Environment | Depth | Run time | Result |
| --- | --- | --- | --- | --- |
| `conservation.sby` (`make formal`) | main, 3-cycle reset | 34 steps (to cycle 30 after reset) | 10 min 51 s, 4 min 54 s of process time | pass |
| `conservation_short_reset.sby` (`make formal`) | main, 1-cycle reset | 24 steps (to cycle 22 after reset) | 2 min 25 s, 1 min 18 s of process time | pass |
| `run_sim.sh`, seeds 1 to 8 (`make test`) | 3-cycle resets | 20,000 cycles each | | pass |
| `run_sim.sh`, seeds 9 and 10 (`make test`) | 1-cycle resets | 20,000 cycles each | | pass |
| `conservation_narrow_deep.sby` (`make formal-deep`) | narrowed | 44 steps (to cycle 168) | 35 min 46 s, 27 min 10 s of process time (steps 40 to 43 in 16 min 26 s), run as an identical copy of the file | pass |
| `conservation_narrow_cover_deep.sby` (`make formal-deep`) | narrowed | 39 steps (steps 0 to 38), checked from step 0 | 21 min 13 s, 11 min 28 s of process time | all five covers reached, none before step 35 |
| `conservation_trace_cover_deep.sby`, task `restart` | restart trace | 40 steps | 9 min 4 s, 8 min 55 s of process time | all five covers reached |
| `conservation_trace_cover_deep.sby`, task `departure` | departure trace | 40 steps | 7 min 23 s, 7 min 32 s of process time | all five covers reached |

The two tasks ran one after the other in one run of the `sby` command under
Running, with a virtual-memory cap of 7,000,000 KB (`ulimit -v`) and a load
between 8 and 20. As two separate files before the merge, the same runs took
13 min 20 s (8 min 22 s of process time) and 11 min 16 s (8 min 4 s of
process time) and reached every cover in the same step. The step of each
cover is given below.

| Cover | Narrowed cover run | Task `restart` | Task `departure` |
| --- | --- | --- | --- |
| `c_pushout` | 38 | 38 | 38 |
| `c_full_discard` | 38 | 38 | 38 |
| `c_restart_by_pushout` | 35 | 35 | 39 |
| `c_departure_after_pushout` | 37 | 39 | 37 |
| `c_pushout_after_departure` | 35 | 35 | 35 |

The narrowed cover run checks the whole narrowed environment, so no cover is
reachable there in an earlier step than in its column. Each pushout case
therefore lies on a trace on which the narrowed proof checks every assertion,
with 5 to 8 proved cycles after it.

The depth of `conservation.sby` keeps it under 10 minutes on a quiet machine
(step 33 alone takes about 3 minutes). It reaches the first invalid
descriptor at the discard port (cycle 26) and the first transmit seen in
simulation (cycle 30). k-induction (`mode prove`, depth 6) does not
converge, because the harness counters are not tied to the state of the
design.

Runs that did not finish are not in the table, and none of them is a pass.
The main harness was run deeper to reach pushouts without narrowing. At 16
cells `abc bmc3` finished frames 0 to 32 of 56 without a failure, and a
bitwuzla cover run gave no answer at step 50 after 7 minutes. At 136 cells,
which brings full discards within reach but is not a power of two, bmc3
finished frames 0 to 9 in 23 minutes, and a bitwuzla cover run checked at
step 170 ended without an answer after 32 minutes. Every pushout needs the 8
transmit credits spent first, which in simulation takes until about step 50
at 16 cells and step 168 at 136 cells. The proofs stopped far short of that
depth and the cover runs gave no answer there, so no bounded run of the main
harness reaches a pushout, and their files are no longer kept. On the
narrowed harness, the proof with `WIDE_LENGTHS = 1` passed steps 0 to 38 and
was stopped 12 minutes into step 39, and without the fixed first transfers
bitwuzla passed steps 0 to 28 before it was stopped.

## Limits

- The bound of `conservation.sby` covers the sweep and the first few packets
  only, and no pushout lies within it.
- The equality of accepted descriptors with buffered plus departed ones needs
  the contents of the input, transmit and discard queues, which the ports do
  not show. The proof checks the bound on `occupancy` instead, and the
  simulation checks the equality after the drain at the end of each run.
- The loss weight stays 1.0 within the bound (it is first loaded after
  32,768 slots), so at most one threshold pushout can fall in a trace.
- The narrowed proof holds only in its own environment (see Narrowed
  harness). It has one reset, one configuration, no unknown flow, no bad
  length, no gap in the enqueue stream and a MAC stalled until the credits
  are spent. Its first 125 cycles are simulated, not proved, and its 44
  steps end 38 cycles after the sweep. The discard of invalid descriptors is
  proved only where the main harness reaches it.
- The narrowed cover run shows that each pushout case lies inside the bound
  on at least one trace. It does not show that every way to reach a case
  does.
