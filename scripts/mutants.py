#!/usr/bin/env python3
"""Draw and run the RTL mutants of dv/mutants.tsv.

  mutants.py draw --seed N UNIT...   add the share of newly landed units to the table
  mutants.py run [--update] [-j N]   apply each mutant to a copy and run its unit test
  mutants.py prove [-j N] [ID...]    prove the rows marked equivalent again with eqy
"""

import argparse
import concurrent.futures
import hashlib
import os
import random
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

HEADER = """\
# Deliberate one-line faults (mutants), made only to test the testbenches and never part of
# the design. Each row is applied to a copy of the repository in the build folder, never to
# rtl/ itself, and its unit test must then fail. Rows are only added by scripts/mutants.py
# draw, and a row leaves only when it does not build or its line is gone.
"""

CONTROL_WORDS = set(
    "valid ready req ack en enable state next cnt count full empty ptr done busy idle start "
    "first last grant flush init wait issue fire hit sel select pending active stall "
    "open tick timer level used fill drop abort err error evt irq link accept "
    "refill phase slot turn mode up alive seen armed settle run go cycle toggle rd wr index left "
    "emit remaining cached owed fit".split()
)
DECLARATION = re.compile(
    r"^(module|endmodule|import|input|output|inout|parameter|localparam|logic|wire|reg|bit|"
    r"int|integer|genvar|typedef|struct|enum|function|endfunction|task|endtask|for|generate|"
    r"endgenerate|always_ff|always_comb|always_latch|always|initial|begin|end|endcase|"
    r"default|package|endpackage)\b"
)
TYPED_DECLARATION = re.compile(r"^(?!(assign|else|return|case|unique|priority)\b)\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,=]")
SKIP = re.compile(
    r"\b(assert|assume|cover|property|sequence)\b|\$(display|error|fatal|warning)|^if \(!\w*rst\w*\)"
)
TOKEN = re.compile(
    r"\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]\b|\d+|[A-Za-z_$][\w$]*|"
    r"===|!==|<<<|>>>|<=|>=|==|!=|&&|\|\||<<|>>|\+:|-:|::|\+\+|--|->|~&|~\||~\^|\S"
)
OPERAND_END = re.compile(r"^([\w$']|\)|\]|\})")


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def mutable_lines(path):
    """Yield (number, text) of the lines of one RTL file that may carry a mutant."""
    in_comment = False
    stack = []
    reset_depth = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = code_of(line).strip()

        # A datapath flop needs no reset, so a fault in its reset value has no function
        if reset_depth:
            for word in re.findall(r"\b(begin|end)\b", text):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break
            if reset_depth > 0 and fault_class(text) == "data":
                continue
        elif re.match(r"^if \(!\w*rst\w*\) begin$", text):
            reset_depth = 1
        if in_comment:
            in_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            in_comment = "*/" not in text
            continue
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\s*(\w*)", text)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                stack.append(kind == "ifndef" and name == "SYNTHESIS")
            elif kind == "endif" and stack:
                stack.pop()
            elif stack:
                stack[-1] = False
            continue
        if any(stack) or not text or text.startswith("`"):
            continue
        statement = re.sub(r"^(end\s+)?(else\s+)?", "", text)
        if DECLARATION.match(statement) or TYPED_DECLARATION.match(statement) or SKIP.search(text):
            continue
        if text.startswith((".", ")", "#", "(*")) or re.match(r"^\w+\s+(#\(|\w+\s*\()", text):
            continue
        if faults(text):
            yield number, text


def tokens(text):
    """Tokens with their start offset and parenthesis depth."""
    depth = 0
    result = []
    for match in TOKEN.finditer(text):
        token = match.group()
        if token in ")]}":
            depth -= 1
        result.append((token, match.start(), depth))
        if token in "([{" or token == "'{":
            depth += 1
    return result


def faults(text):
    """Every fault of the fixed operator list that applies to one line, as (operator, new)."""
    found = []
    items = tokens(text)
    assignment = next(
        (i for i, (t, _, d) in enumerate(items) if d == 0 and t in ("=", "<=")), len(items)
    )

    def replace(index, new):
        token, start, _ = items[index]
        return text[:start] + new + text[start + len(token):]

    def binary(index):
        return index > 0 and OPERAND_END.match(items[index - 1][0]) is not None

    def expression(index):
        return index > assignment or items[index][2] > 0

    condition = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\(", text)
    if condition:
        depth = 0
        for position in range(condition.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            if depth == 0:
                inner = text[condition.end():position]
                found.append(("invert condition", f"{condition.group(1)}(!({inner})){text[position + 1:]}"))
                break

    swaps = {"==": "!=", "!=": "==", "&&": "||", "||": "&&"}
    relations = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    constants = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    for index, (token, start, depth) in enumerate(items):
        if token in swaps:
            found.append((f"swap {token} and {swaps[token]}", replace(index, swaps[token])))
        elif token in relations and expression(index) and index != assignment:
            found.append((f"swap {token} and {relations[token]}", replace(index, relations[token])))
        elif token in ("&", "|") and binary(index):
            other = "|" if token == "&" else "&"
            found.append((f"swap {token} and {other}", replace(index, other)))
        elif token in ("+", "-") and binary(index) and expression(index):
            other = "-" if token == "+" else "+"
            found.append((f"swap {token} and {other}", replace(index, other)))
        elif token in constants:
            found.append(("flip constant", replace(index, constants[token])))
        elif token in ("!", "~") and not binary(index):
            found.append((f"drop {token}", replace(index, "")))
        elif token.isdigit() and expression(index) and text[start + len(token):][:1] != "'":
            found.append(("off by one", replace(index, str(int(token) + 1))))
        if token in ("&&", "||"):
            stops = {"||", ")", "]", "}", "?", ":", ";", ","} | ({"&&"} if token == "&&" else set())
            end = next(
                (s for t, s, d in items[index + 1:]
                 if t in stops and (d < depth if t in ")]}" else d == depth)),
                len(text),
            )
            rest = text[end:].lstrip()
            joiner = "" if rest[:1] in ("", ")", "]", "}", ";", ",") else " "
            found.append((f"drop a term of {token}", text[:start].rstrip() + joiner + rest))
    return [(name, new) for name, new in found if new != text]


def fault_class(text):
    if re.match(r"^(end\s+)?(else\s+)?(if|case)\b", text) or "?" in text:
        return "control"
    items = tokens(text)
    names = [t for t, _, d in items if d == 0 and re.match(r"[A-Za-z_]", t)]
    target = next((t for t in names if t not in ("assign", "else", "if")), "")
    assignment = next((i for i, (t, _, d) in enumerate(items) if d == 0 and t in ("=", "<=")), -1)
    conditions = {"&&", "||", "==", "!=", "<", "<=", ">", ">="}
    if any(t in conditions for t, _, _ in items[assignment + 1:]):
        return "control"
    parts = target.lower().split("_")
    return "control" if any(w == p or len(w) > 3 and w in p for w in CONTROL_WORDS for p in parts) else "data"


def logic_lines(path):
    count = 0
    skipping = False
    for line in path.read_text().splitlines():
        text = code_of(line).strip()
        if text.startswith("`ifndef SYNTHESIS"):
            skipping = True
        elif skipping and text.startswith("`endif"):
            skipping = False
        elif text and not skipping and not text.startswith(("/*", "*")):
            count += 1
    return count


def design_lines(root=ROOT):
    """Logic lines of the whole design: every RTL file, packages and tops included."""
    return sum(logic_lines(path) for path in sorted((root / "rtl").glob("*.sv")))


def unit_files():
    """RTL files of each unit: mts_UNIT and mts_UNIT_*, the modules in its dut file, then
    any file that no earlier unit owns, given to the smallest testbench that compiles it."""
    units = sorted(p.name for p in (ROOT / "dv" / "unit").iterdir() if p.is_dir())
    owner = {}
    for unit in sorted(units, key=len):
        for path in (ROOT / "rtl").glob(f"mts_{unit}*.sv"):
            if re.fullmatch(rf"mts_{unit}(_\w+)?\.sv", path.name) and not path.name.endswith("_pkg.sv"):
                owner[f"rtl/{path.name}"] = unit
    for unit in units:
        dut = ROOT / "dv" / "unit" / unit / "dut"
        for module in dut.read_text().split() if dut.exists() else []:
            owner.setdefault(f"rtl/{module}.sv", unit)
    listed = {}
    for unit in units:
        names = re.findall(r"rtl/(mts_\w+)\.sv\b", (ROOT / "dv" / "unit" / unit / "files.f").read_text())
        listed[unit] = [f"rtl/{n}.sv" for n in names if not n.endswith("_pkg")]
    for unit in sorted(units, key=lambda u: (len(listed[u]), u)):
        for name in listed[unit]:
            owner.setdefault(name, unit)
    files = {unit: [] for unit in units}
    for name, unit in sorted(owner.items()):
        files[unit].append(name)
    return files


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


def shuffle(pool, count, seed, build):
    """Pick count lines of the pool with shuf and a random source made from the seed."""
    if count <= 0 or not pool:
        return []
    source = build / f"random-{seed}.bin"
    blocks = (hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(1 << 15))
    source.write_bytes(b"".join(blocks))
    listing = build / f"pool-{seed}.txt"
    listing.write_text("".join(f"{f}:{n}\n" for f, n, _ in pool))
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
        check=True, capture_output=True, text=True,
    ).stdout.split()
    by_key = {f"{f}:{n}": (f, n, t) for f, n, t in pool}
    return [by_key[key] for key in picked]


def draw(args):
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    counted = design_lines()
    print(f"design: {counted} logic lines in rtl/")
    total_lines = args.design_lines or counted
    draws, rows = read_table()
    done = {u for line in draws for u in line.split("units:", 1)[1].split()}
    files = unit_files()
    new_units = [u for u in args.units if u not in done]
    for unit in new_units:
        if unit not in files:
            sys.exit(f"no unit {unit} in dv/unit")
        result = subprocess.run(["make", "-C", str(ROOT), f"BUILD={build}/draw", f"test-{unit}"])
        if result.returncode:
            sys.exit(f"unit {unit} does not pass its tests, so it has not landed")

    landed = sorted(done | set(new_units))
    landed_lines = sum(logic_lines(ROOT / f) for u in landed for f in files[u])
    share = TOTAL if args.last else min(TOTAL, round(TOTAL * landed_lines / total_lines))
    control = share // 2 - sum(r["class"] == "control" for r in rows)
    data = share - share // 2 - sum(r["class"] == "data" for r in rows)

    # Units landed without a unit test of their own leave the last rows to the tested units
    drawn_units = new_units or (args.units if args.last else [])
    taken = {(r["file"], r["old"]) for r in rows}
    pool = {"control": [], "data": []}
    for unit in drawn_units:
        for name in files[unit]:
            for number, text in mutable_lines(ROOT / name):
                if (name, text) not in taken:
                    pool[fault_class(text)].append((name, number, text))
    owner = {f: u for u, names in files.items() for f in names}
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for kind, count in (("control", control), ("data", data)):
        for name, number, text in shuffle(pool[kind], count, f"{args.seed}-{kind}", build):
            choice = random.Random(f"{args.seed}:{name}:{number}")
            operators = faults(text)
            operator = choice.choice(sorted({o for o, _ in operators}))
            new = choice.choice([n for o, n in operators if o == operator])
            rows.append(dict(id=f"m{next_id:02d}", file=name, line=str(number), **{"class": kind},
                             old=text, new=new, test=f"test-{owner[name]}", status="drawn", reason=""))
            next_id += 1
    draws.append(
        f"# draw {len(draws) + 1}: seed {args.seed}, {share} of {TOTAL} for {landed_lines} of "
        f"{total_lines} logic lines, units: {' '.join(drawn_units)}"
    )
    write_table(draws, rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def locate(row):
    """The line number of the row's old text: the line holding it nearest to where it was."""
    lines = (ROOT / row["file"]).read_text().splitlines()
    number = int(row["line"])
    matches = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
    return min(matches, key=lambda match: abs(match - number), default=None)


def run_one(row, build, timeout):
    number = locate(row)
    if number is None:
        return "gone", number
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name)
        elif source.exists():
            shutil.copy2(source, copy / name)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    unit = row["test"].removeprefix("test-")
    make = ["make", "-C", str(copy), "BUILD=build", f"TEST_TIMEOUT={timeout}"]
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(build / f"{row['id']}.log", "w") as log:
        for goal in (f"sim-build-{unit}", row["test"]):
            finished = subprocess.run(make + [goal], stdout=log, stderr=subprocess.STDOUT, env=environment)
            if goal.startswith("sim-build") and finished.returncode:
                return "no-build", number
    verdicts = []
    for name in (unit, f"{unit}.random"):
        result = copy / "build" / "test" / f"{name}.result"
        verdicts.append(result.read_text().strip() if result.exists() else "none")
    shutil.rmtree(copy)

    # A wall-clock time-out or a test that never ran is no kill; the cycle watchdog is one.
    if any(v.startswith(("fail (exit", "fail (no TEST PASSED")) for v in verdicts):
        return "killed", number
    if any("time-out" in v for v in verdicts):
        return "time-out", number
    if finished.returncode == 0 and all(v == "pass" for v in verdicts):
        return "survived", number
    return "no-build", number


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
        if status in ("no-build", "gone"):
            continue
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
    target = folder / "gate" / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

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
    with open(build / f"{row['id']}.prove.log", "w") as log:
        finished = subprocess.run(["eqy", "-f", "-j", str(jobs), "job.eqy"], cwd=folder,
                                  stdout=log, stderr=subprocess.STDOUT,
                                  env=dict(os.environ, TMPDIR="/tmp"))
    text = (build / f"{row['id']}.prove.log").read_text()
    # Only a run that ends in PASS proves the row, whatever eqy's exit code
    if finished.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", text):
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
    running.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    running.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per test")
    proving = commands.add_parser("prove")
    proving.add_argument("-j", "--jobs", type=int, default=3, help="eqy jobs")
    proving.add_argument("ids", nargs="*", help="rows to prove (default: every row marked equivalent)")
    args = parser.parse_args()
    sys.exit({"draw": draw, "run": run, "prove": prove}[args.command](args))


if __name__ == "__main__":
    main()
