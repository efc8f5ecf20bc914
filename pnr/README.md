# Layout

`make pnr UNIT=<module>` takes one unit of the block through the stock
OpenROAD flow on ASAP7, from synthesis to the final report, and then checks the
flow's reports with `check_pnr.py`. Every layout uses `pnr/config.mk` and the
block's own constraints, `syn/constraint.sdc`, at 2,604 ps. You need
`FLOW_HOME` pointing to the flow. The run copies `rtl/`, `syn/` and `pnr/` into
its build folder first, so you can go on editing while it runs.

| Command | What is laid out | Folder |
|---|---|---|
| `make pnr UNIT=sqm_edd` | one unit with its default parameters | `build/pnr/sqm_edd` |
| `make pnr UNIT=sqm_calendar PNR_PARAMS="NUM_CLASSES=2 BUCKETS_PER_ZONE=256"` | one unit at a reduced size | `build/pnr/sqm_calendar_NUM_CLASSES2_BUCKETS_PER_ZONE256` |

The flow's log is `flow.log` in that folder, and its reports are under
`logs/`, `reports/` and `results/`. A unit of 10,000 cells takes about half an
hour, most of it in detailed routing. On a shared machine, run it under
`ulimit -v 7000000` so that it stops rather than exhausts the memory.

## Unit by unit

The block is laid out unit by unit because it is far larger than the 40,000
cells that one layout of the flow takes. The calendar bitmaps alone are about
131,000 flip-flops at full size. A unit is laid out with its default parameters,
which are those of the default build, when it stays within that limit, and
otherwise at a reduced size given with `PNR_PARAMS`.

The slot loop runs through the calendar search, the head windows, the
departure decision (`sqm_edd`) and admission (`sqm_admission`). Each of them is
laid out on its own, so every register-to-register path of the loop that stays
within one unit is placed, routed and timed with wires at both corners (Results
says which of them have been laid out). A path
that crosses units gets the block's port delays at each side in a unit layout
(40 % of the period outside the unit), which does not add up to the whole path.
Those paths are timed whole, without wires, by `make synth` (see
`syn/README.md`).

## Pass criteria

`check_pnr.py` reads the flow's metrics (`logs/.../5_2_route.json` and
`6_report.json`), its final report and its final SDC, and fails when one of
them is missing or a figure does not parse. A layout passes when:

* the router reports no DRC violation and no net is left unrouted,
* the worst setup and hold slack over the WC and BC corners is zero or more,
* the final timing read the Liberty files of both corners,
* the final SDC gives every port a minimum and a maximum delay of its own, and
  no path is unconstrained.

Both corners use the same Liberty model of the register-file tile, because the
platform gives one.

## RAM macros

`pnr/config.mk` defines `SQM_RAM_MACROS`. A `sqm_ram_1r1w` wrapper of more than
4,096 bits then becomes a bank of `fakeregfile_128x64` tiles of the platform
(1R1W, 128 words of 64 bits), one row of tiles per 128 words and one column
per 64 bits, with the read row registered to select the read data. Smaller
wrappers stay flip-flops. The tiles are listed in `ADDITIONAL_LEFS` and
`ADDITIONAL_LIBS`. No instance of `sqm_ram_1rw` exists in the block, so that
wrapper has no macro mapping.

The platform's tile is a black box, so `pnr/models/fakeregfile_128x64.v` gives
it a behaviour for simulation. A read returns the word from before a write to
the same address in the same cycle, and the read data hold while `ren_in` is
low, as in the wrapper.

## Reduced sizes

Two units of the slot loop are above the limit at their default parameters,
and these sizes are chosen for them. The cell counts are those of the flow's
synthesis (`synth_stat.txt`).

| Unit | `PNR_PARAMS` | Cells after synthesis | Default size |
|---|---|---|---|
| `sqm_calendar` | `NUM_CLASSES=2 BUCKETS_PER_ZONE=256` | 22,796 | about 2 million cells |
| `sqm_head_window` | `DEPTH=4` | 28,034 | about 45,000 cells |

Two classes with two zones each give four bitmap planes, so the calendar keeps
the plane selection by class and zone, both set ports and the clear, sets and
clears aimed at the other class, and the wrap of a search into the other zone.
At 256 buckets a leaf word still holds 16 buckets of two halves and the group
summary is still 16 bits wide. The locate and resolve stages, the restore of a
bit cleared during a search and the sorting of sets in flight are the same
logic at every size. What shrinks is the depth of the word selection (64 words
instead of 4,096 at 8 classes and 4,096 buckets) and the block summary, which
is a single bit at this size. Those are timed at full size by `make synth`.

A head window of four entries keeps a first, two interior and a last entry,
and each entry selects its next value from the same seven sources as at any
depth (held entries i - 2 to i + 1, the fetch and the two inserts). The insert
and plan stages keep their registers and compares, with a priority chain over
four entries instead of eight. Every build uses eight entries, so that chain at
full length is timed by `make synth` only.

## Results

Each row is one run of `make pnr` with `pnr/config.mk` and
`syn/constraint.sdc` at 2,604 ps. Slacks are the worst over the WC and BC
corners after routing, and the RTL column gives the commit that was laid out.

| Unit | Parameters | Cells | Area (um2) | Router DRC | Setup slack | Hold slack | `check_pnr.py` | RTL |
|---|---|---|---|---|---|---|---|---|
| `sqm_pushout` | defaults | 3,705 | 484.8 | 0 | 345.1 ps | 5.1 ps | pass | `ca0ff3f` |
| `sqm_edd` | defaults | 6,386 | 763.2 | 0 | 516.2 ps | 14.5 ps | pass | `1824725` |
| `sqm_admission` | defaults | 13,676 | 1,825.8 | not finished | -61.5 ps | 11.8 ps | fail | `1824725` |
| `sqm_calendar` | `NUM_CLASSES=2 BUCKETS_PER_ZONE=256` | 22,460 | 2,931.9 | 1,375 after three iterations, not finished | 432.4 ps after global routing | 23.2 ps after global routing | not run, the flow was stopped | `866244d` |
| `sqm_head_window` | `DEPTH=4` | 28,034 | 4,298 after clock tree synthesis | not routed | -905.7 ps after clock tree synthesis | 0.03 ps | not run, the flow was stopped | `866244d` |

`sqm_pushout` and `sqm_edd` pass. The `sqm_admission` row gives the slacks
after global routing, because detailed routing did not finish in either of its
two runs. One was killed when the machine ran out of memory, and the other was
stopped in its fourth router iteration with 145 violations left. `check_pnr.py`
therefore counts as failed for it. Its worst setup path runs at the WC corner
from the input `i_threshold` through the threshold compare to the output
`o_discard_due` without a register, so only 20 % of the period is left between
the two port delays. That path missed by 49 ps to 76 ps at every stage from
placement on, so routing alone will not close it.

`sqm_head_window` at `DEPTH=4` misses setup. After clock tree synthesis
(28,034 cells after synthesis, 4,298 um2 at 58 % utilization) its worst path
runs from the input `i_fetch` to the output `o_head_valid_next` without a
register, at -905.7 ps, and the timing repair of global routing left it at
-943 ps to -965 ps. The flag is formed from the window's next state, and
sits between two port delays of 40 % of the period each, so routing cannot
close it. The run was stopped during that repair. Its register paths had
+679.4 ps of setup slack and its worst hold slack was +0.03 ps after clock
tree synthesis. This was the first run of the unit. A second one needs a
register on `o_head_valid_next`, a change of the slot loop whose timing is
listed in `doc/known_issues.rst`.

`sqm_calendar` at the size above has no finished layout after two runs.
Both reached global routing with 22,460 cells, 2,931.9 um2, +432.4 ps of
setup slack (from `i_search_start_zone` to `u_search/locate_group_r`, WC)
and +23.2 ps of hold slack (from `i_search_start_bucket` to
`u_search/locate_group_r`, BC). Both were stopped in detailed routing. The
second run (RTL of `866244d`, `PNR_CORES=3`) left 6,635, 1,503 and 1,375
violations after the router's first three iterations, which took 1 hour 55
minutes at a peak of 7.1 GB, and it was stopped in the fourth.
`check_pnr.py` was not run on either.

The `sqm_edd` layout took 53 minutes with `PNR_CORES=2` on a loaded machine,
39 minutes of it in detailed routing, and the router peaked at 2.5 GB. The
router of `sqm_admission` peaked at 4.3 GB in its first two iterations, and it
spent 26 minutes on the first. The `sqm_pushout` layout took 29 minutes,
and its router peaked at about 1.5 GB.
