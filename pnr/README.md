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
| `make pnr UNIT=sqm_calendar PNR_PARAMS="NUM_CLASSES=4 BUCKETS_PER_ZONE=1024"` | one unit at a reduced size | `build/pnr/sqm_calendar_NUM_CLASSES4_BUCKETS_PER_ZONE1024` |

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
departure decision (`sqm_edd`) and admission (`sqm_admission`). Each of them has
a layout of its own, so every register-to-register path of the loop that stays
within one unit is placed, routed and timed with wires at both corners. A path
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

## Results

These layouts are of the RTL before the calendar rebuild, made with
`make pnr`. Slacks are the worst over the WC and BC corners after routing.

| Unit | Cells | Area (um2) | Router DRC | Setup slack | Hold slack | `check_pnr.py` |
|---|---|---|---|---|---|---|
| `sqm_pushout` | 3,705 | 484.8 | 0 | 345.1 ps | 5.1 ps | pass |

`sqm_edd` and `sqm_admission` have not been laid out with this configuration.
The `sqm_pushout` layout took 29 minutes on a loaded machine, over half of it
in detailed routing, and the router peaked at about 1.5 GB.
