#!/usr/bin/env python3
"""Writes abt_recip_seed_pkg.sv, the seed table of the reciprocal in the coefficient update.

Entry i is 1/m rounded to u0.10 at the midpoint of the mantissa interval
m in [1 + i/64, 1 + (i+1)/64).
"""

import pathlib

INDEX_BITS = 6
SEED_FRAC = 10

OUT = pathlib.Path(__file__).resolve().parent / "abt_recip_seed_pkg.sv"


def seeds():
    count = 1 << INDEX_BITS
    return [round((1 << SEED_FRAC) / (1 + (i + 0.5) / count)) for i in range(count)]


def main():
    values = seeds()
    lines = [
        "// Reciprocal seed table, written by rtl/update/gen_recip_seed.py.",
        "package abt_recip_seed_pkg;",
        "",
        f"  localparam int unsigned RECIP_INDEX_W = {INDEX_BITS};",
        f"  localparam int unsigned RECIP_SEED_W = {SEED_FRAC};",
        "",
        "  localparam logic [RECIP_SEED_W-1:0] RECIP_SEED[1 << RECIP_INDEX_W] = '{",
    ]
    for index, value in enumerate(values):
        tail = "," if index + 1 < len(values) else ""
        lines.append(f"      10'd{value}{tail}")
    lines += ["  };", "", "endpackage", ""]
    OUT.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
