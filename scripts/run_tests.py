#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Build and run unit and top-level tests
# ============================================================================

import argparse
import concurrent.futures
import hashlib
import os
import signal
import subprocess
import sys
import threading
import time

# The runner groups the generated files itself, in name order, so ccache
# finds the groups that a one-line RTL change leaves alone
OUTPUT_GROUPS = 4

# --binary without --build, because the runner calls make on its own groups
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--output-split", "3000",
    "--output-split-cfuncs", "300",
]

# -O1 builds faster than the default -Os, and code run once needs none
MAKE_FLAGS = [
    "OPT_FAST=-O1",
    "OPT_SLOW=-O0",
    "OPT_GLOBAL=-O1",
]

# A fast-path file that is mostly coroutines holds test sequences (initial
# blocks and tasks with timing), which wait far more than they compute. It is
# compiled with the slow-path files at -O0, because the largest of these
# coroutines take most of the compile time at -O1.
COLD_SHARE = 0.5

FAIL_PREFIXES = ("ERROR", "%Error", "%Fatal")
TREES         = ("rtl", "dv", "formal")


class Test:
    def __init__(self, name, kind, build_key, seed, plusargs):
        self.name = name
        self.label = name
        self.kind = kind
        self.build_key = build_key
        self.seed = seed
        self.plusargs = plusargs
        self.status = "NOT RUN"
        self.note = ""
        self.seconds = 0.0
        self.cpu = 0.0
        self.known = False
        self.build_failed = False


class Build:
    def __init__(self, key, top, flists, flags, out_dir):
        self.key = key
        self.top = top
        self.flists = flists
        self.flags = flags
        self.out_dir = out_dir
        self.ok = False
        self.log = ""
        self.note = ""
        self.seconds = 0.0
        self.cpu = 0.0
        self.top_in_flist = False

    @property
    def binary(self):
        return os.path.join(self.out_dir, "V" + self.top)


# ----------------------------------------------------------------------------
# Input files
# ----------------------------------------------------------------------------
def read_lines(path):
    lines = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].strip()
            if line:
                lines.append(line)
    return lines


def read_known_issues(path):
    known = {}
    if path and os.path.exists(path):
        for line in read_lines(path):
            parts = line.split(None, 1)
            known[parts[0]] = parts[1] if len(parts) > 1 else ""
    return known


def read_unit_manifest(path, build_root):
    # One test per line: name|top|flist|flags|seed|plusargs
    tests = []
    builds = {}
    for line in read_lines(path):
        fields = [field.strip() for field in line.split("|")]
        fields += [""] * (6 - len(fields))
        name, top, flist, flags, seed, plusargs = fields[:6]
        key = (top, flist, flags)
        if key not in builds:
            out_dir = os.path.join(build_root, "unit", name)
            builds[key] = Build(key, top, [flist], flags.split(), out_dir)
        tests.append(Test(name, "unit", key, seed or "1", plusargs.split()))
    return tests, builds


def flist_top(path, default):
    # A --top-module option in the file list names the testbench top
    if os.path.exists(path):
        words = " ".join(read_lines(path)).replace("=", " ").split()
        for index, word in enumerate(words[:-1]):
            if word in ("--top-module", "-top-module", "--top"):
                return words[index + 1], True
    return default, False


def read_top_list(path, key=None, seed_labels=False):
    tests = []
    for line in read_lines(path):
        parts = line.split()
        seed = parts[1] if len(parts) > 1 else "1"
        tests.append(Test(parts[0], "top", key, seed, parts[2:]))
    # A test listed with several seeds is reported and logged once per seed
    names = [test.name for test in tests]
    for test in tests:
        if seed_labels or names.count(test.name) > 1:
            test.label = "%s.%s" % (test.name, test.seed)
    return tests


def read_top_tests(path, tb_flist, tb_top, build_root, seed_labels=False):
    key = ("top", tb_flist)
    top, named_in_flist = flist_top(tb_flist, tb_top)
    build = Build(key, top, [tb_flist], [], os.path.join(build_root, "tb"))
    build.top_in_flist = named_in_flist
    return read_top_list(path, key, seed_labels), {key: build}


# ----------------------------------------------------------------------------
# Results file
# ----------------------------------------------------------------------------
# The digest names the sources a run tested, so a later step can tell whether
# the results and coverage data belong to the tree it is looking at
def tree_digest(root="."):
    digest = hashlib.sha256()
    for tree in TREES:
        for folder, folders, files in os.walk(os.path.join(root, tree)):
            folders.sort()
            for name in sorted(files):
                path = os.path.join(folder, name)
                digest.update(os.path.relpath(path, root).encode() + b"\0")
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def write_results(path, tests, flags):
    lines = ["tree %s" % tree_digest(), "flags %s" % " ".join(flags)]
    lines += ["%s %s %s %.1f" % (test.label, test.kind, test.status, test.seconds) for test in tests]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def read_results(path, flags=None):
    # Returns {label: (status, seconds)}, or None when the file is missing,
    # from another tree or from builds with other flags
    if not os.path.exists(path):
        return None
    results = {}
    with open(path, encoding="utf-8") as handle:
        header = [handle.readline().rstrip("\n"), handle.readline().rstrip("\n")]
        if header[0] != "tree %s" % tree_digest():
            return None
        if flags is not None and header[1].split()[1:] != list(flags):
            return None
        for line in handle:
            label, _, status, seconds = line.split()
            results[label] = (status, float(seconds))
    return results


# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
# Runs cmd to its end or until timeout and returns the exit code, whether it
# timed out and the CPU seconds of the process and every child it reaped.
# os.wait4 gives the CPU of this one child, which the resource totals of the
# runner cannot while other threads run builds and tests.
def run_timed(cmd, output, timeout=None):
    process = subprocess.Popen(cmd, stdout=output, stderr=subprocess.STDOUT,
                               start_new_session=timeout is not None)
    expired = threading.Event()

    def kill():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, kill) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, expired.is_set(), usage.ru_utime + usage.ru_stime


def read_make_list(path, name):
    # The words of "name += \\" and its continuation lines
    words = []
    inside = False
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            text = line.strip()
            if text.startswith(name + " +="):
                inside = True
                text = text[len(name) + 3:]
            elif not inside:
                continue
            words += [word for word in text.split() if word != "\\"]
            if not text.endswith("\\"):
                inside = False
    return words


def coroutine_share(path):
    # Fraction of the file's bytes inside top-level VlCoroutine functions
    total = inside = 0
    in_coroutine = False
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            total += len(line)
            if line.startswith("VlCoroutine ") and line.rstrip().endswith("{"):
                in_coroutine = True
            if in_coroutine:
                inside += len(line)
                if line.startswith("}"):
                    in_coroutine = False
    return inside / total if total else 0.0


def write_if_changed(path, text):
    # An unchanged group keeps its date, so make and ccache see it unchanged
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            if handle.read() == text:
                return
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)


def group_files(out_dir, prefix, names):
    # Files in name order fill groups of a quarter of the total size, and a
    # file of more than a quarter is compiled alone
    sizes = {name: os.path.getsize(os.path.join(out_dir, name + ".cpp")) for name in names}
    budget = sum(sizes.values()) / OUTPUT_GROUPS
    alone = sorted(name for name in names if sizes[name] > budget)
    groups = [[]]
    filled = 0
    for name in sorted(name for name in names if sizes[name] <= budget):
        if filled >= budget:
            groups.append([])
            filled = 0
        groups[-1].append(name)
        filled += sizes[name]
    result = list(alone)
    for index, members in enumerate(group for group in groups if group):
        group = "%s_%d" % (prefix, index)
        lines = ["// Generated by run_tests.py, groups of Verilator output"]
        lines += ['#include "%s.cpp"' % name for name in members]
        write_if_changed(os.path.join(out_dir, group + ".cpp"), "\n".join(lines) + "\n")
        result.append(group)
    return result


def make_command(build, jobs):
    classes = os.path.join(build.out_dir, "V%s_classes.mk" % build.top)
    fast = read_make_list(classes, "VM_CLASSES_FAST")
    slow = read_make_list(classes, "VM_CLASSES_SLOW")
    cold = [name for name in fast
            if coroutine_share(os.path.join(build.out_dir, name + ".cpp")) > COLD_SHARE]
    hot = [name for name in fast if name not in cold]
    prefix = "V%s_csh" % build.top
    fast_groups = group_files(build.out_dir, prefix + "_fast", hot)
    slow_groups = group_files(build.out_dir, prefix + "_slow", slow + cold)
    cmd = (["make", "-C", build.out_dir, "-f", "V%s.mk" % build.top, "-j", str(jobs)]
           + MAKE_FLAGS
           + ["VM_CLASSES_FAST=%s" % " ".join(fast_groups),
              "VM_CLASSES_SLOW=%s" % " ".join(slow_groups)])

    # Every object goes on the link line ahead of the runtime, fast ones
    # first. The linker keeps the first copy of each inline template it
    # meets, and from the archive it took copies from -O0 objects that made
    # the top-level test read_many a fifth slower. A small design is
    # compiled as one file and has no separate objects.
    with open(classes, encoding="utf-8") as handle:
        parallel = "VM_PARALLEL_BUILDS = 1" in handle.read().splitlines()
    if parallel:
        objects = (fast_groups + read_make_list(classes, "VM_SUPPORT_FAST")
                   + slow_groups + read_make_list(classes, "VM_SUPPORT_SLOW"))
        cmd.append("USER_LDFLAGS=%s" % " ".join(name + ".o" for name in objects))
    return cmd


def run_build(build, jobs, extra_flags=()):
    os.makedirs(build.out_dir, exist_ok=True)
    for flist in build.flists:
        if not os.path.exists(flist):
            build.note = "file list %s missing" % flist
            build.log = build.note + "\n"
            return build
    cmd = ["verilator"] + VERILATOR_FLAGS + ["-Mdir", build.out_dir]
    if not build.top_in_flist:
        cmd += ["--top-module", build.top]
    for flist in build.flists:
        cmd += ["-f", flist]
    cmd += build.flags
    cmd += list(extra_flags)
    log_path = os.path.join(build.out_dir, "build.log")
    start = time.time()
    try:
        with open(log_path, "w", encoding="utf-8") as handle:
            handle.write(" ".join(cmd) + "\n")
            handle.flush()
            returncode, _, build.cpu = run_timed(cmd, handle)
            if returncode == 0:
                make = make_command(build, jobs)
                handle.write(" ".join(make) + "\n")
                handle.flush()
                returncode, _, cpu = run_timed(make, handle)
                build.cpu += cpu
    except OSError as error:
        build.note = "cannot start the build: %s" % error
        build.log = build.note + "\n"
        return build
    build.seconds = time.time() - start
    with open(log_path, "a", encoding="utf-8") as handle:
        handle.write("build wall %.1f s, cpu %.1f s\n" % (build.seconds, build.cpu))
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        build.log = handle.read()
    build.ok = returncode == 0 and os.path.exists(build.binary)
    if not build.ok:
        build.note = "build failed (rc %d)" % returncode
    return build


def judge(test, log_text, returncode):
    lines = log_text.splitlines()
    bad = [line for line in lines if line.startswith(FAIL_PREFIXES)]
    if test.kind == "unit":
        passed_line = ("PASS %s" % test.name) in lines
        failed_line = any(line.startswith("FAIL") for line in lines)
        if failed_line:
            bad = bad or [next(line for line in lines if line.startswith("FAIL"))]
    else:
        passed_line = "TEST PASSED" in lines
        failed_line = False
    if bad:
        return "FAIL", bad[0][:100]
    if failed_line:
        return "FAIL", "FAIL line in log"
    if returncode != 0:
        return "FAIL", "exit code %d" % returncode
    if not passed_line:
        return "FAIL", "no pass line in log"
    return "PASS", ""


def run_test(test, build, log_dir, timeout, coverage_dir=None, init_seed=None):
    log_path = os.path.join(log_dir, test.label + ".log")
    start = time.time()
    if not build.ok:
        test.status = "FAIL"
        test.note = build.note
        test.build_failed = True
        with open(log_path, "w", encoding="utf-8") as handle:
            handle.write(build.log)
        return test
    cmd = [os.path.abspath(build.binary),
           "+TEST=%s" % test.name,
           "+SEED=%s" % test.seed,
           "+verilator+seed+%s" % (init_seed or test.seed),
           "+verilator+rand+reset+2"] + test.plusargs
    if coverage_dir:
        data = os.path.abspath(os.path.join(coverage_dir, test.label + ".dat"))
        if os.path.exists(data):
            os.remove(data)
        cmd.append("+verilator+coverage+file+%s" % data)
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        returncode, timed_out, test.cpu = run_timed(cmd, handle, timeout)
    test.seconds = time.time() - start
    if timed_out:
        test.status = "FAIL"
        test.note = "timeout after %d s" % timeout
        return test
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        log_text = handle.read()
    test.status, test.note = judge(test, log_text, returncode)
    return test


def schedule(builds, tests, jobs, start_build, start_test):
    # Builds and tests share the job slots, and a test starts as soon as its
    # testbench is built. The top-level testbench is built first with a slot
    # per C++ group, because its build and its tests take longest. Once tests
    # are waiting, builds keep at most half of the slots, so the long
    # top-level tests do not wait for every unit testbench.
    waiting = {build.key: [test for test in tests if test.build_key == build.key]
               for build in builds}
    pending = sorted(builds, key=lambda build: (build.key[0] != "top", -len(waiting[build.key])))
    ready = []
    free = jobs
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        while pending or ready or running:
            while free > 0 and (pending or ready):
                building = sum(width for item, width in running.values() if isinstance(item, Build))
                if pending and (not ready or building < max(1, jobs // 2)):
                    build = pending.pop(0)
                    width = min(OUTPUT_GROUPS, jobs) if build.key[0] == "top" else min(2, jobs)
                    width = min(free, width)
                    running[pool.submit(start_build, build, width)] = (build, width)
                else:
                    test = ready.pop(0)
                    width = 1
                    running[pool.submit(start_test, test)] = (test, width)
                free -= width
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item, width = running.pop(future)
                future.result()
                free += width
                if isinstance(item, Build):
                    ready += waiting[item.key]


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def report(tests, builds):
    width = max([len(test.label) for test in tests] + [len(build.out_dir) for build in builds] + [9])
    print()
    print("%-*s  %7s  %7s" % (width, "Testbench", "Seconds", "CPU"))
    print("%s  %s  %s" % ("-" * width, "-" * 7, "-" * 7))
    for build in builds:
        print("%-*s  %7.1f  %7.1f" % (width, build.out_dir, build.seconds, build.cpu))
    print()
    print("%-*s  %-4s  %-13s  %7s  %7s  %s" % (width, "Test", "Kind", "Result", "Seconds", "CPU",
                                               "Note"))
    print("%s  %s  %s  %s  %s  %s" % ("-" * width, "-" * 4, "-" * 13, "-" * 7, "-" * 7, "-" * 30))
    passed = failed = known = 0
    for test in tests:
        result = test.status
        if test.known and test.status == "FAIL" and not test.build_failed:
            result = "KNOWN ISSUE"
            known += 1
        elif test.status == "PASS":
            passed += 1
            if test.known:
                result = "PASS (listed)"
        else:
            failed += 1
        print("%-*s  %-4s  %-13s  %7.1f  %7.1f  %s" % (width, test.label, test.kind, result,
                                                      test.seconds, test.cpu, test.note))
    print()
    print("cpu: %.0f s in %d builds, %.0f s in %d tests" % (
        sum(build.cpu for build in builds), len(builds), sum(test.cpu for test in tests), len(tests)))
    if known:
        print("%d known issues (failing, listed in the known-issues file)" % known)
    print("%d passed, %d failed" % (passed, failed))
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", help="unit test manifest written by make")
    parser.add_argument("--top", action="store_true", help="run the top-level tests")
    parser.add_argument("--tb-flist", default="dv/tb/tb.f")
    parser.add_argument("--tb-top", default="tb")
    parser.add_argument("--top-tests", default="dv/tests/top_tests.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--build", default="build")
    parser.add_argument("--unit-timeout", type=int, default=300)
    parser.add_argument("--top-timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--extra-flags", default="",
                        help="Verilator options added to every build")
    parser.add_argument("--seed-labels", action="store_true",
                        help="name every top-level test and its log <test>.<seed>")
    parser.add_argument("--init-seed",
                        help="seed of Verilator's initial values, in place of the test seed")
    parser.add_argument("--log-dir", help="test logs go here instead of <build>/test")
    parser.add_argument("--coverage-dir",
                        help="write each test's coverage data here as <test>.dat")
    parser.add_argument("--results", help="write each test's result to this file")
    parser.add_argument("--fresh", action="store_true",
                        help="run nothing, exit 0 when --results holds a result of every "
                             "selected test from this tree and these flags")
    args = parser.parse_args()

    log_dir = args.log_dir or os.path.join(args.build, "test")
    os.makedirs(log_dir, exist_ok=True)
    extra_flags = args.extra_flags.split()
    if args.coverage_dir:
        os.makedirs(args.coverage_dir, exist_ok=True)
    known = read_known_issues(args.known)
    tests = []
    builds = {}
    timeouts = {}

    if args.unit:
        if not os.path.exists(args.unit):
            print("ERROR unit test manifest %s missing" % args.unit)
            return 1
        unit_tests, unit_builds = read_unit_manifest(args.unit, args.build)
        tests += unit_tests
        builds.update(unit_builds)
        timeouts["unit"] = args.unit_timeout

    if args.top:
        timeouts["top"] = args.top_timeout
        if not os.path.exists(args.top_tests):
            missing = Test("top_tests", "top", None, "1", [])
            missing.status = "FAIL"
            missing.note = "%s missing" % args.top_tests
            tests.append(missing)
        else:
            top_tests, top_builds = read_top_tests(args.top_tests, args.tb_flist,
                                                   args.tb_top, args.build, args.seed_labels)
            tests += top_tests
            builds.update(top_builds)
            if not top_tests and not os.path.exists(args.tb_flist):
                missing = Test("top_build", "top", None, "1", [])
                missing.status = "FAIL"
                missing.note = "%s missing" % args.tb_flist
                tests.append(missing)

    # A run that finds nothing to run has checked nothing
    if not tests:
        print("ERROR no tests selected")
        return 1

    labels = [test.label for test in tests]
    duplicates = sorted({label for label in labels if labels.count(label) > 1})
    if duplicates:
        print("ERROR duplicate test names: %s" % " ".join(duplicates))
        return 1
    for test in tests:
        test.known = test.label in known or test.name in known

    if args.fresh:
        results = read_results(args.results, extra_flags) if args.results else None
        return 0 if results is not None and all(label in results for label in labels) else 1

    runnable = [test for test in tests if test.build_key is not None]
    needed = [build for build in builds.values()
              if any(test.build_key == build.key for test in runnable)]
    print("Building %d testbenches, running %d tests" % (len(needed), len(runnable)), flush=True)
    schedule(needed, runnable, args.jobs,
             lambda build, jobs: run_build(build, jobs, extra_flags),
             lambda test: run_test(test, builds[test.build_key], log_dir, timeouts[test.kind],
                                   args.coverage_dir, args.init_seed))
    for build in needed:
        if not build.ok:
            print("  %s: %s (see %s)" % (build.top, build.note,
                                         os.path.join(build.out_dir, "build.log")))

    failed = report(tests, needed)
    if args.results:
        write_results(args.results, tests, extra_flags)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
