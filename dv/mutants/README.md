# RTL mutants

The rows of `mutants.tsv` are deliberate bugs, used to check that the tests catch faults. Each row
is a one-line change to one RTL line. It is applied to a copy of the source tree under
`build/mutants/<id>/`, and never to `rtl/` itself, so none of these bugs ever reaches the design.

## Table

| Column | Contents |
|---|---|
| `id` | Mutant name (`m001` on), never reused while the row stays |
| `file` | RTL file, relative to the repository root |
| `line` | Line number in that file where the old text was last found |
| `old` | Exact text of the line, without its indentation |
| `new` | Text that replaces it |
| `operator` | Fault from the operator list below |
| `kind` | `control` or `datapath` |
| `test` | Command, run from the root of the copy, that must fail on the mutant |
| `status` | `drawn` until run, then the result of the last run |

The tools find the line of a row as the occurrence of its old text, compared exactly after the
indentation, that is nearest to the recorded line, and they write the line found back into the
table. A row therefore follows its line when the file is edited above it. A row has lost its line
only when its old text no longer occurs in its file, or the file no longer exists. The tools search
the row's own file only, so when a module is split and a line moves into another file, the row's
file and line are changed to the line's new place in the same commit. Such a row keeps its line.

A control line is a condition (`if`), or an assignment of a state, of a one-bit decision or of a
comparison. Every other line is datapath. Half of the rows of the table are control lines.

## Operators

The fault of a line is chosen from this fixed list, among the operators that apply to it.

| Operator | Change |
|---|---|
| `eq_to_ne`, `ne_to_eq` | `==` and `!=` swapped |
| `relation_boundary` | `<` and `<=`, or `>` and `>=`, swapped |
| `and_to_or`, `or_to_and` | `&&` and `\|\|`, or binary `&` and `\|`, swapped |
| `add_to_sub`, `sub_to_add` | binary `+` and `-` swapped |
| `constant_plus_one` | a literal increased by one, modulo its width |
| `invert_condition` | a condition or boolean right-hand side negated |
| `swap_mux_arms` | the two arms of `? :` exchanged |
| `drop_term` | the last term of an `&&`, `\|\|`, `&`, `\|`, `^`, `+` or `-` chain removed |
| `stuck_at_0`, `stuck_at_1` | an enable or a one-signal condition tied to a constant |
| `next_enum_value` | a state or other enum constant replaced by the next member of its type |

Operators inside index brackets are left alone, and so are assertions, declarations and the
`ifndef SYNTHESIS` blocks. The packages, the RAM wrappers and the FIFO are not drawn from.

## Keeping the table

The table is committed before any of its rows is run. Later draws only add rows, and a row leaves
the table in two cases only: its line is gone, or its mutant no longer elaborates with Verilator.
Two commands keep it.

```
scripts/mutants/draw.py --prune
```

This removes every row whose line is gone or whose mutant does not build, and prints one line per
removed row with its reason. Commit the smaller table on its own and copy those lines into the
commit message.

```
scripts/mutants/draw.py --live 30
```

This draws new rows until the table holds 30 live rows, so that half of them are control lines.
It refuses to run while a row of the table is dead, so you prune first. The lines are picked with
`shuf --random-source=dv/tests/cases/mutant_random_source.hex` from every unit, or from the units
given with `--files`, so a draw from the same RTL always gives the same rows. A mutant of the loss
calibration or of the calendar gets that unit's test, and every other mutant gets the top-level
quick list `dv/tests/cases/mutant_quick.txt`. Commit the table before you run the new rows.

## Running

```
scripts/mutants/run.py --update
```

Each row gets its own copy of the working tree with the change applied, and its test runs there.
Every test command also runs once on an unmodified copy, beside the mutants, and a mutant counts as
killed only where that baseline passes. A top-level list stops at its first failing run. The copies
share one ccache folder (`build/ccache`), and the top-level testbench of a copy is built with
separate modules whose files are compiled one by one (`SEPARATE_MODULES=1`, Verilator's
`-fno-inline --output-groups 0`), so a mutant recompiles only the C++ of the module that it
changes. Such a build orders its processes differently, so a seed
draws other random stimulus than in the regression, and the baseline of each list is run on the
same kind of build. The rows run in parallel, with at most `--jobs` tests at once, baselines included. Each test uses
`JOBS` jobs (two by default) and has a wall-clock limit (`--timeout`, in seconds).

| Result | Meaning | Counted as |
|---|---|---|
| `killed` | the test failed, including a testbench watchdog | passed |
| `equivalent` | the test passed and the eqy proof listed for the row passed | passed |
| `survived` | the test passed | failed |
| `no-build` | the mutant does not elaborate, or the test failed before its first case | failed |
| `timeout` | the wall-clock limit of the row, or of one top-level run, was reached | failed |
| `gone` | the old text no longer occurs in its file | failed |
| `untested` | the test fails without the mutant | failed |

The script prints one line per mutant and ends with the count of passed and failed rows.

## Survivors

A survivor gets a new test that kills it, or a proof with eqy that it is equivalent to the design.
The new tests are in `dv/tb/sqm_tests_mutants.svh`, and their runs in
`dv/tests/cases/mutant_tests.txt`, which `make test` also runs.

`known_survivors.txt` lists the survivors that have no killing test, one line each: the id, the
verdict (`equivalent`, `waived` or `open`) and the reason. An equivalent row ends with the
arguments of its proof after `proof:`, and `run.py` runs that proof whenever the row survives:

```
scripts/mutants/equivalence.py m012 --param NUM_FLOWS=4 --param NUM_CELLS=4 \
  --param NUM_CLASSES=2 --param BUCKETS_PER_ZONE=2 --nomatch access_r
```

The proof reads the changed unit alone at the given parameters with `read_slang` into eqy. Use
`--nomatch` for a register whose encoding the mutant changes, so that eqy proves it inside its
partition by induction rather than matching it by name.

Where eqy cannot prove a survivor, because its partitions cut a loop whose invariant the proof
needs, the row's proof can name a miter instead:

```
scripts/mutants/equivalence.py m043 --miter formal/mutants/sqm_loss_calib_divider_miter.sv --depth 4
```

The script renames the mutated unit to `<unit>_gate`, and SymbiYosys proves the miter by
k-induction (`--engine`, `smtbmc yices` by default). The miter instantiates the unit and its gate
copy, resets both in its first cycle, and asserts equal outputs and the invariant that makes the
induction close, so a wrong invariant fails the proof instead of weakening it.

A mutant that changes only dead logic can leave the netlist untouched. `--structural` reads the
unit and its mutant as eqy does (`read_slang`, `prep` and `memory_map`), removes the source
locations and passes only when the two netlists are identical, which proves them equivalent without
a solver. It is meant for a unit whose partitions are too large for eqy's strategies to finish on.

A waived survivor is reported by `make mutants` but does not fail it. At most two survivors may be
waived, and the run fails when more are. An open survivor still fails the run, because it has
neither a test nor a proof yet. Both stand in `doc/known_issues.rst` with their reason.
