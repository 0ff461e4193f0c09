#!/usr/bin/env python3
# ============================================================================
# mutants.py
# Draw and run one-line RTL mutants
# ============================================================================

import argparse
import concurrent.futures
import glob
import hashlib
import os
import random
import re
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TABLE      = "dv/mutants/mutants.tsv"
WAIVERS    = "dv/mutants/waivers.txt"
COLUMNS    = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
TOTAL      = 30
MAX_WAIVED = 2
SEED_BASE  = "cashel-mutants-draw-"
UNITS      = ["common", "regs", "qctx", "fetch", "cmd", "prp", "dma", "be", "cpl", "irq", "fw"]

# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
# Binary operators must have a space on each side, as Verible writes them
BINARY = r"(?<=[\w)\]}] )(%s)(?= )"
OPERATORS = [
    ("eq_ne",      BINARY % r"==|!=",      {"==": "!=", "!=": "=="}),
    ("lt_le",      BINARY % r"<=|>=|<|>",  {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    ("and_or",     BINARY % r"&|\|",       {"&": "|", "|": "&"}),
    ("land_lor",   BINARY % r"&&|\|\|",    {"&&": "||", "||": "&&"}),
    ("add_sub",    BINARY % r"\+|-",       {"+": "-", "-": "+"}),
    ("const_flip", r"\b1'b[01]\b",         {"1'b0": "1'b1", "1'b1": "1'b0"}),
    ("index_off",  r"(?<=[a-z_]\[)\d+(?=\])", None),
    ("cond_negate", None,                  None),
]
OPERATOR_NAMES = [name for name, _, _ in OPERATORS]

# ----------------------------------------------------------------------------
# Catching test for each RTL file
# ----------------------------------------------------------------------------
# First match wins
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
    (r"rtl/fetch/",                       "fetch_wrr"),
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

CONTROL_NAME = re.compile(
    r"valid|ready|state|_st_|_st$|fsm|count|cnt|busy|pend|idle|full|empty|done|stop|"
    r"enable|_en$|_en_|ptr|head|tail|credit|phase|issue|push|pop|take|fire|hit|match|"
    r"grant|_req|_ack|last|first|wrap|init|_ce$|_we$|mask|armed|active|inflight|timer|"
    r"stall|hold|kill|abort|drop|wake|sel|go$|_go_|bypass|owner|left|remain|more|flag")
IF_LINE = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\((.*)\)\s*(?:begin)?$")
ASSIGN = re.compile(r"^\s*(?:assign\s+|(?:wire|reg)\b[^=]*?)?([a-z_]\w*)(\[[^\]]*\])?\s*(<=|=)\s*(.*;)$")
RESET_IF = re.compile(r"^\s*if\s*\(\s*!\s*\w*rst_n\w*\s*\)\s*begin")


def same_text(first, second):
    # Verible realigns lines, so alignment spaces are not compared
    return first.split() == second.split()


def read_table():
    rows, comments = [], []
    with open(TABLE, encoding="utf-8") as handle:
        for raw in handle.read().splitlines():
            if raw.startswith("#"):
                comments.append(raw)
            elif raw.strip() and not raw.startswith("id\t"):
                fields = raw.split("\t")
                if len(fields) != len(COLUMNS):
                    sys.exit("ERROR %s: bad row: %s" % (TABLE, raw))
                rows.append(dict(zip(COLUMNS, fields)))
    return rows, comments


def write_table(rows, comments):
    with open(TABLE, "w", encoding="utf-8") as handle:
        lines = comments + ["\t".join(COLUMNS)]
        lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
        handle.write("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def line_mutations(text, vectors):
    # Returns (class, [(operator, new text)]) for one stripped line, or None
    condition = IF_LINE.match(text)
    assign = ASSIGN.match(text)
    if condition:
        start, end = condition.span(1)
        if not re.search(r"\b[a-z_]\w*", condition.group(1)):
            return None
        line_class = "control"
    elif assign:
        start, end = assign.span(4)
        target = assign.group(1)
        single = target not in vectors or (assign.group(2) and ":" not in assign.group(2))
        line_class = "control" if single or CONTROL_NAME.search(target) else "data"
    else:
        return None

    # Selects and replication counts are masked, a change there alters widths
    masked = re.sub(r"\[[^\[\]]*\]", lambda m: "_" * len(m.group()), text)
    masked = re.sub(r"\{\s*(\([^{}]*?\)|[\w']+)\s*\{", lambda m: " " * len(m.group()), masked)

    # A constant default at the top of a combinational block is nearly always
    # overwritten below it, so flipping it gives an equivalent mutant
    constant = re.sub(r"\d*'[sS]?[bodhBODH][0-9a-fA-FxXzZ_]+", "", text[start:end])
    default = re.match(r"[a-z_]\w*\s*=\s", text) and not re.search(r"\b[a-z_]\w*", constant)
    found = []
    for name, pattern, swap in OPERATORS:
        if name == "cond_negate":
            if condition:
                found.append((name, text[:start] + "!(" + text[start:end] + ")" + text[end:]))
            continue
        if name == "const_flip" and default:
            continue
        for match in re.finditer(pattern, text if name == "index_off" else masked):
            if start <= match.start() < end:
                value = match.group()
                new = swap[value] if swap else str(int(value) - 1 if int(value) else 1)
                found.append((name, text[:match.start()] + new + text[match.end():]))
    return (line_class, found) if found else None


def candidates(path):
    lines = open(path, encoding="utf-8").read().splitlines()
    vectors = {m.group(1) for m in (re.match(r"^\s*(?:(?:input|output)\s+)?(?:wire|reg)\b"
                                             r"(?:\s+signed)?\s*\[[^\]]*\]\s*(\w+)", line)
                                    for line in lines) if m}
    found = []
    reset_depth = 0
    for number, raw in enumerate(lines, 1):
        # Reset branches are skipped
        if reset_depth:
            reset_depth -= len(re.findall(r"\bend\b", raw))
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", raw))
                continue
            reset_depth = 0
        if RESET_IF.match(raw):
            reset_depth = 1
            continue

        # Lines with a comment or a tab are left out, so old and new are whole lines
        result = "//" not in raw and "\t" not in raw and line_mutations(raw.strip(), vectors)
        if result:
            found.append(("%s:%d" % (path, number), result[0], result[1]))
    return found


def quotas(total, units):
    sizes = {unit: sum(1 for path in glob.glob("rtl/%s/*.v" % unit)
                       for line in open(path, encoding="utf-8") if line.split("//")[0].strip())
             for unit in units}
    left = total - len(units)
    if left < 0:
        sys.exit("ERROR %d rows cannot cover %d units, name fewer with --units" % (total, len(units)))
    exact = {unit: left * sizes[unit] / sum(sizes.values()) for unit in units}
    share = {unit: 1 + int(exact[unit]) for unit in units}
    order = sorted(units, key=lambda unit: (int(exact[unit]) - exact[unit], unit))
    for unit in order[:total - sum(share.values())]:
        share[unit] += 1

    # Odd shares round up and down in turn, so control rows come to half
    control = {unit: share[unit] // 2 for unit in units}
    odd = sorted(unit for unit in units if share[unit] % 2)
    for unit in odd[:max(0, total // 2 - sum(control.values()))]:
        control[unit] += 1
    return share, control


def lints(path, number, old, new, unit, work):
    copy = os.path.join(work, "lint")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(copy, "rtl"))
    apply_change(os.path.join(copy, path), {"file": path, "line": number, "old": old, "new": new})
    module = re.search(r"^module\s+(\w+)", open(path, encoding="utf-8").read(), re.M).group(1)
    command = ["verilator", "--lint-only", "+incdir+rtl/include", "-f", "rtl/common/csh_common.f",
               "-f", "rtl/csh_macros_sim.f", "--top-module", module]
    if unit != "common":
        command += ["-f", "rtl/%s/csh_%s.f" % (unit, unit)]
    return subprocess.run(command, cwd=copy, capture_output=True, check=False).returncode == 0


def draw(args):
    rows, comments = read_table()
    if rows and not args.add:
        sys.exit("ERROR %s already holds %d rows, add more with --add N" % (TABLE, len(rows)))
    total = args.add or TOTAL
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

    taken = {"%s:%s" % (row["file"], row["line"]) for row in rows}
    units = args.units.split(",") if args.units else UNITS
    share, control = quotas(total, units)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    drawn = []
    for unit in units:
        pool = {key: (line_class, found) for path in sorted(glob.glob("rtl/%s/*.v" % unit))
                for key, line_class, found in candidates(path) if key not in taken}
        wants = {"control": control[unit], "data": share[unit] - control[unit]}

        # A unit short of lines of one class takes the rest from the other
        for line_class, other in (("control", "data"), ("data", "control")):
            short = wants[line_class] - sum(1 for key in pool if pool[key][0] == line_class)
            if short > 0:
                wants[line_class] -= short
                wants[other] += short

        for line_class, want in wants.items():
            listing = os.path.join(work, "candidates.txt")
            with open(listing, "w", encoding="utf-8") as handle:
                handle.write("".join(key + "\n" for key in pool if pool[key][0] == line_class))
            order = subprocess.run(["shuf", "--random-source=" + source, listing],
                                   capture_output=True, text=True, check=True).stdout.split()
            got = 0
            for key in order:
                if got == want:
                    break
                path, line = key.split(":")
                chooser = random.Random("%s|%s" % (seed, key))
                found = pool[key][1]
                operator = chooser.choice(sorted({name for name, _ in found}, key=OPERATOR_NAMES.index))
                new = chooser.choice([text for name, text in found if name == operator])
                old = open(path, encoding="utf-8").read().splitlines()[int(line) - 1].strip()
                if not lints(path, int(line), old, new, unit, work):
                    print("  %s %s does not build, next line" % (key, operator))
                    continue
                test = next(test for pattern, test in TEST_MAP if re.search(pattern, path))
                drawn.append({"id": "m%02d" % next_id, "unit": unit, "file": path, "line": line,
                              "class": line_class, "operator": operator, "old": old, "new": new,
                              "test": test, "status": "pending"})
                print("  m%02d %-7s %-40s %-7s %s" % (next_id, unit, key, line_class, operator))
                next_id += 1
                got += 1
            if got < want:
                sys.exit("ERROR %s has %d %s lines that build, %d wanted" % (unit, got, line_class, want))

    comments.append("# draw %d: %d rows, shuf --random-source from seed %s" % (number, len(drawn), seed))
    write_table(rows + drawn, comments)
    print("%s: %d rows drawn, %d in all" % (TABLE, len(drawn), len(rows) + len(drawn)))


def locate(path, row):
    # The recorded line, or the one other line holding the old text
    lines = open(path, encoding="utf-8").read().split("\n") if os.path.exists(path) else []
    found = [index for index, line in enumerate(lines, 1) if same_text(line, row["old"])]
    if int(row["line"]) in found:
        return int(row["line"]), found, lines
    return (found[0] if len(found) == 1 else None), found, lines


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
        if row["id"] in args.ids:
            row["status"] = args.status
    write_table(rows, comments)


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def apply_change(path, row):
    number, found, lines = locate(path, row)
    if number is None:
        raise ValueError("old text of %s %s" % (row["file"], "at lines %s" % found if found else "gone"))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return "" if number == int(row["line"]) else "line moved to %d, " % number


def trial(directory, name, row, timeout, args):
    # Runs in a worker process, because the build must start in the copy
    shutil.rmtree(directory, ignore_errors=True)
    # The checkers bind the proof properties of formal/, so the copy needs it
    for tree in ("rtl", "dv", "formal"):
        shutil.copytree(os.path.join(args.root, tree), os.path.join(directory, tree))
    moved = ""
    if row:
        try:
            moved = apply_change(os.path.join(directory, row["file"]), row)
        except ValueError as error:
            return "error", str(error), 0.0
    os.chdir(directory)

    tests, builds = run_tests.read_unit_manifest(args.manifest, "obj")
    top_tests, top_builds = run_tests.read_top_tests(args.top_tests, args.tb_flist, args.tb_top, "obj")
    builds.update(top_builds)
    test = next((test for test in tests + top_tests if test.name == name), None)
    if test is None:
        return "error", "test %s not defined" % name, 0.0
    build = run_tests.run_build(builds[test.build_key], 1, args.extra_flags.split())
    run_tests.run_test(test, build, ".", timeout)
    if not build.ok:
        result = "build error"
    elif test.note.startswith("timeout"):
        result = "timeout"
    else:
        result = "survived" if test.status == "PASS" else "killed"
    prune(directory)
    return result, moved + test.note, test.seconds


def prune(directory):
    # Each copy and its objects take about 200 MB, so only the logs are kept
    for root, _, files in os.walk(directory, topdown=False):
        for name in files:
            if not name.endswith(".log"):
                os.remove(os.path.join(root, name))
        if root != directory and not os.listdir(root):
            os.rmdir(root)


def run(args):
    rows, _ = read_table()
    waivers = dict((line.split(None, 1) + [""])[:2] for line in run_tests.read_lines(WAIVERS))
    if not all(waivers.values()) or len(waivers) > MAX_WAIVED:
        sys.exit("ERROR %s: at most %d waivers, each with a reason" % (WAIVERS, MAX_WAIVED))
    chosen = [row for row in rows if row["id"] in args.ids or (not args.ids and row["status"] == "active")]
    if not chosen:
        sys.exit("ERROR no mutant selected")
    args.root = os.getcwd()
    args.manifest = os.path.abspath(args.manifest)
    work = os.path.abspath(args.work)

    # A kill counts only when the test passes on the unchanged tree. The result
    # of make test is taken when it comes from this tree and these build flags,
    # and a test without one first runs on an unchanged copy.
    unit_tests, _ = run_tests.read_unit_manifest(args.manifest, work)
    top_tests = run_tests.read_top_list(args.top_tests)
    labels = {}
    for test in unit_tests + top_tests:
        labels.setdefault(test.name, test.label)
    recorded = run_tests.read_results(args.results, args.extra_flags.split()) if args.results else None
    recorded = recorded or {}
    names = sorted({row["test"] for row in chosen})
    unknown = [name for name in names if labels.get(name) not in recorded]
    print("%d mutants, %d tests from %s, %d tests on unchanged copies first"
          % (len(chosen), len(names) - len(unknown), args.results, len(unknown)), flush=True)

    # Rows on the top-level testbench start first, because their builds take longest
    top_names = {test.name for test in top_tests}
    chosen_order = sorted(chosen, key=lambda row: row["test"] not in top_names)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        base = {name: pool.submit(trial, os.path.join(work, "base_" + name), name, None,
                                  args.timeout, args) for name in unknown}
        base = {name: future.result() for name, future in base.items()}
        for name in names:
            if name not in base:
                status, seconds = recorded[labels[name]]
                base[name] = ("survived" if status == "PASS" else "failed in make test", "", seconds)
        results = {}
        for row in chosen_order:
            result, note, seconds = base[row["test"]]
            if result != "survived":
                results[row["id"]] = ("error", "%s fails unchanged: %s %s" % (row["test"], result, note), 0.0)
            else:
                timeout = min(args.timeout, int(3 * seconds) + 60)
                results[row["id"]] = pool.submit(trial, os.path.join(work, row["id"]), row["test"],
                                                 row, timeout, args)
        results = {key: value if isinstance(value, tuple) else value.result()
                   for key, value in results.items()}

    # Report
    form = "%-4s  %-6s  %-7s  %-11s  %-22s  %-17s  %s"
    lines = [form % ("Id", "Unit", "Class", "Operator", "Test", "Result", "Note"),
             form % tuple("-" * width for width in (4, 6, 7, 11, 22, 17, 30))]
    passed = failed = waived = 0
    for row in chosen:
        result, note, _ = results[row["id"]]
        if result == "killed":
            passed += 1
        elif row["id"] in waivers:
            waived += 1
            result += ", waived"
        else:
            failed += 1
        lines.append(form % (row["id"], row["unit"], row["class"], row["operator"], row["test"],
                             result, note[:60]))
    lines += ["", "%d waived (%s)" % (waived, WAIVERS), "%d passed, %d failed" % (passed, failed)]
    print("\n" + "\n".join(lines))
    with open(os.path.join(work, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return 1 if failed else 0


# ----------------------------------------------------------------------------
# Equivalence proofs
# ----------------------------------------------------------------------------
def prove(args):
    # The gold tree is the RTL as it is and the gate tree carries the mutant
    rows, _ = read_table()
    failed = 0
    for name in args.ids:
        row = next((row for row in rows if row["id"] == name), None)
        config = os.path.abspath(os.path.join(os.path.dirname(TABLE), name + ".eqy"))
        if row is None or not os.path.exists(config):
            print("%s: no row or no %s" % (name, config))
            failed += 1
            continue
        work = os.path.abspath(os.path.join(args.work, "eqy_" + name))
        shutil.rmtree(work, ignore_errors=True)
        for tree in ("gold", "gate"):
            shutil.copytree("rtl", os.path.join(work, tree, "rtl"))
        shutil.copytree(os.path.dirname(TABLE), os.path.join(work, os.path.dirname(TABLE)))
        try:
            apply_change(os.path.join(work, "gate", row["file"]), row)
        except ValueError as error:
            print("%s: %s" % (name, error))
            failed += 1
            continue

        # eqy runs in its own session, so a time-out also stops its solvers
        command = ["eqy", "-j", str(max(1, args.jobs)), "-f", config, "-d", "eqy"]
        process = subprocess.Popen(command, cwd=work, env=dict(os.environ, TMPDIR="/tmp"), text=True,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            log = process.communicate(timeout=args.timeout)[0]
            # eqy leaves an empty file named after its verdict
            verdicts = [verdict for verdict in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                        if os.path.exists(os.path.join(work, "eqy", verdict))]
            result = "PASS" if process.returncode == 0 and verdicts == ["PASS"] else \
                next((verdict for verdict in verdicts if verdict != "PASS"), "ERROR")
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            log, result = process.communicate()[0], "TIMEOUT"
        with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as handle:
            handle.write(log)
        print("%s: eqy %s, log in %s" % (name, result, os.path.join(work, "eqy.log")))
        failed += result != "PASS"
    print("%d passed, %d failed" % (len(args.ids) - failed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants")
    common = argparse.ArgumentParser(add_help=False)
    common.add_argument("--work", default="build/mutants", help="folder for copies and reports")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("draw", parents=[common], help="draw new rows into the table")
    command.add_argument("--add", type=int, default=0, help="draw N more rows")
    command.add_argument("--units", help="comma list of units to draw from")

    command = commands.add_parser("relines", parents=[common], help="follow rows whose line has moved")
    command.add_argument("--drop-gone", action="store_true", help="remove rows whose line is gone")

    command = commands.add_parser("mark", parents=[common], help="set the status of rows")
    command.add_argument("status", choices=["active", "pending"])
    command.add_argument("ids", nargs="+")

    command = commands.add_parser("run", parents=[common], help="run mutants against their tests")
    command.add_argument("ids", nargs="*", help="rows to run, every active row by default")
    command.add_argument("--manifest", required=True, help="unit test manifest written by make")
    command.add_argument("--top-tests", default="dv/tests/top_tests.txt")
    command.add_argument("--tb-flist", default="dv/tb/tb.f")
    command.add_argument("--tb-top", default="csh_tb_top")
    command.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    command.add_argument("--timeout", type=int, default=600)
    command.add_argument("--results", help="results file of make test")
    command.add_argument("--extra-flags", default="", help="Verilator options of the test builds")

    command = commands.add_parser("prove", parents=[common], help="prove mutants equivalent with eqy")
    command.add_argument("ids", nargs="+", help="rows with a config dv/mutants/<id>.eqy")
    command.add_argument("--jobs", type=int, default=2)
    command.add_argument("--timeout", type=int, default=1800)

    args = parser.parse_args()
    if not os.path.isdir("rtl"):
        sys.exit("ERROR run from the repository root")
    return {"draw": draw, "relines": relines, "mark": mark, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
