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
```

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

The committed files at 136 cells ask for 175 steps, and their cover run
checks from step 165, which takes in the earliest steps of every cover seen
in simulation. Neither has been run in that form.

The runs at 136 cells were made on a machine whose load stayed near 30 on 8
cores, with 22 of its 23 GB in use, and the runs at 16 cells at a load near
20. A cover run from step 47 gave no answer at step 47 after 6 minutes
either. No deep run reached the depth of the covers, so
no pushout, full discard or restart is covered by a proof yet. The bmc3 row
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

- The bound covers the sweep and the first few packets only. See the depth
  in the results table. No pushout, full discard or restart by pushout lies
  within it, because each needs the 8 transmit credits spent first (see
  Cover points).
- The equality of accepted descriptors with buffered plus departed ones needs
  the contents of the input, transmit and discard queues, which the ports do
  not show. The proof checks the bound on `occupancy` instead, and the
  simulation checks the equality after the drain at the end of each run.
- The loss weight stays 1.0 within the bound (it is first loaded after 32,768
  slots), so at most one threshold pushout can fall in a trace.
