#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing and print them as CSV rows."""

import argparse
import csv
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "kind", "test"]
HEADER = [
    "# Deliberate test bugs for mutation testing. Each row is applied to a copy of the design",
    "# in build/mutants/<id>/ and run against its test. Never apply a row to the product RTL.",
    "# Rows are only ever added. A row is removed only if it does not build or its line is gone.",
]

SKIPPED_DIRS = {"pkg", "include"}


def generated(path):
    """Constant tables written by a script in the same folder."""
    first = path.read_text().split("\n", 1)[0]
    return bool(re.search(r"\b(generated|written) by rtl/\S+\.py", first, re.IGNORECASE))

# Test that must catch a fault, by unit, with the wrappers split by file.
UNIT_TESTS = {
    "thp": "thp_s1",
    "conv": "conv_s1",
    "snap": "snap_5g_s1",
    "seq": "seq_s1",
    "fbank": "canceller_fbank_s1",
    "update": "canceller_update_s1",
    "xform": "xform_unit_s1",
    "ecsum": "ecsum_5g_s1",
    "deskew": "deskew_5g_s1",
    "regs": "regs_s1",
    "rxeq": "rxeq_5g_s1",
    "timing": "timing_200ppm_s1",
}
COMMON_TESTS = {"abt_ram_1p": "ram_wrappers_s1", "abt_ram_1r1w": "ram_wrappers_s1"}

# LINE SELECTION
NOT_LOGIC = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule\b|input\b|output\b|inout\b|logic\b|wire\b|"
    r"reg\b|bit\b|int\b|localparam\b|parameter\b|typedef\b|genvar\b|function\b|endfunction\b|"
    r"task\b|endtask\b|always_ff\b|always_comb\b|always_latch\b|initial\b|end\b|begin\b|else\s*begin|"
    r"endcase\b|endgenerate\b|generate\b|default\s*:\s*begin|\)|\}|[a-z_]+\s*,?\s*$)")
GENERATE = re.compile(r"\bgenvar\b|\bbegin\s*:\s*g")
MACRO_CALL = re.compile(r"`ABT_\w+\s*\(")
CONTROL = re.compile(
    r"\b(if|case|unique|priority)\b|\w*(state|valid|ready|busy|enable|start|done|req|ack|count|"
    r"cnt|first|last|armed|swap|commit|abort|pass|refuse|err|load|owner|idle|grant|sel|ptr|"
    r"addr|row|phase|cycle|block|blk|sym_en|_en|en_|kind|mode|hold|freeze|wait|timer|watchdog)\w*")


def rtl_files(units):
    files = []
    for path in sorted((ROOT / "rtl").glob("*/**/*.sv")):
        rel = path.relative_to(ROOT)
        unit = rel.parts[1]
        if unit in SKIPPED_DIRS or "models" in rel.parts or generated(path):
            continue
        if units and unit not in units:
            continue
        files.append(rel)
    return files


def logic_lines(rel):
    """Line numbers and text of statements that could carry a one-line fault."""
    depth = 0
    in_comment = False
    for number, text in enumerate((ROOT / rel).read_text().splitlines(), 1):
        code = text.split("//", 1)[0]
        if in_comment:
            if "*/" in code:
                in_comment = False
            continue
        if code.strip().startswith("/*") and "*/" not in code:
            in_comment = True
            continue
        if depth > 0 or MACRO_CALL.search(code):
            depth += code.count("(") - code.count(")")
            continue
        # Lint sinks for unused bits only give equivalent faults, and a fault in a
        # generate construct changes the structure rather than the logic.
        if not code.strip() or NOT_LOGIC.match(code) or "unused" in code or GENERATE.search(code):
            continue
        yield number, text


def kind_of(text):
    return "control" if CONTROL.search(text.split("//", 1)[0]) else "datapath"


# FAULT OPERATORS
def spans(code, pattern):
    return [match.span() for match in re.finditer(pattern, code)]


def assignment_end(code):
    """Index just past the nonblocking '<=' of a statement, or 0."""
    match = re.match(r"^\s*[\w.\[\]:+\-\s']+?\s*<=", code)
    return match.end() if match else 0


def replace_at(code, span, text):
    return code[:span[0]] + text + code[span[1]:]


def op_eq_ne(code):
    out = [replace_at(code, s, "!=") for s in spans(code, r"(?<![=!<>])==(?!=)")]
    out += [replace_at(code, s, "==") for s in spans(code, r"!=(?!=)")]
    return out


def op_relational(code):
    start = assignment_end(code)
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    out = []
    for span in spans(code, r"(?<![<>=\-!])(<=|>=|<|>)(?![<>=])"):
        if span[0] < start or code[span[0]:span[1]] in ("<", ">") and code[span[1]:span[1] + 1] == ">":
            continue
        out.append(replace_at(code, span, swap[code[span[0]:span[1]]]))
    return out


BINARY_LEFT = r"(?<=[\w\)\]'}])\s*"


def op_add_sub(code):
    out = []
    for span in spans(code, BINARY_LEFT + r"[+\-](?![:+\-=>])"):
        text = code[span[0]:span[1]]
        out.append(replace_at(code, span, text.replace("+", "-") if "+" in text else text.replace("-", "+")))
    return out


def op_and_or(code):
    out = [replace_at(code, s, "||") for s in spans(code, r"&&")]
    out += [replace_at(code, s, "&&") for s in spans(code, r"\|\|")]
    for span in spans(code, BINARY_LEFT + r"[&|](?![&|=])"):
        text = code[span[0]:span[1]]
        out.append(replace_at(code, span, text.replace("&", "|") if "&" in text else text.replace("|", "&")))
    return [line for line in out if "&|" not in line and "|&" not in line]


def op_constant(code):
    out = []
    for match in re.finditer(r"(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w'.$])(\d+)(?![\w'.])", code):
        if match.group(4) is not None:
            value = int(match.group(4))
            out.append(replace_at(code, match.span(), str(value + 1)))
            continue
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        new = (value + 1) % (1 << width) if width < 64 else value + 1
        text = f"{width}'{base}" + (format(new, "b").zfill(len(digits)) if base == "b" else
                                     format(new, "x") if base == "h" else str(new))
        out.append(replace_at(code, match.span(), text))
    return out


def op_invert(code):
    out = []
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", code)
    if match:
        out.append(code[:match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1):])
    out += [replace_at(code, s, "") for s in spans(code, r"!(?==)")[:0]]
    out += [replace_at(code, s, "") for s in spans(code, r"!(?=[\w(])")]
    return out


OPERAND = r"[\w.]+(\[[^\[\]]*\])*(\.\w+)*"


def op_drop_term(code):
    out = []
    for match in re.finditer(r"\s*(\+|\-|&&|\|\||&|\||\^)\s*" + OPERAND, code):
        if not re.search(r"[\w\)\]]\s*$", code[:match.start()]) or match.group(1) in ("+", "-") and \
                code[match.end():match.end() + 1] == ":":
            continue
        out.append(code[:match.start()] + code[match.end():])
    return out


def op_stuck(code):
    match = re.match(r"^(\s*(assign\s+)?([\w.\[\]]+)\s*(<=|=)\s*)(.+);\s*$", code)
    if not match or not CONTROL.search(match.group(3)) or match.group(5).strip() in ("'0", "1'b0"):
        return []
    return [match.group(1) + "'0;"]


OPERATORS = {
    "eq_ne": op_eq_ne,
    "relational": op_relational,
    "add_sub": op_add_sub,
    "and_or": op_and_or,
    "constant": op_constant,
    "invert": op_invert,
    "drop_term": op_drop_term,
    "stuck": op_stuck,
}


def faults(text):
    code, sep, comment = text.partition("//")
    found = {}
    for name, operator in OPERATORS.items():
        options = sorted({new for new in operator(code) if new != code})
        if options:
            found[name] = [new + sep + comment for new in options]
    return found


# DRAW
def random_source(seed, path):
    """A reproducible byte stream for shuf, from SHA-256 in counter mode."""
    with open(path, "wb") as out:
        for block in range(1 << 14):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuf(entries, count, source):
    if count <= 0 or not entries:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def test_for(rel, unit, tests):
    if unit == "common":
        return COMMON_TESTS.get(rel.stem, "cells_s1")
    name = UNIT_TESTS.get(unit)
    if name in tests:
        return name
    return next((test for test in tests if test.startswith(unit + "_")), "none")


def test_names():
    names = []
    for raw in (ROOT / "dv" / "tests.list").read_text().splitlines():
        line = raw.split("#", 1)[0].split()
        if line:
            names.append(line[0])
    return names


def read_table(path):
    rows = []
    if path.exists():
        lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
        rows = list(csv.DictReader(lines))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, required=True, help="rows to draw, half of them control")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--append", action="store_true",
                        help="print only new rows, numbered after the table, for '>>'")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--units", nargs="*", help="draw only from these units")
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="draw every row from this class, to replace a retired row of it")
    args = parser.parse_args()

    existing = read_table(args.table) if args.append else []
    taken = {(row["file"], int(row["line"])) for row in existing}
    next_id = 1 + max((int(row["id"].lstrip("m")) for row in existing), default=0)

    pools = {"control": [], "datapath": []}
    texts = {}
    for rel in rtl_files(args.units):
        for number, text in logic_lines(rel):
            if (str(rel), number) in taken or not faults(text):
                continue
            key = f"{rel}:{number}"
            texts[key] = text
            pools[kind_of(text)].append(key)

    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        random_source(args.seed, source)
        wanted = {"control": args.count // 2, "datapath": args.count - args.count // 2}
        if args.kind:
            wanted = {kind: args.count if kind == args.kind else 0 for kind in wanted}
        control = shuf(pools["control"], wanted["control"], source)
        datapath = shuf(pools["datapath"], wanted["datapath"], source)

    tests = test_names()
    writer = csv.writer(sys.stdout, lineterminator="\n")
    if not args.append:
        print("\n".join(HEADER))
        writer.writerow(COLUMNS)
    for key in sorted(control + datapath, key=lambda k: (k.split(":")[0], int(k.split(":")[1]))):
        path, number = key.rsplit(":", 1)
        text = texts[key]
        rng = random.Random(f"{args.seed}:{key}")
        options = faults(text)
        name = rng.choice(sorted(options))
        new = rng.choice(options[name])
        rel = Path(path)
        writer.writerow([f"m{next_id:02d}", path, number, text, new, rel.parts[1], kind_of(text),
                         test_for(rel, rel.parts[1], tests)])
        next_id += 1
    short = [kind for kind, drawn in (("control", control), ("datapath", datapath))
             if len(drawn) < wanted[kind]]
    if short:
        print(f"draw.py: too few {' and '.join(short)} lines to draw from", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
