#!/usr/bin/env python3
"""Stimulus and model expectations of the equalizer restart test.

Four pairs train on the partner's PAM2 through short synthetic channels. The
input of one pair is cut to zero for a while, so that its DFE learns to
reproduce its own decisions, and it comes back shortly after the detector
window end at which the model restarts that pair. With --when done the cut
follows the last load of the least-squares start, and with --when solve the
restart falls while the first solve of that pair is in flight. With --when turn
no input is cut. The bench loads that pair's FFE negated on entry to EQ, so its
decisions are the partner's inverted, and the model turns it at the first
window end, while its window of the start is open. With --when untrained that
pair sees loud noise alone, so its MSE stays near 0 dB, and its input is cut
early in the third window, whose end restarts it by the correlation rule. The
pair is frozen from the entry to EQ until shortly after the cut, so that its
DFE starts from zero behind a dead line and locks onto constant decisions in
the model and the block alike. The untrained count starts again at that
restart, and the pair restarts once more at the fourth untrained window end
after it (window 7). The script runs
the model equalizer of dv/model over the whole stimulus and writes what it
saw: EQ entry, cut and return of the input, the restarts or turn and the rises
of the start's done. It fails if the model does not restart or turn that pair
exactly where the mode puts it, once or, with --when untrained, twice.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import abt_rxeq  # noqa: E402

NUM_PAIRS = abt_rxeq.NUM_PAIRS
EQ_ENTRY = 1024  # input symbol at which the bench enters EQ
NOISE = 0.02  # eq_i units
CUT_AFTER = 1024  # symbols of the detector window before the cut
RETURN_AFTER = 64  # symbols after the expected restart
UNTRAINED_NOISE = 2.0  # eq_i units, rms of the untrained pair's noise
UNTRAINED_CUT = 3  # window whose end restarts the untrained pair by the correlation rule
UNTRAINED_CUT_AFTER = 64  # symbols of that window before the cut
THAW_AFTER = 256  # symbols from the cut to the end of the freeze
TAIL = 4096  # symbols after the second done
MAX_SYMBOLS = 320_000
MU = 11  # step shift of both loops in EQ
MU_TRACK = 13  # SHIFT_TRACK of GEAR_FFE and GEAR_DFE
BLOCK = 64
SKEW = (2, 0, 3, 1)
CURSORS = (
    (0.08, 0.85, 0.25, -0.08),
    (0.05, 0.90, 0.20, 0.05),
    (0.10, 0.80, 0.30, -0.10),
    (0.00, 0.95, 0.15, 0.04),
)
CODE_PLUS, CODE_MINUS = 12, 3


def to_code(x):
    """s4.11 code of eq_i, saturating."""
    return np.clip(np.floor(x * 2048 + 0.5), -32768, 32767).astype(np.int64)


def first_solve(start, pair):
    """Symbols of EQ from the start to the end of the pair's first solve at 5G, in the
    schedule of the start: a window opens after the history of its pair and the read of the
    solve before, and a solve begins when its window has closed and the solver is free."""
    open_at = start.prime
    free = 0
    for window in range(pair + 1):
        close = open_at + start.window
        begin = max(close, free)
        free = begin + start.solve_cycles
        open_at = begin + max(start.read_cycles, start.prime)
    return begin, free


def place_cut(live, pair, restart, window):
    """Cuts the pair's input from early in the window that ends at the restart until just after it."""
    cut = EQ_ENTRY + restart - window + CUT_AFTER
    back = EQ_ENTRY + restart + RETURN_AFTER
    live[pair, cut:back] = 0
    return cut, back


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pair", type=int, default=2)
    parser.add_argument("--when", choices=["done", "solve", "turn", "untrained"], default="done")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    # partner symbols through each channel, a quarter of the level
    signs = rng.choice([-1.0, 1.0], size=(NUM_PAIRS, MAX_SYMBOLS))
    x = np.zeros((NUM_PAIRS, MAX_SYMBOLS))
    for p in range(NUM_PAIRS):
        line = np.concatenate([np.zeros(SKEW[p]), signs[p, : MAX_SYMBOLS - SKEW[p]]])
        x[p] = np.convolve(line * abt_rxeq.TRAIN_LEVEL / 4, CURSORS[p])[:MAX_SYMBOLS]
        x[p] += rng.normal(0.0, NOISE, MAX_SYMBOLS)
    if args.when == "untrained":
        x[args.pair] = rng.normal(0.0, UNTRAINED_NOISE, MAX_SYMBOLS)
    codes = to_code(x)
    live = codes.copy()

    # model equalizer, idle before EQ as the bench drives it
    eq = abt_rxeq.Equalizer(abt_rxeq.SPECIFIED)
    eq.start_unit.cycles_per_symbol = 1
    eq.mu_ffe = eq.mu_dfe = 2.0**-MU
    eq.mu_ffe_started = eq.mu_dfe_started = 2.0**-MU_TRACK
    no_data = np.zeros((NUM_PAIRS, BLOCK), dtype=bool)
    eq.block(live[:, :EQ_ENTRY] / 2048, np.zeros((NUM_PAIRS, EQ_ENTRY), dtype=bool))
    eq.adapt_ffe = eq.adapt_dfe = True
    eq.start_enable = eq.lock_enable = True
    eq.start_unit.reset()
    eq.lock_reset()
    if args.when == "turn":
        taps = eq.ffe.copy()
        taps[args.pair] = -taps[args.pair]
        eq.load_ffe(taps)

    window = abt_rxeq.LOCK_WINDOW
    first_done = second_done = None
    cut = back = expected = None
    expected_again = thaw = -1
    position = EQ_ENTRY
    kind = "turn" if args.when == "turn" else "restart"
    counts = []  # (window, MSE, untrained count) of the pair at each window end
    if args.when == "turn":
        expected = window
        cut = back = -1
    if args.when == "solve":
        begin, end = first_solve(abt_rxeq.Start(), args.pair)
        expected = (begin // window + 1) * window
        if expected >= end:
            sys.exit(f"no detector window ends in the solve of symbols {begin} to {end}")
        cut, back = place_cut(live, args.pair, expected, window)
    if args.when == "untrained":
        expected = UNTRAINED_CUT * window
        expected_again = expected + abt_rxeq.UNTRAINED_WINDOWS * window
        cut = EQ_ENTRY + expected - window + UNTRAINED_CUT_AFTER
        back = EQ_ENTRY + expected + RETURN_AFTER
        live[args.pair, cut:back] = 0
        thaw = cut + THAW_AFTER
    while True:
        if position + BLOCK > MAX_SYMBOLS:
            sys.exit(f"the model start was not done twice within {MAX_SYMBOLS} symbols")
        windows_before = len(eq.lock_means)
        if position < thaw:
            # the freeze of the pair, as ctl_i.freeze holds it: no LMS step in the block
            eq.frozen[args.pair] = True
        eq.block(live[:, position : position + BLOCK] / 2048, no_data)
        position += BLOCK
        if len(eq.lock_means) > windows_before:
            counts.append((len(eq.lock_means), round(float(eq.mse[args.pair]), 3),
                           int(eq.lock_untrained[args.pair])))
        if args.when == "done" and first_done is None and eq.start_done:
            first_done = eq.start_unit.load_symbols[-1]
            # the cut falls into the second window that ends after the last load
            expected = (first_done // window + 2) * window
            cut, back = place_cut(live, args.pair, expected, window)
            if cut < position:
                sys.exit("the cut lies behind the model")
        if second_done is None and eq.start_done and eq.start_unit.restarts:
            second_done = eq.start_unit.load_symbols[-1]
        if args.when == "untrained":
            if eq.start_done:
                sys.exit("the model start was done although the noise pair owes its passes")
            if position >= EQ_ENTRY + expected_again + TAIL:
                break
            continue
        if second_done is not None and position >= EQ_ENTRY + second_done + TAIL:
            break
    symbols = position

    events = eq.lock_events
    print(f"model: last load {first_done}, cut at input {cut}, back at {back}, events {events}, "
          f"loads again done at {second_done} (symbols of EQ)")
    print("window means:", [m.tolist() for m in eq.lock_means])
    if args.when == "untrained":
        wanted = [(expected, args.pair, kind), (expected_again, args.pair, kind)]
        if [(s, p, k) for s, p, k, _ in events] != wanted:
            sys.exit(f"the model did not restart pair {args.pair} at EQ symbols {expected} and "
                     f"{expected_again}: {events}")
        print("window ends of the pair (window, MSE, untrained count):", counts)
        if [c for _, _, c in counts[: UNTRAINED_CUT + abt_rxeq.UNTRAINED_WINDOWS]] != [1, 2, 0, 1, 2, 3, 0]:
            sys.exit("the untrained count of the model did not run 1, 2, 0, 1, 2, 3, 0")
        if [r[:2] for r in eq.start_unit.restarts] != [(expected, args.pair), (expected_again, args.pair)]:
            sys.exit(f"the model start saw the restarts {eq.start_unit.restarts}")
    elif [(s, p, k) for s, p, k, _ in events] != [(expected, args.pair, kind)]:
        sys.exit(f"the model did not {kind} pair {args.pair} once at EQ symbol {expected}: {events}")
    unit = eq.start_unit
    loads_after = [s for s, p in zip(unit.load_symbols, unit.load_pairs) if s > expected and p == args.pair]
    if args.when != "untrained":
        if unit.restarts != [(expected, args.pair, args.when == "solve")]:
            sys.exit(f"the model start saw the restarts {unit.restarts}")
        if len(loads_after) != abt_rxeq.Start().passes:
            sys.exit(f"{len(loads_after)} loads of pair {args.pair} after the restart, {abt_rxeq.Start().passes} owed")
        minimum = abt_rxeq.Start().prime + window + 2 * abt_rxeq.Start().solve_cycles
        if second_done - expected < minimum:
            sys.exit(f"the start was done again {second_done - expected} symbols after the restart, under {minimum}")
    print("model loads (EQ symbol, pair):", list(zip(unit.load_symbols, unit.load_pairs)))

    # stimulus, sent codes and the model's figures
    words = np.zeros(symbols, dtype=np.uint64)
    for p in range(NUM_PAIRS):
        words |= (live[p, :symbols].astype(np.uint64) & 0xFFFF) << np.uint64(16 * p)
    sent = np.where(signs > 0, CODE_PLUS, CODE_MINUS)
    sent_words = np.zeros(symbols, dtype=np.uint64)
    for p in range(NUM_PAIRS):
        sent_words |= sent[p, :symbols].astype(np.uint64) << np.uint64(4 * p)
    with open(out / "restart_in.hex", "w") as fh:
        fh.writelines(f"{int(w):016x}\n" for w in words)
    with open(out / "restart_codes.hex", "w") as fh:
        fh.writelines(f"{int(w):04x}\n" for w in sent_words)
    ref = [symbols, EQ_ENTRY, cut, back, -1 if first_done is None else first_done, expected,
           -1 if second_done is None else second_done, args.pair, MU, MU_TRACK, window, len(loads_after),
           *SKEW, ["done", "solve", "turn", "untrained"].index(args.when), expected_again, thaw]
    with open(out / "restart_ref.hex", "w") as fh:
        fh.writelines(f"{value & 0xFFFFFFFF:08x}\n" for value in ref)
    return 0


if __name__ == "__main__":
    sys.exit(main())
