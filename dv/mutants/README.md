# RTL mutants

Each row of `mutants.tsv` is a deliberate one-line bug in one RTL line, used
to check that the tests catch faults. `make mutants` applies every row to its
own copy of the tree under `build/mutants/<id>/`, never to `rtl/` itself, and
runs the row's test there. The test must fail.

```
make mutants
scripts/mutants/run.py [--update] [--jobs N] [--timeout S] [id...]
```

`make mutants` runs `scripts/mutants/run.py` with `--jobs` set to half the
cores (at least 2) and `--timeout 1500`. Add `--update` when you run the
script by hand to write each result and the line found into the table. Every
test command also runs once on an unmodified copy, and a mutant counts as
killed only where that baseline passes. At most `--jobs` tests run at once,
baselines included, each with `JOBS` parallel runs (2 by default) and a
wall-clock limit of `--timeout` seconds. A top-level list stops at its first
failing run. The script prints one line per mutant and ends with the count
of passed and failed rows.

| Result | Meaning | Counted as |
|---|---|---|
| `killed` | the test failed, including a testbench watchdog | passed |
| `equivalent` | the test passed and the proof listed in `known_survivors.txt` passed | passed |
| `survived` | the test passed | failed, unless listed as `waived` or `open` |
| `no-build` | the mutant does not elaborate, or the test failed before its first case | failed |
| `timeout` | the limit of the row, or of one top-level run, was reached | failed |
| `gone` | the old text no longer occurs in its file | failed |
| `untested` | the test fails without the mutant | failed |

The copies share one ccache folder (`build/ccache`). The top-level testbench
of a copy is built with every module in C++ files of its own
(`SEPARATE_MODULES=1`, Verilator's `-fno-inline --output-groups 0`), so a
mutant recompiles only the module that it changes. Such a build orders its
processes differently and draws other random stimulus from a seed than the
regression does, so each baseline runs on the same kind of build.

## Table

| Column | Contents |
|---|---|
| `id` | mutant name (`m001` on), never reused while the row stays |
| `file` | RTL file, relative to the repository root |
| `line` | line number in that file where the old text was last found |
| `old` | exact text of the line, without its indentation |
| `new` | text that replaces it |
| `operator` | fault from the operator list below |
| `kind` | `control` or `datapath` |
| `test` | command, run from the root of the copy, that must fail on the mutant |
| `status` | `drawn` until run, then the result of the last run with `--update` |

The tools find a row's line as the occurrence of its old text, compared after
the indentation, that is nearest to the recorded line, so a row follows its
line when the file is edited above it. A row has lost its line only when its
old text no longer occurs in its file or the file is gone. When a module is
split and a line moves into another file, change the row's file and line in
the same commit.

A control line is a condition (`if`), or an assignment of a state, of a
one-bit decision or of a comparison. Every other line is datapath. Half of
the rows are control lines.

## Operators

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

Operators inside index brackets are left alone, and so are assertions,
declarations and `ifndef SYNTHESIS` blocks. The packages, the RAM wrappers
and the FIFO are not drawn from.

## Keeping the table

The table is committed before any of its rows is run. Later draws only add
rows, and a row leaves the table only when its line is gone or its mutant no
longer elaborates with Verilator.

```
scripts/mutants/draw.py --prune
scripts/mutants/draw.py --live 30 [--files rtl/<file>.sv...]
```

`--prune` removes every such row and prints one line per row with its
reason. Commit the smaller table on its own with those lines in the commit
message. `--live 30` then draws rows until the table holds 30 live rows,
half of them control lines, and refuses to run while a row is dead. It picks
lines with `shuf --random-source=dv/tests/cases/mutant_random_source.hex`
from the RTL files (or only those given with `--files`), so the same RTL
always gives the same rows. A mutant of the loss calibration or the calendar
gets that unit's test, and every other mutant the top-level list
`dv/tests/cases/mutant_quick.txt`. Commit the table before you run the new
rows. A row's test can later be narrowed to its unit's mutant list
(`calendar_mutant.txt`, `departure_mutant.txt`) or replaced by the test
written to kill it.

## Survivors

A survivor gets a new test that kills it, or a proof that it is equivalent
to the design. The new tests are in `dv/tb/sqm_tests_mutants.svh` and run
from `dv/tests/cases/mutant_tests.txt`, which `make test` also runs.

`known_survivors.txt` lists the survivors that have no killing test, one line
each with the id, the verdict (`equivalent`, `waived` or `open`) and the
reason. An equivalent row ends with the arguments of its proof after
`proof:`, and `run.py` runs that proof whenever the row survives:

```
scripts/mutants/equivalence.py m012 --param NUM_FLOWS=4 --param NUM_CELLS=4 \
  --param NUM_CLASSES=2 --param BUCKETS_PER_ZONE=2 --nomatch access_r
scripts/mutants/equivalence.py m043 --miter formal/mutants/sqm_loss_calib_divider_miter.sv --depth 4
```

The first form reads the changed unit alone at the given parameters with
`read_slang` into eqy. `--nomatch` names a register whose encoding the
mutant changes, so that eqy proves it inside its partition by induction
instead of matching it by name. Where eqy cannot prove a survivor because
its partitions cut a loop whose invariant the proof needs, a miter is used.
The script renames the mutated unit to `<unit>_gate`, and SymbiYosys proves
the miter by k-induction (`--engine`, `smtbmc yices` by default). The miter
resets both copies in its first cycle and asserts equal outputs and the
invariant that closes the induction, so a wrong invariant fails the proof.
`--structural` passes only when the unit and its mutant give identical
netlists after `read_slang`, `prep` and `memory_map`, for a unit whose
partitions are too large for eqy.

At most two survivors may be waived, and the run fails when more are. A
waived or open survivor that `known_survivors.txt` lists is reported and
does not fail the run. Both stand in `doc/known_issues.rst` with their
reason.
