#!/usr/bin/env python3
"""Write abt_xform_tables_pkg.sv, the constant tables of the transform unit.

The slot order is found here as well: each bin pair (k, 64-k) gets two adjacent
slots, placed so that the forward split and the inverse merge both meet their
pairing-buffer timing with the smallest total read offset. The addresses of the
pairing buffer and of the estimate store in the canceller sum are allocated
here from the same timing.
"""

import argparse
import math
from pathlib import Path

POINTS = 64
PAIRS = POINTS // 2
TW_FRAC = 14

# Pairing buffer timing, in cycles. Forward: the core writes position q at q and
# the split reads element 1 of period j at FWD_READ + 2j, element 2 one cycle later.
# Inverse: the merge writes element 1 of period j at 2j + MERGE_WRITE and element 2
# one cycle later, and the core reads bin n at INV_READ + n. A word is readable the
# cycle after its write and is overwritten 64 cycles after it.
MERGE_WRITE = 6
BUFFER_LIFE = 64

# Estimate store of the canceller sum, in block cycles per rate: point m of the
# estimate arrives at ARRIVAL + 2 bitrev5(m) with an 11-cycle filter bank, and its
# second sample is read at READ + STEP (2m + 1). The allocation holds for
# arrivals up to EARLY cycles earlier and LATE cycles later.
EST_RATES = {"5G": dict(arrival=247, read=294, step=1, block=64),
             "2G5": dict(arrival=311, read=353, step=2, block=128)}
EST_EARLY = 11
EST_LATE = 4


def bitrev(value, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (value & 1)
        value >>= 1
    return out


def quantize(value):
    return int(math.floor(value * (1 << TW_FRAC) + 0.5))


def options(pair, fwd_read, inv_read):
    """(period, bins in read order) choices that meet every buffer constraint."""
    choices = []
    for period in range(1, PAIRS):
        for first, second in (pair, pair[::-1]):
            read_first = fwd_read + 2 * period
            read_second = read_first + 1
            written_first = bitrev(first, 6)
            written_second = bitrev(second, 6)
            if read_first < written_first + 1 or read_second < written_second + 1:
                continue
            if read_first > written_first + BUFFER_LIFE or read_second > written_second + BUFFER_LIFE:
                continue
            merge_first = 2 * period + MERGE_WRITE
            merge_second = merge_first + 1
            if inv_read + first < merge_first + 1 or inv_read + second < merge_second + 1:
                continue
            if inv_read + first > merge_first + BUFFER_LIFE:
                continue
            if inv_read + second > merge_second + BUFFER_LIFE:
                continue
            choices.append((period, (first, second)))
    return choices


def special_ok(fwd_read, inv_read):
    # period 0 carries bin 0 (core position 0) then bin 32 (core position 1)
    if fwd_read < 1:
        return False
    if inv_read < MERGE_WRITE + 1 or inv_read + 32 < MERGE_WRITE + 2:
        return False
    return inv_read + 32 <= MERGE_WRITE + 1 + BUFFER_LIFE


def match(fwd_read, inv_read):
    pairs = [(k, POINTS - k) for k in range(1, PAIRS)]
    allowed = {}
    for pair in pairs:
        allowed[pair] = options(pair, fwd_read, inv_read)
        if not allowed[pair]:
            return None
    owner = {}

    def place(pair, seen):
        for period, order in allowed[pair]:
            if period in seen:
                continue
            seen.add(period)
            if period not in owner or place(owner[period][0], seen):
                owner[period] = (pair, order)
                return True
        return False

    for pair in pairs:
        if not place(pair, set()):
            return None
    return {period: owner[period][1] for period in owner}


def schedule():
    for total in range(2, 4 * POINTS):
        for fwd_read in range(1, total):
            inv_read = total - fwd_read
            if not special_ok(fwd_read, inv_read):
                continue
            periods = match(fwd_read, inv_read)
            if periods:
                return fwd_read, inv_read, periods
    raise SystemExit("no slot order meets the buffer timing")


def busy_cycles(write, read, period):
    """Cycles, modulo the period, in which a word must stay in the buffer."""
    return {cycle % period for cycle in range(write + 1, read + 1)}


def allocate(intervals, period=POINTS):
    """Buffer address of every bin, so that bins sharing an address never overlap.

    intervals maps a bin to (write cycle, read cycle) within the 64-cycle period.
    Words are placed in order of their write cycle, starting from every possible
    cycle, and the start that needs the fewest addresses is kept.
    """
    busy = {key: busy_cycles(*value, period) for key, value in intervals.items()}
    best = None
    for start in range(period):
        order = sorted(intervals, key=lambda key: ((intervals[key][0] - start) % period, key))
        address = {}
        for key in order:
            taken = {address[other] for other in address if busy[key] & busy[other]}
            slot = 0
            while slot in taken:
                slot += 1
            address[key] = slot
        size = max(address.values()) + 1
        if best is None or size < best[0]:
            best = (size, address)
    return best


def check_buffer(intervals, address, period=POINTS, frames=4):
    """Replay a few frames and check that every read finds its own word."""
    events = []
    for key, (write, read) in intervals.items():
        if read <= write:
            raise SystemExit(f"word {key} is read before it is written")
        for frame in range(frames):
            events.append((write + period * frame, 1, key, frame))
            events.append((read + period * frame, 0, key, frame))
    content = {}
    for time, kind, key, frame in sorted(events):
        if kind == 0:
            if content.get(address[key]) != (key, frame):
                raise SystemExit(f"buffer allocation fails for word {key}")
        else:
            content[address[key]] = (key, frame)


def estimate_store():
    """Address of every (epoch parity, point) in the estimate store, per rate."""
    tables = {}
    for rate, timing in EST_RATES.items():
        def intervals(offset):
            words = {}
            for parity in range(2):
                for point in range(PAIRS):
                    base = timing["block"] * parity
                    write = timing["arrival"] + offset + 2 * bitrev(point, 5) + base
                    read = timing["read"] + timing["step"] * (2 * point + 1) + base
                    words[(parity, point)] = (write, read)
            return words
        size, address = allocate(intervals(-EST_EARLY), 2 * timing["block"])
        for offset in range(-EST_EARLY, EST_LATE + 1):
            check_buffer(intervals(offset), address, 2 * timing["block"])
        tables[rate] = (size, [address[(index >> 5, index & 31)] for index in range(POINTS)])
    return tables


def hex16(value):
    return f"16'sh{value & 0xFFFF:04X}"


def render(fwd_read, inv_read, periods):
    first_bin = [0] + [periods[j][0] for j in range(1, PAIRS)]
    second_bin = [32] + [periods[j][1] for j in range(1, PAIRS)]
    slot_bin = []
    for j in range(PAIRS):
        slot_bin += [first_bin[j], second_bin[j]]

    forward, inverse = {}, {}
    for period in range(PAIRS):
        for element, key in enumerate((first_bin[period], second_bin[period])):
            forward[key] = (bitrev(key, 6), fwd_read + 2 * period + element)
            inverse[key] = (2 * period + MERGE_WRITE + element, inv_read + key)
    fwd_size, fwd_addr = allocate(forward)
    inv_size, inv_addr = allocate(inverse)
    check_buffer(forward, fwd_addr)
    check_buffer(inverse, inv_addr)
    depth = max(fwd_size, inv_size)
    fwd_write = [fwd_addr[bitrev(position, 6)] for position in range(POINTS)]
    fwd_read_addr = [fwd_addr[slot_bin[index]] for index in range(POINTS)]
    inv_write = [inv_addr[slot_bin[index]] for index in range(POINTS)]
    inv_read_addr = [inv_addr[index] for index in range(POINTS)]

    core_c, core_cps, core_smc = [], [], []
    for position in range(POINTS):
        exponent = (position & 7) * bitrev(position >> 3, 3)
        angle = 2 * math.pi * exponent / POINTS
        cos_q = quantize(math.cos(angle))
        sin_q = quantize(-math.sin(angle))
        core_c.append(cos_q)
        core_cps.append(cos_q + sin_q)
        core_smc.append(sin_q - cos_q)

    split_re, split_im = [], []
    for j in range(PAIRS):
        angle = 2 * math.pi * first_bin[j] / (2 * POINTS)
        split_re.append(quantize(-math.sin(angle)))
        split_im.append(quantize(-math.cos(angle)))

    def table(name, kind, values, width=None):
        # one element per line, as the RTL formatter leaves it
        lines = [f"  localparam {kind} {name}[{len(values)}] = '{{"]
        if width is None:
            body = [f"      {hex16(value)}" for value in values]
        else:
            body = [f"      {width}'d{value}" for value in values]
        lines.append(",\n".join(body))
        lines.append("  };")
        return "\n".join(lines)

    out = []
    out.append("// Generated by rtl/xform/gen_xform_tables.py. Do not edit; run the script instead.")
    out.append("package abt_xform_tables_pkg;")
    out.append("")
    out.append("  // PAIRING BUFFER TIMING")
    out.append(f"  localparam int unsigned SPLIT_READ_OFFSET = {fwd_read};  // core output to split read")
    out.append(f"  localparam int unsigned CORE_READ_OFFSET = {inv_read};  // merge input to core read")
    out.append("")
    out.append("  // PAIRING BUFFER ADDRESSES")
    out.append("  // Every bin has a fixed address that it shares only with bins whose lifetimes never")
    out.append("  // overlap its own, so BUFFER_DEPTH words take the place of 64.")
    out.append(f"  localparam int unsigned BUFFER_DEPTH = {depth};")
    out.append(table("FWD_WRITE_ADDR", "logic [5:0]", fwd_write, 6))
    out.append(table("FWD_READ_ADDR", "logic [5:0]", fwd_read_addr, 6))
    out.append(table("INV_WRITE_ADDR", "logic [5:0]", inv_write, 6))
    out.append(table("INV_READ_ADDR", "logic [5:0]", inv_read_addr, 6))
    out.append("")
    est = estimate_store()
    est_depth = max(size for size, _ in est.values())
    out.append("  // ESTIMATE STORE OF THE CANCELLER SUM")
    out.append("  // Address of point m of the estimate with epoch parity p, indexed by {p, m}.")
    out.append(f"  localparam int unsigned EST_DEPTH = {est_depth};")
    out.append(table("EST_ADDR_5G", "logic [5:0]", est["5G"][1], 6))
    out.append(table("EST_ADDR_2G5", "logic [5:0]", est["2G5"][1], 6))
    out.append("")
    out.append("  // SLOT ORDER")
    out.append("  // Period j covers slots 2j and 2j+1. Its first slot holds PAIR_FIRST_BIN[j] and its")
    out.append("  // second slot PAIR_SECOND_BIN[j]. Period 0 holds bins 0 and 64 in slot 0 and bin 32 in")
    out.append("  // slot 1.")
    out.append(table("PAIR_FIRST_BIN", "logic [5:0]", first_bin, 6))
    out.append(table("PAIR_SECOND_BIN", "logic [5:0]", second_bin, 6))
    out.append("")
    out.append(f"  // CORE TWIDDLES, s1.{TW_FRAC}, by position after the third butterfly")
    out.append("  // W64^(n2*k1) = c + j*s with n2 = position[2:0] and k1 = bitrev3(position[5:3]).")
    out.append(table("CORE_TW_C", "logic signed [15:0]", core_c))
    out.append(table("CORE_TW_C_PLUS_S", "logic signed [15:0]", core_cps))
    out.append(table("CORE_TW_S_MINUS_C", "logic signed [15:0]", core_smc))
    out.append("")
    out.append(f"  // SPLIT TWIDDLES, s1.{TW_FRAC}, by period: -j * W128^k for k = PAIR_FIRST_BIN")
    out.append("  // The merge uses the conjugate.")
    out.append(table("SPLIT_TW_RE", "logic signed [15:0]", split_re))
    out.append(table("SPLIT_TW_IM", "logic signed [15:0]", split_im))
    out.append("")
    out.append("endpackage")
    return "\n".join(out) + "\n", slot_bin


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(Path(__file__).with_name("abt_xform_tables_pkg.sv")))
    parser.add_argument("--slots", action="store_true", help="print the slot order and exit")
    args = parser.parse_args()
    fwd_read, inv_read, periods = schedule()
    text, slot_bin = render(fwd_read, inv_read, periods)
    if args.slots:
        print(f"split read offset {fwd_read}, core read offset {inv_read}")
        for slot, value in enumerate(slot_bin):
            print(slot, "0/64" if slot == 0 else value)
        return
    Path(args.out).write_text(text)


if __name__ == "__main__":
    main()
