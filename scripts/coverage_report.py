#!/usr/bin/env python3
# ============================================================================
# coverage_report.py
# Merge coverage data and check it against target
# ============================================================================

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TARGETS = {"line": 90.0, "branch": 90.0, "user": 100.0}
LABELS  = {"line": "Line", "branch": "Branch", "user": "Cover points"}
COVER   = r"(\w+)\s*:\s*cover\s+property\b"


def read_points(path):
    # A point of a module is counted once, whatever its instance or build, so
    # the hierarchy is dropped from the key before counts are added
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            if raw.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", raw.rstrip("\n"))
            if not match:
                sys.exit("ERROR %s: cannot read line: %s" % (path, raw.strip()))
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            key = (fields["t"], os.path.relpath(fields["f"]), int(fields["l"]), fields.get("n", ""),
                   fields.get("o", ""))
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser(description="Merge coverage data and check it against target")
    parser.add_argument("--data", required=True, help="folder of <test>.dat files")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--unit", required=True, help="unit test manifest")
    parser.add_argument("--top-tests", required=True, help="top-level test list")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-misses", required=True)
    args = parser.parse_args()
    report = []

    def out(text=""):
        print(text)
        report.append(text)

    # Exclusions and known misses
    exclusions = []
    for line in run_tests.read_lines(args.exclusions):
        fields = line.split(None, 2)
        span = re.fullmatch(r"all|(\d+)(?:-(\d+))?", fields[1] if len(fields) > 1 else "")
        if len(fields) < 3 or not span or not glob.glob(fields[0]):
            sys.exit("ERROR %s: needs an existing file, a line range and a reason: %s"
                     % (args.exclusions, line))
        first = int(span.group(1) or 1)
        last = int(span.group(2) or span.group(1) or sys.maxsize)
        exclusions.append([fields[0], first, last, fields[2], 0])
    known = {}
    for line in run_tests.read_lines(args.known_misses):
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit("ERROR %s: needs checker, cover point and reason: %s" % (args.known_misses, line))
        known[(fields[0], fields[1])] = fields[2]

    # Merge
    data = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not data:
        sys.exit("ERROR no coverage data in %s" % args.data)
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotate"), merged],
                   stdout=subprocess.DEVNULL, check=True)
    points = read_points(merged)

    # Tests without data, each named as the runner names its data file
    unit_tests, _ = run_tests.read_unit_manifest(args.unit, args.out)
    names = [test.label for test in unit_tests + run_tests.read_top_list(args.top_tests)]
    missing = [name for name in names if not os.path.exists(os.path.join(args.data, name + ".dat"))]
    out("Coverage data from %d of %d tests" % (len(names) - len(missing), len(names)))
    for name in missing:
        out("  no data from %s, see its test log" % name)

    # Line and branch points of the RTL
    units = {}
    uncovered = {}
    for (kind, path, line, _, _), count in sorted(points.items(), key=lambda item: item[0][1:3]):
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        rule = next((rule for rule in exclusions
                     if fnmatch.fnmatch(path, rule[0]) and rule[1] <= line <= rule[2]), None)
        if rule:
            rule[4] += 1
            continue
        unit = units.setdefault(path.split("/")[1] if path.count("/") > 1 else "top",
                                {"line": [0, 0], "branch": [0, 0]})
        unit[kind][0] += count > 0
        unit[kind][1] += 1
        if not count:
            uncovered.setdefault(path, []).append("%d%s" % (line, "b" if kind == "branch" else ""))

    # Cover points, with every statement in the checkers counted, built or not
    covers = {}
    for path in sorted(glob.glob("dv/chk/*.sv")):
        text = open(path, encoding="utf-8").read()
        if len(re.findall(r"\bcover\s+property\b", text)) != len(re.findall(COVER, text)):
            sys.exit("ERROR %s: every cover property needs a label" % path)
        covers.update({(path, label): 0 for label in re.findall(COVER, text)})
    for (kind, path, _, _, comment), count in points.items():
        if kind == "user" and path.startswith("dv/chk/"):
            covers[(path, comment)] = covers.get((path, comment), 0) + count
    unhit = sorted(key for key, count in covers.items() if not count)

    # Tables
    def figure(hit, total):
        return "%d/%d (%.1f%%)" % (hit, total, 100.0 * hit / total) if total else "none"

    form = "%-8s  %-20s  %-20s"
    out()
    out(form % ("Unit", "Line", "Branch"))
    out(form % ("-" * 8, "-" * 20, "-" * 20))
    totals = {"line": [0, 0], "branch": [0, 0], "user": [len(covers) - len(unhit), len(covers)]}
    for name in sorted(units):
        for kind in ("line", "branch"):
            totals[kind] = [a + b for a, b in zip(totals[kind], units[name][kind])]
        out(form % (name, figure(*units[name]["line"]), figure(*units[name]["branch"])))
    out()
    out("Exclusions from %s" % args.exclusions)
    for pattern, first, last, _, used in exclusions:
        span = "all" if last == sys.maxsize else "%d-%d" % (first, last)
        out("  %-40s %-10s %4d points%s" % (pattern, span, used, "" if used else ", matches none"))
    out()
    out("Uncovered points, by line (b for a branch point)")
    for path, lines in sorted(uncovered.items()):
        out("  %-40s %s" % (path, " ".join(lines)))

    form = "%-12s  %-20s  %-6s  %s"
    out()
    out(form % ("Metric", "Measured", "Target", "Result"))
    out(form % ("-" * 12, "-" * 20, "-" * 6, "-" * 6))
    passed = failed = 0
    for kind in ("line", "branch", "user"):
        hit, total = totals[kind]
        ok = total > 0 and 100.0 * hit / total >= TARGETS[kind]
        listed = kind == "user" and total > 0 and all(key in known for key in unhit)
        result = "PASS" if ok else "MISSED, every unhit point is a known miss" if listed else "FAIL"
        out(form % (LABELS[kind], figure(hit, total), "%.0f%%" % TARGETS[kind], result))
        passed += ok
        failed += not ok and not listed
    for key in unhit:
        out("known miss %s %s: %s" % (key + (known[key],)) if key in known else "unhit, not listed %s %s" % key)
    for key in sorted(set(known) - set(unhit)):
        out("known miss is hit or gone, remove it: %s %s" % key)
    out()
    out("%d passed, %d failed" % (passed, failed))

    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
