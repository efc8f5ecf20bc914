# Code coverage

The coverage build compiles the top-level testbench with Verilator line,
branch and user coverage. `make coverage` merges the runs of the regression
with `verilator_coverage`, and every RTL file and the total must reach 90% of
their line points and 90% of their branch points. Every cover point of the
test plan must be hit.

```
scripts/coverage.sh [list...]
```

The list defaults to `dv/tests/cases/regress.txt`, and `make coverage` passes
the lists of `make test`. When the last `make test` ran the same lists and no
file under `rtl/`, `dv/` or `sw/` has changed since, apart from the lists of
this folder and the READMEs, the script merges that data and runs nothing.
Otherwise it runs the regression with coverage first. It ends with
`PASS: coverage` or `FAIL: coverage`.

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
| lines | one point per statement block, including each arm of a `case` and of an `if` that has an `else` |
| branches | both arms of every `?:`, and the taken and skipped arm of an `if` without `else` |
| excluded | points removed by `exclusions.txt` |

A point counts as covered when any run hit it. Points of one source line that
differ only in module variant or instance are added together, so a
parameter-dependent branch counts as covered when the build that has it
reaches it. A run that fails is not merged, and the script then fails.

| File in the build folder | Contents |
|---|---|
| `uncovered.txt` | every uncovered point that is not excluded, as file, line, type and arm |
| `annotate/` | each source annotated by `verilator_coverage --annotate-points`, where a line that starts with `%` holds an uncovered point |
| `merged.dat`, `merged.info` | merged coverage data, and the same in lcov format |
| `results.txt`, `<config>/logs/` | the verdict and log of each run |

## Cover points

`cover_points.md` lists the events of the test plan and where each is
counted. Most are `cover property` statements in `sqm_cover_points.sv`,
which the coverage build binds into `sqm_top`. It reaches into the units by
hierarchical name, so a renamed signal stops the build with an error that
names it. The others are the taken arm of the one RTL line that contains a
given code fragment.

## Exclusions and known shortfalls

`exclusions.txt` has one exclusion per line: the file (a glob is allowed),
the line or range, and the reason. The range can also be `all` for a file
that must have no points, or `ifndef-SYNTHESIS` for every section between
`` `ifndef SYNTHESIS `` and its `` `endif ``. A numbered exclusion removes
only the points of its range that were never hit, so an arm that a test
reaches still counts. An exclusion fails the script when it no longer marks
what it was written for: a numbered one that matches no uncovered point, an
`all` that finds points in its file, or an `ifndef-SYNTHESIS` that matches no
point. Update the line numbers when the file changes.

`known_shortfalls.txt` lists failures that stay open, each as the start of
the failure message and its reason. A listed failure is printed as `KNOWN`
and does not fail the script, and each one also stands in
`doc/known_issues.rst`. It holds one line: `cp_search_clear_race` (a search
reading a bitmap word cleared in the same cycle), which cannot occur at the
top level because the head windows request searches in phase A only and the
walker clears buckets in phase B only. The calendar unit test reaches it, but
coverage merges the top-level runs only.
