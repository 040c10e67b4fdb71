#!/usr/bin/env python3
"""Multiplier and SRAM macro counts for the synthesis area report."""

import argparse
import json
import re
import sys

MIN_WIDTH = 8
MACRO_RE = re.compile(r"^\s*(fake(?:regfile|ram7?)_(\d+)x(\d+))\s+\S+\s*\(", re.MULTILINE)


def operand_width(bits):
    """Number of operand bits that are not constants."""
    return sum(1 for bit in bits if not isinstance(bit, str))


def packed_widths(value, count):
    number = int(value, 2)
    return [(number >> (16 * i)) & 0xFFFF for i in range(count)]


def cell_multipliers(cell):
    """Products of a word-level cell whose two operands are both run-time and MIN_WIDTH or wider."""
    kind = cell["type"]
    conn = cell["connections"]
    params = cell["parameters"]
    if kind == "$mul":
        pairs = [(conn["A"], conn["B"])]
    elif kind == "$macc_v2":
        count = int(params["NPRODUCTS"], 2)
        if count == 0:
            return 0
        a_widths = packed_widths(params["A_WIDTHS"], count)
        b_widths = packed_widths(params["B_WIDTHS"], count)
        pairs = []
        a_at = b_at = 0
        for a_width, b_width in zip(a_widths, b_widths):
            pairs.append((conn["A"][a_at:a_at + a_width], conn["B"][b_at:b_at + b_width]))
            a_at += a_width
            b_at += b_width
    elif kind in ("$macc", "$pmux_mul"):
        raise SystemExit(f"area_report: cell type {kind} is not understood")
    else:
        return 0
    return sum(1 for a, b in pairs if min(operand_width(a), operand_width(b)) >= MIN_WIDTH)


def count_multipliers(design, top, units):
    modules = design["modules"]
    local = {}
    children = {}
    for name, module in modules.items():
        local[name] = 0
        children[name] = []
        for cell_name, cell in module.get("cells", {}).items():
            if cell["type"] in modules:
                children[name].append((cell_name, cell["type"]))
            else:
                local[name] += cell_multipliers(cell)

    found = set()

    def walk(name, inside):
        total = local[name]
        unit_total = total if inside else 0
        for instance, child in children[name]:
            if instance in units:
                found.add(instance)
            child_total, child_unit = walk(child, inside or instance in units)
            total += child_total
            unit_total += child_unit
        return total, unit_total

    if top not in modules:
        raise SystemExit(f"area_report: top {top} is missing from the design")
    result = walk(top, False)
    if found != units:
        raise SystemExit(f"area_report: no instance {' '.join(sorted(units - found))} under {top}")
    return result


def count_macros(netlist):
    counts = {}
    for match in MACRO_RE.finditer(netlist):
        counts[match.group(1)] = counts.get(match.group(1), 0) + 1
    rows = []
    for name in sorted(counts):
        words, bits = (int(x) for x in re.search(r"_(\d+)x(\d+)$", name).groups())
        rows.append((name, counts[name], words * bits * counts[name]))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--json", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stat", required=True, help="cell usage report of synthesis")
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", action="append", default=[], help="instance name counted apart")
    args = parser.parse_args()

    with open(args.json) as handle:
        design = json.load(handle)
    with open(args.netlist) as handle:
        netlist = handle.read()
    if not re.search(rf"^\s*module\s+\\?{re.escape(args.top)}\b", netlist, re.MULTILINE):
        raise SystemExit(f"area_report: {args.netlist} holds no module {args.top}")

    with open(args.stat) as handle:
        area = re.search(r"^\s*Chip area for module \S+:\s*([\d.]+)", handle.read(), re.MULTILINE)
    if not area:
        raise SystemExit(f"area_report: {args.stat} gives no chip area")

    total, unit_total = count_multipliers(design, args.top, set(args.unit))
    macros = count_macros(netlist)
    macro_bits = sum(bits for _, _, bits in macros)

    print(f"CELL AREA  {float(area.group(1)):.1f} um2 (macros included)")
    print()
    print("MULTIPLIERS (both operands run-time, 8 bits or wider)")
    print(f"  total                          {total:6d}")
    print(f"  in {' + '.join(args.unit):27s} {unit_total:6d}")
    print()
    print("SRAM MACROS (1 kbit = 1000 bits)")
    for name, count, bits in macros:
        print(f"  {name:22s} {count:4d}  {bits / 1000:8.1f} kbit")
    print(f"  {'total':22s} {sum(c for _, c, _ in macros):4d}  {macro_bits / 1000:8.1f} kbit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
