#!/usr/bin/env python3
"""Draw mutant rows for the given units (UNIT or UNIT:TEST) and append them to the table."""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh plants in a copy of
# the RTL under build/mutants, never in rtl/, to show that the named test catches it.
# Rows are added by dv/mutants/draw.py and leave the table only if they do not build or their
# line is gone.
id\tunit\tfile\tline\told\tnew\toperator\tclass\ttest
"""

CONTROL_WORDS = {
    "state", "valid", "vld", "ready", "rdy", "en", "enable", "busy", "full", "empty", "stall",
    "grant", "gnt", "req", "ack", "done", "flush", "hit", "miss", "err", "error", "pop", "push",
    "start", "last", "sel", "fire", "go", "kill", "hold", "retry",
}

# operator name, pattern of the first occurrence, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("bitand_to_bitor", r" & ", " | "),
    ("bitor_to_bitand", r" \| ", " & "),
    ("invert_removed", r"~(?![&|^])", ""),
    ("not_removed", r"!(?!=)", ""),
    ("zero_to_one", r"1'b0|(?<![\w'])'0", None),
    ("one_to_zero", r"1'b1|(?<![\w'])'1", None),
]

SKIP_START = re.compile(
    r"^(input|output|inout|parameter|localparam|typedef|logic|wire|reg|bit|int|integer|genvar|"
    r"module|endmodule|import|package|endpackage|function|endfunction|`|for\b|default:\s*;)"
)
CHECK_WORDS = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence)\b|\$(error|fatal|display|info|warning)|\|->|\|=>")


def flip_constant(text):
    return {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[text]


def negate_condition(code):
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            inner = code[match.end():position]
            return code[:match.end()] + "!(" + inner + ")" + code[position:]
    return None


def mutations(code):
    found = []
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if not match:
            continue
        new_text = flip_constant(match.group(0)) if replacement is None else replacement
        found.append((name, code[:match.start()] + new_text + code[match.end():]))
    negated = negate_condition(code)
    if negated:
        found.append(("condition_negated", negated))
    return found


def target_name(code):
    code = re.sub(r"^[\w', ]+:(?!:)\s*", "", code)
    match = re.match(r"^(?:assign\s+)?([A-Za-z_]\w*)(?:\[[^\]]*\])?(?:\.\w+)*\s*(?:<=|=)(?!=)", code)
    return match.group(1) if match else None


def is_control(code):
    if re.match(r"^((end\s+)?(else\s+)?if\b|(unique\s+|priority\s+)?case\b)", code) or " ? " in code:
        return True
    name = target_name(code)
    return bool(name) and any(part in CONTROL_WORDS for part in name.lower().split("_"))


def candidates(path):
    """Yield (line number, code, class) for each logic line where an operator applies."""
    in_block = False
    depth = 0
    in_check = False
    in_assign = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        code = raw.split("//")[0].strip()
        if "\t" in raw or not code:
            continue
        if in_check or CHECK_WORDS.search(code):
            in_check = not code.endswith(";")
            continue
        starts_block = re.match(r"^always(_comb|_ff|_latch)?\b", code)
        if starts_block:
            in_block = True
            depth = 0
        if code.startswith("assign "):
            in_assign = True
        logic_line = (in_block and not starts_block) or in_assign
        if logic_line and not SKIP_START.match(code) and "rst_n" not in code:
            line = raw.strip()
            found = [(name, mutated + line[len(code):]) for name, mutated in mutations(code)]
            if found:
                yield number, line, "control" if is_control(code) else "data", found
        if in_assign and code.endswith(";"):
            in_assign = False
        if in_block:
            ends = len(re.findall(r"\bend\b", code))
            depth += len(re.findall(r"\bbegin\b", code)) - ends
            if depth <= 0 and (ends or code.endswith(";")):
                in_block = False


def shuffle_pick(lines, count, seed):
    if count == 0:
        return []
    command = f"shuf -n {count} --random-source=<(yes {seed})"
    result = subprocess.run(["bash", "-c", command], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    table = Path(args.table)
    rows = [line.split("\t") for line in table.read_text().splitlines()] if table.exists() else []
    rows = [row for row in rows if row[0] and not row[0].startswith("#") and row[0] != "id"]
    taken = {(row[2], row[3]) for row in rows}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    pool = {"control": {}, "data": {}}
    for item in args.units:
        unit, _, test = item.partition(":")
        test = test or unit
        rtl = Path(args.rtl)
        files = sorted({path for folder in (rtl, rtl / "common")
                        for pattern in (f"mft_{unit}.sv", f"mft_{unit}_*.sv")
                        for path in folder.glob(pattern)})
        if not files:
            sys.exit(f"draw: no RTL file for unit {unit} in {rtl}")
        for path in files:
            for number, code, kind, found in candidates(path):
                key = f"{path}:{number}"
                if (str(path), str(number)) not in taken:
                    pool[kind][key] = (unit, test, path, number, code, found)

    control_count = args.count // 2
    picks = {"control": control_count, "data": args.count - control_count}
    new_rows = []
    for kind, count in picks.items():
        if len(pool[kind]) < count:
            sys.exit(f"draw: {len(pool[kind])} {kind} lines for {count} rows")
        for key in shuffle_pick(sorted(pool[kind]), count, args.seed):
            unit, test, path, number, code, found = pool[kind][key]
            name, new_code = random.Random(f"{args.seed}:{key}").choice(found)
            new_rows.append([unit, str(path), str(number), code, new_code, name, kind, test])

    new_table = not table.exists() or table.stat().st_size == 0
    with table.open("a") as handle:
        if new_table:
            handle.write(HEADER)
        for offset, row in enumerate(new_rows):
            handle.write("\t".join([f"m{next_id + offset:03d}"] + row) + "\n")
    print(f"draw: added {len(new_rows)} rows to {table}")


if __name__ == "__main__":
    main()
