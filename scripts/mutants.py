#!/usr/bin/env python3
"""Draw and run the RTL mutants of dv/mutants.tsv.

  mutants.py draw --seed N UNIT...   add the share of newly landed units to the table
  mutants.py run [--update] [-j N]   apply each mutant to a copy and run its unit test
  mutants.py prove [-j N] [ID...]    prove the rows marked equivalent again with eqy

The draw lives in scripts/mutant_draw.py.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
PROOF_SETTINGS = ROOT / "dv" / "mutants"
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "status", "reason"]
TOTAL = 30
COPIED = ["rtl", "dv", "scripts", "tools", "pnr", "Makefile"]
KILLED = ("fail (exit", "fail (no TEST PASSED")

HEADER = """\
# Deliberate one-line faults (mutants), made only to test the testbenches and never part of
# the design. Each row is applied to a copy of the repository in the build folder, never to
# rtl/ itself, and its unit test must then fail. Rows are only added by scripts/mutants.py
# draw, and a row leaves only when it does not build or its line is gone.
"""


def read_table():
    draws, rows = [], []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if re.match(r"# draw \d+:", line):
                draws.append(line)
            elif line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return draws, rows


def write_table(draws, rows, path=TABLE):
    lines = [HEADER.rstrip()] + draws + ["\t".join(COLUMNS)]
    lines += ["\t".join(row.get(c, "") for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def locate(row):
    """The line number of the row's old text: the line holding it nearest to where it was."""
    lines = (ROOT / row["file"]).read_text().splitlines()
    number = int(row["line"])
    matches = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
    return min(matches, key=lambda match: abs(match - number), default=None)


def mutate(row, number, path):
    """Put the row's new text in place of line number of the file at path, keeping its indent."""
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def run_one(row, build, timeout):
    """Run the row's unit test on a mutated copy: from X first, and from a random start only
    when that run did not already catch the mutant. A wall-clock time-out or a test that never
    ran is no kill; the testbench's cycle watchdog is one."""
    number = locate(row)
    if number is None:
        return "gone", number
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPIED:
        if (ROOT / name).is_dir():
            shutil.copytree(ROOT / name, copy / name)
        elif (ROOT / name).exists():
            shutil.copy2(ROOT / name, copy / name)
    mutate(row, number, copy / row["file"])

    unit = row["test"].removeprefix("test-")
    make = ["make", "-C", str(copy), "BUILD=build", f"TEST_TIMEOUT={timeout}"]
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    verdicts = []
    with open(build / f"{row['id']}.log", "w") as log:
        def make_goal(goal):
            return subprocess.run(make + [goal], stdout=log, stderr=subprocess.STDOUT, env=environment)

        # A mutant that does not build is never counted as caught
        if make_goal(f"sim-build-{unit}").returncode:
            return "no-build", number
        for name in (unit, f"{unit}.random"):
            make_goal(f"build/test/{name}.result")
            result = copy / "build" / "test" / f"{name}.result"
            verdicts.append(result.read_text().strip() if result.exists() else "none")
            if verdicts[-1].startswith(KILLED):
                break
    shutil.rmtree(copy)
    if verdicts[-1].startswith(KILLED):
        return "killed", number
    if any("time-out" in v for v in verdicts):
        return "time-out", number
    return ("survived" if verdicts == ["pass", "pass"] else "no-build"), number


def run(args):
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    draws, rows = read_table()
    if not rows:
        sys.exit(f"no mutants in {TABLE.relative_to(ROOT)}")
    pending = [r for r in rows if r["status"] not in ("equivalent", "waived")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip((r["id"] for r in pending),
                           pool.map(lambda r: run_one(r, build, args.timeout), pending)))
    kept = []
    for row in rows:
        status, number = results.get(row["id"], (row["status"], None))
        print(f"{row['id']} {status:10} {row['test']:18} {row['file']}:{number or row['line']}  {row['new']}")
        if status not in ("no-build", "gone"):
            kept.append(dict(row, status=status, line=str(number or row["line"])))
    passed = sum(r["status"] == "killed" for r in kept)
    excused = sum(r["status"] in ("equivalent", "waived") for r in kept)
    if args.update:
        write_table(draws, kept)
    write_table(draws, kept, build / "mutants.tsv")
    print(f"{excused} proved equivalent or waived, {len(rows) - len(kept)} left the table")
    print(f"{passed} passed, {len(rows) - passed - excused} failed")
    return 0 if passed + excused == len(rows) else 1


def proof_job(row, number, folder):
    """Write the eqy job of one row: the RTL as gold, the mutated copy as gate, the row's file's
    module as top, one partition per matched word, and any settings of dv/mutants/ID.eqy."""
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", folder / side)
    mutate(row, number, folder / "gate" / Path(row["file"]).name)
    top = Path(row["file"]).stem
    packages = sorted(p.name for p in (ROOT / "rtl").glob("*_pkg.sv"))
    packages.sort(key=lambda name: name != "mts_pkg.sv")
    job = []
    # slang refuses a select past the end of a vector, which the simulator reads as x, as the
    # language says, so a mutant that widens a select is read as it runs
    for side in ("gold", "gate"):
        sources = " ".join(f"{side}/{name}" for name in packages + [Path(row["file"]).name])
        job += [f"[{side}]", f"read_slang {sources} -y {side} --libext .sv -I {side} --top {top} "
                "-Wno-error=range-oob",
                f"prep -top {top}", "memory_map", ""]
    settings = PROOF_SETTINGS / f"{row['id']}.eqy"
    extra = settings.read_text() if settings.exists() else ""
    job += [extra.rstrip(), "", "[collect *]", "group * \\1", ""]
    # pdr, unlike SAT, closes the wide XOR trees of a CRC at once on the structurally hashed
    # miter, and needs no induction depth where unmatched state sits inside a partition
    if "[strategy" not in extra:
        job += ["[strategy pdr]", "use sby", "engine abc pdr", ""]
    (folder / "job.eqy").write_text("\n".join(job))


def prove_one(row, build, jobs):
    number = locate(row)
    if number is None:
        return "gone"
    folder = build / "prove" / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    proof_job(row, number, folder)
    log = build / f"{row['id']}.prove.log"
    with open(log, "w") as handle:
        finished = subprocess.run(["eqy", "-f", "-j", str(jobs), "job.eqy"], cwd=folder,
                                  stdout=handle, stderr=subprocess.STDOUT,
                                  env=dict(os.environ, TMPDIR="/tmp"))
    # Only a run that ends in PASS proves the row, whatever eqy's exit code
    if finished.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", log.read_text()):
        return "equivalent"
    return "not proved"


def prove(args):
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    _, rows = read_table()
    chosen = [r for r in rows if (r["id"] in args.ids if args.ids else r["status"] == "equivalent")]
    if not chosen:
        sys.exit("no rows to prove")
    failed = 0
    for row in chosen:
        status = prove_one(row, build, args.jobs)
        failed += status != "equivalent"
        print(f"{row['id']} {status:10} {row['file']}:{locate(row) or row['line']}  {row['new']}", flush=True)
    print(f"{len(chosen) - failed} proved, {failed} failed")
    return 1 if failed else 0


def draw(args):
    import mutant_draw
    return mutant_draw.draw(args)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--build", default="build/mutants", help="folder for copies and logs")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--seed", required=True)
    drawing.add_argument("--design-lines", type=int, default=0,
                         help="logic lines expected of the design while units are still missing "
                              "(default: the logic lines of rtl/ as counted now)")
    drawing.add_argument("--last", action="store_true", help="every unit has landed: draw the rest")
    drawing.add_argument("units", nargs="+")
    running = commands.add_parser("run")
    running.add_argument("--update", action="store_true", help="write the status back to the table")
    running.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                         help="mutants at once (default: the cores this process may use)")
    running.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per test")
    proving = commands.add_parser("prove")
    proving.add_argument("-j", "--jobs", type=int, default=3, help="eqy jobs")
    proving.add_argument("ids", nargs="*", help="rows to prove (default: every row marked equivalent)")
    args = parser.parse_args()
    sys.exit({"draw": draw, "run": run, "prove": prove}[args.command](args))


if __name__ == "__main__":
    main()
