# Synthesis

`make synth` synthesizes the default build (16,384 flows, 16,384 cells, 4 delay
classes, 4,096 buckets per zone) with the stock OpenROAD flow on ASAP7 and times
the netlist with OpenSTA at the slow corner (WC, 0.63 V, 100 C) at 384 MHz
(2,604 ps). You need `FLOW_HOME` pointing to the flow. The run copies `rtl/`
and `syn/` into `build/synth/src` first, so you can go on editing while it runs.

| File | Contents |
|---|---|
| `config.mk` | flow settings: slang front end, `-noabc`, WC corner, RAM black boxes |
| `constraint.sdc` | clock, port delays, drive and load |
| `blackbox_rams.tcl` | turns every RAM wrapper into a black box during synthesis |
| `ram_liberty.py` | writes a Liberty timing model for the black boxes |
| `sta.tcl` | OpenSTA reports |
| `run_synth.sh` | runs the steps above and writes `build/synth/report.txt` |
| `elab.tcl` | Yosys checks of `make elab` |

## RAM black boxes

The RAM wrappers `sqm_ram_1r1w` and `sqm_ram_1rw` are synthesized with
`SQM_RAM_BLACKBOX` defined, which leaves only their ports. Each parameter set
becomes a black box named `sqm_ram_1r1w_bb<n>` or `sqm_ram_1rw_bb<n>`, and the
synthesis log lists which wrapper instance each one stands for. The RAM area is
not part of the reported cell area.

The timing model gives every black box the figures of the PDK's `fakeram7`
macros, because the PDK has no macro of the full-size depths:

| Arc | Value |
|---|---|
| clock to read data | 218 ps |
| setup of address, enable and write data | 50 ps |
| hold of address, enable and write data | 50 ps |
| read data transition | 9 ps at 5 fF to 227 ps at 500 fF |
| input pin capacitance | 1 fF |

A real memory of 16,384 words is slower than these macros, so treat the slack
of paths that start or end at a RAM as optimistic by that difference.

## Port timing

The environment is assumed to register every port. An input settles between
50 ps and 40 % of the period after the clock edge. An output must be valid
40 % of the period before the next edge and held for 50 ps after it. Inputs are
driven by a `BUFx2` cell, and every output drives 4 fF.

## What the timing covers

The netlist comes straight from synthesis, so the clock is ideal and wires have
no load. The flow's ABC mapping buffers high-fanout nets, but the reset tree
and the clock tree are only built at placement, so the reported slack is an
early estimate. Layout (`make pnr`) is not part of this flow yet.
