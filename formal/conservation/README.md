# Handle conservation proof

The proof runs the real `sqm_top` from `rtl/sqm.f` at a small size and checks
that every handle the block gives back was accepted first, and only once. It
is a bounded proof (BMC), not a full one. Its depth is given below and in each
`.sby` file.

## Design under proof

| Parameter | Value |
| --- | --- |
| `NUM_FLOWS` | 16 |
| `NUM_CELLS` | 16 |
| `NUM_DELAY_CLASSES` | 1 (two classes) |
| `BUCKETS_PER_ZONE` | 64 |
| `INIT_CYCLES` | 16 |

These sizes lie below the ranges of the interface specification. The RTL
elaborates with them, and with `NUM_CELLS = 32` or `NUM_DELAY_CLASSES = 2`,
because its only parameter check is in the calendar (a power of two from 32
to 4096 buckets per zone). Note that the full mark `NUM_CELLS - 72` wraps
below 72 cells, so a full discard is never due at this size. Pushouts in the
proof come from the threshold only.

The runs for full discards (`conservation_deep.sby` and
`conservation_cover_deep.sby`) use `NUM_CELLS = 136`, which puts the full mark at 64 cells. The admission
prepares its full compare as `occupancy > FULL_MARK - cells` of the next
descriptor, which wraps when a descriptor has more cells than the full mark.
Lengths of up to 16,383 bytes give up to 63 cells, so 135 cells is the
smallest count at which the compare holds for every descriptor. At 80 cells
the design's own `a_prepared` fires in simulation once a descriptor of more
than 8 cells waits. The queue memory sweeps `NUM_CELLS` entries after reset,
so traffic starts at step 139 instead of 19.

`NUM_CELLS` must be a power of two, as the interface specification says,
because the pointers of the free-descriptor list wrap at the next power of
two. At 73 cells the design's own `a_rd_addr_in_range` of the free list RAM
fired in 36 of 40 short simulations, once the head pointer passed the last
entry. At 136 cells that point lies beyond the 36 cycles of traffic of the
deep runs, which take 18 descriptors at most.

Memories stay memories in the SMT model, and the bmc3 runs map them to
flip-flops. No part of the design is cut out or replaced.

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
as concurrent assertions in the `else` branch of the `FORMAL` block for
simulation.

## Cover points

The harness covers the removals that the bound must reach. The slot events
are read at the step ports of `u_top.u_virtual_time`, because no port of the
block shows which slot removed a packet or whether its class emptied. The
occupancy check reads `u_top.u_admission.occupancy_r`. No other internal
name is used.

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
so at least 9 packets must be accepted first. In 3,000 Verilator runs of the
harness at 136 cells with random traffic from a scratch testbench that is not
kept (traffic from step 139) the earliest steps
were 168 for a restart by pushout and for a pushout after a departure, 170
for a departure after a pushout and 171 for a pushout and a full discard at
the discard port. The same chain puts the first pushout near step 50 at 16
cells.

## Narrowed harness

`conservation_narrow_proof.sv` wraps `conservation_proof` with its
properties and covers unchanged, and narrows the environment so that the
covered events come early. It runs the block at 128 cells, the smallest
power of two above the full margin of 72 cells, so the full mark is 56
cells. The sweep then takes 128 cycles (`INIT_CYCLES`), and the other
parameters are those of the table above.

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

The admission prepares its full compare as `occupancy > FULL_MARK - cells`
of the next descriptor. This equals `occupancy + cells > FULL_MARK` whenever
the descriptor has no more cells than the full mark, so it is exact for
both lengths (and would be for any length up to 14,336 bytes). Two jumbo
frames take 72 cells and pass the full mark.

The first 125 cycles (the reset and 122 of the 128 cycles of the sweep) are
not unrolled. The script simulates them with `sim -w` in Yosys and takes
the state after cycle 125 as the initial state of the proof. Nothing in
those cycles depends on a free input, because `o_enq_ready` stays low until
the sweep ends, the APB writes are fixed and the output streams are empty.
The registers that the design does not reset and has not written by then
are left free, as they are at power-up, and so are the held enqueue payload
and the watched handles. Step k of these runs is cycle 125 + k, and the
first enqueue transfer can come at step 6 (cycle 131).

Fixing the first transfers removes the choices of the first 10 cycles of
traffic from the search. The five fixed ones (parameters `LEAD`,
`LEAD_FLOWS` and `LEAD_JUMBOS`) are those of a simulated trace that reached a restart by
pushout at its earliest step. With `WIDE_LENGTHS = 1` the later transfers
may have any length up to 14,336 bytes, bad lengths included.

In 300 Verilator runs of 400 cycles with random choices from a scratch
testbench that is not kept, the earliest steps were 35 for a restart by
pushout (reached in 200 runs) and for a pushout after a departure (258),
37 for a departure after a pushout (246), and 38 for a pushout (296) and a
full discard (289) at the discard port. No assertion of the design or the
harness failed, and the assumptions of the harness held, because Verilator
checks them as assertions.

## Fixed-trace covers

Two further cover runs reach the same events on fixed traces. They were
written while the narrowed cover run still gave no answer after step 35,
which was the time that bitwuzla took to write the first trace with the
memories as SMT arrays (see Running). They stay as a shorter check on two
known traces. `conservation_trace_proof.sv` instantiates
`conservation_narrow_proof` with its default parameters, which are those
of `conservation_narrow_deep.sby`, and adds assumptions only. Its one
register, a cycle counter, drives no input of the narrowed harness. From
step 0 the assumptions fix these inputs:

| Input | Rule |
| --- | --- |
| Enqueue transfer i, for i below `TRANSFERS` | flow from bit i of `FLOWS`, 9,216 bytes where bit i of `JUMBOS` is set and 64 bytes elsewhere, handle i |
| `i_tx_ready` and `i_disc_ready` in step k, for k below `STEPS` | bit k of `TX_READY` and of `DISC_READY` |
| Watched handles | the two highest handles, which are never offered |

Every value that these rules allow is also allowed by the narrowed harness,
whose own assumptions stay in force. Each trace of the fixed-trace harness
is therefore a trace of the narrowed harness, and a cover reached in step k
below 44 lies on a trace on which `conservation_narrow_deep.sby` checked
every assertion in every step up to 43. The cover runs take the assertions
as assumptions, as the narrowed cover run does. This removes no trace below
step 44, for the same reason. A ready pattern that broke a rule of the
narrowed harness (such as `i_tx_ready` high before the credits are spent)
would leave no trace at all, and the run would then reach no cover.

Both traces come from 23,000 Verilator runs of the narrowed harness with
random choices, 170 cycles each, from a scratch testbench that is not kept.
The assumptions and assertions of the harness held in every run, and the
assertions of the design were compiled out (`SYNTHESIS`). The earliest
steps were the same as in the 300 runs above: 35 for a restart by pushout
(reached there in 3,533 runs) and for a pushout after a departure (7,564),
37 for a departure after a pushout (3,682), and 38 for a pushout (7,569)
and a full discard (5,110) at the discard port. No run reached all five before step 39, and 181 runs
reached all five by step 39. Each trace fixes the first 17 transfers and
the ready patterns of steps 0 to 39. The first five transfers are those
that the narrowed harness fixes.

| Cover | Step in `conservation_trace_restart_cover_deep.sby` | Step in `conservation_trace_departure_cover_deep.sby` | Step in `conservation_narrow_cover_deep.sby` |
| --- | --- | --- | --- |
| `c_pushout` | 38 | 38 | 38 |
| `c_full_discard` | 38 | 38 | 38 |
| `c_restart_by_pushout` | 35 | 39 | 35 |
| `c_departure_after_pushout` | 39 | 37 | 37 |
| `c_pushout_after_departure` | 35 | 35 | 35 |

Each step is the one in which the run reached the cover (see Results). The
narrowed cover run checks the whole narrowed environment, so no cover is
reachable there in an earlier step than in its column.

## Running

`conservation_pushout_deep.sby` runs the same harness at 16 cells on `abc bmc3`,
deep enough for threshold pushouts, and `conservation_pushout_cover_deep.sby`
covers them without `c_full_discard`, which needs 135 cells. bmc3 needs the memories mapped to flip-flops and the undefined
bits made free inputs before the AIGER step, which its script does. A copy
of the head presence proof in which a cover was turned into an assertion of
its negation failed on bmc3 in the frame at which the SMT cover run reaches
it (see `../head_present/README.md`).

You run the proofs of CI with `make formal`, and the deep runs
with `make formal-deep` (outside CI), or one at a time:

```
cd formal/conservation
sby -f -d ../../build/formal/conservation conservation.sby
sby -f -d ../../build/formal/conservation_short_reset conservation_short_reset.sby
sby -f -d ../../build/formal/conservation_pushout_deep conservation_pushout_deep.sby
sby -f -d ../../build/formal/conservation_pushout_cover_deep conservation_pushout_cover_deep.sby
sby -f -d ../../build/formal/conservation_deep conservation_deep.sby
sby -f -d ../../build/formal/conservation_cover_deep conservation_cover_deep.sby
sby -f -d ../../build/formal/conservation_narrow_deep conservation_narrow_deep.sby
sby -f -d ../../build/formal/conservation_narrow_cover_deep conservation_narrow_cover_deep.sby
sby -f -d ../../build/formal/conservation_trace_restart_cover_deep conservation_trace_restart_cover_deep.sby
sby -f -d ../../build/formal/conservation_trace_departure_cover_deep conservation_trace_departure_cover_deep.sby
```

The narrowed cover run takes the assertions as assumptions
(`chformal -assert2assume`), which is sound because the narrowed proof
checks them at every step up to its depth. It checks every step from 0,
because a single query at a skipped-to step gave no answer in the runs of
the results table.

The narrowed and fixed-trace cover runs map the memories to flip-flops in
the SMT model (`smtbmc --nomem`). With the memories as SMT arrays, bitwuzla
took more than 10 minutes to write the first trace of a reached cover, and
a run writes a trace each time it reaches a cover. The time to solve each
step was about the same either way. The fixed-trace runs give the trace as
`-G` parameters of `read_slang`.

The concurrent assertions run in Verilator with random stimulus from
`conservation_tb.sv`:

```
formal/conservation/run_sim.sh
```

Each run has 20,000 cycles of traffic with a reset in the middle, then drains
and checks that every accepted handle left and that `occupancy` is 0. Seeds
1 to 8 hold reset for three cycles and seeds 9 and 10 for one.

## Results

| Run | Reset | Depth | Run time | Result |
| --- | --- | --- | --- | --- |
| `conservation.sby` | 3 cycles | 34 steps (to cycle 30 after reset) | 10 min 51 s, 4 min 54 s of process time | pass |
| `conservation_short_reset.sby` | 1 cycle | 24 steps (to cycle 22 after reset) | 2 min 25 s, 1 min 18 s of process time | pass |
| `run_sim.sh`, seeds 1 to 8 | 3 cycles | 20,000 cycles each | | pass |
| `run_sim.sh`, seeds 9 and 10 | 1 cycle | 20,000 cycles each | | pass |
| `conservation_pushout_deep.sby` (abc bmc3), 16 cells | 3 cycles | 56 steps asked, frames 0 to 32 done | 12 min to build the model, 7 min for frames 0 to 32, frame 33 unfinished after 4 min | stopped, no failure in frames 0 to 32 |
| `conservation_pushout_cover_deep.sby`, 16 cells | 3 cycles | 56 steps, checked from step 50 | no answer at step 50 after 7 min | stopped |
| cover run at 136 cells (smtbmc, bitwuzla), `skip 170`, depth 180 | 3 cycles | steps 0 to 169 unrolled without a check, then the covers at step 170 | 32 min, 14 min of CPU | no result, the solver ended without an answer at step 170 |
| bmc3 at 136 cells, depth 190 | 3 cycles | frames 0 to 9 done | 23 min | stopped, no failure in frames 0 to 9 |

### Narrowed harness runs

The narrowed proof passes 44 steps (steps 0 to 43), to cycle 168, which
is 38 cycles of traffic after the sweep. Its cover run reaches every cover
inside that bound: a restart by pushout and a pushout of a class in the
slot after a departure from it in step 35, a departure of a class in the
slot after a pushout from it in step 37, and a pushout and a full discard
at the discard port in step 38. No cover is reachable in an earlier step.
Each of these events therefore lies on a trace on which the narrowed proof
checks every assertion. The fixed-trace cover runs reach the same events
in the same bound (see Fixed-trace covers). With any length up to 14,336
bytes after the fixed transfers (`WIDE_LENGTHS = 1`), steps 0 to 38 pass
and step 39 did not finish.

Each run below was made once, with every solver under a 6 GB
virtual-memory cap, on the shared 8-core machine at a load between 20 and
40. Steps are those of the narrowed harness (step k is cycle 125 + k).

| Run | Environment | Depth | Run time | Result |
| --- | --- | --- | --- | --- |
| `conservation_narrow_deep.sby` (smtbmc, bitwuzla) | before `WIDE_LENGTHS` and `LEAD_JUMBOS` | 40 steps (to cycle 164) | 14 min 48 s, 12 min 28 s of process time (steps 0 to 26 in 2 min 38 s, step 38 about 1.5 min) | pass |
| `conservation_narrow_deep.sby` (smtbmc, bitwuzla), second run | as committed, with `depth 40` | 40 steps (to cycle 164) | 15 min 54 s, 10 min 37 s of process time (step 39 in 2 min 44 s) | pass |
| `conservation_narrow_deep.sby` (smtbmc, bitwuzla) | as committed | 44 steps (to cycle 168) | 35 min 46 s, 27 min 10 s of process time (steps 40 to 43 in 16 min 26 s), run as an identical copy of the file | pass |
| `conservation_trace_restart_cover_deep.sby` (smtbmc, bitwuzla) | restart trace, memories as SMT arrays | 40 steps asked | 18 min 56 s, 6 min 41 s to step 35 | `c_restart_by_pushout` and `c_pushout_after_departure` reached in step 35, then stopped after 11 min of writing the first trace |
| `conservation_trace_departure_cover_deep.sby` (smtbmc, bitwuzla) | departure trace, memories as SMT arrays | 40 steps asked | 18 min, 6 min 51 s to step 35 | `c_pushout_after_departure` reached in step 35, then stopped after 10 min of writing the first trace |
| `yosys-smtbmc` by hand on the model of the row above, with no trace files | departure trace, memories as SMT arrays | 40 steps | 11 min 20 s, 8 min 45 s of process time | all five covers reached, in steps 35 (`c_pushout_after_departure`), 37 (`c_departure_after_pushout`), 38 (`c_pushout`, `c_full_discard`) and 39 (`c_restart_by_pushout`) |
| `conservation_trace_restart_cover_deep.sby` (smtbmc `--nomem`, bitwuzla) | as committed | 40 steps | 13 min 20 s, 8 min 22 s of process time (an identical copy, run before a change of white space only in the harness, gave the same steps in 11 min 25 s) | pass, all five covers reached, in steps 35 (`c_restart_by_pushout`, `c_pushout_after_departure`), 38 (`c_pushout`, `c_full_discard`) and 39 (`c_departure_after_pushout`) |
| `conservation_trace_departure_cover_deep.sby` (smtbmc `--nomem`, bitwuzla) | as committed | 40 steps | 11 min 16 s, 8 min 4 s of process time | pass, all five covers reached, in steps 35 (`c_pushout_after_departure`), 37 (`c_departure_after_pushout`), 38 (`c_pushout`, `c_full_discard`) and 39 (`c_restart_by_pushout`) |
| `conservation_narrow_cover_deep.sby` (smtbmc, bitwuzla), memories as SMT arrays | before `WIDE_LENGTHS` and `LEAD_JUMBOS` | 39 steps asked, checked from step 0 | 27 min 44 s, of which 23 min in step 35 | no cover in steps 0 to 34, `c_pushout_after_departure` reached in step 35, then stopped without an answer for the other four |
| same cover run without `c_restart_by_pushout` | before `WIDE_LENGTHS` and `LEAD_JUMBOS` | 39 steps asked | 26 min, of which 20 min in step 35 | no cover in steps 0 to 34, `c_pushout_after_departure` reached in step 35, then stopped without an answer for the other three |
| `conservation_narrow_cover_deep.sby` (smtbmc `--nomem`, bitwuzla) | as committed | 39 steps (steps 0 to 38), checked from step 0 | 21 min 13 s, 11 min 28 s of process time | pass, no cover in steps 0 to 34, `c_pushout_after_departure` and `c_restart_by_pushout` reached in step 35, `c_departure_after_pushout` in step 37, `c_pushout` and `c_full_discard` in step 38 |
| same proof with `WIDE_LENGTHS = 1` | any length up to 14,336 bytes after the first five | 40 steps asked | 48 min, steps 0 to 38 in 34 min 44 s of solver time | stopped 12 min into step 39, steps 0 to 38 pass |
| proof, no fixed first transfers (smtbmc, bitwuzla) | lengths up to 14,336 bytes | 38 steps asked | 12 min | stopped in step 22, steps 0 to 21 pass |
| proof, no fixed first transfers (smtbmc, bitwuzla) | lengths of 64 and 9,216 bytes | 38 steps asked | 4 min 48 s | stopped in step 25, steps 0 to 24 pass |
| proof, no fixed first transfers (smtbmc, bitwuzla) | lengths of 64 and 9,216 bytes | 40 steps asked | 12 min 50 s | stopped in step 29 after 1 min 43 s, steps 0 to 28 pass |
| proof, no fixed first transfers (smtbmc, yices) | lengths of 64 and 9,216 bytes | 40 steps asked | 3 min 45 s | stopped in step 13, steps 0 to 12 pass, slower than bitwuzla from step 10 |
| cover, no fixed first transfers, all covers (smtbmc, bitwuzla) | lengths up to 14,336 bytes | checked from step 33 | 8 min | the solver ended without an answer 6 min into step 33 |
| cover, no fixed first transfers, all covers (smtbmc, yices) | lengths of 64 and 9,216 bytes | checked from step 30 | 4 min 28 s in step 30 | stopped without an answer |
| cover of `c_restart_by_pushout` only (smtbmc, yices) | lengths of 64 and 9,216 bytes | step 34 only | 2 min 58 s | not reachable in step 34 |
| cover of `c_restart_by_pushout` only (smtbmc, yices) | lengths of 64 and 9,216 bytes | step 35 only | 7 min 23 s in step 35 | stopped without an answer |
| cover of `c_restart_by_pushout` only (smtbmc, bitwuzla) | lengths of 64 and 9,216 bytes | step 35 only | 2 min 20 s in step 35 | stopped without an answer |
| cover of `c_restart_by_pushout` only (smtbmc, bitwuzla) | as committed | step 35 only | 3 min 56 s in step 35 | the solver ended without an answer |
| cover of `c_restart_by_pushout` only, assertions as assumptions (smtbmc, bitwuzla) | as committed | step 35 only | 1 min 42 s in step 35 | stopped for the committed cover run |
| cover, all covers (smtbmc, bitwuzla), 73 cells | lengths of 64 to 256 bytes, no fixed first transfers | checked from step 30 | 9 min 21 s in step 30 | stopped, because 73 cells is not a power of two |

The first run of the narrowed proof and its cover run were made before the
parameters `WIDE_LENGTHS` and `LEAD_JUMBOS` were added to the harness. At
their default values the harness is the same logic. The later runs of the
proof are of the committed harness.

The runs with the memories as SMT arrays that stopped in step 35 after
reaching a cover were most likely writing its trace, as the fixed-trace
runs with arrays were (see Running).

The solver that "ended without an answer" closed its pipe to `yosys-smtbmc`,
most likely at the memory cap. A run that was stopped has no result beyond
the steps it finished, and none of them is a pass.

The committed files at 136 cells ask for 175 steps, and their cover run
checks from step 165, which takes in the earliest steps of every cover seen
in simulation. Neither has been run in that form.

The runs at 136 cells were made on a machine whose load stayed near 30 on 8
cores, with 22 of its 23 GB in use, and the runs at 16 cells at a load near
20. A cover run from step 47 gave no answer at step 47 after 6 minutes
either. No run of the main harness at 16 or 136 cells reached the depth of
the covers. The bmc3 row
at 136 cells is `yosys-abc` run by hand on an AIGER model of the same harness and size,
because the first `sby` run stopped on constant `x` bits in the model.
`conservation_deep.sby` replaces them before the AIGER step, and it has not
run to the end.

The run times are wall-clock times on a shared machine at a load near 20.
Step 33 of `conservation.sby` alone takes about 3 minutes, and each later
step takes longer, so its depth was set to keep the run under 10 minutes on
a quiet machine. The first invalid
descriptor can reach the discard port in cycle 26, and in simulation the
first transmit appears in cycle 30, so the bound reaches the first packets
out and no further.

`conservation.sby` runs without the separate satisfiability check of the
assumptions at each step (`--nopresat`) to save time. The short-reset proof
keeps that check, and its counterexample carries traffic under the same
assumptions.

k-induction (`mode prove`, depth 6) does not converge. The induction step
starts from states that no reset reaches, because the harness counters are
not tied to the state of the design, so the proof is bounded.

## Short reset

A one-cycle reset (or a two-cycle one) once let a stale valid bit of the
admission multiplier push a descriptor into the input queue in cycle 0 with
no enqueue transfer, and the proof with a one-cycle reset failed at step 21.
The input queue is now pushed from a valid pipe that is reset
(`dated_valid_r` in `sqm_admission`), and the multipliers no longer drive a
push. `conservation_short_reset.sby` and seeds 9 and 10 of `run_sim.sh` pass
on this RTL (results table). The interface specification sets no minimum
reset length, so the proof stays in the set.

## Limits

- The bound of `conservation.sby` covers the sweep and the first few
  packets only. See the depth in the results table. No pushout, full
  discard or restart by pushout lies within it, because each needs the 8
  transmit credits spent first (see Cover points).
- The equality of accepted descriptors with buffered plus departed ones needs
  the contents of the input, transmit and discard queues, which the ports do
  not show. The proof checks the bound on `occupancy` instead, and the
  simulation checks the equality after the drain at the end of each run.
- The loss weight stays 1.0 within the bound (it is first loaded after 32,768
  slots), so at most one threshold pushout can fall in a trace.

The narrowed proof holds only in its own environment (see Narrowed
harness). Its rules are assumptions of that harness and limit what it
proves:

- One reset of 3 cycles, one configuration (threshold 0, two flows in two
  classes, inverse weights 256 and 512) and 128 cells.
- No unknown flow, a disabled flow only before its flow write, and no bad length in
  `conservation_narrow_deep.sby` (lengths of 64 and 9,216 bytes only). The
  discard of invalid descriptors is proved only where the main harness
  reaches it.
- A descriptor is offered in every cycle, so the admission always has the
  next one waiting. Gaps in the enqueue stream are not covered.
- The MAC is held stalled until the 8 transmit credits are spent.
- The first five transfers are fixed.
- The first 125 cycles are simulated with one fixed set of APB writes, not
  proved. The bound then reaches 44 steps, 38 cycles after the end of the
  sweep.

The narrowed cover run shows that each special case falls inside the bound
of the narrowed proof on at least one trace, and the first step in which it
can occur there. It does not show that every way to reach a case lies
inside the bound. Each case first occurs between steps 35 and 38, so the
proof checks between 5 cycles (after a full discard) and 8 cycles (after a
restart by pushout) beyond it.
