#!/usr/bin/env python3
# ============================================================================
# draw.py : draws one-line RTL faults into the mutant table
# ============================================================================
"""Draws RTL lines with shuf and gives each a fault from a fixed list.

Half of the lines come from control logic (inside always_ff and always_comb:
state and next-state assignments and their conditions), half from the rest
(continuous assignments and functions). Only lines that synthesis reads are
drawn: code under a guard that SYNTHESIS turns off, and assertions,
assumptions, covers, properties and sequences, are left out. --units and
--files narrow the draw to units or to files. Rows are appended to the
table, and lines already in it are never drawn again.

    python3 dv/mutants/draw.py --count 30 --seed 1
    python3 dv/mutants/draw.py --count 8 --seed 2 --files 'rtl/hn_prp_engine_sgl.sv,rtl/hn_prp_engine_desc.sv'

The rows of the table came from the draws below, each run with the script
and the RTL of its commit. M041 was written by hand. The seed of M031 was
not recorded, and --seed 70 draws the same row.

    M001-M030  --count 30 --seed 1220
    M031       --count 1
    M032-M040  --count 9 --seed 41
    M042-M053  --count 12 --seed 22
               --units hn_prp_engine,hn_data_mover,hn_cmd_tracker,hn_sq_fetch
    M054-M061  --count 8 --seed 54 --files 'rtl/hn_prp_engine_walk.sv,rtl/hn_prp_engine_sgl.sv,rtl/hn_prp_engine_seg.sv,rtl/hn_prp_engine_desc.sv'
    M062-M067  --count 6 --seed 62 --files 'rtl/hn_msix.sv,rtl/hn_resource_mgr_pool.sv'
"""

import argparse
import fnmatch
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

EXCLUDED = {"hn_pkg.sv", "hn_ram_sp.sv", "hn_ram_1r1w.sv", "hn_clock_gate.sv", "hn_nvme_fe.sv"}

COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "status"]

HEADER = """\
# ============================================================================
# mutants.tsv : deliberate faults for measuring the tests
# ============================================================================
# Every row is a bug put in on purpose, one line of RTL each. A row is only
# ever applied to a copy of rtl/ in the build folder, to check that its test
# fails; the design itself never holds one. Columns are separated by tabs.
# Rows are only added by later draws. A row leaves the table only if it no
# longer builds or its line is gone. status is new, killed, survived,
# build-error, line-gone, or waived followed by the reason (waived: ...).
# A row marked "equivalent: proved by make formal (<file> <task>)" is a
# mutant that no test can kill, as the named proof of formal/ shows, and it
# is not run.
"""

# Fixed list of fault operators, tried in this order for applicability
OPERATORS = [
    ("eq_to_ne", re.compile(r"==(?!=)"), "!="),
    ("ne_to_eq", re.compile(r"!=(?!=)"), "=="),
    ("and_to_or", re.compile(r"&&"), "||"),
    ("or_to_and", re.compile(r"\|\|"), "&&"),
    ("bitand_to_bitor", re.compile(r"(?<=\s)&(?=\s)"), "|"),
    ("bitor_to_bitand", re.compile(r"(?<=\s)\|(?=\s)"), "&"),
    ("plus_to_minus", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("minus_to_plus", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("lt_to_ge", re.compile(r"(?<=\s)<(?=\s)"), ">="),
    ("ge_to_lt", re.compile(r"(?<=\s)>=(?=\s)"), "<"),
    ("gt_to_le", re.compile(r"(?<=\s)>(?=\s)"), "<="),
    ("one_to_zero", re.compile(r"1'b1"), "1'b0"),
    ("zero_to_one", re.compile(r"1'b0"), "1'b1"),
    ("drop_not", re.compile(r"!(?=[A-Za-z_(])"), ""),
]
INVERT_IF = re.compile(r"^(\s*(?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin\s*)$")
RESET_IF = re.compile(r"if\s*\(\s*!\s*rst_ni\s*\)")
NONBLOCKING = re.compile(r"^\s*[\w\[\]\.:+\-]+\s*<=\s*[^;]+;\s*$")
DIRECTIVE = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
CHECK_MACRO = re.compile(r"^\s*`HN_(ASSERT|ASSUME|COVER)\w*")
CHECK_STATEMENT = re.compile(r"\b(assert|assume|cover|restrict)\b")
CHECK_BLOCK = re.compile(r"^\s*(property|sequence)\b")
CHECK_BLOCK_END = re.compile(r"\bend(property|sequence)\b")
SYNTHESIS_DEFINES = {"SYNTHESIS"}
SKIP = re.compile(r"^\s*(//|`|\$|logic\b|localparam\b|parameter\b|input\b|output\b|typedef\b|"
                  r"import\b|module\b|endmodule\b|for\s*\(genvar|genvar\b|case\b|unique\b|default\s*:)")


def unit_names(rtl):
    """Modules that the top instantiates; submodule files belong to one of them."""
    top = rtl / "hn_nvme_fe.sv"
    text = top.read_text() if top.exists() else ""
    return sorted(set(re.findall(r"^\s*(hn_\w+)\s*(?:#\s*\(|u_)", text, re.M)), key=len, reverse=True)


def unit_of(stem, units):
    for unit in units:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def synthesized(lines):
    """One flag a line: False where synthesis never reads the line."""
    flags = []
    guards = []
    parens = 0
    in_macro = False
    in_statement = False
    in_block = False
    for text in lines:
        code = text.split("//")[0]
        directive = DIRECTIVE.match(code)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                taken = (name in SYNTHESIS_DEFINES) == (kind == "ifdef")
                guards.append([taken, taken])
            elif kind == "elsif" and guards:
                taken = not guards[-1][1] and name in SYNTHESIS_DEFINES
                guards[-1] = [taken, guards[-1][1] or taken]
            elif kind == "else" and guards:
                guards[-1] = [not guards[-1][1], True]
            elif kind == "endif" and guards:
                guards.pop()
            flags.append(False)
            continue
        if not all(taken for taken, _ in guards):
            flags.append(False)
            continue

        # Checks and their continuation lines
        if in_block:
            in_block = not CHECK_BLOCK_END.search(code)
            flags.append(False)
            continue
        if CHECK_BLOCK.match(code):
            in_block = not CHECK_BLOCK_END.search(code)
            flags.append(False)
            continue
        if not (in_macro or in_statement):
            in_macro = CHECK_MACRO.match(code) is not None
            in_statement = not in_macro and CHECK_STATEMENT.search(code) is not None
            parens = 0
        if in_macro or in_statement:
            parens += code.count("(") - code.count(")")
            if in_macro and parens <= 0:
                in_macro = False
            if in_statement and parens <= 0 and code.rstrip().endswith(";"):
                in_statement = False
            flags.append(False)
            continue
        flags.append(True)
    return flags


def candidates(path):
    """Yields (line number, text, kind, in reset branch) for lines of one file."""
    in_always = False
    depth = 0
    reset_depth = None
    lines = path.read_text().splitlines()
    for number, (text, kept) in enumerate(zip(lines, synthesized(lines)), start=1):
        if not kept:
            continue
        code = text.split("//")[0]
        starts_always = re.search(r"\balways_(ff|comb)\b", code) is not None
        if starts_always:
            in_always = True
            depth = 0
            reset_depth = None
        opened = len(re.findall(r"\bbegin\b", code))
        closed = len(re.findall(r"\bend\b", code))
        if reset_depth is not None and depth - closed < reset_depth:
            reset_depth = None
        in_reset = reset_depth is not None
        if in_always and RESET_IF.search(code):
            reset_depth = depth + opened - closed
        if in_always and not starts_always and code.strip() and not SKIP.match(code):
            yield number, text, "control", in_reset
        elif not in_always and code.strip() and not SKIP.match(code):
            if re.match(r"^\s*(assign\b|return\b|[\w\[\]]+\s*=)", code):
                yield number, text, "data", False
        depth += opened - closed
        if in_always and not starts_always and depth <= 0:
            in_always = False
        if starts_always and opened == 0:
            in_always = False


def faults(text, in_reset):
    """All one-line faults that apply to a line, as (operator, new text)."""
    found = []
    if RESET_IF.search(text):
        return found
    match = INVERT_IF.match(text)
    if match and not RESET_IF.search(text):
        found.append(("invert_condition", f"{match.group(1)}(!({match.group(2)})){match.group(3)}"))
    for name, pattern, replacement in OPERATORS:
        code = text.split("//")[0]
        if name in ("gt_to_le", "lt_to_ge") and NONBLOCKING.match(code):
            continue
        if pattern.search(code):
            found.append((name, pattern.sub(replacement, text, count=1)))
    if in_reset and NONBLOCKING.match(text):
        found.append(("drop_reset", ""))
    return [(name, new) for name, new in found if new != text]


def read_table(path):
    rows = []
    if path.exists():
        for raw in path.read_text().splitlines():
            if raw.startswith("#") or not raw.strip() or raw.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, raw.split("\t"))))
    return rows


def write_table(path, rows):
    with path.open("w") as out:
        out.write(HEADER)
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def shuffle(keys, count, seed, scratch):
    """Draws count keys with shuf, fed from a seeded byte stream."""
    if not keys or count == 0:
        return []
    listing = Path(scratch) / f"keys_{seed}.txt"
    listing.write_text("\n".join(keys) + "\n")
    source = Path(scratch) / f"source_{seed}.bin"
    source.write_bytes(random.Random(seed).randbytes(1 << 16))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                            check=True, capture_output=True, text=True)
    return result.stdout.split()


def test_for(unit, tests_path):
    stem = unit.removeprefix("hn_")
    if tests_path.exists():
        for raw in tests_path.read_text().splitlines():
            words = raw.split("#")[0].split()
            if words and words[0] == "known-fail":
                words = words[1:]
            if words and words[0] in (stem, f"{stem}_unit", f"unit_{stem}"):
                return words[0]
    return "-"


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--rtl", default="rtl", help="folder of the unit files")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", default="",
                        help="comma-separated units to draw from, every unit when blank")
    parser.add_argument("--files", default="",
                        help="comma-separated file patterns (rtl/NAME or NAME) to draw from, "
                             "every file when blank")
    args = parser.parse_args()
    wanted = {u for u in args.units.split(",") if u}
    patterns = [f for f in args.files.split(",") if f]

    rtl = Path(args.rtl)
    table = Path(args.table)
    rows = read_table(table)
    taken = {(r["file"], r["old"].strip()) for r in rows}

    units = unit_names(rtl)
    pools = {"control": {}, "data": {}}
    for path in sorted(rtl.glob("hn_*.sv")):
        if path.name in EXCLUDED or path.name.endswith("_pkg.sv"):
            continue
        relative = f"rtl/{path.name}"
        if wanted and unit_of(path.stem, units) not in wanted:
            continue
        if patterns and not any(fnmatch.fnmatch(relative, pattern) or
                                fnmatch.fnmatch(path.name, pattern) for pattern in patterns):
            continue
        for number, text, kind, in_reset in candidates(path):
            options = faults(text, in_reset)
            if options and (relative, text.strip()) not in taken:
                pools[kind][f"{relative}:{number}"] = (text, options, unit_of(path.stem, units))

    control_count = args.count // 2
    data_count = args.count - control_count
    if len(pools["control"]) < control_count or len(pools["data"]) < data_count:
        sys.exit(f"not enough lines: {len(pools['control'])} control and "
                 f"{len(pools['data'])} data lines for {control_count} and {data_count}")

    with tempfile.TemporaryDirectory() as scratch:
        drawn = [("control", k) for k in shuffle(sorted(pools["control"]), control_count,
                                                 args.seed, scratch)]
        drawn += [("data", k) for k in shuffle(sorted(pools["data"]), data_count,
                                               args.seed + 1, scratch)]

    next_id = 1 + max((int(r["id"].lstrip("M")) for r in rows), default=0)
    for kind, key in drawn:
        text, options, unit = pools[kind][key]
        operator, new = random.Random(f"{args.seed}:{key}").choice(options)
        file, line = key.rsplit(":", 1)
        rows.append({
            "id": f"M{next_id:03d}", "file": file, "line": line, "unit": unit, "kind": kind,
            "operator": operator, "old": text.strip(), "new": new.strip(),
            "test": test_for(unit, Path(args.tests)), "status": "new",
        })
        next_id += 1

    write_table(table, rows)
    print(f"{len(drawn)} rows added to {table} ({control_count} control, {data_count} data)")


if __name__ == "__main__":
    main()
