#!/usr/bin/env python3
"""Check with eqy that a surviving mutant is equivalent to the unchanged design."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# The clock-gate wrapper instantiates the ASAP7 cell when read for synthesis, and its port list
# stands in for the Liberty cell. The RAM wrappers instantiate the memory macros, which the
# reader needs even inside a black box, so their behavioural models are read as well.
CELL_MODELS = sorted((ROOT / "rtl" / "common" / "models").glob("*.sv"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
import run  # noqa: E402


def sources(file_list):
    """Include folders and source files of a file list, as absolute paths."""
    includes, files = [], []
    for raw in (ROOT / file_list).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if line.startswith("+incdir+"):
            includes.append(str(ROOT / line[len("+incdir+"):]))
        elif line:
            files.append(str(ROOT / line))
    return includes, files + [str(path) for path in CELL_MODELS]


def top_of(row):
    text = (ROOT / row["file"]).read_text()
    match = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE)
    return match.group(1) if match else f"abt_{row['unit']}"


def script(includes, files, top, blackboxes):
    words = ["read_slang", "-DSYNTHESIS"] + [f"-I{path}" for path in includes] + files
    words += [f"--blackboxed-module {name}" for name in blackboxes]
    # An array that the reader keeps as a memory is matched whole and lies in no partition, so
    # a fault in its writes would go unseen. Mapped to flip-flops, every word is proved.
    return f"{' '.join(words)} --top {top}\nprep -top {top}\nmemory_map\nopt_clean\nasync2sync\n"


def config(gold, gate, depth):
    """eqy job of two read scripts. The sat strategy of eqy starts the gate's registers from
    arbitrary values and the gold's from undefined ones, a pair of constraints that cannot both
    hold, so it proves every partition that holds a register. Each partition is therefore proved
    by k-induction in smtbmc."""
    return (f"[gold]\n{gold}\n[gate]\n{gate}\n"
            f"[strategy sby]\nuse sby\ndepth {depth}\nengine smtbmc yices\n")


def run_eqy(work, config_path, jobs, limit):
    """PASS, FAIL (exit N) or TIMEOUT, with the log written beside the job."""
    try:
        result = subprocess.run(["eqy", "-j", str(jobs), "-f", config_path.name], cwd=work,
                                timeout=limit, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    (work / "eqy.log").write_text(result.stdout)
    return "PASS" if result.returncode == 0 else f"FAIL (exit {result.returncode})"


def side_script(includes, files, top, blackboxes, side):
    """One side for the proof from reset: the black boxes become ports, so that both sides can
    share the outputs of each box and the miter compares its inputs."""
    # Every register is stepped on every cycle of the proof, so a gated clock is refused. An
    # expose without a selection would make every internal signal a port.
    boxes = "".join(f"expose -evert {top}/t:{name}\n" for name in blackboxes)
    return (script(includes, files, top, blackboxes)
            + f"flatten\nselect -assert-none {top}/t:abt_clk_gate\n{boxes}"
            f"hierarchy -top {top}\nrename {top} {side}\n"
            + "".join(f"delete ={name}\n" for name in blackboxes) + f"write_rtlil {side}.il\n")


def ports(rtlil):
    """Name, width and direction of every port of an RTLIL module."""
    found = []
    for line in rtlil.split("\nmodule ")[-1].splitlines():
        match = re.match(r"\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$", line)
        if match:
            found.append((match.group(3), int(match.group(1) or 1), match.group(2)))
    return found


def prove_from_reset(work, gold, gate, top, reset, limit):
    """Sequential equivalence from reset of the module and its black boxes' inputs, by PDR on a
    miter of the two sides. Each box output is one free input that both sides share, which
    covers whatever the box would return to two equal input histories."""
    for side, text in (("gold", gold), ("gate", gate)):
        (work / f"{side}.ys").write_text(text)
        result = subprocess.run(["yosys", "-q", "-l", f"{side}.log", f"{side}.ys"], cwd=work,
                                stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            return f"ERROR (reading {side}, log {work / (side + '.log')})"
    (work / "miter.ys").write_text("read_rtlil gold.il\nread_rtlil gate.il\n"
                                   "miter -equiv -flatten -make_assert gold gate miter\n"
                                   "hierarchy -top miter\nwrite_rtlil miter.il\n")
    if subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=work,
                      stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode != 0:
        return f"ERROR (miter, log {work / 'miter.log'})"
    inputs = [(name, width) for name, width, direction in ports((work / "gold.il").read_text())
              if direction == "input"]
    if reset not in {name for name, _ in inputs}:
        return f"ERROR (no reset input {reset} on {top})"
    declared = ",\n".join(f"    input logic [{width - 1}:0] \\{name} " for name, width in inputs)
    connected = ",\n".join(f"      .\\in_{name} (\\{name} )" for name, _ in inputs)
    (work / "wrap.sv").write_text(
        f"module wrap (\n{declared}\n);\n  miter u_miter (\n{connected},\n      .trigger()\n  );\n"
        f"  always @* if ($initstate) assume (!\\{reset} );\nendmodule\n")
    (work / "reset.sby").write_text(
        "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\nread_rtlil miter.il\n"
        "read_verilog -formal -sv wrap.sv\nprep -top wrap\n\n[files]\nmiter.il\nwrap.sv\n")
    try:
        result = subprocess.run(["sby", "-f", "reset.sby"], cwd=work, timeout=limit,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    (work / "eqy.log").write_text(result.stdout)
    return "PASS" if result.returncode == 0 else f"FAIL (exit {result.returncode})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of the mutant table")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.csv")
    parser.add_argument("--files", default="rtl/abt.f", help="file list of the design")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants" / "eqy")
    parser.add_argument("--depth", type=int, default=5)
    parser.add_argument("--limit", type=int, default=1200, help="seconds")
    parser.add_argument("--jobs", type=int, default=1, help="partitions proved at once")
    parser.add_argument("--blackbox", action="append", default=[], metavar="MODULE",
                        help="module to keep as the same black box on both sides; only for a "
                             "module whose source the row does not change")
    parser.add_argument("--from-reset", action="store_true",
                        help="prove the two sides equal from reset instead of partition by "
                             "partition from any state; refused for a module with clock gates")
    parser.add_argument("--reset", default="rst_ni", help="reset input, low at the start")
    args = parser.parse_args()

    rows = [row for row in run.read_csv(args.table) if row["id"] == args.id]
    if not rows:
        raise SystemExit(f"no row {args.id} in {args.table}")
    row = rows[0]
    work = (args.out / row["id"]).resolve()
    if work.exists():
        shutil.rmtree(work)
    mutated = work / "gate" / row["file"]
    mutated.parent.mkdir(parents=True)
    shutil.copy(ROOT / row["file"], mutated)
    if not run.apply(work / "gate", row):
        raise SystemExit(f"{row['id']}: line {row['line']} of {row['file']} no longer matches")

    includes, files = sources(args.files)
    gate_files = [str(mutated) if Path(path) == ROOT / row["file"] else path for path in files]
    top = top_of(row)
    config_path = work / f"{row['id']}.eqy"
    for name in args.blackbox:
        if re.search(rf"^\s*module\s+{name}\b", (ROOT / row["file"]).read_text(), re.MULTILINE):
            raise SystemExit(f"{row['id']}: {name} is defined in the mutated file")
    # The cell model of the clock gate is a port list, so a register behind it would have an
    # undriven clock and be swept away on both sides. As a black box its gated clock is the
    # same free signal on both sides, which keeps those registers in the proof.
    if not re.search(r"^\s*module\s+abt_clk_gate\b", (ROOT / row["file"]).read_text(), re.MULTILINE):
        args.blackbox = sorted(set(args.blackbox) | {"abt_clk_gate"})
    if args.from_reset:
        status = prove_from_reset(work, side_script(includes, files, top, args.blackbox, "gold"),
                                  side_script(includes, gate_files, top, args.blackbox, "gate"),
                                  top, args.reset, args.limit)
    else:
        config_path.write_text(config(script(includes, files, top, args.blackbox),
                                      script(includes, gate_files, top, args.blackbox),
                                      args.depth))
        status = run_eqy(work, config_path, args.jobs, args.limit)
    print(f"{status}  {row['id']}  {row['file']}:{row['line']}  {top}  log {work / 'eqy.log'}")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
