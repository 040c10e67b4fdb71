#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree, run its test and report killed or survived."""

import argparse
import concurrent.futures
import csv
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

COPIED = ["rtl", "dv", "sw"]
VERDICTS = ("test", "equivalent", "waived")


def read_csv(path):
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")]
    return list(csv.DictReader(lines))


def read_list(path):
    if not path.exists():
        return set()
    return {line.split("#", 1)[0].strip() for line in path.read_text().splitlines()} - {""}


def make_copy(dest):
    # Each copy has a build/ of its own, because the benches write their vectors there.
    run_tests.make_root(dest, copied=COPIED)


def apply(dest, row):
    """Replace the row's line in the copy. False if the line is no longer there."""
    path = dest / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return False
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return True


def simulate(dest, test, sim, sim_options, timeout_scale):
    """Verdict of run_tests (None for a pass), whether the bench ran to its end line, and seconds."""
    workdir = dest / "sim" / test["name"]
    workdir.mkdir(parents=True, exist_ok=True)
    log_path = dest / f"{test['name']}.log"
    command = run_tests.command_for(test, sim, workdir.resolve(), sim_options)
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=dest, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            returncode = process.wait(timeout=test["timeout"] * timeout_scale)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            returncode = None
    run_tests.drop_cache(workdir)
    text = log_path.read_text(errors="replace")
    ended = bool(run_tests.PASS_LINE.search(text) or run_tests.FAIL_LINE.search(text))
    return run_tests.verdict(test, returncode, text), ended, time.monotonic() - start


def run_mutant(row, test, sim, sim_options, out, timeout_scale):
    dest = out / row["id"]
    make_copy(dest)
    if not apply(dest, row):
        return row, "line gone", ""
    reason, ended, seconds = simulate(dest, test, sim, sim_options, timeout_scale)
    if reason == "timeout":
        return row, "timeout", f"{seconds:.0f} s"
    if reason is None:
        return row, "survived", f"{seconds:.0f} s"
    if not ended:
        return row, "no result", f"{reason}, the bench did not run to its end, log {dest / test['name']}.log"
    return row, "killed", reason


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    here = ROOT / "dv" / "mutants"
    parser.add_argument("--table", type=Path, default=here / "mutants.csv")
    parser.add_argument("--enabled", type=Path, default=here / "enabled.list")
    parser.add_argument("--survivors", type=Path, default=here / "survivors.csv")
    parser.add_argument("--list", type=Path, default=ROOT / "dv" / "tests.list")
    parser.add_argument("--known", type=Path, default=ROOT / "doc" / "known_issues.rst",
                        help="known issues, whose rows named by a mutant id list open survivors")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--sim", required=True, help="simulator command template")
    parser.add_argument("--sim-option", action="append", default=[],
                        help="NAME=OPTIONS for a test list's @NAME, as for the test runner")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout-scale", type=float, default=1.0,
                        help="factor on the timeout column of the list")
    parser.add_argument("--ids", nargs="*", help="run only these rows, enabled or not")
    args = parser.parse_args()

    rows = read_csv(args.table)
    survivors = {row["id"]: row for row in read_csv(args.survivors)}
    problems = [f"{key} listed as a survivor with verdict {row['verdict']!r}"
                for key, row in survivors.items() if row["verdict"] not in VERDICTS]
    problems += [f"{key} listed as a survivor but not in the table"
                 for key in survivors.keys() - {row["id"] for row in rows}]
    # A survivor that is neither resolved nor waived is listed in the known issues, as a failing
    # test is, and is then reported without failing the target.
    ids = {row["id"] for row in rows}
    known = {name for name in run_tests.known_issues(args.known) if re.fullmatch(r"m\d+", name)}
    problems += [f"{key} listed as a known issue but not in the table" for key in sorted(known - ids)]
    problems += [f"{key} listed as a known issue and resolved as {survivors[key]['verdict']}"
                 for key in sorted(known & survivors.keys())]
    # A survivor resolved by a test runs against that test, which must kill it.
    rows = [dict(row, test=survivors[row["id"]]["test"])
            if survivors.get(row["id"], {}).get("verdict") == "test" else row for row in rows]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    else:
        enabled = read_list(args.enabled)
        rows = [row for row in rows if row["unit"] in enabled]
    if not rows:
        print("no mutants to run")
        return 1
    tests = {test["name"]: test for test in run_tests.parse_list(args.list)}
    sim_options = dict(item.split("=", 1) for item in args.sim_option)
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)

    results = []
    runnable = []
    for row in rows:
        if row["test"] not in tests:
            results.append((row, "no test", row["test"]))
        else:
            runnable.append(row)

    # A kill only counts against a test that passes on the unchanged design.
    baseline = {}
    names = sorted({row["test"] for row in runnable})
    base = out / "baseline"
    make_copy(base)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, (reason, _, seconds) in zip(names, pool.map(
                lambda name: simulate(base, tests[name], args.sim, sim_options,
                                     args.timeout_scale), names)):
            baseline[name] = reason
            state = "passes" if reason is None else f"FAILS ({reason})"
            print(f"baseline  {name}  {state}  ({seconds:.0f} s)", flush=True)
    for row in list(runnable):
        if baseline[row["test"]] is not None:
            results.append((row, "baseline fails", row["test"]))
            runnable.remove(row)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_mutant, row, tests[row["test"]], args.sim, sim_options, out,
                               args.timeout_scale) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, state, detail = future.result()
            results.append((row, state, detail))
            print(f"{state.upper():9} {row['id']}  {row['file']}:{row['line']}  {row['test']}  {detail}",
                  flush=True)

    waived = [key for key, row in survivors.items() if row["verdict"] == "waived"]
    counts = {}
    known_survivors = []
    for row, state, detail in sorted(results, key=lambda item: item[0]["id"]):
        counts[state] = counts.get(state, 0) + 1
        verdict = survivors.get(row["id"], {}).get("verdict")
        if row["id"] in known and verdict is None:
            verdict = "known issue"
        if state == "killed" and verdict in (None, "test"):
            continue
        if state == "killed":
            problems.append(f"{row['id']} killed by {row['test']} but listed as {verdict}")
        elif state in ("survived", "timeout") and verdict in ("equivalent", "waived"):
            continue
        elif state in ("survived", "timeout") and verdict == "known issue":
            known_survivors.append(f"{row['id']} ({state})")
        else:
            problems.append(f"{row['id']} {state} {detail}".rstrip())
    if len(waived) > 2:
        problems.append(f"{len(waived)} waived survivors, at most 2 are allowed")

    summary = ", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
    lines = [summary]
    if known_survivors:
        lines.append(f"{len(known_survivors)} survivor(s) listed as known issues: "
                     + " ".join(known_survivors))
    (out / "summary.txt").write_text("\n".join(lines + problems) + "\n")
    for line in lines[1:]:
        print(line)
    print(summary)
    for problem in problems:
        print(f"needs attention: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
