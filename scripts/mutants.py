#!/usr/bin/env python3
# ============================================================================
# mutants.py
# Draw and run one-line RTL mutants
# ============================================================================

import argparse
import concurrent.futures
import glob
import hashlib
import json
import os
import random
import re
import shutil
import subprocess
import sys
import time

SCRIPT_DIR = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, SCRIPT_DIR)
import run_tests  # noqa: E402

TABLE    = "dv/mutants/mutants.tsv"
WAIVERS  = "dv/mutants/waivers.txt"
WORK     = "build/mutants"
COLUMNS  = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
TOTAL    = 30
MAX_WAIVED = 2
SEED_BASE = "cashel-mutants-draw-"

UNITS = ["common", "regs", "qctx", "fetch", "cmd", "prp", "dma", "be", "cpl", "irq", "fw"]

OPERATORS = [
    "eq_ne",
    "lt_le",
    "and_or",
    "land_lor",
    "add_sub",
    "const_flip",
    "index_off",
    "cond_negate",
    "reset_rhs",
]

# ----------------------------------------------------------------------------
# Catching test for each RTL file
# ----------------------------------------------------------------------------
# First match wins. Top-level names come from dv/tests/top_tests.txt.
TEST_MAP = [
    (r"rtl/common/csh_fifo\.v$",          "common_fifo_d3"),
    (r"rtl/common/csh_skid\.v$",          "common_skid"),
    (r"rtl/common/csh_rr_arb\.v$",        "common_rr_arb_5"),
    (r"rtl/common/csh_ffs\.v$",           "dma_rd_random"),
    (r"rtl/common/csh_ram_sp",            "common_ram_sp_600x70"),
    (r"rtl/common/csh_ram_1r1w",          "common_ram_1r1w_32x224"),
    (r"rtl/regs/csh_regs_ctrl\.v$",       "regs_shutdown"),
    (r"rtl/regs/",                        "regs_doorbell"),
    (r"rtl/qctx/",                        "qctx_prims"),
    (r"rtl/fetch/",                       "read_many"),
    (r"rtl/cmd/csh_cmd_freelist\.v$",     "cmd_small"),
    (r"rtl/cmd/",                         "cmd_traffic"),
    (r"rtl/prp/",                         "prp_random"),
    (r"rtl/dma/csh_dma_rd",               "dma_rd_random"),
    (r"rtl/dma/csh_dma_wr",               "dma_wr_misc"),
    (r"rtl/dma/",                         "read_many"),
    (r"rtl/be/",                          "be_random"),
    (r"rtl/cpl/",                         "cpl_random"),
    (r"rtl/irq/",                         "irq_random"),
    (r"rtl/fw/csh_fw_(apb|cfg)\.v$",      "fw_regs"),
    (r"rtl/fw/csh_fw_evt\.v$",            "fw_events"),
    (r"rtl/fw/csh_fw_qop\.v$",            "fw_qop"),
    (r"rtl/fw/csh_fw_xfer\.v$",           "fw_xfer"),
    (r"rtl/fw/csh_fw_abort\.v$",          "fw_abort"),
    (r"rtl/fw/",                          "fw_mbox"),
]

# Destinations named like these hold control state, everything else is data
CONTROL_NAME = re.compile(
    r"valid|ready|state|_st_|_st$|fsm|count|cnt|busy|pend|idle|full|empty|done|stop|"
    r"enable|_en$|_en_|ptr|head|tail|credit|phase|issue|push|pop|take|fire|hit|match|"
    r"grant|_req|_ack|last|first|wrap|init|_ce$|_we$|mask|armed|active|inflight|timer|"
    r"stall|hold|kill|abort|drop|wake|sel|go$|_go_|bypass|owner|left|remain|more|flag")

SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|parameter|localparam|module|endmodule|generate|endgenerate|"
    r"genvar|integer|function|endfunction|case|casez|endcase|for|`|\.|\)|//|"
    r"csh_\w+\s*(#|u_)|default\s*:\s*$|begin\s*$|end\s*$)")
DECL = re.compile(r"^\s*(wire|reg)\b(\s+signed)?(\s*\[[^\]]*\])?\s*(\w+)\s*(\[[^\]]*\])?\s*(=\s*(.*))?$")
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?)([A-Za-z_]\w*)((?:\s*\[[^\]]*\])*)\s*(<=|=)\s*(.*)$")
CASE_ITEM = re.compile(r"^(\s*[A-Z_0-9][\w ,']*:\s*)(.*)$")
IF_LINE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")
KEYWORDS = {"if", "else", "case", "casez", "for", "while", "end", "begin", "assign", "default",
            "wire", "reg", "always", "initial"}
RESET_IF = re.compile(r"^\s*if\s*\(\s*!\s*\w*rst_n\w*\s*\)\s*begin")


def fail(message):
    print("ERROR %s" % message, flush=True)
    sys.exit(1)


def read_text_lines(path):
    with open(path, encoding="utf-8") as handle:
        return handle.read().split("\n")


def strip_comment(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


def unit_files(unit):
    return sorted(glob.glob(os.path.join("rtl", unit, "*.v")))


def test_for(path):
    for pattern, test in TEST_MAP:
        if re.search(pattern, path):
            return test
    return ""


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def read_table(path=TABLE):
    rows = []
    comments = []
    if not os.path.exists(path):
        return rows, comments
    for raw in read_text_lines(path):
        if not raw.strip():
            continue
        if raw.startswith("#"):
            comments.append(raw)
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            fail("%s: row has %d fields, expected %d: %s" % (path, len(fields), len(COLUMNS), raw))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows, comments


def write_table(rows, comments, path=TABLE):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", encoding="utf-8") as handle:
        for comment in comments:
            handle.write(comment + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def read_waivers(path=WAIVERS):
    waivers = {}
    if os.path.exists(path):
        for line in run_tests.read_lines(path):
            parts = line.split(None, 1)
            waivers[parts[0]] = parts[1] if len(parts) > 1 else ""
    for mutant, reason in waivers.items():
        if not reason:
            fail("%s: waiver of %s has no reason" % (path, mutant))
    if len(waivers) > MAX_WAIVED:
        fail("%s: %d waivers, at most %d are allowed" % (path, len(waivers), MAX_WAIVED))
    return waivers


# ----------------------------------------------------------------------------
# Line analysis
# ----------------------------------------------------------------------------
def reset_values(lines):
    # Register name to the value its reset branch assigns
    values = {}
    in_reset = False
    depth = 0
    for raw in lines:
        text = strip_comment(raw)
        if not in_reset:
            if RESET_IF.match(text):
                in_reset = True
                depth = 1
            continue
        depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        match = re.match(r"^\s*([A-Za-z_]\w*)\s*<=\s*(.*?);\s*$", text)
        if match:
            values[match.group(1)] = match.group(2).strip()
        if depth <= 0:
            in_reset = False
    return values


def reset_lines(lines):
    inside = set()
    in_reset = False
    depth = 0
    for number, raw in enumerate(lines, 1):
        text = strip_comment(raw)
        if not in_reset:
            if RESET_IF.match(text):
                in_reset = True
                depth = 1
                inside.add(number)
            continue
        inside.add(number)
        depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        if depth <= 0:
            in_reset = False
    return inside


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def split_line(text):
    # Returns (kind, destination, region start, region end) or None
    if SKIP_LINE.match(text) or not text.strip():
        return None
    match = IF_LINE.match(text)
    if match:
        open_at = match.end() - 1
        close_at = matching_paren(text, open_at)
        if close_at < 0:
            return ("if_open", "", open_at + 1, len(text))
        return ("if", "", open_at + 1, close_at)
    match = DECL.match(text)
    if match:
        if match.group(6) is None:
            return None
        return ("assign", match.group(4), match.start(7), len(text))
    body_at = 0
    match = CASE_ITEM.match(text)
    if match and ASSIGN.match(match.group(2)):
        body_at = match.start(2)
    match = ASSIGN.match(text[body_at:])
    if match and match.group(2) not in KEYWORDS:
        # A single-bit select of a vector is a bit of its own
        target = match.group(2)
        if match.group(3).strip() and ":" not in match.group(3):
            target += "[bit]"
        return ("assign", target, body_at + match.start(5), len(text))
    if re.search(r"\b(always|initial|else|begin|end)\b", text):
        return None
    return ("cont", "", 0, len(text))


def statement_target(lines, number):
    # Destination of the statement that a continuation line belongs to
    for back in range(number - 2, max(-1, number - 12), -1):
        text = strip_comment(lines[back]).rstrip()
        if text.endswith(";") or re.search(r"\b(begin|end)$", text):
            return None
        parsed = split_line(text)
        if parsed and parsed[0] == "assign":
            return parsed[1]
        if parsed and parsed[0] in ("if", "if_open"):
            return ""
    return None


def masked_region(text, start, end):
    # Positions where an operator may be mutated: outside selects and
    # replication counts, because those change widths rather than logic
    allowed = [start <= index < end for index in range(len(text))]
    depth = 0
    for index, char in enumerate(text):
        if char == "[":
            depth += 1
        if depth > 0:
            allowed[index] = False
        if char == "]":
            depth = max(0, depth - 1)
    for match in re.finditer(r"\{\s*(\([^{}]*?\)|[\w']+)\s*\{", text):
        for index in range(match.start(), match.end()):
            allowed[index] = False
    for match in re.finditer(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_]+|'[01xXzZ]", text):
        for index in range(match.start(), match.end()):
            allowed[index] = False
    return allowed


def is_binary(text, index):
    before = text[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def occurrences(text, start, end, lines, number, resets, in_reset):
    # Every (operator, start, end, replacement) that applies to the line
    found = []
    allowed = masked_region(text, start, end)

    def ok(span_start, span_end):
        return all(allowed[index] for index in range(span_start, span_end))

    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", text):
        if ok(match.start(), match.end()):
            found.append(("eq_ne", match.start(), match.end(),
                          "!=" if match.group(1) == "==" else "=="))
    for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", text):
        if ok(match.start(), match.end()) and is_binary(text, match.start()):
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
            found.append(("lt_le", match.start(), match.end(), swap))
    for match in re.finditer(r"(?<![&|])(&|\|)(?![&|=])", text):
        if ok(match.start(), match.end()) and is_binary(text, match.start()):
            found.append(("and_or", match.start(), match.end(),
                          "|" if match.group(1) == "&" else "&"))
    for match in re.finditer(r"(&&|\|\|)", text):
        if ok(match.start(), match.end()):
            found.append(("land_lor", match.start(), match.end(),
                          "||" if match.group(1) == "&&" else "&&"))
    for match in re.finditer(r"(?<![+\-])(\+|-)(?![+\-:=>])", text):
        if ok(match.start(), match.end()) and is_binary(text, match.start()):
            found.append(("add_sub", match.start(), match.end(),
                          "-" if match.group(1) == "+" else "+"))
    for match in re.finditer(r"\b1'b([01])\b", text):
        if start <= match.start() < end:
            found.append(("const_flip", match.start(), match.end(),
                          "1'b1" if match.group(1) == "0" else "1'b0"))
    for match in re.finditer(r"\b([a-z_]\w*)\s*\[(\d+)\]", text):
        if start <= match.start() < end:
            index = int(match.group(2))
            found.append(("index_off", match.start(2), match.end(2),
                          str(index - 1 if index > 0 else index + 1)))
    return found


def vector_names(lines):
    names = set()
    for raw in lines:
        match = re.match(r"^\s*(?:(?:input|output|inout)\s+)?(?:wire|reg)\b(?:\s+signed)?\s*"
                         r"(\[[^\]]*\])?\s*([A-Za-z_]\w*)", strip_comment(raw))
        if match and match.group(1):
            names.add(match.group(2))
    return names


def line_mutations(path, lines, number, resets, inside_reset, vectors):
    # Returns (class, [(operator, old, new)]) for one line, or None
    raw = lines[number - 1]
    if "\t" in raw:
        return None
    text = strip_comment(raw).rstrip()
    if number in inside_reset:
        return None
    parsed = split_line(text)
    if not parsed:
        return None
    kind, target, start, end = parsed
    if kind == "cont":
        target = statement_target(lines, number)
        if target is None:
            return None
    # Conditions on parameters only choose generate branches
    if kind in ("if", "if_open") and not re.search(r"\b[a-z_]\w*\b", text[start:end]):
        return None
    # Single bits are conditions or strobes, vectors are data unless named
    # as counters, pointers or states
    if kind in ("if", "if_open") or not target or target not in vectors:
        line_class = "control"
    else:
        line_class = "control" if CONTROL_NAME.search(target.lower()) else "data"

    comment = raw[len(text):]
    body = raw[:len(text)]
    mutations = []
    # A constant default of a combinational block is nearly always overwritten
    # below it, so flipping it would mostly give equivalent mutants
    default_line = kind == "assign" and re.match(r"^\s*[A-Za-z_]\w*\s*=", text[:start]) and \
        not re.search(r"\b[a-z_]\w*\b", re.sub(r"\d*'[bBhHdD][0-9a-fA-F_]+", "", text[start:]))
    for operator, span_start, span_end, replacement in occurrences(text, start, end, lines,
                                                                  number, resets, inside_reset):
        if operator == "const_flip" and default_line:
            continue
        mutations.append((operator, body[:span_start] + replacement + body[span_end:]))
    if kind == "if":
        inner = text[start:end]
        mutations.append(("cond_negate", body[:start] + "!(" + inner + ")" + body[end:]))
    if kind == "assign" and target in resets and text.rstrip().endswith(";"):
        rhs = text[start:].rstrip()[:-1].strip()
        value = resets[target]
        prefix = text[:start]
        if rhs != value and "<=" in prefix and re.match(r"^\s*[A-Za-z_]\w*\s*<=", prefix):
            mutations.append(("reset_rhs", prefix + value + ";"))
    cleaned = []
    for operator, new in mutations:
        new = (new + comment).strip()
        if new != raw.strip():
            cleaned.append((operator, raw.strip(), new))
    if not cleaned:
        return None
    return line_class, cleaned


def candidates(unit):
    found = []
    for path in unit_files(unit):
        lines = read_text_lines(path)
        resets = reset_values(lines)
        inside = reset_lines(lines)
        vectors = vector_names(lines)
        for number in range(1, len(lines) + 1):
            result = line_mutations(path, lines, number, resets, inside, vectors)
            if result:
                found.append((path, number, result[0], result[1]))
    return found


def logic_size(unit):
    size = 0
    for path in unit_files(unit):
        for raw in read_text_lines(path):
            if strip_comment(raw).strip():
                size += 1
    return size


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def random_source(seed, path):
    # shuf reads its randomness from this file, so the draw repeats exactly
    with open(path, "wb") as handle:
        block = seed.encode()
        for _ in range(1 << 14):
            block = hashlib.sha256(block).digest()
            handle.write(block)


def shuffled(items, source, work):
    listing = os.path.join(work, "candidates.txt")
    with open(listing, "w", encoding="utf-8") as handle:
        handle.write("".join(item + "\n" for item in items))
    result = subprocess.run(["shuf", "--random-source=" + source, listing],
                            stdout=subprocess.PIPE, text=True, check=True)
    return result.stdout.split()


def quotas(total, sizes):
    units = sorted(sizes)
    share = {unit: 1 for unit in units}
    left = total - len(units)
    if left < 0:
        fail("%d rows cannot cover %d units" % (total, len(units)))
    whole = sum(sizes.values())
    exact = {unit: left * sizes[unit] / whole for unit in units}
    for unit in units:
        share[unit] += int(exact[unit])
    rest = total - sum(share.values())
    order = sorted(units, key=lambda unit: (-(exact[unit] - int(exact[unit])), unit))
    for unit in order[:rest]:
        share[unit] += 1
    return share


def split_classes(share, control_total):
    # Odd shares round up and down in turn so control rows come to half
    control = {unit: share[unit] // 2 for unit in share}
    odd = sorted(unit for unit in share if share[unit] % 2)
    extra = control_total - sum(control.values())
    for unit in odd[:max(0, extra)]:
        control[unit] += 1
    return control


def lint_mutant(path, number, old, new, unit, work):
    copy = os.path.join(work, "lint")
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree("rtl", os.path.join(copy, "rtl"))
    apply_change(os.path.join(copy, path), int(number), old, new)
    lines = read_text_lines(path)
    module = next((m.group(1) for m in (re.match(r"^module\s+(\w+)", line) for line in lines) if m),
                  None)
    cmd = ["verilator", "--lint-only", "+incdir+rtl/include",
           "-f", "rtl/common/csh_common.f", "-f", "rtl/csh_macros_sim.f"]
    unit_list = os.path.join("rtl", unit, "csh_%s.f" % unit)
    if unit != "common" and os.path.exists(unit_list):
        cmd += ["-f", unit_list]
    cmd += ["--top-module", module]
    result = subprocess.run(cmd, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, check=False)
    return result.returncode == 0


def draw(args):
    rows, comments = read_table()
    if rows and not args.add:
        fail("%s already holds %d rows; it is never redrawn, use --add N" % (TABLE, len(rows)))
    total = args.add if args.add else TOTAL
    number = len([line for line in comments if line.startswith("# draw")]) + 1
    seed = SEED_BASE + str(number)
    work = os.path.join(WORK, "draw")
    os.makedirs(work, exist_ok=True)
    source = os.path.join(work, "random_source_%d" % number)
    random_source(seed, source)

    taken = {(row["file"], int(row["line"])) for row in rows}
    units = args.units.split(",") if args.units else UNITS
    sizes = {unit: logic_size(unit) for unit in units}
    share = quotas(total, sizes)
    control = split_classes(share, total // 2)
    active = [name for name in (args.active or "").split(",") if name]
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1

    drawn = []
    for unit in sorted(units, key=UNITS.index):
        pool = [item for item in candidates(unit) if (item[0], item[1]) not in taken]
        lookup = {"%s:%d" % (item[0], item[1]): item for item in pool}
        for line_class, want in (("control", control[unit]), ("data", share[unit] - control[unit])):
            keys = [key for key, item in lookup.items() if item[2] == line_class]
            if len(keys) < want:
                fail("%s has %d %s lines, %d wanted" % (unit, len(keys), line_class, want))
            got = 0
            for key in shuffled(keys, source, work):
                if got == want:
                    break
                path, line_number, _, mutations = lookup[key]
                chooser = random.Random("%s|%s" % (seed, key))
                operators = sorted({mutation[0] for mutation in mutations}, key=OPERATORS.index)
                operator = chooser.choice(operators)
                choice = chooser.choice([m for m in mutations if m[0] == operator])
                if not lint_mutant(path, line_number, choice[1], choice[2], unit, work):
                    print("  %s %s does not build, next line" % (key, operator), flush=True)
                    continue
                test = test_for(path)
                status = "active" if any(test.startswith(name + "_") for name in active) else "pending"
                drawn.append({"id": "m%02d" % next_id, "unit": unit, "file": path,
                              "line": line_number, "class": line_class, "operator": operator,
                              "old": choice[1], "new": choice[2], "test": test, "status": status})
                print("  m%02d %-7s %-40s %-7s %s" % (next_id, unit, key, line_class, operator),
                      flush=True)
                next_id += 1
                got += 1
            if got < want:
                fail("%s: only %d of %d %s lines build" % (unit, got, want, line_class))

    comments.append("# draw %d: %d rows, shuf --random-source from seed %s" %
                    (number, len(drawn), seed))
    write_table(rows + drawn, comments)
    print("%s: %d rows drawn, %d in all" % (TABLE, len(drawn), len(rows) + len(drawn)))
    return 0


def relines(args):
    # Follows rows whose line has moved, and drops rows whose line is gone
    rows, comments = read_table()
    kept = []
    for row in rows:
        lines = read_text_lines(row["file"]) if os.path.exists(row["file"]) else []
        number = int(row["line"])
        if 1 <= number <= len(lines) and same_text(lines[number - 1], row["old"]):
            kept.append(row)
            continue
        found = [index for index, line in enumerate(lines, 1) if same_text(line, row["old"])]
        if len(found) == 1:
            print("%s moved from line %d to %d" % (row["id"], number, found[0]))
            row["line"] = found[0]
            kept.append(row)
        elif found:
            print("%s: old text found at lines %s, set the line by hand" %
                  (row["id"], ", ".join(map(str, found))))
            kept.append(row)
        elif args.drop_gone:
            print("%s: line gone, row removed" % row["id"])
        else:
            print("%s: line gone (use --drop-gone to remove the row)" % row["id"])
            kept.append(row)
    write_table(kept, comments)
    return 0


def mark(args):
    rows, comments = read_table()
    if not rows:
        fail("%s is empty" % TABLE)
    changed = 0
    for row in rows:
        if row["id"] in args.ids or any(row["test"].startswith(p + "_") for p in args.prefix or []):
            row["status"] = args.status
            changed += 1
    write_table(rows, comments)
    print("%d rows marked %s" % (changed, args.status))
    return 0


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def same_text(first, second):
    # Alignment spaces change when a file is reformatted
    return " ".join(first.split()) == " ".join(second.split())


def apply_change(path, number, old, new):
    lines = read_text_lines(path)
    if number < 1 or number > len(lines) or not same_text(lines[number - 1], old):
        found = [str(index) for index, line in enumerate(lines, 1) if same_text(line, old)]
        raise ValueError("old text not at %s:%d%s" % (
            path, number, " (found at line %s)" % ", ".join(found) if found else " (gone)"))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def read_tests(manifest, top_tests):
    tests = {}
    for line in run_tests.read_lines(manifest):
        fields = [field.strip() for field in line.split("|")] + [""] * 6
        name, top, flist, flags, seed, plusargs = fields[:6]
        tests[name] = {"kind": "unit", "name": name, "top": top, "flist": flist,
                       "flags": flags, "seed": seed or "1", "args": plusargs}
    if os.path.exists(top_tests):
        for line in run_tests.read_lines(top_tests):
            parts = line.split()
            tests[parts[0]] = {"kind": "top", "name": parts[0], "top": "", "flist": "",
                               "flags": "", "seed": parts[1] if len(parts) > 1 else "1",
                               "args": " ".join(parts[2:])}
    return tests


def execute(args):
    # One build and one test in a copied tree, result as JSON on stdout
    spec = json.loads(args.spec)
    os.chdir(args.dir)
    if spec["kind"] == "unit":
        key = (spec["top"], spec["flist"], spec["flags"])
        build = run_tests.Build(key, spec["top"], [spec["flist"]], spec["flags"].split(), "obj")
    else:
        top, named = run_tests.flist_top(args.tb_flist, args.tb_top)
        key = ("top", args.tb_flist)
        build = run_tests.Build(key, top, [args.tb_flist], [], "obj")
        build.top_in_flist = named
    test = run_tests.Test(spec["name"], spec["kind"], key, spec["seed"], spec["args"].split())
    start = time.time()
    run_tests.run_build(build, args.jobs)
    build_seconds = time.time() - start
    run_tests.run_test(test, build, ".", args.timeout)
    result = {"built": build.ok, "status": test.status, "note": test.note,
              "seconds": test.seconds, "build_seconds": build_seconds,
              "timeout": test.note.startswith("timeout")}
    print(json.dumps(result))
    return 0


def run_one(label, spec, change, args):
    directory = os.path.join(WORK, label)
    if os.path.exists(directory):
        shutil.rmtree(directory)
    os.makedirs(directory)
    shutil.copytree("rtl", os.path.join(directory, "rtl"))
    shutil.copytree("dv", os.path.join(directory, "dv"))
    if change:
        try:
            apply_change(os.path.join(directory, change["file"]), int(change["line"]),
                         change["old"], change["new"])
        except ValueError as error:
            return {"result": "error", "note": str(error), "seconds": 0.0}
    timeout = args.timeout
    if spec.get("base_seconds") is not None:
        timeout = min(timeout, int(3 * spec["base_seconds"]) + 60)
    cmd = [sys.executable, os.path.abspath(__file__), "exec", "--dir", directory,
           "--spec", json.dumps(spec), "--jobs", str(args.build_jobs), "--timeout", str(timeout),
           "--tb-flist", args.tb_flist, "--tb-top", args.tb_top]
    process = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                             check=False)
    try:
        outcome = json.loads(process.stdout.strip().splitlines()[-1])
    except (ValueError, IndexError):
        return {"result": "error", "note": "runner crashed: " + process.stdout[-200:], "seconds": 0.0}
    if not outcome["built"]:
        result = "build error"
    elif outcome["timeout"]:
        result = "timeout"
    elif outcome["status"] == "PASS":
        result = "survived"
    else:
        result = "killed"
    return {"result": result, "note": outcome["note"], "seconds": outcome["seconds"]}


def run(args):
    rows, _ = read_table()
    if not rows:
        fail("%s is missing or empty" % TABLE)
    waivers = read_waivers()
    tests = read_tests(args.manifest, args.top_tests)
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
    else:
        chosen = [row for row in rows if row["status"] == "active"]
    if not chosen:
        fail("no mutant selected")
    if args.test:
        chosen = [dict(row, test=args.test) for row in chosen]

    # Each named test first runs on the unchanged tree, so a kill means the fault
    results = {}
    missing = [row for row in chosen if row["test"] not in tests]
    for row in missing:
        results[row["id"]] = {"result": "error", "note": "test %s not defined" % row["test"],
                              "seconds": 0.0}
    names = sorted({row["test"] for row in chosen if row["test"] in tests})
    workers = max(1, min(args.jobs, len(chosen)))
    print("Checking %d tests on the unchanged tree" % len(names), flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        base = dict(zip(names, pool.map(lambda name: run_one("base_" + name, tests[name], None, args),
                                        names)))
    for name, outcome in base.items():
        if outcome["result"] != "survived":
            print("  %s fails unchanged: %s %s" % (name, outcome["result"], outcome["note"]))
        tests[name]["base_seconds"] = outcome["seconds"]

    todo = [row for row in chosen if row["id"] not in results]
    for row in todo:
        if base[row["test"]]["result"] != "survived":
            results[row["id"]] = {"result": "error", "seconds": 0.0,
                                  "note": "%s fails on the unchanged tree" % row["test"]}
    todo = [row for row in todo if row["id"] not in results]
    print("Running %d mutants" % len(todo), flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        outcomes = pool.map(lambda row: run_one(row["id"], tests[row["test"]], row, args), todo)
        for row, outcome in zip(todo, outcomes):
            results[row["id"]] = outcome
    return report(chosen, results, waivers)


def report(chosen, results, waivers):
    print()
    header = "%-4s  %-6s  %-7s  %-11s  %-22s  %-17s  %s"
    print(header % ("Id", "Unit", "Class", "Operator", "Test", "Result", "Note"))
    print(header % ("-" * 4, "-" * 6, "-" * 7, "-" * 11, "-" * 22, "-" * 17, "-" * 30))
    passed = failed = waived = 0
    lines = []
    for row in sorted(chosen, key=lambda row: row["id"]):
        outcome = results[row["id"]]
        result = outcome["result"]
        if result == "killed":
            passed += 1
        elif row["id"] in waivers:
            waived += 1
            result += " (waived)"
        else:
            failed += 1
        print(header % (row["id"], row["unit"], row["class"], row["operator"], row["test"], result,
                        outcome["note"][:60]))
        lines.append("\t".join([row["id"], row["test"], result, outcome["note"]]))
    os.makedirs(WORK, exist_ok=True)
    with open(os.path.join(WORK, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("".join(line + "\n" for line in lines))
    print()
    if waived:
        print("%d waived (listed in %s)" % (waived, WAIVERS))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


def main():
    global WORK
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_cmd = commands.add_parser("draw", help="draw lines into the mutant table")
    draw_cmd.add_argument("--add", type=int, default=0, help="draw N more rows")
    draw_cmd.add_argument("--units", help="comma list of units to draw from")
    draw_cmd.add_argument("--active", help="comma list of test prefixes whose rows start active")

    relines_cmd = commands.add_parser("relines", help="follow moved lines")
    relines_cmd.add_argument("--drop-gone", action="store_true")

    mark_cmd = commands.add_parser("mark", help="set the status of rows")
    mark_cmd.add_argument("status", choices=["active", "pending"])
    mark_cmd.add_argument("ids", nargs="*")
    mark_cmd.add_argument("--prefix", action="append", help="rows whose test starts with this")

    run_cmd = commands.add_parser("run", help="run mutants against their tests")
    run_cmd.add_argument("ids", nargs="*", help="rows to run (default: every active row)")
    run_cmd.add_argument("--manifest", required=True, help="unit test manifest written by make")
    run_cmd.add_argument("--top-tests", default="dv/tests/top_tests.txt")
    run_cmd.add_argument("--tb-flist", default="dv/tb/tb.f")
    run_cmd.add_argument("--tb-top", default="csh_tb_top")
    run_cmd.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_cmd.add_argument("--build-jobs", type=int, default=2)
    run_cmd.add_argument("--timeout", type=int, default=600)
    run_cmd.add_argument("--work", default=WORK, help="directory for the copied trees")
    run_cmd.add_argument("--test", help="run the chosen rows against this test instead")

    exec_cmd = commands.add_parser("exec", help=argparse.SUPPRESS)
    exec_cmd.add_argument("--dir", required=True)
    exec_cmd.add_argument("--spec", required=True)
    exec_cmd.add_argument("--jobs", type=int, default=1)
    exec_cmd.add_argument("--timeout", type=int, default=600)
    exec_cmd.add_argument("--tb-flist", default="dv/tb/tb.f")
    exec_cmd.add_argument("--tb-top", default="csh_tb_top")

    args = parser.parse_args()
    if args.command == "run":
        WORK = args.work
    if args.command == "exec":
        return execute(args)
    if not os.path.isdir("rtl"):
        fail("run from the repository root")
    return {"draw": draw, "mark": mark, "relines": relines, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
