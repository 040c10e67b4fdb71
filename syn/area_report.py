#!/usr/bin/env python3

import argparse
import collections
import csv
import json
import re
import sys

MIN_WIDTH = 8
MULTIPLIER_LIMIT = 600
UNIT_MULTIPLIER_LIMIT = 280
SRAM_LIMIT_KBIT = 320
LARGEST_GROUPS = 25

MACRO_RE = re.compile(r"^\s*(fake(?:regfile|ram7?)_(\d+)x(\d+))\s+(\S+)\s*\(", re.MULTILINE)
REGISTER_TYPES = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
                  "$aldffe", "$dffsr", "$dffsre")


def verdict(value, limit):
    return "met" if value <= limit else "MISSED"


def base_module(name):
    """Module name without the suffix that a per-instance elaboration adds."""
    return name.split("$", 1)[0]


def source_line(item):
    """File and first line of a cell or memory."""
    src = item["attributes"].get("src", "?").split("|")[0]
    match = re.match(r"(.*?:\d+)", src)
    return match.group(1) if match else src


# MULTIPLIERS
def run_time_bits(bits):
    """Distinct operand bits that are not constants, so sign extension counts once."""
    return len({bit for bit in bits if not isinstance(bit, str)})


def packed_widths(value, count):
    number = int(value, 2)
    return [(number >> (16 * i)) & 0xFFFF for i in range(count)]


def products(cell):
    """Operand pairs of the products in a word-level cell."""
    kind = cell["type"]
    conn = cell["connections"]
    params = cell["parameters"]
    if kind == "$mul":
        return [(conn["A"], conn["B"])]
    if kind == "$macc_v2":
        count = int(params["NPRODUCTS"], 2)
        if count == 0:
            return []
        pairs = []
        a_at = b_at = 0
        for a_width, b_width in zip(packed_widths(params["A_WIDTHS"], count),
                                    packed_widths(params["B_WIDTHS"], count)):
            pairs.append((conn["A"][a_at:a_at + a_width], conn["B"][b_at:b_at + b_width]))
            a_at += a_width
            b_at += b_width
        return pairs
    if kind in ("$macc", "$pmux_mul"):
        raise SystemExit(f"area_report: cell type {kind} is not understood")
    return []


def register_bits(cell):
    if cell["type"] in REGISTER_TYPES:
        return int(cell["parameters"]["WIDTH"], 2)
    return 0


def walk_design(design, top):
    """Multipliers by unit and source, and register bits by unit and source."""
    modules = design["modules"]
    if top not in modules:
        raise SystemExit(f"area_report: top {top} is missing from the design")

    multipliers = collections.Counter()
    narrow = collections.Counter()
    registers = collections.Counter()

    def walk(name, unit):
        module = modules[name]
        for memory in module.get("memories", {}).values():
            registers[(unit, source_line(memory))] += memory["width"] * memory["size"]
        for instance, cell in module["cells"].items():
            if cell["type"] in modules:
                walk(cell["type"], instance if unit == "top" else unit)
                continue
            if register_bits(cell):
                registers[(unit, source_line(cell))] += register_bits(cell)
            for a_bits, b_bits in products(cell):
                widths = (run_time_bits(a_bits), run_time_bits(b_bits))
                if min(widths) >= MIN_WIDTH:
                    multipliers[(unit, source_line(cell), widths)] += 1
                elif min(widths) > 0:
                    narrow[(unit, source_line(cell), widths)] += 1

    walk(top, "top")
    return multipliers, narrow, registers


# SRAM MACROS
def count_macros(netlist):
    arrays = collections.Counter()
    for match in MACRO_RE.finditer(netlist):
        instance = match.group(4).lstrip("\\").replace("/", ".")
        array = instance.split(".g_macros", 1)[0]
        arrays[(array, match.group(1), int(match.group(2)) * int(match.group(3)))] += 1
    return arrays


# UNITS
def read_units(path):
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if not rows:
        raise SystemExit(f"area_report: {path} lists no unit")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--json", required=True, help="word-level design of syn/multipliers.tcl")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--units", required=True, help="per-unit summary of synthesis")
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", action="append", default=[], help="instance counted apart")
    args = parser.parse_args()

    with open(args.json) as handle:
        design = json.load(handle)
    with open(args.netlist) as handle:
        netlist = handle.read()
    if not re.search(rf"^\s*module\s+\\?{re.escape(args.top)}\b", netlist, re.MULTILINE):
        raise SystemExit(f"area_report: {args.netlist} holds no module {args.top}")

    units = read_units(args.units)
    multipliers, narrow, registers = walk_design(design, args.top)
    macros = count_macros(netlist)

    names = [row["unit"] for row in units]
    missing = set(args.unit) - set(names)
    if missing:
        raise SystemExit(f"area_report: no unit {' '.join(sorted(missing))} under {args.top}")

    total_area = sum(float(row["area"]) for row in units)
    total_registers = sum(int(row["registers"]) for row in units)
    unit_multipliers = collections.Counter()
    for (unit, _, _), count in multipliers.items():
        unit_multipliers[unit] += count
    total_multipliers = sum(unit_multipliers.values())
    counted_apart = sum(unit_multipliers[unit] for unit in args.unit)
    macro_bits = sum(bits * count for (_, _, bits), count in macros.items())
    slacks = [float(row["slack"]) for row in units if row["slack"] != "-"]
    if not slacks:
        raise SystemExit(f"area_report: {args.units} gives no slack")
    worst = min(slacks)

    # SUMMARY
    print("SUMMARY")
    apart = "multipliers in " + " + ".join(args.unit)
    print(f"  {'cell area, macros included':34s} {total_area:10.1f} um2")
    print(f"  {'flip-flops':34s} {total_registers:10d}")
    print(f"  {'multipliers':34s} {total_multipliers:10d}       limit {MULTIPLIER_LIMIT:4d}"
          f"   {verdict(total_multipliers, MULTIPLIER_LIMIT)}")
    print(f"  {apart:34s} {counted_apart:10d}       limit {UNIT_MULTIPLIER_LIMIT:4d}"
          f"   {verdict(counted_apart, UNIT_MULTIPLIER_LIMIT)}")
    print(f"  {'SRAM macros':34s} {macro_bits / 1000:10.1f} kbit  limit {SRAM_LIMIT_KBIT:4d}"
          f"   {verdict(macro_bits / 1000, SRAM_LIMIT_KBIT)}")
    print(f"  {'worst setup slack':34s} {worst:10.1f} ps    limit    0   {verdict(-worst, 0)}")
    print()

    print("UNITS")
    print(f"  {'unit':10s} {'area um2':>10s} {'share':>6s} {'flip-flops':>10s} {'mult':>5s}"
          f" {'slack ps':>9s}  worst endpoint")
    for row in sorted(units, key=lambda row: -float(row["area"])):
        area = float(row["area"])
        print(f"  {row['unit']:10s} {area:10.1f} {100 * area / total_area:5.1f}%"
              f" {int(row['registers']):10d} {unit_multipliers[row['unit']]:5d}"
              f" {row['slack']:>9s}  {row['endpoint']}")
    print()

    print(f"MULTIPLIERS (both operands run-time and {MIN_WIDTH} bits or wider)")
    for (unit, src, widths), count in sorted(multipliers.items()):
        print(f"  {unit:10s} {count:4d}  {widths[0]:2d} x {widths[1]:2d}  {src}")
    print("  not counted, an operand under 8 bits:")
    for (unit, src, widths), count in sorted(narrow.items()):
        print(f"  {unit:10s} {count:4d}  {widths[0]:2d} x {widths[1]:2d}  {src}")
    print()

    print("SRAM MACROS (capacity, 1 kbit = 1000 bits)")
    for (array, macro, bits), count in sorted(macros.items()):
        print(f"  {array:34s} {count:3d} x {macro:20s} {bits * count / 1000:7.1f} kbit")
    print(f"  {'total':34s} {sum(macros.values()):3d}     {'':20s} {macro_bits / 1000:7.1f} kbit")
    print()

    print("LARGEST REGISTER GROUPS (bits as written, before synthesis removes any)")
    for (unit, src), bits in registers.most_common(LARGEST_GROUPS):
        print(f"  {unit:10s} {bits:7d}  {src}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
