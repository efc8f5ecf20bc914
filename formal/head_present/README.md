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
| `c_two_flows` | class 0 holds two backlogged flows |
| `c_pushout_with_next` | a pushout leaves its class holding a packet |

The covers also read the step ports of `u_proof.u_top.u_virtual_time`, as
the conservation covers do. The cover run of `make formal` removes the last
two, which lie beyond its depth.

## Running

```
cd formal/head_present
sby -f -d ../../build/formal/head_present head_present.sby
sby -f -d ../../build/formal/head_present_cover head_present_cover.sby
sby -f -d ../../build/formal/head_present_deep head_present_deep.sby
sby -f -d ../../build/formal/head_present_cover_deep head_present_cover_deep.sby
```

The first two run in `make formal`. The deep proof runs on `abc bmc3`,
which needs the memories mapped to flip-flops and the undefined bits made
free inputs before the AIGER step, as its script does. The deep files run in
`make formal-deep` (outside CI).

## Results

| Run | Depth | Run time | Result |
| --- | --- | --- | --- |
| `head_present.sby` (smtbmc, bitwuzla) | 34 steps (to cycle 30 after reset) | 4 min 0 s, 1 min 45 s of process time | pass |
| `head_present_cover.sby` | 33 steps | 2 min 46 s, 1 min 53 s of process time | `c_removal_with_next` reached at step 32 |
| `head_present_deep.sby` (abc bmc3) | 60 steps (to cycle 56 after reset) | 33 min 18 s, 12 min 38 s of process time (bmc3 alone 22 min) | pass |
| `head_present_cover_deep.sby` | 60 steps, checked from step 32 | stopped after 16 min, 6 of them in step 48 | `c_removal_with_next` reached at step 32 and `c_two_flows` at step 35, `c_pushout_with_next` not reached up to step 47 |

The run times are wall-clock times on the shared 8-core machine, with a load
of about 20. A copy of the deep proof in which `c_removal_with_next` was
turned into an assertion of its negation failed in frame 32, the step at
which the cover run reaches it, so the bmc3 model sees the same traces as
the SMT one.

## Limits

- Within 34 steps every class holds one flow at most, because the second
  configured flow is written after the first. The check of the slot after
  the first departure that leaves a packet (step 33) is in the bound. The
  60-step proof takes in two flows of one class (from step 35), and whether
  it reaches a pushout is not known.
- Walker contention and a full window need more flows in one class than the
  harness configures, so they are out of reach at any depth. A pushout needs
  the 8 transmit credits spent first, near step 50 at this size.
