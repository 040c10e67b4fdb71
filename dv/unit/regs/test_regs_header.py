import os
import re
import shutil
import subprocess
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "regs" / "abt_regs_pkg.sv"
HEADER = ROOT / "sw" / "abt_regs.h"

LOCALPARAM = re.compile(r"^\s*localparam\b(.*)$")
DECLARATION = re.compile(
    r"^\s*(?:logic\s*\[\s*(\d+)\s*:\s*0\s*\]|int\s+unsigned)\s+([A-Z][A-Z0-9_]*)\s*=\s*([^;]+);")
SIZED = re.compile(r"^(\d+)'([hdb])([0-9a-fA-F_]+)$")
DEFINE = re.compile(r"^\s*#\s*define\s+(ABT_[A-Z0-9_]+)(\(?)")

# Function-like helpers of the header and the addresses they must give, from the package.
INDEX_HELPERS = {
    "ABT_GEAR_ADDR": lambda sv: {(g,): sv["GEAR_BASE_ADDR"] + 4 * g for g in range(7)},
    "ABT_PAIR_MSE_ADDR": lambda sv: pair_addresses(sv, "PAIR_MSE_OFFSET"),
    "ABT_PAIR_MSE_LT_ADDR": lambda sv: pair_addresses(sv, "PAIR_MSE_LT_OFFSET"),
    "ABT_PAIR_DC_ADDR": lambda sv: pair_addresses(sv, "PAIR_DC_OFFSET"),
    "ABT_PAIR_AGC_GAIN_ADDR": lambda sv: pair_addresses(sv, "PAIR_AGC_GAIN_OFFSET"),
    "ABT_THP_SHADOW_ADDR": lambda sv: tap_addresses(sv, "THP_SHADOW_BASE_ADDR"),
    "ABT_DFE_TAP_ADDR": lambda sv: tap_addresses(sv, "DFE_TAP_BASE_ADDR"),
    "ABT_SNAP_ADDR": lambda sv: {(w,): sv["SNAP_BASE_ADDR"] + 4 * w
                                 for w in (0, 1, 2, sv["SNAP_WORDS"] - 1)},
}
FIELD_HELPERS = ("ABT_FIELD_GET", "ABT_FIELD_PUT")


def pair_addresses(sv, offset):
    return {(p,): sv["PAIR_BASE_ADDR"] + sv["PAIR_STRIDE"] * p + sv[offset] for p in range(4)}


def tap_addresses(sv, base):
    return {(p, k): sv[base] + sv["TAP_PAIR_STRIDE"] * p + 4 * k
            for p in range(4) for k in range(24)}


def literal(text, width):
    text = text.strip()
    match = SIZED.match(text)
    if match:
        size, radix, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"h": 16, "d": 10, "b": 2}[radix])
        if value >= 1 << size:
            raise ValueError(f"{text} does not fit its size")
    elif re.fullmatch(r"\d+", text):
        value = int(text)
    else:
        raise ValueError(f"not a plain literal: {text}")
    if width is not None and value >= 1 << width:
        raise ValueError(f"{text} does not fit {width} bits")
    return value


def package_constants(path):
    """Every localparam of the register package, which must all be plain literals."""
    constants = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not LOCALPARAM.match(line):
            continue
        declaration = DECLARATION.match(LOCALPARAM.match(line).group(1))
        if not declaration:
            raise AssertionError(f"{path.name}:{number}: cannot read '{line.strip()}'")
        msb, name, text = declaration.groups()
        if name in constants:
            raise AssertionError(f"{path.name}:{number}: {name} declared twice")
        constants[name] = literal(text, int(msb) + 1 if msb else None)
    return constants


def expected_header(sv):
    """C macro names and values that the package implies."""
    expected = {}
    for name, value in sv.items():
        if name.endswith("_LSB"):
            expected[f"ABT_{name[:-4]}_SHIFT"] = value
        elif name.endswith("_WIDTH"):
            field = name[:-6]
            if f"{field}_LSB" not in sv:
                raise AssertionError(f"{name} has no {field}_LSB")
            expected[f"ABT_{field}_MASK"] = ((1 << value) - 1) << sv[f"{field}_LSB"]
        else:
            expected[f"ABT_{name}"] = value
    return expected


def header_macros(path):
    objects, functions = [], []
    for line in path.read_text().splitlines():
        match = DEFINE.match(line)
        if match and match.group(1) != "ABT_REGS_H":
            (functions if match.group(2) else objects).append(match.group(1))
    return objects, functions


def evaluate_header(header, objects, calls, workdir):
    """Compile a program that prints every macro through the system C compiler and run it."""
    lines = ["#include <stdio.h>", f'#include "{header.name}"', f'#include "{header.name}"',
             "int main(void) {"]
    for name in objects:
        lines.append(f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));')
    for key, call in calls:
        lines.append(f'  printf("%s %llu\\n", "{key}", (unsigned long long)({call}));')
    lines += ["  return 0;", "}"]
    source = Path(workdir) / "dump.c"
    source.write_text("\n".join(lines) + "\n")
    binary = Path(workdir) / "dump"
    compiler = os.environ.get("CC") or shutil.which("cc") or "gcc"
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-O1",
                    "-I", str(header.parent), "-o", str(binary), str(source)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return {key: int(value) for key, value in (row.split() for row in output.splitlines())}


def compare(package=PACKAGE, header=HEADER):
    """Mismatches between the package and the header, as readable lines."""
    sv = package_constants(package)
    expected = expected_header(sv)
    objects, functions = header_macros(header)
    problems = []

    for name in sorted(set(objects) | set(functions)):
        if (objects + functions).count(name) > 1:
            problems.append(f"{name} defined more than once")
    for name in functions:
        if name not in INDEX_HELPERS and name not in FIELD_HELPERS:
            problems.append(f"{name} is a helper the test does not know")

    calls, wanted = [], {}
    for name, addresses in INDEX_HELPERS.items():
        if name not in functions:
            problems.append(f"{name} missing from the header")
            continue
        for arguments, address in addresses(sv).items():
            key = f"{name}({','.join(map(str, arguments))})"
            calls.append((key, f"{name}({', '.join(f'{a}u' for a in arguments)})"))
            wanted[key] = address
    for field in ("MODE_ECHO_PARTS", "GEAR_DUR1", "TAP_COEF"):
        calls.append((f"GET_{field}", f"ABT_FIELD_GET({field}, 0xFFFFFFFFu)"))
        wanted[f"GET_{field}"] = (1 << sv[f"{field}_WIDTH"]) - 1
        calls.append((f"PUT_{field}", f"ABT_FIELD_PUT({field}, 0xFFFFFFFFu)"))
        wanted[f"PUT_{field}"] = expected[f"ABT_{field}_MASK"]

    with tempfile.TemporaryDirectory() as workdir:
        values = evaluate_header(header, objects, calls, workdir)

    for name, value in sorted(expected.items()):
        if name not in values:
            problems.append(f"{name} missing from the header (package value {value:#x})")
        elif values[name] != value:
            problems.append(f"{name} is {values[name]:#x} in the header, {value:#x} in the RTL")
    for name in objects:
        if name not in expected:
            problems.append(f"{name} has no counterpart in the package")
    for key, value in wanted.items():
        if values.get(key) != value:
            problems.append(f"{key} gives {values.get(key)}, the package gives {value:#x}")
    return problems, len(expected) + len(wanted)


def test_header_matches_rtl():
    problems, checked = compare()
    assert not problems, "\n".join(problems)
    assert checked > 300


def test_package_is_read_completely():
    declared = sum(1 for line in PACKAGE.read_text().splitlines() if LOCALPARAM.match(line))
    assert declared == len(package_constants(PACKAGE))
