#!/usr/bin/env python3
# ============================================================================
# mutants.py
# Run mutant rows and their eqy proofs
# ============================================================================

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TABLE       = "dv/mutants/mutants.tsv"
WAIVERS     = "dv/mutants/waivers.txt"
COLUMNS     = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
MAX_WAIVED  = 2
EQY_TIMEOUT = 1800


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
    parser = argparse.ArgumentParser(description="Run mutant rows and their eqy proofs")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("run", help="run mutants against their tests")
    command.add_argument("ids", nargs="*", help="rows to run, every active row by default")
    for option in ("--manifest", "--top-tests", "--tb-flist", "--tb-top", "--work"):
        command.add_argument(option, required=True)
    for option in ("--jobs", "--timeout"):
        command.add_argument(option, type=int, required=True)
    command.add_argument("--results", required=True, help="results file of make test")
    command.add_argument("--extra-flags", default="", help="Verilator options of the test builds")
    command = commands.add_parser("prove", help="prove mutants equivalent with eqy")
    command.add_argument("ids", nargs="+", help="rows with a config dv/mutants/<id>.eqy")
    command.add_argument("--work", required=True)
    command.add_argument("--jobs", type=int, required=True)

    args = parser.parse_args()
    return run(args) if args.command == "run" else prove(args)


if __name__ == "__main__":
    sys.exit(main())
