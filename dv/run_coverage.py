#!/usr/bin/env python3
"""Run the simulation tests of a test list under Verilator and report the RTL's coverage."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY_LINE = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", re.MULTILINE)
FIRST_ERROR = re.compile(r"^(?:\[\d+\] )?(%Error\b.*|ERROR\b.*|TEST FAILED.*)$", re.MULTILINE)
# A build only ends on this limit when its compiler hangs. The top-level bench builds in about
# 900 s on a quiet machine, but beside make test at a load of about 50 on 8 cores it had not
# finished after 1,800 s, so the limit is an hour.
BUILD_TIMEOUT = 3600
CENSUS = "census"


# COVERAGE DATA

def read_points(path):
    """Points of a coverage file as (fields, count), fields in file order."""
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        match = POINT_LINE.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                name, value = item.split("\x02", 1)
                fields[name] = value
        points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def identity(fields):
    return tuple(fields.get(name, "") for name in ("f", "l", "n", "t", "o", "bin"))


def normalize(points, zero=False):
    """One point per source location, whatever bench or instance path it was measured in.

    Verilator names each point after the first instance of its module, so the same line
    measured in two benches would otherwise stay two points after the merge."""
    merged = {}
    for fields, count in points:
        fields = dict(fields)
        module = fields.get("page", "").split("/", 1)[-1]
        if fields.get("t") in ("line", "branch"):
            fields["h"] = module
        elif fields.get("t") == "user":
            fields["h"] = f"{module}.{fields.get('o', '')}"
        key = identity(fields)
        if key in merged:
            merged[key] = (merged[key][0], merged[key][1] + (0 if zero else count))
        else:
            merged[key] = (fields, 0 if zero else count)
    return list(merged.values())


def unit_of(path, rtl_root, excluded):
    """Unit name of an RTL file (its folder under rtl/, or top), or None outside the RTL."""
    path = Path(os.path.normpath(path))
    try:
        relative = path.relative_to(rtl_root)
    except ValueError:
        return None
    if any(path.is_relative_to(folder) for folder in excluded):
        return None
    return relative.parts[0] if len(relative.parts) > 1 else "top"


# BUILD AND RUN

def run_logged(command, log_path, timeout, env=None, cwd=None):
    with open(log_path, "w") as log:
        log.write(f"$ cd {cwd} && " * (cwd is not None) + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True, env=env,
                                   cwd=cwd)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return None


class JobServer:
    """Job slots shared by the runner and every C++ build, in the form of GNU make's jobserver.

    The runner holds one slot for each build or test it runs. A build's make takes that slot
    as its own and reads further ones from the FIFO while they are free, so a large bench
    compiles on every core that no test or other build is using."""

    def __init__(self, path, slots):
        path.unlink(missing_ok=True)
        os.mkfifo(path)
        self.path = path
        self.read_fd = os.open(path, os.O_RDONLY | os.O_NONBLOCK)
        self.write_fd = os.open(path, os.O_WRONLY)
        os.write(self.write_fd, b"+" * slots)
        self.env = dict(os.environ, MAKEFLAGS=f"-j{slots} --jobserver-auth=fifo:{path.resolve()}")

    def take(self):
        try:
            return os.read(self.read_fd, 1) or None
        except BlockingIOError:
            return None

    def give(self, token):
        os.write(self.write_fd, token)

    def close(self):
        os.close(self.read_fd)
        os.close(self.write_fd)
        self.path.unlink(missing_ok=True)


def build(bench, options, out_dir, env):
    obj_dir = out_dir / "obj" / bench["name"]
    log_path = out_dir / "logs" / f"build_{bench['name']}.log"
    if not Path(bench["files"]).is_file():
        log_path.write_text(f"missing {bench['files']}\n")
        return bench, f"missing {bench['files']}", 0.0
    # No -j here: make then follows the jobserver named in MAKEFLAGS.
    command = (["verilator"] + options + bench["extra"]
               + ["-f", bench["files"], "--top-module", bench["top"],
                  "--Mdir", str(obj_dir), "-o", "sim", "--build"])
    start = time.monotonic()
    returncode = run_logged(command, log_path, BUILD_TIMEOUT, env)
    elapsed = time.monotonic() - start
    if returncode is None:
        return bench, "build timed out", elapsed
    if returncode != 0 or not (obj_dir / "sim").is_file():
        first = FIRST_ERROR.search(log_path.read_text(errors="replace"))
        detail = ", " + " ".join(first.group(1).split())[:160] if first else ""
        return bench, f"build failed (exit {returncode}){detail}", elapsed
    return bench, None, elapsed


def run_test(test, bench, out_dir, random_init, timeout_scale):
    out_dir = out_dir.resolve()
    data_path = out_dir / "data" / f"{test['name']}.raw.dat"
    log_path = out_dir / "logs" / f"{test['name']}.log"
    root = run_tests.make_root(out_dir / "work" / test["name"])
    command = [str(out_dir / "obj" / bench["name"] / "sim"), f"+verilator+seed+{test['seed']}",
               f"+verilator+coverage+file+{data_path}", f"+test_seed={test['seed']}"]
    for arg in test["plusargs"]:
        if arg.partition(":")[0] == "@random_init":
            # Verilator randomizes every variable without an initializer, not only the module's.
            command.extend(random_init)
        elif arg.startswith("@"):
            return test, f"no Verilator equivalent of {arg}", 0.0
        else:
            command.append(arg)
    start = time.monotonic()
    returncode = run_logged(command, log_path, test["timeout"] * timeout_scale, cwd=root)
    elapsed = time.monotonic() - start
    log = log_path.read_text(errors="replace")
    reason = run_tests.verdict(test, returncode, log)
    if reason is None and not data_path.is_file():
        reason = "no coverage data written"
    elif reason is not None:
        first = FIRST_ERROR.search(log)
        if first:
            reason += ", " + " ".join(first.group(1).split())[:160]
    return test, reason, elapsed


def run_census(bench, out_dir):
    """Run the census model for no time at all, only so that it writes every point."""
    data_path = out_dir / "data" / f"{CENSUS}.raw.dat"
    log_path = out_dir / "logs" / f"{CENSUS}.log"
    command = [str(out_dir / "obj" / bench["name"] / "sim"), f"+verilator+coverage+file+{data_path}"]
    returncode = run_logged(command, log_path, 600)
    reason = None if returncode == 0 and data_path.is_file() else f"exit {returncode}"
    return {"name": CENSUS}, reason, 0.0


# REPORT

def block_exclusions(rtl_root):
    """Every coverage pragma in the RTL, with the comment above it as its reason."""
    rows = []
    for path in sorted(rtl_root.rglob("*.sv*")):
        lines = path.read_text(errors="replace").splitlines()
        for number, line in enumerate(lines, 1):
            if "verilator coverage_off" not in line and "verilator coverage_block_off" not in line:
                continue
            reason = []
            for above in reversed(lines[max(0, number - 9):number - 1]):
                text = above.strip().rstrip("\\").strip()
                if not text.startswith("//"):
                    if reason:
                        break
                    continue
                reason.insert(0, text.lstrip("/").strip())
            rows.append([f"{path}:{number}", " ".join(reason) or "no comment above the pragma"])
    return rows


def percent(hit, total):
    return f"{100.0 * hit / total:.2f}" if total else "-"


def tally(points, rtl_root, excluded):
    """Hit and total line and branch points per unit and per file."""
    units = defaultdict(lambda: [0, 0, 0, 0])
    files = defaultdict(lambda: [0, 0, 0, 0])
    for fields, count in points:
        kind = fields.get("t")
        unit = unit_of(fields.get("f", ""), rtl_root, excluded)
        if unit is None or kind not in ("line", "branch"):
            continue
        column = 0 if kind == "line" else 2
        for table, key in ((units, unit), (files, os.path.normpath(fields["f"]))):
            table[key][column + 1] += 1
            table[key][column] += count > 0
    return units, files


def verilator_summary(data_path, annotate_dir, log_path):
    """Line and branch totals as verilator_coverage itself counts them."""
    shutil.rmtree(annotate_dir, ignore_errors=True)
    command = ["verilator_coverage", "--annotate", str(annotate_dir), str(data_path)]
    returncode = run_logged(command, log_path, 600)
    text = Path(log_path).read_text(errors="replace")
    totals = {kind: (int(hit), int(total)) for kind, hit, total in SUMMARY_LINE.findall(text)}
    if returncode != 0 or set(totals) != {"line", "branch"}:
        return None
    return totals


def time_report(times, wall, jobs):
    """Seconds spent per bench, the bench that finished last first."""
    benches = defaultdict(lambda: {"build": 0.0, "tests": 0, "test": 0.0, "longest": 0.0,
                                   "done": 0.0})
    for kind, _, bench, started, seconds in times:
        row = benches[bench]
        row["done"] = max(row["done"], started + seconds)
        if kind == "build":
            row["build"] = seconds
        else:
            row["tests"] += 1
            row["test"] += seconds
            row["longest"] = max(row["longest"], seconds)
    rows = [[name, f"{row['build']:.0f}", row["tests"], f"{row['test']:.0f}",
             f"{row['longest']:.0f}", f"{row['done']:.0f}"]
            for name, row in sorted(benches.items(), key=lambda item: -item[1]["done"])]
    building = sum(row["build"] for row in benches.values())
    testing = sum(row["test"] for row in benches.values())
    lines = [f"{wall:.0f} s of wall time on {jobs} slot(s), {building:.0f} s of builds and "
             f"{testing:.0f} s of tests in all, each build and test in times.tsv", ""]
    return lines + table(["bench", "build s", "tests", "tests s", "longest s", "done at s"], rows)


def table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)), rule]
    lines += ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)) for row in rows]
    return lines + [rule]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(),
                        help="slots shared by the tests and the compile jobs of the builds")
    parser.add_argument("--only", nargs="*", help="names of the tests to run")
    parser.add_argument("--times", action="append", default=[],
                        help="seconds of each test in the simulator, from its runner; a later "
                             "file overrides an earlier one")
    parser.add_argument("--verilator-options", required=True,
                        help="options of every bench build")
    parser.add_argument("--random-init", required=True,
                        help="run-time options that stand for @random_init")
    parser.add_argument("--census", nargs=2, metavar=("FILELIST", "TOP"),
                        help="design whose points all count, whether a bench reaches them or not")
    parser.add_argument("--census-options", default="",
                        help="extra options of the census build")
    parser.add_argument("--skip-known", action="store_true",
                        help="run no test that the known issues list, since only passing tests "
                             "count; their benches are still built")
    parser.add_argument("--shared-build", action="append", default=[], metavar="LIST=LISTS",
                        help="file list of one bench that runs the tests of the "
                             "comma-separated file lists")
    parser.add_argument("--timeout-scale", type=float, default=1.0,
                        help="factor on the timeout column of the list")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--exclude", action="append", default=[], metavar="FOLDER=REASON",
                        help="folder under the RTL whose files are not counted, and why")
    parser.add_argument("--minimum", type=float, required=True,
                        help="least line and branch coverage in percent")
    args = parser.parse_args()

    out_dir = Path(args.out)
    for folder in ("logs", "data", "work"):
        shutil.rmtree(out_dir / folder, ignore_errors=True)
        (out_dir / folder).mkdir(parents=True)
    (out_dir / "obj").mkdir(exist_ok=True)
    options = shlex.split(args.verilator_options)
    random_init = shlex.split(args.random_init)
    rtl_root = Path(os.path.normpath(args.rtl))
    exclusions = [item.partition("=") for item in args.exclude]
    if any(not reason.strip() for _, _, reason in exclusions):
        raise SystemExit("every --exclude needs a reason: FOLDER=REASON")
    excluded = [Path(os.path.normpath(folder)) for folder, _, _ in exclusions]

    # TESTS AND BENCHES
    tests = [test for test in run_tests.parse_list(args.list) if test["kind"] == "sim"]
    if args.only:
        unknown = set(args.only) - {test["name"] for test in tests}
        if unknown:
            raise SystemExit(f"unknown or non-simulation tests: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in args.only]
    shared = {}
    for item in args.shared_build:
        files, _, parts = item.partition("=")
        shared.update((os.path.normpath(part), files) for part in parts.split(","))
    benches = {}
    bench_of = {}
    for test in tests:
        files = shared.get(os.path.normpath(test["files"]), test["files"])
        name = Path(files).stem
        bench = benches.setdefault(name, {"name": name, "files": files,
                                          "top": test["top"], "extra": [], "tests": []})
        if (bench["files"], bench["top"]) != (files, test["top"]):
            raise SystemExit(f"{test['name']}: bench {name} is built with two tops")
        bench["tests"].append(test)
        bench_of[test["name"]] = name
    if args.census:
        benches[CENSUS] = {"name": CENSUS, "files": args.census[0], "top": args.census[1],
                           "extra": shlex.split(args.census_options), "tests": []}
    known = run_tests.known_issues(args.known)

    # BUILD, THEN RUN EACH BENCH'S TESTS AS SOON AS IT IS BUILT
    # Work is started longest first, a build weighing the sum of the timeouts of the tests it
    # will run, so the long top-level tests do not wait behind small builds. A test weighs its
    # time in the simulator where the simulator's runner recorded one, else its timeout. Many
    # top-level tests share one timeout, and started in list order a long one was left to run
    # alone at the end. The census runs no test and is needed only for the report, so it weighs
    # as a short test: after the builds and long tests, but not left alone at the end of the run.
    # In CI the simulator's run goes on beside this one, so its times are read again whenever a
    # build ends.
    simulator_times = {}

    def read_simulator_times():
        for path in args.times:
            simulator_times.update(run_tests.read_times(path))

    read_simulator_times()

    def weight(test):
        return simulator_times.get(test["name"], test["timeout"])

    build_failures = {}
    results = {}
    times = []  # (kind, name, bench, start, seconds), offsets from the start of the run

    def runs(test):
        return not (args.skip_known and test["name"] in known)

    ready = [(sum(test["timeout"] for test in bench["tests"] if runs(test)), "build", bench)
             for bench in benches.values()]
    ready = [(min((test["timeout"] for test in tests), default=0) if item[2]["name"] == CENSUS
              else item[0],
              item[1], item[2]) for item in ready]
    running = {}
    slots = JobServer(out_dir / "jobserver", max(1, args.jobs))
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        while ready or running:
            ready.sort(key=lambda item: -item[0])
            while ready:
                token = slots.take()
                if token is None:
                    break
                _, kind, item = ready.pop(0)
                if kind == "build":
                    future = pool.submit(build, item, options, out_dir, slots.env)
                elif kind == "census":
                    future = pool.submit(run_census, item, out_dir)
                else:
                    future = pool.submit(run_test, item[0], item[1], out_dir, random_init,
                                         args.timeout_scale)
                running[future] = (kind, token, time.monotonic() - start)
            if ready and not running:
                # A make killed at its timeout keeps the slots it held, so add one back.
                slots.give(b"+")
                continue
            # While work waits, look for a slot that a build's make has given back.
            done, _ = concurrent.futures.wait(
                running, timeout=0.2 if ready else None,
                return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, token, started = running.pop(future)
                slots.give(token)
                if kind == "build":
                    bench, reason, elapsed = future.result()
                    times.append(("build", bench["name"], bench["name"], started, elapsed))
                    if reason:
                        build_failures[bench["name"]] = reason
                        print(f"FAIL  build {bench['name']}  {reason}  log "
                              f"{out_dir / 'logs' / ('build_' + bench['name'] + '.log')}", flush=True)
                        continue
                    print(f"BUILT {bench['name']}  ({elapsed:.1f} s)", flush=True)
                    read_simulator_times()
                    if bench["name"] == CENSUS:
                        ready.append((BUILD_TIMEOUT, "census", bench))
                    ready += [(weight(test), "test", (test, bench)) for test in bench["tests"]
                              if runs(test)]
                    continue
                test, reason, elapsed = future.result()
                results[test["name"]] = reason
                if kind == "test":
                    times.append(("test", test["name"], bench_of[test["name"]], started,
                                  elapsed))
                if reason is None:
                    print(f"PASS  {test['name']}  ({elapsed:.1f} s)", flush=True)
                else:
                    note = " (known issue)" if test["name"] in known else ""
                    print(f"FAIL  {test['name']}  ({elapsed:.1f} s)  {reason}{note}  log "
                          f"{out_dir / 'logs' / (test['name'] + '.log')}", flush=True)

    slots.close()
    elapsed_all = time.monotonic() - start
    with open(out_dir / "times.tsv", "w") as out:
        out.write("kind\tname\tbench\tstart\tseconds\n")
        for row in sorted(times, key=lambda row: row[3]):
            out.write("\t".join(str(round(v, 1)) if isinstance(v, float) else v for v in row)
                      + "\n")

    # NORMALIZE AND MERGE
    # Only passing tests count, because a failed test has not shown that what it reached works.
    sources = []
    if args.census and CENSUS not in build_failures and results.get(CENSUS) is None:
        census_raw = out_dir / "data" / f"{CENSUS}.raw.dat"
        write_points(out_dir / "data" / f"{CENSUS}.dat", normalize(read_points(census_raw), zero=True))
        sources.append(out_dir / "data" / f"{CENSUS}.dat")
    for test in tests:
        if results.get(test["name"], "not run") is None:
            raw = out_dir / "data" / f"{test['name']}.raw.dat"
            write_points(out_dir / "data" / f"{test['name']}.dat", normalize(read_points(raw)))
            sources.append(out_dir / "data" / f"{test['name']}.dat")
    merged_path = out_dir / "merged.dat"
    merged_path.unlink(missing_ok=True)
    if not sources:
        print("no coverage data to merge", file=sys.stderr)
        return 1
    command = ["verilator_coverage", "--write", str(merged_path)] + [str(s) for s in sources]
    if run_logged(command, out_dir / "logs" / "merge.log", 600) != 0:
        print(f"merging failed, log {out_dir / 'logs' / 'merge.log'}", file=sys.stderr)
        return 1
    points = normalize(read_points(merged_path))
    rtl_points = [(fields, count) for fields, count in points
                  if unit_of(fields.get("f", ""), rtl_root, excluded) is not None]
    write_points(out_dir / "rtl.dat", rtl_points)

    # FIGURES
    units, files = tally(rtl_points, rtl_root, excluded)
    total = [sum(row[i] for row in units.values()) for i in range(4)]
    checked = verilator_summary(out_dir / "rtl.dat", out_dir / "annotated",
                                out_dir / "logs" / "annotate.log")
    problems = []
    if checked is None:
        problems.append("verilator_coverage gave no line and branch summary of the RTL")
    elif checked != {"line": (total[0], total[1]), "branch": (total[2], total[3])}:
        problems.append(f"verilator_coverage counts {checked}, this report {total}")

    covers = sorted(((os.path.normpath(fields.get("f", "")), int(fields.get("l", 0)),
                      fields.get("o", "") + (f" {fields['bin']}" if "bin" in fields else ""), count)
                     for fields, count in points if fields.get("t") in ("user", "covergroup")
                     and not fields.get("f", "").startswith("/")))

    header = ["unit", "lines hit", "lines", "line %", "branches hit", "branches", "branch %"]
    rows = [[unit, row[0], row[1], percent(row[0], row[1]), row[2], row[3],
             percent(row[2], row[3])] for unit, row in sorted(units.items())]
    rows.append(["total", total[0], total[1], percent(total[0], total[1]),
                 total[2], total[3], percent(total[2], total[3])])
    report = ["Verilator line and branch points of the RTL", ""] + table(header, rows)
    report += ["", "Exclusions", ""]
    report += table(["excluded", "reason"],
                    [[folder, reason.strip()] for folder, _, reason in exclusions]
                    + block_exclusions(rtl_root))
    file_rows = [[path, row[0], row[1], percent(row[0], row[1]), row[2], row[3],
                  percent(row[2], row[3])] for path, row in sorted(files.items())]
    report += ["", "Per file", ""] + table(["file"] + header[1:], file_rows)
    report += ["", "Cover points", ""]
    report += table(["file", "line", "cover point", "hits"], [list(c) for c in covers]) \
        if covers else ["none in the merged data"]
    report += ["", "Tests", ""]
    test_rows = [[f"build {name}", reason] for name, reason in sorted(build_failures.items())]
    for test in tests:
        reason = results.get(test["name"], "not run")
        if args.skip_known and test["name"] in known:
            reason = "skipped"
        note = " (known issue)" if reason and test["name"] in known else ""
        test_rows.append([test["name"], (reason or "pass") + note])
    if args.census:
        test_rows.append([CENSUS, "ran" if results.get(CENSUS, "not run") is None
                          else results.get(CENSUS, "not run")])
    report += table(["test", "result"], test_rows)
    report += ["", "Times", ""] + time_report(times, elapsed_all, max(1, args.jobs))

    # VERDICT
    line_percent = 100.0 * total[0] / total[1] if total[1] else 0.0
    branch_percent = 100.0 * total[2] / total[3] if total[3] else 0.0
    if line_percent < args.minimum:
        problems.append(f"line coverage {line_percent:.2f}% is below {args.minimum:g}%")
    if branch_percent < args.minimum:
        problems.append(f"branch coverage {branch_percent:.2f}% is below {args.minimum:g}%")
    for name, reason in sorted(build_failures.items()):
        problems.append(f"bench {name} did not build: {reason}")
    for test in tests:
        reason = results.get(test["name"], "not run")
        if reason is not None and test["name"] not in known:
            problems.append(f"test {test['name']} failed under Verilator: {reason}")
    if args.census and results.get(CENSUS, "not run") is not None:
        problems.append(f"census of {args.census[1]} did not run: "
                        f"{build_failures.get(CENSUS) or results.get(CENSUS, 'not run')}")
    missed = [c for c in covers if c[3] == 0]
    for path, line, name, _ in missed:
        problems.append(f"cover point {name} ({path}:{line}) never hit")
    report += ["", "Verdict", ""] + ([f"- {problem}" for problem in problems] or ["pass"])

    (out_dir / "report.txt").write_text("\n".join(report) + "\n")
    summary = (f"line {line_percent:.2f}% ({total[0]}/{total[1]}), "
               f"branch {branch_percent:.2f}% ({total[2]}/{total[3]}), "
               f"{len(problems)} problem(s), builds and tests {elapsed_all:.0f} s "
               f"on {max(1, args.jobs)} slot(s), merge and report "
               f"{time.monotonic() - start - elapsed_all:.0f} s")
    (out_dir / "summary.txt").write_text(summary + "\n")
    print("\n".join(report))
    print(summary)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
