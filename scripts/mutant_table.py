#!/usr/bin/env python3
# ============================================================================
# mutant_table.py
# Draw, follow and mark rows of the mutant table
# ============================================================================

import argparse
import glob
import hashlib
import os
import random
import re
import subprocess
import sys

import run_tests
from mutants import COLUMNS, TABLE, apply_change, copy_tree, locate, read_table

TOTAL     = 30
SEED_BASE = "cashel-mutants-draw-"
TEST_MAP  = "dv/mutants/tests.txt"
UNITS     = ["common", "regs", "qctx", "fetch", "cmd", "prp", "dma", "be", "cpl", "irq", "fw"]

# ----------------------------------------------------------------------------
# Operators and line classes
# ----------------------------------------------------------------------------
# Binary operators must have a space on each side, as Verible writes them
BINARY = r"(?<=[\w)\]}] )(%s)(?= )"
OPERATORS = [
    ("eq_ne",       BINARY % r"==|!=",         {"==": "!=", "!=": "=="}),
    ("lt_le",       BINARY % r"<=|>=|<|>",     {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    ("and_or",      BINARY % r"&|\|",          {"&": "|", "|": "&"}),
    ("land_lor",    BINARY % r"&&|\|\|",       {"&&": "||", "||": "&&"}),
    ("add_sub",     BINARY % r"\+|-",          {"+": "-", "-": "+"}),
    ("const_flip",  r"\b1'b[01]\b",            {"1'b0": "1'b1", "1'b1": "1'b0"}),
    ("index_off",   r"(?<=[a-z_]\[)\d+(?=\])", None),
]
OPERATOR_ORDER = [name for name, _, _ in OPERATORS] + ["cond_negate"]

CONTROL_NAME = re.compile(
    r"valid|ready|state|_st_|_st$|fsm|count|cnt|busy|pend|idle|full|empty|done|stop|"
    r"enable|_en$|_en_|ptr|head|tail|credit|phase|issue|push|pop|take|fire|hit|match|"
    r"grant|_req|_ack|last|first|wrap|init|_ce$|_we$|mask|armed|active|inflight|timer|"
    r"stall|hold|kill|abort|drop|wake|sel|go$|_go_|bypass|owner|left|remain|more|flag")
IF_LINE  = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\((.*)\)\s*(?:begin)?$")
ASSIGN   = re.compile(r"^\s*(?:assign\s+|(?:wire|reg)\b[^=]*?)?([a-z_]\w*)(\[[^\]]*\])?\s*(<=|=)\s*(.*;)$")
RESET_IF = re.compile(r"^\s*if\s*\(\s*!\s*\w*rst_n\w*\s*\)\s*begin")
VECTOR   = re.compile(r"^\s*(?:(?:input|output)\s+)?(?:wire|reg)\b(?:\s+signed)?\s*\[[^\]]*\]\s*(\w+)")
NAME     = re.compile(r"\b[a-z_]\w*")


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
def line_mutations(text, vectors):
    # Returns (class, [(operator, new text)]) for one stripped line, or None
    condition, assign = IF_LINE.match(text), ASSIGN.match(text)
    if condition and NAME.search(condition.group(1)):
        start, end = condition.span(1)
        line_class = "control"
    elif assign and not condition:
        start, end = assign.span(4)
        target, select = assign.group(1), assign.group(2)
        single = target not in vectors or (select and ":" not in select)
        line_class = "control" if single or CONTROL_NAME.search(target) else "data"
    else:
        return None

    # Selects and replication counts are masked, a change there alters widths
    masked = re.sub(r"\[[^\[\]]*\]", lambda match: "_" * len(match.group()), text)
    masked = re.sub(r"\{\s*(\([^{}]*?\)|[\w']+)\s*\{", lambda match: " " * len(match.group()), masked)

    # A constant default at the top of a combinational block is nearly always
    # overwritten below it, so flipping it gives an equivalent mutant
    constant = re.sub(r"\d*'[sS]?[bodhBODH][0-9a-fA-FxXzZ_]+", "", text[start:end])
    default = re.match(r"[a-z_]\w*\s*=\s", text) and not NAME.search(constant)
    found = []
    for name, pattern, swap in OPERATORS:
        for match in re.finditer(pattern, text if name == "index_off" else masked):
            if start <= match.start() < end and not (name == "const_flip" and default):
                value = match.group()
                new = swap[value] if swap else str(int(value) - 1 if int(value) else 1)
                found.append((name, text[:match.start()] + new + text[match.end():]))
    if condition:
        found.append(("cond_negate", text[:start] + "!(" + text[start:end] + ")" + text[end:]))
    return (line_class, found) if found else None


def candidates(path):
    # Reset branches, lines with a comment and lines with a tab are left out
    lines = open(path, encoding="utf-8").read().splitlines()
    vectors = {match.group(1) for match in map(VECTOR.match, lines) if match}
    found = {}
    reset_depth = 0
    for number, raw in enumerate(lines, 1):
        if reset_depth:
            reset_depth -= len(re.findall(r"\bend\b", raw))
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", raw))
                continue
            reset_depth = 0
        if RESET_IF.match(raw):
            reset_depth = 1
            continue
        result = "//" not in raw and "\t" not in raw and line_mutations(raw.strip(), vectors)
        if result:
            found["%s:%d" % (path, number)] = result
    return found


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def quotas(total, units):
    sizes = {unit: sum(1 for path in glob.glob("rtl/%s/*.v" % unit)
                       for line in open(path, encoding="utf-8") if line.split("//")[0].strip())
             for unit in units}
    left = total - len(units)
    if left < 0:
        sys.exit("ERROR %d rows cannot cover %d units, name fewer with --units" % (total, len(units)))
    exact = {unit: left * sizes[unit] / sum(sizes.values()) for unit in units}
    share = {unit: 1 + int(exact[unit]) for unit in units}
    for unit in sorted(units, key=lambda unit: (int(exact[unit]) - exact[unit], unit))[:total - sum(share.values())]:
        share[unit] += 1

    # Odd shares round up and down in turn, so control rows come to half
    control = {unit: share[unit] // 2 for unit in units}
    for unit in sorted(unit for unit in units if share[unit] % 2)[:max(0, total // 2 - sum(control.values()))]:
        control[unit] += 1
    return share, control


def lints(row, work):
    copy_tree(".", os.path.join(work, "lint"), ("rtl",), row)
    command = ["verilator", "--lint-only", "+incdir+rtl/include", "-f", "rtl/common/csh_common.f",
               "-f", "rtl/csh_macros_sim.f", "--top-module", os.path.basename(row["file"])[:-2]]
    if row["unit"] != "common":
        command += ["-f", "rtl/%s/csh_%s.f" % (row["unit"], row["unit"])]
    return subprocess.run(command, cwd=os.path.join(work, "lint"), capture_output=True).returncode == 0


def draw(args):
    rows, comments = read_table()
    if rows and not args.add:
        sys.exit("ERROR %s already holds %d rows, add more with --add N" % (TABLE, len(rows)))
    number = sum(1 for line in comments if line.startswith("# draw")) + 1
    seed = SEED_BASE + str(number)
    work = os.path.join(args.work, "draw")
    os.makedirs(work, exist_ok=True)

    # shuf reads its randomness from this file, so the draw can be repeated
    source = os.path.join(work, "random_source_%d" % number)
    with open(source, "wb") as handle:
        block = seed.encode()
        for _ in range(1 << 14):
            block = hashlib.sha256(block).digest()
            handle.write(block)

    units = args.units.split(",") if args.units else UNITS
    files = args.files.split(",") if args.files else None
    tests = [line.split() for line in run_tests.read_lines(TEST_MAP)]
    taken = {"%s:%s" % (row["file"], row["line"]) for row in rows}
    share, control = quotas(args.add or TOTAL, units)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    drawn = []
    for unit in units:
        paths = [path for path in sorted(glob.glob("rtl/%s/*.v" % unit)) if files is None or path in files]
        pool = {key: value for path in paths for key, value in candidates(path).items() if key not in taken}

        # A unit short of lines of one class takes the rest from the other
        count = {name: sum(1 for line_class, _ in pool.values() if line_class == name) for name in ("control", "data")}
        want = max(min(control[unit], count["control"]), share[unit] - count["data"])
        for line_class, want in (("control", want), ("data", share[unit] - want)):
            keys = "".join(key + "\n" for key in pool if pool[key][0] == line_class)
            order = subprocess.run(["shuf", "--random-source=" + source], input=keys, capture_output=True,
                                   text=True, check=True).stdout.split()
            got = 0
            for key in order:
                if got == want:
                    break
                path, line = key.split(":")
                chooser = random.Random("%s|%s" % (seed, key))
                found = pool[key][1]
                operator = chooser.choice(sorted({name for name, _ in found}, key=OPERATOR_ORDER.index))
                row = {"id": "m%02d" % next_id, "unit": unit, "file": path, "line": line, "class": line_class,
                       "operator": operator,
                       "old": open(path, encoding="utf-8").read().splitlines()[int(line) - 1].strip(),
                       "new": chooser.choice([text for name, text in found if name == operator]),
                       "test": next(test for pattern, test in tests if re.search(pattern, path)),
                       "status": "pending"}
                if not lints(row, work):
                    print("  %s %s does not build, next line" % (key, operator))
                    continue
                drawn.append(row)
                print("  %s %-7s %-40s %-7s %s" % (row["id"], unit, key, line_class, operator))
                next_id += 1
                got += 1
            if got < want:
                sys.exit("ERROR %s has %d %s lines that build, %d wanted" % (unit, got, line_class, want))

    limits = "".join(", %s %s" % pair for pair in (("units", args.units), ("files", args.files)) if pair[1])
    comments.append("# draw %d: %d rows, shuf --random-source from seed %s%s" % (number, len(drawn), seed, limits))
    write_table(rows + drawn, comments)
    print("%s: %d rows drawn, %d in all" % (TABLE, len(drawn), len(rows) + len(drawn)))


# ----------------------------------------------------------------------------
# Table upkeep
# ----------------------------------------------------------------------------
def write_table(rows, comments):
    lines = comments + ["\t".join(COLUMNS)] + ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def relines(args):
    rows, comments = read_table()
    kept = []
    for row in rows:
        number, found, _ = locate(row["file"], row)
        if number is None and not found and args.drop_gone:
            print("%s: line gone, row removed" % row["id"])
            continue
        if number is None:
            print("%s: old text %s" % (row["id"], "at lines %s" % found if found else "gone"))
        elif number != int(row["line"]):
            print("%s moved from line %s to %d" % (row["id"], row["line"], number))
            row["line"] = number
        kept.append(row)
    write_table(kept, comments)


def mark(args):
    rows, comments = read_table()
    for row in rows:
        row["status"] = args.status if row["id"] in args.ids else row["status"]
    write_table(rows, comments)


def main():
    parser = argparse.ArgumentParser(description="Draw, follow and mark rows of the mutant table")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("draw", help="draw new rows into the table")
    command.add_argument("--add", type=int, default=0, help="draw N more rows")
    command.add_argument("--units", help="comma list of units to draw from")
    command.add_argument("--files", help="comma list of files of those units to draw from")
    command.add_argument("--work", default="build/mutants", help="folder of the random source and lint copy")
    command = commands.add_parser("relines", help="follow rows whose line has moved")
    command.add_argument("--drop-gone", action="store_true", help="remove rows whose line is gone")
    command = commands.add_parser("mark", help="set the status of rows")
    command.add_argument("status", choices=["active", "pending"])
    command.add_argument("ids", nargs="+")

    args = parser.parse_args()
    return {"draw": draw, "relines": relines, "mark": mark}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
