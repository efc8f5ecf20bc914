# Synthesis

`make synth` synthesizes the default build (16,384 flows, 16,384 cells, 4
delay classes, 4,096 buckets per zone) for ASAP7 with the Yosys scripts of
the OpenROAD flow on this machine, and times the netlist with OpenSTA at the
slow corner (WC, 0.63 V, 100 C) at 384 MHz (2,604 ps). `FLOW_HOME` must
point to the flow. The run copies `rtl/` and `syn/` into its build folder
first, so you can go on editing while it runs.

| Command | What is synthesized | Report |
|---|---|---|
| `make synth` | `sqm_top`, default build | `build/synth/sqm_top/report.txt` |
| `make synth BUILD=min` | `sqm_top`, minimum build | `build/synth/sqm_top_min/report.txt` |
| `make synth UNIT=sqm_admission` | one module of `rtl/sqm.f` as top, with its default parameters and the block's clock and port delays | `build/synth/sqm_admission/report.txt` |

Each run prints the unit table and the summary at the end, and the flow's own
logs and reports stay in the run's folder (`flow.log`, `sta.log`, `logs/`,
`reports/`). The second line of the report gives the elapsed and CPU time of
synthesis. The target fails when:

* the worst setup slack is negative,
* `check_setup` reports an unclocked register, an unconstrained endpoint or a
  combinational loop,
* a section of the report is missing, or the cell count of the timed netlist
  differs from the flow's statistics,
* a cell has no Liberty model,
* synthesis or timing runs longer than `SYNTH_TIME_LIMIT` seconds (7,200 by
  default).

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
unit's submodules, such as the calendar planes, count toward it. The
`sqm_top` row holds the logic of the top level itself, and the `outputs` row
the paths that end at output ports. Areas are in square micrometres and
slacks in picoseconds. An endpoint is counted when a timed path reaches it,
and a dash means that no timed path exists. Cells and area are summed per
unit from the flow's `synth_stat.txt` by `unit_stat.py`, and the slacks come
from one timing update of the whole netlist. The `to outputs` column gives
the worst path into each output port to the unit where it starts.

## Results

`make synth` and `make synth BUILD=min` on the RTL of `4cfaabd`, WC corner,
2,604 ps, with other jobs on the machine.

| Figure | Default build | Minimum build (`make synth BUILD=min`) |
|---|---|---|
| cells | 1,875,150 and 15 RAM black boxes | 457,670 and 15 RAM black boxes |
| cell area | 233,056.6 um2 | 57,582.6 um2 |
| worst setup slack | -1,080.9 ps | -655.7 ps |
| failing setup endpoints | 24,209 of 172,639 | 12,094 of 39,602 (11,952 in the head windows, 128 in `sqm_edd`, 14 output ports) |
| failing output ports | 37 (-240.0 ps) | 14 (-64.3 ps) |
| worst hold slack | 49.4 ps | 49.5 ps |
| synthesis time | 10 min 44 s (651 s of CPU time) | 4 min 4 s (244 s of CPU time) |
| timing step | 2 min 39 s | 40 s |

The units of the default build:

| Unit | Cells | Area (um2) | RAMs | Endpoints | Failing | Into regs | Reg to reg | To outputs |
|---|---|---|---|---|---|---|---|---|
| `sqm_admission` | 12,019 | 1,688.7 | 0 | 1,838 | 0 | 574.8 | 574.8 | - |
| `sqm_calendar` | 1,354,287 | 167,435.8 | 0 | 135,582 | 12 | -62.4 | -62.4 | - |
| `sqm_departure` | 551 | 84.9 | 0 | 134 | 0 | 738.5 | 975.0 | - |
| `sqm_departure_apply` | 10,930 | 1,204.9 | 0 | 489 | 0 | 865.3 | 1071.0 | 1009.3 |
| `sqm_departure_fetch` | 7,240 | 903.2 | 0 | 624 | 0 | 913.9 | 913.9 | - |
| `sqm_departure_heads` | 8,627 | 836.1 | 0 | 0 | 0 | - | - | - |
| `sqm_departure_refresh` | 9,330 | 1,151.4 | 0 | 487 | 0 | 517.5 | 517.5 | - |
| `sqm_departure_tx` | 2,439 | 345.8 | 0 | 478 | 0 | 901.1 | 1502.1 | 1194.0 |
| `sqm_edd` | 9,774 | 1,160.7 | 0 | 264 | 256 | -1045.1 | -1045.1 | - |
| `sqm_head_window` | 398,384 | 50,128.0 | 0 | 24,144 | 23,904 | -1080.9 | -1080.9 | - |
| `sqm_loss_calib` | 25,578 | 3,487.1 | 0 | 3,099 | 0 | 635.2 | 635.2 | - |
| `sqm_pushout` | 3,227 | 463.6 | 0 | 615 | 0 | 818.7 | 1584.3 | 1165.5 |
| `sqm_queue_mem` | 3,938 | 514.5 | 15 | 1,450 | 0 | 436.8 | 436.8 | 1202.9 |
| `sqm_regs` | 15,123 | 1,980.6 | 0 | 1,954 | 0 | 142.8 | 1135.3 | 1235.1 |
| `sqm_virtual_time` | 9,202 | 1,152.3 | 0 | 908 | 0 | 697.1 | 697.1 | - |
| `sqm_walker` | 4,410 | 510.0 | 0 | 431 | 0 | 317.6 | 317.6 | - |
| `sqm_top` | 91 | 9.0 | 0 | 0 | 0 | - | - | - |
| `outputs` | 0 | 0.0 | 0 | 142 | 37 | -240.0 | 1009.3 | -240.0 |

The failing endpoints of the default build fall in four groups. The table
gives the worst path into each.

| Endpoints | Worst slack | Start point | End point | Units crossed |
|---|---|---|---|---|
| 23,904 in the head windows | -1,080.9 | `u_departure/phase_b_r[1]` register | `u_departure/u_heads/g_window[0].u_window/g_entry[7].u_entry/o_entry[62]` | `sqm_departure`, `sqm_departure_fetch`, `sqm_head_window`, `sqm_departure_apply`, `sqm_walker`, `sqm_head_window` |
| 256 in `sqm_edd` | -1,045.1 | `u_departure/phase_b_r[1]` register | `u_departure/u_heads/u_edd/key_r[0]` | as above, then `sqm_edd` |
| 12 in the calendar search | -62.4 | `u_departure/phase_b_r[1]` register | `u_calendar/u_search/o_result_half` | as above up to `sqm_walker`, then `sqm_calendar` |
| 37 output ports | -240.0 | `i_rst_n` | `o_prdata[30]` | `sqm_regs` |

The first three are register-to-register paths through several units in one
cycle. They start at the phase flag of `sqm_departure`, which qualifies the
walker's fetch, and pass `sqm_departure_fetch`, one head window,
`sqm_departure_apply` and `sqm_walker`, before the insert placement of
another head window, its EDD key, or the merge of a set into the calendar
search. The calendar's bitmap takes its sets from registers, so its 135,570
other endpoints pass. The output paths start at `i_rst_n`, which `sqm_regs`
uses combinationally in `o_prdata`, `o_pready` and `o_pslverr`, and have only
20 % of the period between the two port delays. The report names the worst
three endpoints of each unit only, so the other endpoints of a group were
not traced.

Unit runs (`make synth UNIT=...`) took this synthesis CPU time on the RTL of
`df737e5` (`sqm_head_window` on that of `3c06ae8`):

| Top | Cells | Synthesis CPU time |
|---|---|---|
| `sqm_pushout`, `sqm_queue_mem` | 3,300 | 6 s |
| `sqm_edd` | 6,100 | 23 s |
| `sqm_admission` | 10,800 | 19 s |
| `sqm_regs`, `sqm_virtual_time` | 13,000 to 14,000 | about 1 minute |
| `sqm_loss_calib` | 18,800 | 1.5 minutes |
| `sqm_head_window` | 35,600 | 4 minutes |

Technology mapping in ABC takes most of the time. The timing step of the
default build needs far more memory than synthesis, so start it when the
machine has 6.5 GB free, and raise `SYNTH_TIME_LIMIT` on a loaded machine.

## Hierarchy

The slang front end elaborates every instance into a module of its own, even
when two instances share one parameter set. `canonicalize.tcl` numbers the
internal names of each module, merges the modules whose bodies are then
identical, and keeps every module except a few small helpers
(`sqm_first_set`, `sqm_fifo`, `sqm_multiplier` and `sqm_queue_mem_table`),
which are flattened into their parents. ABC then maps each body once. The
16 calendar planes, the calendar's read muxes of one shape, the 8 head
windows and their 64 entries are each mapped once, which lets the full-size
build finish. Nothing is optimized across a module boundary, so a path
through several modules can come out slower than in a flat run. Timing is
always of the whole netlist.

In a unit run the unit's ports get the port delays of the block, which
assumes that every neighbouring unit registers its side. A path that runs
from a register in one unit through logic in another therefore shows up as
an input-to-output path with 20 % of the period. Confirm such paths in the
full run, which times them whole.

## Port timing

The environment is assumed to register every port. An input settles between
50 ps and 40 % of the period after the clock edge. An output must be valid
40 % of the period before the next edge and held for 50 ps after it. Inputs
are driven by a `BUFx2` cell, and every output drives 4 fF. The constraints
contain no timing exception.

## RAM black boxes

The RAM wrapper `sqm_ram_1r1w` is synthesized with `SQM_RAM_BLACKBOX`
defined, which leaves only its ports. Each instance becomes a black box
named `sqm_ram_1r1w_bb<n>`, and
the synthesis log lists which instance each one stands for. The RAM area is
not part of the reported cell area.

`ram_liberty.py` gives every black box the figures of the ASAP7 platform
macro `fakeram7_2048x39` (`lib/NLDM/fakeram7_2048x39.lib`), because the
platform has no macro of the full-size depths. Every run uses the script's
defaults, which are these arcs of that file:

| Arc in `fakeram7_2048x39.lib` | Value |
|---|---|
| `rd_out`, `rising_edge` from `clk` (`cell_rise`, `cell_fall`) | 218 ps |
| `addr_in`, `we_in`, `ce_in`, `wd_in`, `setup_rising` | 50 ps |
| `addr_in`, `we_in`, `ce_in`, `wd_in`, `hold_rising` | 50 ps |
| `rd_out` transition | 9 ps at 5 fF to 227 ps at 500 fF |
| input pin capacitance | 5 fF (25 fF on `clk`) |

The read data pins of a black box are named `o_rd_data` and its clock
`i_clk`, as in the wrapper. A real memory of 16,384 words is slower than this
macro, so treat the slack of paths that start or end at a RAM as optimistic
by that difference.

## Limits

The netlist comes straight from synthesis, so the clock is ideal and wires
have no load. ABC buffers high-fanout nets, but the clock tree is built only
at placement, so the reported slack is an early estimate. Placed and routed
timing is measured unit by unit with `make pnr` (see `pnr/README.md`).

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
