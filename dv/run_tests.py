#!/usr/bin/env python3
"""Run the tests of a test list in parallel and report one line per test."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
DEFAULT_TIMEOUT = 600
PASS_LINE = re.compile(r"^TEST PASSED\b", re.MULTILINE)
FAIL_LINE = re.compile(r"^TEST FAILED\b", re.MULTILINE)
PYTEST_SUMMARY = re.compile(r"^=*\s*(\d+ (?:passed|failed|errors?|skipped|deselected)\b.*) in [\d.]+s",
                            re.MULTILINE)


def parse_list(path):
    """Tests as dictionaries, in list order. Fields: name, files, top, seed, plusargs, timeout."""
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        where = f"{path}:{number}"
        if len(fields) >= 2 and fields[1] == "pytest":
            if len(fields) not in (3, 4):
                raise SystemExit(f"{where}: expected 'name pytest path [timeout]'")
            tests.append({"name": fields[0], "kind": "pytest", "path": fields[2],
                          "timeout": int(fields[3]) if len(fields) == 4 else DEFAULT_TIMEOUT})
        else:
            if len(fields) not in (5, 6):
                raise SystemExit(f"{where}: expected 'name files top seed plusargs [timeout]'")
            tests.append({"name": fields[0], "kind": "sim", "files": fields[1], "top": fields[2],
                          "seed": fields[3],
                          "plusargs": [] if fields[4] == "-" else fields[4].split(","),
                          "timeout": int(fields[5]) if len(fields) == 6 else DEFAULT_TIMEOUT})
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise SystemExit(f"{path}: duplicate test names {' '.join(duplicates)}")
    return tests


def known_issues(path):
    """First-column entries of the tables in a reStructuredText file of known issues."""
    names = set()
    if not Path(path).exists():
        return names
    rule = re.compile(r"^\s*=+(\s+=+)+\s*$")
    rules_seen = 0
    for line in Path(path).read_text().splitlines():
        if rule.match(line):
            rules_seen = rules_seen + 1 if rules_seen < 3 else 1
            continue
        if rules_seen == 2 and line.strip():
            names.add(line.split()[0])
    return names


def command_for(test, sim_template, workdir, sim_options):
    if test["kind"] == "pytest":
        return [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", test["path"]]
    # A file list that a target writes into the tree's build/ is out of reach of the run
    # folder, whose build/ is its own, so it is named by its full path.
    filelist = test["files"]
    if Path(filelist).parts[:1] == ("build",):
        filelist = str(ROOT / filelist)
    words = []
    for word in shlex.split(sim_template):
        if word == "{plusargs}":
            # The benches seed their own generators from this, so that every simulator draws
            # the same streams.
            words.append(f"+test_seed={test['seed']}")
            for arg in test["plusargs"]:
                # @name stands for a simulator option set kept with the simulator command
                # @name:module passes a module name to the set, abt_top by default
                if arg.startswith("@"):
                    name, _, module = arg[1:].partition(":")
                    if name not in sim_options:
                        raise SystemExit(f"{test['name']}: no simulator option set @{name}")
                    words.extend(option.format(top=test["top"], seed=test["seed"],
                                               module=module or "abt_top")
                                 for option in shlex.split(sim_options[name]))
                else:
                    words.append(arg)
        else:
            words.append(word.format(filelist=filelist, top=test["top"], seed=test["seed"],
                                     workdir=workdir))
    return words


def verdict(test, returncode, log):
    if returncode is None:
        return "timeout"
    if test["kind"] == "pytest":
        summary = PYTEST_SUMMARY.findall(log)
        if returncode != 0 or not summary:
            return f"exit {returncode}"
        if re.search(r"\b(failed|error|errors)\b", summary[-1]) or "passed" not in summary[-1]:
            return summary[-1]
        return None
    if returncode != 0:
        return f"exit {returncode}"
    if FAIL_LINE.search(log):
        return "bench reported TEST FAILED"
    if not PASS_LINE.search(log):
        return "no TEST PASSED line"
    return None


def read_times(path):
    """Seconds of each test in the times file of an earlier run, empty where there is none."""
    times = {}
    if Path(path).is_file():
        lines = [line for line in Path(path).read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
        for line in lines[1:]:
            name, seconds = line.split("\t")
            times[name] = float(seconds)
    return times


def make_root(dest, copied=()):
    """Folder that one simulation runs in: the tree by links, with a build/ of its own.

    Benches write generated vectors and model dumps to fixed paths under build/, so two runs
    that share build/ tear each other's files. Folders named in copied are real copies, and
    dv is a tree of real folders with linked files, because the transform bench starts its
    generator in dv/unit/xform and reaches build/ through ../../.., which must stay inside
    dest."""
    dest = Path(dest)
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for entry in sorted(ROOT.iterdir()):
        if entry.name in ("build", ".git"):
            continue
        if entry.name in copied:
            shutil.copytree(entry, dest / entry.name,
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif entry.name == "dv":
            shutil.copytree(entry, dest / entry.name, copy_function=os.symlink,
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            (dest / entry.name).symlink_to(entry)
    (dest / "build").mkdir()
    return dest


def drop_cache(workdir):
    """Remove a test's compiled simulation image: about 60 MB a test, never read again."""
    shutil.rmtree(Path(workdir) / "cache", ignore_errors=True)


def run_one(test, sim_template, out_dir, sim_options, timeout_scale):
    workdir = (out_dir / test["name"]).resolve()
    log_path = out_dir / f"{test['name']}.log"
    missing = []
    if test["kind"] == "sim":
        missing = [test["files"]] if not Path(test["files"]).is_file() else []
    elif not Path(test["path"]).exists():
        missing = [test["path"]]
    if missing:
        log_path.write_text(f"missing {' '.join(missing)}\n")
        return test, f"missing {' '.join(missing)}", 0.0

    # Python tests write nothing under build/ and run in the tree itself.
    if test["kind"] == "sim":
        make_root(workdir)
        cwd = workdir
    else:
        workdir.mkdir(parents=True, exist_ok=True)
        cwd = ROOT
    command = command_for(test, sim_template, workdir, sim_options)
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ cd {cwd} && " + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            returncode = process.wait(timeout=test["timeout"] * timeout_scale)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            returncode = None
    elapsed = time.monotonic() - start
    drop_cache(workdir)
    return test, verdict(test, returncode, log_path.read_text(errors="replace")), elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--sim", required=True, help="simulator command template")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", nargs="*", help="names of the tests to run")
    parser.add_argument("--sim-option", action="append", default=[], metavar="NAME=OPTIONS",
                        help="simulator options that a test list entry names as @NAME")
    parser.add_argument("--timeout-scale", type=float, default=1.0,
                        help="factor on the timeout column of the list")
    parser.add_argument("--times", help="seconds of each test in an earlier run, which order "
                                        "the tests where this folder has none of its own")
    parser.add_argument("--list-order", action="store_true",
                        help="start the tests in the order of the list")
    args = parser.parse_args()

    tests = parse_list(args.list)
    sim_options = dict(item.split("=", 1) for item in args.sim_option)
    if args.only:
        unknown = set(args.only) - {test["name"] for test in tests}
        if unknown:
            raise SystemExit(f"unknown tests: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in args.only]
    known = known_issues(args.known)
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)

    # Tests start longest first, by the times of the last run in this folder, else by those of
    # the committed file, so that a long test does not run alone at the end. The coverage run
    # orders its tests by these times as well.
    times = read_times(out_dir / "times.tsv")
    order = dict(read_times(args.times) if args.times else {}, **times)
    if not args.list_order:
        tests.sort(key=lambda test: -order.get(test["name"], test["timeout"]))
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, args.sim, out_dir, sim_options,
                               args.timeout_scale) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, reason, elapsed = future.result()
            times[test["name"]] = elapsed
            if reason is None:
                passed += 1
                print(f"PASS  {test['name']}  ({elapsed:.1f} s)", flush=True)
            elif test["name"] in known:
                known_failed += 1
                print(f"FAIL  {test['name']}  {reason} (known issue)", flush=True)
            else:
                failed += 1
                print(f"FAIL  {test['name']}  {reason}  log {out_dir / (test['name'] + '.log')}",
                      flush=True)

    if known_failed:
        print(f"{known_failed} failing test(s) are listed as known issues")
    # Written whole and then renamed, because a coverage run beside this one may read it.
    (out_dir / "times.tmp").write_text("name\tseconds\n" + "".join(
        f"{name}\t{seconds:.1f}\n" for name, seconds in sorted(times.items())))
    (out_dir / "times.tmp").replace(out_dir / "times.tsv")
    summary = f"{passed} passed, {failed + known_failed} failed"
    (out_dir / "summary.txt").write_text(summary + "\n")
    print(summary)
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
