# RTL mutants

The rows of `mutants.tsv` are deliberate bugs, used to check that the tests catch faults. Each row
is a one-line change to one RTL line. It is applied to a copy of the source tree under
`build/mutants/<id>/`, and never to `rtl/` itself, so none of these bugs ever reaches the design.

## Table

| Column | Contents |
|---|---|
| `id` | Mutant name (`m001` on), never reused while the row stays |
| `file` | RTL file, relative to the repository root |
| `line` | Line number in that file |
| `old` | Exact text of the line, without its indentation |
| `new` | Text that replaces it |
| `operator` | Fault from the operator list below |
| `kind` | `control` or `datapath` |
| `test` | Command, run from the root of the copy, that must fail on the mutant |
| `status` | `drawn` until run, then the result of the last run |

A control line is a condition (`if`), or an assignment of a state, of a one-bit decision or of a
comparison. Every other line is datapath. Half of the rows of each draw are control lines.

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

## Drawing

```
scripts/mutants/draw.py --count 30
```

The script picks lines with `shuf --random-source=dv/tests/cases/mutant_random_source.hex`, so a draw from the
same RTL always gives the same rows. You can restrict it to some units with `--files`. It first
checks the rows already in the table and only then adds `--count` new ones. A row leaves the table
only in two cases, and the script prints the reason for each:

- its old text is no longer in the file (a row whose line has moved follows it, to the nearest
  line with the same text);
- its mutant no longer elaborates with Verilator.

Rows are never redrawn. Commit the table before it is first run.

## Running

```
scripts/mutants/run.py --update
```

Each row gets its own copy of the working tree with the change applied, and its test runs there.
The old text must sit exactly at the recorded line, or the row is reported as `stale`. Each test
command first runs once on an unmodified copy, and its mutants are reported as `untested` if that
baseline fails. The rows run in parallel (`--jobs`), each with a wall-clock limit (`--timeout`,
in seconds).

| Result | Meaning | Counted as |
|---|---|---|
| `killed` | the test failed, including a testbench watchdog | passed |
| `survived` | the test passed | failed |
| `no-build` | the mutant does not elaborate, or the test failed before its first case | failed |
| `timeout` | the wall-clock limit was reached | failed |
| `stale` | the old text is not at its line | failed |
| `untested` | the test fails without the mutant | failed |

The script prints one line per mutant and ends with the count of passed and failed rows.
A survivor gets a new test that kills it, or a proof with eqy or mcy that it is equivalent to the
design. At most two survivors may be waived, each with its reason in this file.
