#!/usr/bin/env python3
# Mutant draw

import argparse
import fnmatch
import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
SOURCE = ROOT
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status")

# Units in draw order, each with the unit test target that builds its RTL
UNITS = {
    "ingest": "unit-detect",
    "detect": "unit-detect",
    "fit": "unit-fit-fit",
    "pstore": "unit-pstore",
    "search": "unit-search",
    "assign": "unit-assign",
    "tracks": "unit-tracks",
    "regs": "unit-regs-tb",
}

HEADER = """\
# Deliberate test bugs. Every row is a one-line fault that dv/mutants/run.py applies to a
# scratch copy of rtl/ before running the row's test. No row is ever applied to the repository.
# Rows leave the table only when they do not build or their line is gone, and a later draw
# only appends rows. Columns are tab separated.
"""

TOKEN = re.compile(r"""
    (?P<sized>\d+\s*'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ?]+)
  | (?P<unsized>'[01xzXZ])
  | (?P<number>\d[\d_]*)
  | (?P<ident>[A-Za-z_$][A-Za-z0-9_$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|\+\+|--|->|::|[-+*/%&|^~!<>=?:;,.()\[\]{}'#@])
  | (?P<space>\s+)
  | (?P<other>.)
""", re.VERBOSE)

SKIP_START = re.compile(
    r"^(module|endmodule|import|parameter|localparam|input|output|inout|typedef|function|"
    r"endfunction|task|endtask|genvar|for|`|\.|#|\$|always|initial|generate|endgenerate|end\b|"
    r"begin|default:\s*;|case|unique|priority|endcase)")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\b|^(unique\s+|priority\s+)?case\b")
CONTROL_NAME = re.compile(
    r"valid|ready|state|phase|busy|done|full|empty|count|cnt|first|last|start|finish|stop|"
    r"^run(_r|_nxt)?$|_run$|enable|_en$|_en_|we$|_we_|req|ack|grant|gnt|pend|stall|consume|store|open|close|"
    r"push|pop|ptr|sel|hit|late|idle|kind|skip|drop|round|turn|reprime|prime|is_|fire|take|"
    r"accept|go$|wait|clear|commit|error|irq|over|wrap|credit|level|head_write|tail|mode|"
    r"free|ok$|_ok|held|found|beat_r|flag|linked|abort|quiet|steps|drain|job_lane|orphan|"
    r"load|fill|known|hwm|index|matched",
    re.IGNORECASE)
LHS = re.compile(r"^(assign\s+)?([A-Za-z_][A-Za-z0-9_]*)(\s*\[[^\]]*\])*(\.[A-Za-z0-9_.]+)?\s*(<=|=)[^=]")
OPERAND_END = ("ident", "number", "sized", "unsized")


def tokenize(code):
    tokens = []
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        if kind != "space":
            tokens.append((kind, match.group(), match.start(), match.end()))
    return tokens


def is_binary(tokens, index):
    if index == 0:
        return False
    kind, text = tokens[index - 1][:2]
    return kind in OPERAND_END or text in (")", "]")


def bracket_depths(tokens):
    depth = 0
    depths = []
    for kind, text, _, _ in tokens:
        if text == "[":
            depth += 1
        depths.append(depth)
        if text == "]":
            depth = max(depth - 1, 0)
    return depths


def width_tokens(tokens):
    """Replication counts and cast widths, where a changed operator only resizes a value."""
    inside = [False] * len(tokens)
    for index, token in enumerate(tokens):
        if token[1] == "{":
            inner = next((j for j in range(index + 1, len(tokens))
                          if tokens[j][1] in ("{", ",", "}")), None)
            if inner is not None and tokens[inner][1] == "{":
                for j in range(index + 1, inner):
                    inside[j] = True
        if token[1] == "'" and index > 0 and tokens[index - 1][1] == ")":
            depth = 0
            for j in range(index - 1, -1, -1):
                depth += {")": 1, "(": -1}.get(tokens[j][1], 0)
                inside[j] = True
                if depth == 0:
                    break
    return inside


def number_plus_one(text):
    return str(int(text.replace("_", "")) + 1)


def sites(code):
    """Every place on one line where an operator of the fixed list applies."""
    tokens = tokenize(code)
    depths = bracket_depths(tokens)
    widths = width_tokens(tokens)
    found = []

    # Relational, logical and arithmetic swaps
    swaps = {"==": ("eq-ne", "!="), "!=": ("ne-eq", "=="), "<": ("lt-le", "<="),
             ">": ("gt-ge", ">="), ">=": ("ge-gt", ">"), "&&": ("and-or", "||"),
             "||": ("or-and", "&&")}
    for index, (kind, text, start, end) in enumerate(tokens):
        if kind != "op":
            continue
        if text in swaps:
            name, replacement = swaps[text]
            found.append((name, start, end, replacement))
        elif (text in ("+", "-", "&", "|") and is_binary(tokens, index) and depths[index] == 0
              and not widths[index]):
            name, replacement = {"+": ("add-sub", "-"), "-": ("sub-add", "+"),
                                 "&": ("band-bor", "|"), "|": ("bor-band", "&")}[text]
            found.append((name, start, end, replacement))
        elif text == "~":
            found.append(("not-drop", start, end, ""))
        elif text == "!":
            found.append(("lnot-drop", start, end, ""))

    # Constants and bit flips
    for index, (kind, text, start, end) in enumerate(tokens):
        if kind == "sized":
            width, _, value = text.partition("'")
            base = value.lstrip("sS")[0].lower()
            digits = value.lstrip("sS")[1:]
            if width.strip() == "1" and base == "b" and digits in ("0", "1"):
                found.append(("bit-flip", start, end, "1'b" + ("0" if digits == "1" else "1")))
            elif base == "d" and digits.replace("_", "").isdigit():
                found.append(("const-inc", start, end,
                              f"{width.strip()}'d{number_plus_one(digits)}"))
        elif kind == "number" and depths[index] == 0 and not widths[index]:
            following = tokens[index + 1][1] if index + 1 < len(tokens) else ""
            if following != "'":
                found.append(("const-inc", start, end, number_plus_one(text)))

    # Constant bit indices and part selects
    for index, (kind, text, start, _) in enumerate(tokens):
        if text != "[" or not is_binary(tokens, index):
            continue
        close = next((j for j in range(index + 1, len(tokens)) if tokens[j][1] == "]"), None)
        if close is None:
            continue
        inner = [token[1] for token in tokens[index + 1:close]]
        end = tokens[close][3]
        if len(inner) == 1 and inner[0].isdigit():
            value = int(inner[0])
            shifted = value + 1 if value == 0 else value - 1
            found.append(("index-shift", start, end, f"[{shifted}]"))
        elif len(inner) == 3 and inner[1] == ":" and inner[0].isdigit() and inner[2].isdigit():
            high, low = int(inner[0]), int(inner[2])
            step = 1 if low == 0 else -1
            found.append(("index-shift", start, end, f"[{high + step}:{low + step}]"))
    return found


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def classify(code, statement_lhs):
    if CONDITION.match(code):
        return "control"
    match = LHS.match(code)
    target = match.group(2) + (match.group(4) or "") if match else statement_lhs
    if target and CONTROL_NAME.search(target):
        return "control"
    if target is None and re.search(r"==|!=|&&|\|\|", code):
        return "control"
    return "datapath"


def candidates_of(path, unit):
    rows = []
    lines = path.read_text().splitlines()
    in_header = False
    in_assertions = 0
    in_declaration = False
    reset_depth = 0
    statement_lhs = None
    for number, line in enumerate(lines, 1):
        stripped = line.strip()

        # Skip port lists and the assertion block
        if stripped.startswith("module "):
            in_header = True
        if in_header:
            if stripped == ");":
                in_header = False
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = 1
            continue
        if in_assertions:
            if stripped.startswith("`if"):
                in_assertions += 1
            elif stripped.startswith("`endif"):
                in_assertions -= 1
            continue

        # Skip type and constant declarations and reset branches
        code = code_part(stripped)
        if not code:
            continue
        if re.match(r"(typedef|localparam|parameter)\b", code):
            in_declaration = True
        if in_declaration:
            in_declaration = not code.endswith(";")
            continue
        if reset_depth or ("rst_n" in code and CONDITION.match(code) and code.endswith("begin")):
            for word in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break
            continue

        # Keep statements and conditions that an operator can change
        match = LHS.match(code)
        if match:
            statement_lhs = match.group(2)
        if "rst_n" in code or "\t" in line or SKIP_START.match(code) and not CONDITION.match(code):
            if code.endswith(";"):
                statement_lhs = None
            continue
        if code.endswith(";") and not ("=" in code or "(" in code or match):
            continue
        found = sites(code)
        if found:
            rows.append((unit, str(path.relative_to(SOURCE)), number, classify(code, statement_lhs)))
        if code.endswith(";"):
            statement_lhs = None
    return rows


def drawable(path):
    first = path.read_text().split("\n", 1)[0].lower()
    return not path.name.endswith("_pkg.sv") and "generated" not in first


def all_candidates(patterns):
    """Candidate lines of every unit, or of the files that match the patterns."""
    rows = []
    if not patterns:
        for unit in UNITS:
            for path in sorted((SOURCE / "rtl" / unit).glob("*.sv")):
                if drawable(path):
                    rows.extend(candidates_of(path, unit))
        return rows
    for path in sorted((SOURCE / "rtl").rglob("*.sv")):
        name = str(path.relative_to(SOURCE))
        if drawable(path) and any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            rows.extend(candidates_of(path, path.parent.name))
    return rows


def changed_lines(revision, file):
    """Line numbers of the work tree's text that differ from the revision."""
    result = subprocess.run(["git", "diff", "--no-color", "-U0", revision, "--", file],
                            cwd=SOURCE, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"draw: git diff {revision} -- {file} failed: {result.stderr.strip()}")
    if not result.stdout:
        listed = subprocess.run(["git", "cat-file", "-e", f"{revision}:{file}"], cwd=SOURCE,
                                capture_output=True, check=False)
        if listed.returncode != 0:
            return None
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(first, first + count))
    return lines


def restrict(candidates, match, revision):
    """Keep the lines whose text matches and, with a revision, that changed since it."""
    kept = []
    changed = {}
    for unit, file, line, kind in candidates:
        text = (SOURCE / file).read_text().splitlines()[line - 1]
        if match and not re.search(match, text):
            continue
        if revision:
            if file not in changed:
                changed[file] = changed_lines(revision, file)
            # A file that the revision does not hold is new as a whole
            if changed[file] is not None and line not in changed[file]:
                continue
        kept.append((unit, file, line, kind))
    return kept


def random_source(seed, path):
    """Counter-mode SHA-256 over the seed name, so shuf draws the same order everywhere."""
    with open(path, "wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(candidates, seed, work):
    work.mkdir(parents=True, exist_ok=True)
    listing = work / f"candidates_{seed}.txt"
    source = work / f"random_source_{seed}.bin"
    listing.write_text("".join(f"{unit}\t{file}\t{line}\t{kind}\n"
                               for unit, file, line, kind in candidates))
    random_source(seed, source)
    result = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                            capture_output=True, text=True, check=True)
    order = []
    for text in result.stdout.splitlines():
        unit, file, line, kind = text.split("\t")
        order.append((unit, file, int(line), kind))
    return order


def pick(order, count, control, per_unit_class, taken):
    wanted = {"control": control, "datapath": count - control}
    chosen = []
    per_unit = {}
    for limit in (per_unit_class, per_unit_class + 1, count):
        for unit, file, line, kind in order:
            if (file, line) in taken or wanted[kind] == 0:
                continue
            if per_unit.get((unit, kind), 0) >= limit:
                continue
            chosen.append((unit, file, line, kind))
            taken.add((file, line))
            wanted[kind] -= 1
            per_unit[(unit, kind)] = per_unit.get((unit, kind), 0) + 1
        if not any(wanted.values()):
            break
    if any(wanted.values()):
        sys.exit(f"draw: only {len(chosen)} of {count} lines found")
    return chosen


def mutate(seed, file, line):
    text = (SOURCE / file).read_text().splitlines()[line - 1]
    old = text.strip()
    code = code_part(old)
    found = sites(code)
    generator = random.Random(f"{seed}/{file}/{line}")
    operator = generator.choice(sorted({site[0] for site in found}))
    start, end, replacement = generator.choice([site[1:] for site in found if site[0] == operator])
    return operator, old, code[:start] + replacement + code[end:] + old[len(code):]


def read_table():
    """Rows, seeds drawn so far and the ids each draw named, since a row can leave the table."""
    if not TABLE.exists():
        return [], [], []
    seeds = []
    drawn_ids = []
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("# draw "):
            seeds.append(text.split()[2])
            drawn_ids += [int(number) for number in re.findall(r"\bM(\d+)\b", text)]
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return seeds, rows, drawn_ids


def main():
    parser = argparse.ArgumentParser(description="draw one-line RTL mutants")
    parser.add_argument("--seed", required=True, help="named seed of this draw")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, default=15, help="control lines among them")
    parser.add_argument("--per-unit", type=int, default=2, help="lines per unit and class")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"),
                        help="folder for the candidate list and random source")
    parser.add_argument("--source", default=str(ROOT),
                        help="tree whose rtl/ is drawn from, the work tree by default")
    parser.add_argument("--files", nargs="+", default=[],
                        help="draw only from these files, shell patterns under rtl/")
    parser.add_argument("--match", default="",
                        help="draw only lines whose text matches this regular expression")
    parser.add_argument("--changed-since", default="",
                        help="draw only lines changed since this git revision")
    parser.add_argument("--test", default="",
                        help="test target of every row, needed for files outside the units")
    parser.add_argument("--list", action="store_true",
                        help="print the candidate lines and stop, drawing nothing")
    args = parser.parse_args()
    global SOURCE
    SOURCE = Path(args.source).resolve()

    # Read what earlier draws took
    seeds, rows, drawn_ids = read_table()
    if args.seed in seeds:
        sys.exit(f"draw: seed {args.seed} was drawn already")
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}

    # Collect and shuffle the candidate lines
    candidates = all_candidates(args.files)
    candidates = [row for row in candidates
                  if (row[1], (SOURCE / row[1]).read_text().splitlines()[row[2] - 1].strip())
                  not in taken]
    candidates = restrict(candidates, args.match, args.changed_since)
    order_of = {unit: index for index, unit in enumerate(UNITS)}
    units = sorted({row[0] for row in candidates}, key=lambda unit: (order_of.get(unit, 99), unit))
    missing = [unit for unit in units if unit not in UNITS and not args.test]
    if missing:
        sys.exit(f"draw: no test target for {' '.join(missing)}, name one with --test")
    print(f"draw: {len(candidates)} candidate lines in {len(units)} units, seed {args.seed}")
    for unit in units:
        control = sum(1 for row in candidates if row[0] == unit and row[3] == "control")
        datapath = sum(1 for row in candidates if row[0] == unit and row[3] == "datapath")
        print(f"draw: {unit:8s} {control:4d} control, {datapath:4d} datapath")
    if args.list:
        for unit, file, line, kind in candidates:
            text = (SOURCE / file).read_text().splitlines()[line - 1].strip()
            print(f"draw: {file}:{line} {kind:8s} {text}")
        return
    order = shuffle(candidates, args.seed, Path(args.work))

    # Take lines and pick a fault for each
    chosen = pick(order, args.count, args.control, args.per_unit, taken)
    chosen.sort(key=lambda row: (units.index(row[0]), row[1], row[2]))
    first = max([int(row["id"][1:]) for row in rows] + drawn_ids, default=0) + 1
    added = []
    for offset, (unit, file, line, kind) in enumerate(chosen):
        operator, old, new = mutate(args.seed, file, line)
        added.append({"id": f"M{first + offset:02d}", "unit": unit, "file": file,
                      "line": str(line), "class": kind, "operator": operator, "old": old,
                      "new": new, "test": args.test or UNITS[unit], "status": "drawn"})

    # Append to the table, naming the restriction so that the draw can be repeated
    limits = [f"files {' '.join(args.files)}" if args.files else "",
              f"lines matching '{args.match}'" if args.match else "",
              f"lines changed since {args.changed_since}" if args.changed_since else ""]
    limits = ", ".join(limit for limit in limits if limit)
    text = f"# draw {args.seed} added {added[0]['id']} to {added[-1]['id']}"
    text += f" from {limits}\n" if limits else "\n"
    if not TABLE.exists():
        text += "\t".join(COLUMNS) + "\n"
    text += "".join("\t".join(row[column] for column in COLUMNS) + "\n" for row in added)
    TABLE.write_text((TABLE.read_text() if TABLE.exists() else HEADER) + text)
    for row in added:
        print(f"draw: {row['id']} {row['unit']:7s} {row['class']:8s} {row['file']}:{row['line']} "
              f"{row['operator']}")
    print(f"draw: {len(added)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
