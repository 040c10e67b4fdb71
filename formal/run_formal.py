#!/usr/bin/env python3
"""Run every proof under formal/ and print one line per proof."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]


def options(sby):
    """Mode, depth and the proof's own time limit from the [options] section."""
    text = sby.read_text()
    section = re.search(r"^\[options\]\n(.*?)(^\[|\Z)", text, re.MULTILINE | re.DOTALL)
    values = dict(line.split(None, 1) for line in section.group(1).splitlines() if line.strip())
    timeout = values.get("timeout")
    return (values.get("mode", "bmc").strip(), values.get("depth", "20").strip(),
            int(timeout) if timeout else None)


def run(sby, out, limit):
    name = sby.stem
    workdir = out / name
    start = time.monotonic()
    log = out / f"{name}.log"
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", str(sby.relative_to(ROOT)), "-d", str(workdir)],
                                   cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            process.wait(timeout=limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            # The prover stops its engines on SIGTERM, which a kill of its group would miss.
            process.send_signal(signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            timed_out = True
    seconds = time.monotonic() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if timed_out:
        status = "TIMEOUT"
    return name, status, seconds, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--limit", type=int, default=300, help="seconds allowed for each proof")
    parser.add_argument("names", nargs="*", help="proofs to run, all by default")
    args = parser.parse_args()

    proofs = sorted((ROOT / "formal").glob("*/*.sby"))
    if args.names:
        proofs = [sby for sby in proofs if sby.stem in args.names]
    if not proofs:
        print("no proofs found")
        return 1
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for sby in proofs:
            # A proof with a limit of its own gets that limit and time to stop.
            own = options(sby)[2]
            limit = own + 30 if own else args.limit
            futures[pool.submit(run, sby, out, limit)] = sby
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds, log = future.result()
            mode, depth, _ = options(futures[future])
            scope = "unbounded" if mode == "prove" else f"bounded, depth {depth}"
            if status == "PASS":
                print(f"PASS  {name}  {mode}, {scope}  ({seconds:.0f} s)", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name}  {status}  {mode}, {scope}  ({seconds:.0f} s)  log {log}",
                      flush=True)

    print(f"{len(proofs) - failed} proved, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
