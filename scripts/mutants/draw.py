#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

from mutants import ROOT, apply_row, build_check, read_table, source_lines, write_table

RANDOM_SOURCE = ROOT / "dv/tests/cases/mutant_random_source.hex"
EXCLUDED = {"sqm_pkg.sv", "sqm_departure_pkg.sv", "sqm_ram_1r1w.sv", "sqm_fifo.sv"}
TESTS = [
    (r"sqm_loss_calib", "make -C dv/unit/loss_calib test"),
    (r"sqm_calendar", "dv/unit/calendar/run.sh"),
    (r".", "dv/run_regress.sh dv/tests/cases/mutant_quick.txt"),
]
SKIPPED = re.compile(r"^(//|/\*|`|module|endmodule|import|input|output|inout|logic|wire|reg|localparam"
                     r"|parameter|typedef|function|endfunction|for |for\(|always|end|begin|else$"
                     r"|case|unique|default:\s*begin|[.)(#]|[a-z_]+\s+#?\(|[A-Za-z_]\w*\s+\w+;"
                     r"|\w+\s*:\s*begin)")
ENABLE = re.compile(r"(^|_)(en|enable|start|load|valid|ready|we|write|read|run|update|push|pop|req|grant"
                    r"|ack|admit|seen|flip|clear|set|transfer|take|known|hit)(_r|_nxt)?$")
TOKEN = re.compile(r"===|!==|<<<|>>>|\|->|\|=>|<<|>>|<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~|->|\*\*"
                   r"|\d*'[sS]?[bdhoBDHO][0-9a-fA-F_]+|'[01]|\d+|[A-Za-z_$][\w$]*|\S")
OPERATORS = {
    "==": ("eq_to_ne", "!="), "!=": ("ne_to_eq", "=="), "<": ("relation_boundary", "<="),
    "<=": ("relation_boundary", "<"), ">": ("relation_boundary", ">="), ">=": ("relation_boundary", ">"),
    "&&": ("and_to_or", "||"), "&": ("and_to_or", "|"), "||": ("or_to_and", "&&"), "|": ("or_to_and", "&"),
    "+": ("add_to_sub", "-"), "-": ("sub_to_add", "+"),
}
TERM_SPLITS = {"&&", "||", "&", "|", "^", "+", "-"}


# Split a statement into target, prefix, expression and suffix, the target None on a continued line
def split(code, continued):
    if continued:
        return None, "", code.rstrip(";"), ";" if code.endswith(";") else ""
    condition = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*?)(\)\s*begin)?$", code)
    if condition:
        return "condition", condition.group(1), condition.group(2), condition.group(3) or ""
    if code.startswith("return "):
        return "return", "return ", code[7:].rstrip(";"), ";"
    if SKIPPED.match(code):
        return None
    label = re.match(r"^(\w+\s*:\s*)", code)
    depth = 0
    for match in TOKEN.finditer(code, label.end() if label else 0):
        token = match.group()
        depth += (token in ("(", "[", "{")) - (token in (")", "]", "}"))
        if depth == 0 and token in ("=", "<="):
            end = ";" if code.endswith(";") else ""
            expression = code[match.end():].rstrip(";").strip()
            return code[:match.start()].strip(), code[:match.end()] + " ", expression, end
    return None


def is_boolean(expression):
    tokens = [match.group() for match in TOKEN.finditer(expression)]
    reduction = bool(tokens) and tokens[0] in ("|", "&", "^", "~|", "~&", "~^")
    return reduction or bool(set(tokens) & {"==", "!=", "<", ">", "<=", ">=", "&&", "||", "!"}) or tokens in (
        ["1'b0"], ["1'b1"])


def is_control(target, expression, states):
    if target == "condition" or "state" in target or is_boolean(expression):
        return True
    return any(match.group() in states for match in TOKEN.finditer(expression))


# Map every enum member of a file to the member after it
def enum_successors(lines):
    successors = {}
    text = "\n".join(lines)
    for body in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}", text):
        members = re.findall(r"^\s*([A-Z][A-Z0-9_]*)", body, re.M)
        for index, member in enumerate(members):
            successors[member] = members[(index + 1) % len(members)]
    return successors


def literal_plus_one(token):
    sized = re.match(r"^(\d*)'([sS]?)([bdhoBDHO])([0-9a-fA-F_]+)$", token)
    if not sized:
        return str(int(token) + 1) if token.isdigit() else None
    width, signed, base, digits = sized.groups()
    radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
    value = int(digits.replace("_", ""), radix) + 1
    if width:
        value %= 1 << int(width)
    text = {2: format(value, "b"), 10: str(value), 16: format(value, "x"), 8: format(value, "o")}[radix]
    return f"{width}'{signed}{base}{text}"


# List every fault of the fixed operator list that applies to an expression
def faults(target, expression, control, states, partial):
    found = []
    tokens = list(TOKEN.finditer(expression))
    brackets = 0
    previous = None
    for match in tokens:
        token = match.group()
        binary = previous is not None and re.match(r"[\w$')\]}]", previous[-1])
        if brackets == 0:
            start, end = match.span()
            if token in OPERATORS and (binary or token in ("==", "!=", "<=", ">=", "&&", "||")):
                operator, replacement = OPERATORS[token]
                found.append((operator, expression[:start] + replacement + expression[end:]))
            elif re.match(r"^\d|^'[sS]?[bdhoBDHO]", token) and previous != "'" and not expression[end:].startswith("'"):
                replacement = literal_plus_one(token)
                if replacement and replacement != token:
                    found.append(("constant_plus_one", expression[:start] + replacement + expression[end:]))
            elif token in states and len(states) > 1:
                found.append(("next_enum_value", expression[:start] + states[token] + expression[end:]))
        brackets += (token == "[") - (token == "]")
        previous = token
    top = []
    depth = 0
    for index, match in enumerate(tokens):
        token = match.group()
        depth += (token in ("(", "[", "{")) - (token in (")", "]", "}"))
        if depth == 0:
            top.append((index, match))
    marks = [match for _, match in top if match.group() in ("?", ":")]
    if partial:
        return found
    if [m.group() for m in marks] == ["?", ":"]:
        question, colon = marks
        condition = expression[:question.start()].rstrip()
        first = expression[question.end():colon.start()].strip()
        second = expression[colon.end():].strip()
        found.append(("swap_mux_arms", f"{condition} ? {second} : {first}"))
    elif not marks:
        splits = [m for i, m in top if m.group() in TERM_SPLITS and i > 0
                  and re.match(r"[\w$')\]}]", tokens[i - 1].group()[-1])]
        if splits:
            found.append(("drop_term", expression[:splits[-1].start()].rstrip()))
    plain = not marks and not expression.startswith("{") and not re.fullmatch(r"1'b[01]", expression)
    if target == "condition" or (control and plain and is_boolean(expression)):
        found.append(("invert_condition", f"!({expression})"))
    name = "" if target == "condition" else re.sub(r"^(assign\s+|\w+\s*:\s*)|\[.*$", "", target).strip()
    single = re.fullmatch(r"[\w$]+(\[[^\]]*\])?", expression)
    enable = single and ENABLE.search(re.sub(r"^[io]_|\[.*$", "", expression))
    if (target == "condition" and single) or (ENABLE.search(name) and (is_boolean(expression) or enable)):
        for value in ("1'b0", "1'b1"):
            if expression != value:
                found.append((f"stuck_at_{value[-1]}", value))
    return found


# Collect the mutable lines of the units with their faults
def candidates(files):
    lines = []
    packages = [text for name in sorted(EXCLUDED) if name.endswith("_pkg.sv")
                for text in source_lines(ROOT / "rtl", name)]
    for file in files:
        synthesis_off = 0
        continued = False
        texts = source_lines(ROOT / "rtl", file)
        states = enum_successors(packages + texts)
        for number, text in enumerate(texts, 1):
            stripped = text.strip()
            code = stripped.split("//")[0].rstrip()
            if re.match(r"`ifn?def\s+SYNTHESIS", stripped) or (synthesis_off and stripped.startswith("`if")):
                synthesis_off += 1
            elif synthesis_off and stripped.startswith("`endif"):
                synthesis_off -= 1
            if synthesis_off or "lint_" in stripped or not code:
                continue
            parts = split(code, continued)
            complete = re.search(r"(;|begin)$", code) is not None
            partial = continued or not complete
            continued = bool(parts) and not complete
            if not parts or code != stripped:
                continue
            target, prefix, expression, suffix = parts
            control = is_control(target or "", expression, states)
            options = [(operator, prefix + new + suffix)
                       for operator, new in faults(target, expression, control, states, partial)]
            options = [(operator, new) for operator, new in options if new != stripped]
            if options:
                lines.append({"file": file, "line": number, "old": stripped, "options": options,
                              "kind": "control" if control else "datapath"})
    return lines


def shuffle(items):
    keys = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input=keys,
                            capture_output=True, text=True, check=True)
    return [items[int(key)] for key in result.stdout.split()]


def check(row, scratch):
    tree = Path(scratch) / "rtl"
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", tree)
    return apply_row(scratch, row) or build_check(tree, row["file"])


def main():
    parser = argparse.ArgumentParser(description="Remove dead rows from the mutant table or draw new ones")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    action = parser.add_mutually_exclusive_group(required=True)
    action.add_argument("--prune", action="store_true",
                        help="remove the rows whose line is gone or whose mutant does not build")
    action.add_argument("--live", type=int, metavar="N", help="draw rows until the table holds N live rows")
    parser.add_argument("--files", nargs="*", help="units to draw from (default every unit)")
    args = parser.parse_args()

    rows = read_table(args.table)
    scratch = tempfile.mkdtemp(prefix="mutants-")
    print(f"draw: {len(rows)} rows in {args.table}")

    # Refuse to judge rows while an unmutated unit fails to build
    for file in sorted({row["file"] for row in rows} | set(args.files or [])):
        if not (ROOT / file).exists():
            continue
        error = build_check(ROOT / "rtl", file)
        if error:
            sys.exit(f"FAIL: unmutated {file} does not build: {error}")

    # Find the rows whose line is gone or whose mutant does not build
    dead = {}
    for row in rows:
        error = check(row, scratch)
        if error:
            dead[row["id"]] = error
            print(f"dead {row['id']} {row['file']}: {error}")
    live = [row for row in rows if row["id"] not in dead]

    if args.prune:
        shutil.rmtree(scratch)
        write_table(args.table, live)
        print(f"PASS: removed {len(dead)} rows, {len(live)} left in {args.table}")
        return
    if dead:
        sys.exit(f"FAIL: {len(dead)} dead rows; remove them with --prune and commit that first")

    # Draw new lines until the table holds the wanted live rows, half of them control
    total = max(0, args.live - len(live))
    control = min(total, max(0, (args.live + 1) // 2 - sum(row["kind"] == "control" for row in live)))
    files = args.files or sorted(f"rtl/{path.name}" for path in (ROOT / "rtl").glob("sqm_*.sv")
                                 if path.name not in EXCLUDED)
    taken = {(row["file"], row["line"]) for row in live}
    pool = [line for line in candidates(files) if (line["file"], line["line"]) not in taken]
    pairs = shuffle([(line["file"], line["line"], option) for line in pool for option in line["options"]])
    number = max([int(row["id"][1:]) for row in rows] + [0])
    for kind, wanted in (("control", control), ("datapath", total - control)):
        lines = shuffle([line for line in pool if line["kind"] == kind])
        added = 0
        for line in lines:
            if added == wanted:
                break
            operator, new = next(o for f, n, o in pairs if (f, n) == (line["file"], line["line"]))
            test = next(command for pattern, command in TESTS if re.search(pattern, line["file"]))
            row = {"id": f"m{number + 1:03d}", "file": line["file"], "line": line["line"], "old": line["old"],
                   "new": new, "operator": operator, "kind": kind, "test": test, "status": "drawn"}
            error = check(row, scratch)
            if error:
                print(f"skip {line['file']}:{line['line']} {operator}: {error}")
                continue
            number += 1
            print(f"add {row['id']} {kind} {row['file']}:{row['line']} {operator}")
            live.append(row)
            added += 1
        if added < wanted:
            sys.exit(f"FAIL: only {added} of {wanted} {kind} lines could be drawn")

    shutil.rmtree(scratch)
    write_table(args.table, live)
    print(f"PASS: {len(live)} live rows in {args.table}")


if __name__ == "__main__":
    main()
