"""The draw of scripts/mutants.py: which RTL lines may carry a mutant, the faults of a line, and
the drawing of the share of newly landed units into dv/mutants.tsv."""

import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

from mutants import ROOT, TABLE, TOTAL, read_table, write_table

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
