# Synthesis

`make synth` synthesizes the default build (16,384 flows, 16,384 cells, 4 delay
classes, 4,096 buckets per zone) with the stock OpenROAD flow's Yosys scripts on
ASAP7 and times the netlist with OpenSTA at the slow corner (WC, 0.63 V, 100 C)
at 384 MHz (2,604 ps). You need `FLOW_HOME` pointing to the flow. The run copies
`rtl/` and `syn/` into its build folder first, so you can go on editing while it
runs.

## Running

| Command | What is synthesized | Report |
|---|---|---|
| `make synth` | `sqm_top`, default build | `build/synth/sqm_top/report.txt` |
| `make synth BUILD=min` | `sqm_top`, minimum build | `build/synth/sqm_top_min/report.txt` |
| `make synth UNIT=sqm_admission` | one unit as top, with its default parameters | `build/synth/sqm_admission/report.txt` |

Any module of `rtl/sqm.f` can be given as `UNIT`, and the unit runs use the
same clock and port delays as the block. Each run prints the unit table and the
summary at the end, and the flow's own logs and reports stay in the run's
folder (`flow.log`, `sta.log`, `logs/`, `reports/`).

The target fails when:

* the worst setup slack is negative,
* `check_setup` reports an unclocked register, an unconstrained endpoint or a
  combinational loop,
* a section of the report is missing, or the cell count of the timed netlist
  differs from the flow's statistics,
* a cell has no Liberty model,
* synthesis or timing runs longer than `SYNTH_TIME_LIMIT` seconds (7,200 by
  default).

## Hierarchy

The slang front end elaborates every instance into a module of its own, even
when two instances share one parameter set. `canonicalize.tcl` numbers the
internal names of each module, merges the modules whose bodies are then
identical, and keeps every module as a module of its own except a few small
helpers (`sqm_first_set`, `sqm_fifo`, `sqm_multiplier` and
`sqm_queue_mem_table`), which are flattened into their parents. ABC then maps
each body once. The 16 calendar planes, the calendar's read muxes of one shape,
the 8 head windows and their 64 entries are each mapped once, which is what
lets the full-size build finish. Nothing is optimized across a module boundary,
so a path that crosses several modules can come out slower than in a flat run.
Timing is always of the whole netlist.

## Reading the report

| Section | Contents |
|---|---|
| Summary | worst setup slack, failing setup endpoints, worst hold slack, cells, cell area and RAM black boxes of the whole run |
| Units | per unit: cells, area, RAM black boxes, timing endpoints, failing endpoints, and the worst setup slack of the paths into its endpoints (`into regs`), of those among them that start at a register or RAM (`reg to reg`), and of the paths from its registers to the output ports (`to outputs`) |
| Worst paths per unit | the three worst endpoints of each unit, each with its slack, start point, end point and the units that its path crosses in order |
| Worst setup paths | the ten worst endpoints of the whole run, in the same form |
| Constraint checks | what `check_setup -verbose` printed, or `none` |
| Worst path in full | the worst setup path, with fanout, load and slew |

A unit is an instance under the top, or under `sqm_departure` and
`sqm_departure_heads`, whose units are listed on their own. Instances of one
module share a row (the 8 head windows are one `sqm_head_window` row), and a
unit's submodules, such as the calendar planes, count toward it. The `sqm_top`
row holds the logic at the top level itself, and the `outputs` row the paths
that end at output ports. Areas are in square micrometres, slacks in
picoseconds. Endpoints are counted when a timed path reaches them, so the
outputs of unloaded gates are left out, and a dash means that no timed path
exists.

Cells and area come from the flow's statistics (`synth_stat.txt`), summed over
the instances of each unit by `unit_stat.py`. The slacks come from one timing
update of the whole netlist, read endpoint by endpoint. The `to outputs` column
takes the worst path into each output port and gives it to the unit where that
path starts, so a unit whose paths to the outputs are never the worst at any
port shows a dash.

In a unit run the unit's ports get the port delays of the block (see Port
timing), which assumes that every neighbouring unit registers its side. A path
that really runs from a register in one unit through logic in another shows up
in a unit run as an input-to-output path with 20 % of the period. Treat such
paths with care and confirm them in the full run, which times them whole.

## Results

These figures are of the default build on the RTL before the calendar rebuild.
`make synth` finished synthesis in 28 minutes 53 seconds (1,471 s of CPU time)
with a peak of 1.37 GB in Yosys, 1,116 s of it in ABC. The timing step
(`sta.tcl` on that netlist) took 8 minutes 17 seconds with a peak of 8.2 GB.
Slacks are in picoseconds at the WC corner and 2,604 ps.

| Figure | Value |
|---|---|
| cells | 2,460,533 and 13 RAM black boxes |
| cell area | 278,718.3 um2 |
| worst setup slack | -1,350.4 ps |
| failing setup endpoints | 23,301 of 170,949 |
| worst hold slack | 49.5 ps |

| Unit | Cells | Area (um2) | RAMs | Endpoints | Failing | Into regs | Reg to reg | To outputs |
|---|---|---|---|---|---|---|---|---|
| `sqm_admission` | 11,849 | 1,659.2 | 0 | 1,870 | 0 | 596.7 | 630.4 | - |
| `sqm_calendar` | 1,995,340 | 220,395.4 | 0 | 135,546 | 55 | -797.3 | -797.3 | - |
| `sqm_departure` | 601 | 94.6 | 0 | 141 | 0 | 827.5 | 1006.4 | - |
| `sqm_departure_apply` | 8,138 | 843.9 | 0 | 312 | 0 | 705.9 | 1251.1 | 955.1 |
| `sqm_departure_fetch` | 5,021 | 594.0 | 0 | 462 | 0 | 702.3 | 800.3 | - |
| `sqm_departure_heads` | 3,804 | 386.8 | 0 | 0 | 0 | - | - | - |
| `sqm_departure_tx` | 2,582 | 375.9 | 0 | 505 | 0 | 729.3 | 1402.2 | 1206.5 |
| `sqm_edd` | 9,420 | 1,125.3 | 0 | 256 | 256 | -1303.8 | -1303.8 | - |
| `sqm_head_window` | 364,216 | 45,391.7 | 0 | 23,568 | 22,944 | -1350.4 | -1350.4 | - |
| `sqm_loss_calib` | 25,967 | 3,537.6 | 0 | 3,099 | 0 | 583.3 | 583.3 | - |
| `sqm_pushout` | 3,227 | 463.6 | 0 | 615 | 0 | 646.6 | 1470.6 | 1165.5 |
| `sqm_queue_mem` | 3,961 | 518.0 | 13 | 1,416 | 0 | 446.5 | 539.2 | 1246.8 |
| `sqm_regs` | 14,576 | 1,913.5 | 0 | 1,922 | 9 | -56.7 | 801.1 | 1205.3 |
| `sqm_virtual_time` | 7,775 | 958.3 | 0 | 732 | 0 | 700.9 | 705.9 | - |
| `sqm_walker` | 3,891 | 443.0 | 0 | 363 | 0 | 683.7 | 683.7 | - |
| `sqm_top` | 165 | 17.5 | 0 | 0 | 0 | - | - | - |
| `outputs` | 0 | 0.0 | 0 | 142 | 37 | -436.8 | 955.1 | -436.8 |

Every failing endpoint belongs to one of these paths:

| Endpoints | Worst slack | Start point | End point | Units crossed |
|---|---|---|---|---|
| 22,944 in the head windows | -1,350.4 | `u_queue_mem/o_init_done` register | `u_departure/u_heads/g_window[1].u_window/g_entry[7].u_entry/o_entry[10]` | `sqm_queue_mem`, `sqm_departure_apply`, `sqm_virtual_time`, `sqm_head_window` |
| 256 in `sqm_edd` | -1,303.8 | `u_queue_mem/o_init_done` register | `u_departure/u_heads/u_edd/key_r[13]` | as above, then `sqm_edd` |
| 55 in the calendar | -797.3 | `u_queue_mem/o_init_done` register | `u_calendar/locate_group_r[0]` | `sqm_queue_mem`, `sqm_head_window`, `sqm_departure_fetch`, `sqm_calendar` |
| 9 in `sqm_regs` | -56.7 | `i_rst_n` | `u_regs/read_data_r[31]` | `sqm_loss_calib`, `sqm_regs` |
| 37 output ports | -436.8 | `i_rst_n` | `o_pready` | `sqm_regs` |

The first three are register-to-register paths that run through several units
in one cycle. The last two start at `i_rst_n`, which `sqm_regs` uses
combinationally in its read data and in `o_prdata`, `o_pready` and
`o_pslverr`. The output paths have only 20 % of the period because both port
delays apply.

The minimum build (`make synth BUILD=min`, 454,770 cells and 17 RAM black
boxes) misses timing by 1,085.9 ps. Of its 39,950 setup endpoints, 12,478 fail,
11,952 of them in the head windows, 522 in the calendar and 4 in `sqm_edd`,
and every output port meets its constraint. Its synthesis took 15 minutes
13 seconds (702 s of CPU time) with a peak of 0.5 GB, and its timing step
130 s with a peak of 1.7 GB.

## Run times

Technology mapping in ABC takes most of the time. The second line of the
report gives the elapsed and the CPU time of synthesis. These CPU times were
measured on this machine:

| Top | Cells | Synthesis CPU time |
|---|---|---|
| `sqm_pushout`, `sqm_queue_mem` | 3,300 | 6 s |
| `sqm_edd` | 6,100 | 23 s |
| `sqm_admission` | 10,800 | 19 s |
| `sqm_regs`, `sqm_virtual_time` | 13,000 to 14,000 | about 1 minute |
| `sqm_loss_calib` | 18,800 | 1.5 minutes |
| `sqm_head_window` | 35,600 | 4 minutes |

`sqm_calendar` and `sqm_departure` dominate the full build. With every module
body mapped once, the default build finishes in under 30 minutes (see Results).
The timing step of the default build needs 8.2 GB, far more than synthesis,
so start it when the machine has that much free, and give `SYNTH_TIME_LIMIT` a
larger value when the machine is loaded.

## Port timing

The environment is assumed to register every port. An input settles between
50 ps and 40 % of the period after the clock edge. An output must be valid 40 %
of the period before the next edge and held for 50 ps after it. Inputs are
driven by a `BUFx2` cell, and every output drives 4 fF. The constraints contain
no timing exception.

## RAM black boxes

The RAM wrappers `sqm_ram_1r1w` and `sqm_ram_1rw` are synthesized with
`SQM_RAM_BLACKBOX` defined, which leaves only their ports. Each wrapper
instance becomes a black box named `sqm_ram_1r1w_bb<n>` or `sqm_ram_1rw_bb<n>`,
and the synthesis log lists which instance each one stands for. The RAM area is
not part of the reported cell area.

`ram_liberty.py` gives every black box the figures of the platform macro
`fakeram7_2048x39` (`lib/NLDM/fakeram7_2048x39.lib` of the ASAP7 platform),
because the platform has no macro of the full-size depths. Every run uses the
script's defaults, which are these arcs of that file:

| Arc in `fakeram7_2048x39.lib` | Value |
|---|---|
| `rd_out`, `rising_edge` from `clk` (`cell_rise`, `cell_fall`) | 218 ps |
| `addr_in`, `we_in`, `ce_in`, `wd_in`, `setup_rising` | 50 ps |
| `addr_in`, `we_in`, `ce_in`, `wd_in`, `hold_rising` | 50 ps |
| `rd_out` transition | 9 ps at 5 fF to 227 ps at 500 fF |
| input pin capacitance | 5 fF (25 fF on `clk`) |

The read data pins of a black box are named `o_rd_data` and its clock `i_clk`,
as in the wrapper. A real memory of 16,384 words is slower than this macro, so
treat the slack of paths that start or end at a RAM as optimistic by that
difference.

## Files

| File | Contents |
|---|---|
| `config.mk` | flow settings: slang front end, `-noabc`, WC corner, RAM black boxes |
| `constraint.sdc` | clock, port delays, drive and load |
| `canonicalize.tcl` | merges identical module bodies, turns every RAM wrapper into a black box and keeps the modules that ABC maps one by one |
| `ram_liberty.py` | writes a Liberty timing model for the black boxes |
| `unit_stat.py` | sums cells, area and RAM black boxes per unit |
| `sta.tcl` | OpenSTA timing and the report |
| `run_synth.sh` | runs the steps above and checks the report |
| `elab.tcl` | Yosys checks of `make elab` |

## What the timing covers

The netlist comes straight from synthesis, so the clock is ideal and wires have
no load. The flow's ABC mapping buffers high-fanout nets, but the clock tree is
only built at placement, so the reported slack is an early estimate. Layout
(`make pnr`) is not part of this flow yet.
