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

TABLE       = "dv/mutants/mutants.tsv"
WAIVERS     = "dv/mutants/waivers.txt"
TEST_MAP    = "dv/mutants/tests.txt"
COLUMNS     = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
TOTAL       = 30
MAX_WAIVED  = 2
EQY_TIMEOUT = 1800
SEED_BASE   = "cashel-mutants-draw-"
UNITS       = ["common", "regs", "qctx", "fetch", "cmd", "prp", "dma", "be", "cpl", "irq", "fw"]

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
# Table
# ----------------------------------------------------------------------------
def read_table():
    rows, comments = [], []
    for line in open(TABLE, encoding="utf-8").read().splitlines():
        if line.startswith("#"):
            comments.append(line)
        elif line.strip() and not line.startswith("id\t"):
            if line.count("\t") != len(COLUMNS) - 1:
                sys.exit("ERROR %s: bad row: %s" % (TABLE, line))
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, comments


def write_table(rows, comments):
    lines = comments + ["\t".join(COLUMNS)] + ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def locate(path, row):
    # Alignment spaces are not compared, because Verible realigns lines. Of
    # several copies of the old text the one nearest the row's line is taken,
    # and two copies equally near leave the row undecided.
    lines = open(path, encoding="utf-8").read().split("\n") if os.path.exists(path) else []
    found = [number for number, line in enumerate(lines, 1) if line.split() == row["old"].split()]
    distance = {number: abs(number - int(row["line"])) for number in found}
    nearest = [number for number in found if distance[number] == min(distance.values())]
    return (nearest[0] if len(nearest) == 1 else None), found, lines


def apply_change(path, row):
    number, found, lines = locate(path, row)
    if number is None:
        raise ValueError("old text of %s %s" % (row["file"], "at lines %s" % found if found else "gone"))
    old = lines[number - 1]
    lines[number - 1] = old[:len(old) - len(old.lstrip())] + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return "" if number == int(row["line"]) else "line moved to %d, " % number


def copy_tree(source, destination, trees, row=None):
    shutil.rmtree(destination, ignore_errors=True)
    for tree in trees:
        shutil.copytree(os.path.join(source, tree), os.path.join(destination, tree))
    return apply_change(os.path.join(destination, row["file"]), row) if row else ""


# ----------------------------------------------------------------------------
# Draw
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


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def trial(directory, test, build, row, timeout, args):
    # Runs in a worker process, because the build must start in the copy.
    # The checkers bind the properties of formal/, so the copy needs it.
    try:
        moved = copy_tree(args.root, directory, ("rtl", "dv", "formal"), row)
    except ValueError as error:
        prune(directory)
        return "error", str(error), 0.0
    os.chdir(directory)
    build = run_tests.run_build(build, 1, args.extra_flags.split())
    run_tests.run_test(test, build, ".", timeout)
    prune(directory)
    result = "survived" if test.status == "PASS" else "timeout" if test.note.startswith("timeout") else "killed"
    return (result if build.ok else "build error"), moved + test.note, test.seconds


def prune(directory):
    # A copy and its objects take about 200 MB, so only the logs are kept
    for folder, _, files in os.walk(directory, topdown=False):
        for name in files:
            if not name.endswith(".log"):
                os.remove(os.path.join(folder, name))
        if folder != directory and not os.listdir(folder):
            os.rmdir(folder)


def run(args):
    rows, _ = read_table()
    waivers = dict((line.split(None, 1) + [""])[:2] for line in run_tests.read_lines(WAIVERS))
    if not all(waivers.values()) or len(waivers) > MAX_WAIVED:
        sys.exit("ERROR %s: at most %d waivers, each with a reason" % (WAIVERS, MAX_WAIVED))
    chosen = [row for row in rows if row["id"] in args.ids or (not args.ids and row["status"] == "active")]
    if not chosen:
        sys.exit("ERROR no mutant selected")
    args.root = os.getcwd()
    work = os.path.abspath(args.work)

    # Test builds are named relative to the copy they run in
    unit_tests, builds = run_tests.read_unit_manifest(args.manifest, "obj")
    top_tests, top_builds = run_tests.read_top_tests(args.top_tests, args.tb_flist, args.tb_top, "obj")
    builds.update(top_builds)
    tests = {}
    for test in unit_tests + top_tests:
        tests.setdefault(test.name, test)

    # A kill counts only when the test passes on the unchanged tree. The result
    # of make test is taken when it comes from this tree and these build flags,
    # and a test without one first runs on an unchanged copy.
    recorded = run_tests.read_results(args.results, args.extra_flags.split()) or {}
    names = sorted({row["test"] for row in chosen})
    unknown = [name for name in names if name not in tests or tests[name].label not in recorded]
    print("%d mutants, %d tests from %s, %d tests on unchanged copies first"
          % (len(chosen), len(names) - len(unknown), args.results, len(unknown)), flush=True)
    base = {name: ("error", "test %s not defined" % name, 0.0) for name in unknown if name not in tests}
    for name in set(names) - set(unknown):
        status, seconds = recorded[tests[name].label]
        base[name] = ("survived" if status == "PASS" else "failed in make test", "", seconds)

    # Rows on the top-level testbench start first, because their builds take longest
    top_names = {test.name for test in top_tests}
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        def start(folder, name, row, timeout):
            return pool.submit(trial, os.path.join(work, folder), tests[name], builds[tests[name].build_key],
                               row, timeout, args)

        futures = {name: start("base_" + name, name, None, args.timeout) for name in unknown if name in tests}
        base.update((name, future.result()) for name, future in futures.items())
        results, futures = {}, {}
        for row in sorted(chosen, key=lambda row: row["test"] not in top_names):
            result, note, seconds = base[row["test"]]
            if result == "survived":
                futures[row["id"]] = start(row["id"], row["test"], row, min(args.timeout, int(3 * seconds) + 60))
            else:
                results[row["id"]] = ("error", "%s fails unchanged: %s %s" % (row["test"], result, note), 0.0)
        results.update((key, future.result()) for key, future in futures.items())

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
        lines.append(form % (row["id"], row["unit"], row["class"], row["operator"], row["test"], result, note[:60]))
    lines += ["", "%d waived (%s)" % (waived, WAIVERS), "%d passed, %d failed" % (passed, failed)]
    print("\n" + "\n".join(lines))
    with open(os.path.join(work, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return 1 if failed else 0


# ----------------------------------------------------------------------------
# Equivalence proofs
# ----------------------------------------------------------------------------
def prove(args):
    rows = {row["id"]: row for row in read_table()[0]}
    failed = 0
    for name in args.ids:
        config = os.path.abspath(os.path.join(os.path.dirname(TABLE), name + ".eqy"))
        work = os.path.abspath(os.path.join(args.work, "eqy_" + name))
        verdict = "ERROR"
        try:
            if name not in rows or not os.path.exists(config):
                raise ValueError("no row or no %s" % config)

            # The gold tree is the RTL as it is and the gate tree carries the mutant
            copy_tree(".", work, (os.path.dirname(TABLE),))
            copy_tree(".", os.path.join(work, "gold"), ("rtl",))
            copy_tree(".", os.path.join(work, "gate"), ("rtl",), rows[name])
            verdict = eqy(work, config, args.jobs)
            print("%s: eqy %s, log in %s" % (name, verdict, os.path.join(work, "eqy.log")))
        except ValueError as error:
            print("%s: %s" % (name, error))
        failed += verdict != "PASS"
    print("%d passed, %d failed" % (len(args.ids) - failed, failed))
    return 1 if failed else 0


def eqy(work, config, jobs):
    # eqy runs in its own session, so a time-out also stops its solvers. It
    # leaves an empty file named after its verdict.
    with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as log:
        process = subprocess.Popen(["eqy", "-j", str(max(1, jobs)), "-f", config, "-d", "eqy"], cwd=work,
                                   env=dict(os.environ, TMPDIR="/tmp"), stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            returncode = process.wait(timeout=EQY_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT"
    verdicts = [verdict for verdict in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if os.path.exists(os.path.join(work, "eqy", verdict))]
    if returncode == 0 and verdicts == ["PASS"]:
        return "PASS"
    return next((verdict for verdict in verdicts if verdict != "PASS"), "ERROR")


def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants")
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
    command = commands.add_parser("run", help="run mutants against their tests")
    command.add_argument("ids", nargs="*", help="rows to run, every active row by default")
    for option in ("--manifest", "--top-tests", "--tb-flist", "--tb-top", "--work", "--results"):
        command.add_argument(option, required=True)
    for option in ("--jobs", "--timeout"):
        command.add_argument(option, type=int, required=True)
    command.add_argument("--extra-flags", default="", help="Verilator options of the test builds")
    command = commands.add_parser("prove", help="prove mutants equivalent with eqy")
    command.add_argument("ids", nargs="+", help="rows with a config dv/mutants/<id>.eqy")
    command.add_argument("--work", required=True)
    command.add_argument("--jobs", type=int, required=True)

    args = parser.parse_args()
    return {"draw": draw, "relines": relines, "mark": mark, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
