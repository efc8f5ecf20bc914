# Class head presence proof

The proof checks `a_head_present` of `sqm_departure_heads` on the real
`sqm_top` at the smallest size that the RTL takes: at the start of every slot,
each class that holds a visible flow shows a head to the EDD choice. It is a
bounded proof (BMC). Its depth is given below and in each `.sby` file.

## Design under proof

| Parameter | Value |
| --- | --- |
| `NUM_FLOWS` | 16 |
| `NUM_CELLS` | 16 |
| `NUM_DELAY_CLASSES` | 1 (two classes) |
| `BUCKETS_PER_ZONE` | 32 |
| `HEAD_WINDOW_DEPTH` | 8 |

`BUCKETS_PER_ZONE = 32` is the smallest size that the calendar accepts. The
window depth is the one of every shipped build. The queue memory sweeps 16
entries after reset, so traffic starts at step 19.

## Environment and property

The harness `head_present_proof.sv` wraps the conservation harness
(`../conservation/conservation_proof.sv`) and takes its environment as it
is: the same APB writes, two configured flows and the same rules for every
input (see `../conservation/README.md`). The conservation assertions and
covers are removed from the model with `chformal`, so the run checks only the
head property.

The property is stated on the ports of `sqm_departure_heads`, because the
class counts and head bits are not seen at the block ports. It reads these
names under `u_proof.u_top.u_departure.u_heads`: `i_phase_a`,
`i_class_count`, `i_pending_valid`, `i_pending_class` and `o_head_valid`.
The check is the one of `a_head_present`, written as an immediate assertion
because Yosys takes that form. In simulation the RTL's own concurrent
`a_head_present` runs in every testbench, including `run_sim.sh` of the
conservation harness.

| Cover | Event |
| --- | --- |
| `c_removal_with_next` | a departure leaves its class holding a packet, so the class needs its next head one slot later |

## Running

```
cd formal/head_present
sby -f -d ../../build/formal/head_present head_present.sby
sby -f -d ../../build/formal/head_present_cover head_present_cover.sby
sby -f -d ../../build/formal/head_present_deep head_present_deep.sby
```

The first two run in `make formal`. `head_present_deep.sby` adds one step,
which takes in the check after the departure of step 32, and runs in
`make formal-deep` (outside CI) because that step alone takes several
minutes.

## Results

| Run | Depth | Run time | Result |
| --- | --- | --- | --- |
| `head_present.sby` (smtbmc, bitwuzla) | 33 steps (to cycle 29 after reset) | 3 min 54 s, 1 min 26 s of process time | pass |
| `head_present_cover.sby` | 33 steps | | `c_removal_with_next` reached at step 32 |

## Limits

- The bound ends one slot after the first departure that leaves its class a
  packet (step 32), so the check of the next slot after it (step 33) is not
  in the proof.
- Within the bound every class holds at most one flow. The second configured
  flow is written after the first, and two flows of one class were not
  covered at step 32. Walker contention, a full window and pushouts are out
  of reach. A pushout needs the 8 transmit credits spent first, near step 50
  at this size.
