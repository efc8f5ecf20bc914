# Code coverage

The coverage build compiles the top-level testbench with Verilator line,
branch and user coverage, runs every line of the regression list in both
shipped configurations, and merges the runs with `verilator_coverage`. Each
RTL file must reach 90% of its line points and 90% of its branch points, and
every cover point of the test plan must be hit.

```
scripts/coverage.sh [list]
```

The list defaults to `dv/tests/cases/regress.txt`, and `make coverage` passes
the lists of `make test`. When the last `make test` ran the same lists and no
file under `rtl/` or `dv/` has changed since, the script merges its data and
runs nothing. It ends with `PASS: coverage` or `FAIL: coverage`.

| Variable | Default | Meaning |
|---|---|---|
| `BUILD_DIR` | `build/verif` | build, log and report folder, shared with `make test` |
| `JOBS` | number of cores | parallel runs, when the regression has to be run |
| `RUN_TIMEOUT` | 1200 | seconds before a run is killed |
| `TARGET` | 90 | line and branch target in percent |

## Reading the report

The table has one row per file of `rtl/sqm.f`. Both columns count Verilator
coverage points, not source lines.

| Column | Points counted |
|---|---|
| lines | one point per statement block, which includes each arm of a `case` and of an `if` that has an `else` |
| branches | both arms of every `?:`, and both the taken and the skipped arm of an `if` without `else` |
| excluded | points removed by `exclusions.txt` |

A point counts as covered when any run of either configuration hit it. Points
of one source line that differ only in module variant or instance are added
together, so a parameter-dependent branch counts as covered when the build
that has it reaches it.

The script writes these files into the build folder.

| File | Contents |
|---|---|
| `uncovered.txt` | every uncovered point that is not excluded, as file, line, type and arm |
| `annotate/` | each source annotated with its counts by `verilator_coverage --annotate-points`; lines that start with `%` hold an uncovered point |
| `merged.dat`, `merged.info` | merged coverage data, and the same in lcov format |
| `runs.txt`, `<config>/logs/` | the verdict and log of each run |

The RTL is copied into the build folder before the build, so the report and
the annotation always match what was simulated. A run that fails is not
merged, and the script then fails.

## Exclusions

`exclusions.txt` has one exclusion per line: the file (a glob is allowed),
the line or range, and the reason. The range can also be `all` for a file
that must have no points at all, or `ifndef-SYNTHESIS` for every section
between `` `ifndef SYNTHESIS `` and its `` `endif ``. A numbered exclusion
removes only the points of its range that were never hit, so an arm that a
test reaches still counts. An exclusion fails the script when it no longer
marks what it was written for: a numbered one that matches no uncovered
point, an `all` that finds points in its file, and an `ifndef-SYNTHESIS` that
matches no point in any file. Line numbers must be updated when the file
changes.

## Cover points

`cover_points.md` lists the events of the test plan and where each is
counted. Most are `cover property` statements in `sqm_cover_points.sv`, which
the coverage build binds into `sqm_top`. It reaches into the units by
hierarchical name, so a renamed signal stops the build with an error that
names it.
