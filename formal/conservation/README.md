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

Memories stay memories in the SMT model. No part of the design is cut out or
replaced.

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

## Running

You run both proofs with `make formal`, or one at a time:

```
cd formal/conservation
sby -f -d ../../build/formal/conservation conservation.sby
sby -f -d ../../build/formal/conservation_short_reset conservation_short_reset.sby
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
| `conservation.sby` | 3 cycles | 34 steps (to cycle 30 after reset) | 7 min 29 s | pass |
| `conservation_short_reset.sby` | 1 cycle | 24 steps | 2 min 42 s | pass |
| `run_sim.sh`, seeds 1 to 8 | 3 cycles | 20,000 cycles each | 36 s with the build | pass |
| `run_sim.sh`, seeds 9 and 10 | 1 cycle | 20,000 cycles each | | pass |

Both proofs ran on a machine shared with other jobs. Step 33 of the deep
proof alone takes about 3 minutes, and each later step takes longer, so
the depth was set to keep the run under 10 minutes. The first invalid
descriptor can reach the discard port in cycle 26, and in simulation the
first transmit appears in cycle 30, so the bound reaches the first packets
out and no further.

The deep proof runs without the separate satisfiability check of the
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
  in the results table.
- The equality of accepted descriptors with buffered plus departed ones needs
  the contents of the input, transmit and discard queues, which the ports do
  not show. The proof checks the bound on `occupancy` instead, and the
  simulation checks the equality after the drain at the end of each run.
- The loss weight stays 1.0 within the bound (it is first loaded after 32,768
  slots), so at most one threshold pushout can fall in a trace.
