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

TARGETS = {
    "line":   90.0,
    "branch": 90.0,
    "cover":  100.0,
}

RTL_ROOT = "rtl"
CHECKER_ROOT = os.path.join("dv", "chk")
COVER_STATEMENT = re.compile(r"\bcover\s+property\b")


class Point:
    def __init__(self, kind, path, line, span, comment, count):
        self.kind = kind
        self.path = path
        self.line = line
        self.span = span
        self.comment = comment
        self.count = count
        self.excluded = None


class Exclusion:
    def __init__(self, pattern, first, last, reason, source):
        self.pattern = pattern
        self.first = first
        self.last = last
        self.reason = reason
        self.source = source
        self.used = 0

    def matches(self, point):
        return (fnmatch.fnmatch(point.path, self.pattern)
                and self.first <= point.line <= self.last)


# ----------------------------------------------------------------------------
# Input files
# ----------------------------------------------------------------------------
def read_lines(path):
    lines = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if line:
                lines.append((number, line))
    return lines


def expected_tests(unit_manifest, top_tests):
    names = []
    if unit_manifest and os.path.exists(unit_manifest):
        names += [line.split("|", 1)[0].strip() for _, line in read_lines(unit_manifest)]
    if top_tests and os.path.exists(top_tests):
        # A test listed with several seeds writes one data file per seed
        rows = [line.split() for _, line in read_lines(top_tests)]
        listed = [row[0] for row in rows]
        for row in rows:
            seed = row[1] if len(row) > 1 else "1"
            names.append("%s.%s" % (row[0], seed) if listed.count(row[0]) > 1 else row[0])
    return names


def read_exclusions(path):
    # One per line: file (glob), line range (A-B, N or all), reason
    exclusions = []
    errors = []
    for number, line in read_lines(path):
        parts = line.split(None, 2)
        where = "%s:%d" % (path, number)
        if len(parts) < 3:
            errors.append("%s has no reason" % where)
            continue
        pattern, span, reason = parts
        if span == "all":
            first, last = 1, sys.maxsize
        else:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                errors.append("%s has a bad line range %s" % (where, span))
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
        if not glob.glob(pattern):
            errors.append("%s names no existing file (%s)" % (where, pattern))
            continue
        exclusions.append(Exclusion(pattern, first, last, reason, where))
    return exclusions, errors


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    # Drop the hierarchy and the parameterized module name from the key, so a
    # source line is covered when any instance or build reaches it
    merged = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = pattern.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = parse_key(match.group(1))
            kind = fields.get("t", "")
            source = os.path.normpath(os.path.relpath(os.path.abspath(fields.get("f", ""))))
            line = int(fields.get("l", "0"))
            key = (kind, source, line, fields.get("n", ""), fields.get("o", ""))
            if key in merged:
                merged[key].count += int(match.group(2))
            else:
                merged[key] = Point(kind, source, line, fields.get("S", str(line)),
                                    fields.get("o", ""), int(match.group(2)))
    return list(merged.values())


def rtl_files():
    found = []
    for folder, _, names in os.walk(RTL_ROOT):
        found += [os.path.join(folder, name) for name in names
                  if name.endswith((".v", ".vh"))]
    return sorted(os.path.normpath(path) for path in found)


def checker_statements():
    # Cover statements in the checker sources, so an unbuilt one counts as
    # unhit. They are keyed by label, which survives edits above them.
    statements = {}
    for path in sorted(glob.glob(os.path.join(CHECKER_ROOT, "*.sv"))):
        previous = ""
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                code = line.split("//", 1)[0].strip()
                if COVER_STATEMENT.search(code):
                    if ":" in code.split("cover", 1)[0]:
                        label = code.split(":", 1)[0].strip()
                    else:
                        label = previous.rstrip(":").strip() if previous.endswith(":") else ""
                    statements[(os.path.normpath(path), label or "line %d" % number)] = number
                if code:
                    previous = code
    return statements


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    if not total:
        return "%6s %11s" % ("-", "0/0")
    return "%5.1f%% %11s" % (percent(hit, total), "%d/%d" % (hit, total))


def file_table(points, files):
    rows = {path: {"line": [0, 0], "branch": [0, 0], "excluded": 0} for path in files}
    for point in points:
        if point.path not in rows or point.kind not in ("line", "branch"):
            continue
        if point.excluded:
            rows[point.path]["excluded"] += 1
            continue
        rows[point.path][point.kind][1] += 1
        if point.count:
            rows[point.path][point.kind][0] += 1
    return rows


def print_file_table(rows, out):
    width = max(len(path) for path in rows) if rows else 4
    out("%-*s  %18s  %18s  %8s" % (width, "RTL file", "Line", "Branch", "Excluded"))
    out("%s  %s  %s  %s" % ("-" * width, "-" * 18, "-" * 18, "-" * 8))
    totals = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for path in sorted(rows):
        row = rows[path]
        out("%-*s  %18s  %18s  %8d" % (width, path, figure(*row["line"]),
                                       figure(*row["branch"]), row["excluded"]))
        for kind in ("line", "branch"):
            totals[kind][0] += row[kind][0]
            totals[kind][1] += row[kind][1]
        totals["excluded"] += row["excluded"]
    out("%s  %s  %s  %s" % ("-" * width, "-" * 18, "-" * 18, "-" * 8))
    out("%-*s  %18s  %18s  %8d" % (width, "Total", figure(*totals["line"]),
                                   figure(*totals["branch"]), totals["excluded"]))
    return totals


def print_unit_table(rows, out):
    units = {}
    for path, row in rows.items():
        parts = path.split(os.sep)
        unit = parts[1] if len(parts) > 2 else "top"
        entry = units.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        for kind in ("line", "branch"):
            entry[kind][0] += row[kind][0]
            entry[kind][1] += row[kind][1]
    out("%-8s  %18s  %18s" % ("Unit", "Line", "Branch"))
    out("%s  %s  %s" % ("-" * 8, "-" * 18, "-" * 18))
    for unit in sorted(units):
        out("%-8s  %18s  %18s" % (unit, figure(*units[unit]["line"]),
                                  figure(*units[unit]["branch"])))


def cover_table(points, statements, out):
    hits = {key: 0 for key in statements}
    for point in points:
        if point.kind != "user" or not point.path.startswith(CHECKER_ROOT + os.sep):
            continue
        label = point.comment or "line %d" % point.line
        key = (point.path, label)
        hits[key] = hits.get(key, 0) + point.count
        statements.setdefault(key, point.line)
    checkers = {}
    for (path, label), count in hits.items():
        entry = checkers.setdefault(path, [0, 0, []])
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            entry[2].append("%s (line %d)" % (label, statements[(path, label)]))
    width = max([len(path) for path in checkers] + [7])
    out("%-*s  %4s  %5s  %s" % (width, "Checker", "Hit", "Unhit", "Unhit cover points"))
    out("%s  %s  %s  %s" % ("-" * width, "-" * 4, "-" * 5, "-" * 30))
    total_hit = total = 0
    for path in sorted(checkers):
        hit, count, unhit = checkers[path]
        out("%-*s  %4d  %5d  %s" % (width, path, hit, count - hit, ", ".join(sorted(unhit))))
        total_hit += hit
        total += count
    out("%s  %s  %s" % ("-" * width, "-" * 4, "-" * 5))
    out("%-*s  %4d  %5d" % (width, "Total", total_hit, total - total_hit))
    unhit_keys = sorted(key for key, count in hits.items() if not count)
    return total_hit, total, unhit_keys


def read_known_misses(path):
    # Cover points that no test reaches yet, each with its reason: they are
    # reported as a missed target, listed, and not counted as a failure
    known = {}
    if not path:
        return known
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                raise SystemExit("ERROR %s:%d: a known miss needs checker, label and reason"
                                 % (path, number))
            known[(fields[0], fields[1])] = fields[2]
    return known


def uncovered_list(points, files):
    lines = []
    for path in files:
        misses = sorted((point for point in points
                         if point.path == path and point.kind in ("line", "branch")
                         and not point.count and not point.excluded),
                        key=lambda point: point.line)
        if not misses:
            continue
        lines.append("%s: %d points" % (path, len(misses)))
        for point in misses:
            lines.append("  %5d  %-6s  %-10s  lines %s" % (point.line, point.kind,
                                                          point.comment, point.span))
    return lines


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of <test>.dat files")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--unit", help="unit test manifest")
    parser.add_argument("--top-tests", help="top-level test list")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-misses", help="cover points listed as known misses")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    report_lines = []

    def out(text=""):
        print(text)
        report_lines.append(text)

    # Exclusions
    if not os.path.exists(args.exclusions):
        print("ERROR exclusion file %s missing" % args.exclusions)
        return 1
    exclusions, errors = read_exclusions(args.exclusions)
    if errors:
        for error in errors:
            print("ERROR %s" % error)
        return 1

    # Merge
    data_files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not data_files:
        print("ERROR no coverage data in %s" % args.data)
        return 1
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, check=False)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout)
        print("ERROR verilator_coverage could not merge the data")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotate"),
                    merged], stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)

    points = read_points(merged)
    whole = [rule for rule in exclusions if rule.first == 1 and rule.last == sys.maxsize]
    files = [path for path in rtl_files()
             if not any(fnmatch.fnmatch(path, rule.pattern) for rule in whole)]
    for point in points:
        if point.kind not in ("line", "branch"):
            continue
        for rule in exclusions:
            if rule.matches(point):
                point.excluded = rule
                rule.used += 1
                break

    # Tests
    names = expected_tests(args.unit, args.top_tests)
    present = {os.path.splitext(os.path.basename(path))[0] for path in data_files}
    missing = [name for name in names if name not in present]
    out()
    out("Coverage data from %d of %d tests" % (len(names) - len(missing), len(names)))
    for name in missing:
        out("  no data from %s (failed, timed out or not built; see its test log)" % name)

    # RTL files
    out()
    rows = file_table(points, files)
    totals = print_file_table(rows, out)
    out()
    print_unit_table(rows, out)

    # Cover points
    out()
    cover_hit, cover_total, cover_unhit = cover_table(points, checker_statements(), out)
    known_misses = read_known_misses(args.known_misses)

    # Exclusions
    out()
    out("Exclusions from %s" % args.exclusions)
    for rule in exclusions:
        note = "" if rule.used else "  (matches no coverage point)"
        span = "all" if rule.last == sys.maxsize else "%d-%d" % (rule.first, rule.last)
        out("  %-40s %-10s %4d points%s" % (rule.pattern, span, rule.used, note))

    # Uncovered points
    gaps = uncovered_list(points, files)
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(gaps) + "\n")

    # Against target
    measured = {
        "line":   (totals["line"][0], totals["line"][1]),
        "branch": (totals["branch"][0], totals["branch"][1]),
        "cover":  (cover_hit, cover_total),
    }
    labels = {"line": "Line", "branch": "Branch", "cover": "Cover points"}
    out()
    out("%-12s  %18s  %7s  %s" % ("Metric", "Measured", "Target", "Result"))
    out("%s  %s  %s  %s" % ("-" * 12, "-" * 18, "-" * 7, "-" * 6))
    passed = failed = 0
    for metric in ("line", "branch", "cover"):
        hit, total = measured[metric]
        ok = total > 0 and percent(hit, total) >= TARGETS[metric]
        result = "PASS" if ok else "FAIL"
        listed = metric == "cover" and not ok and total > 0 and \
            all(key in known_misses for key in cover_unhit)
        if listed:
            result = "MISSED, every unhit point listed as a known miss"
        out("%-12s  %18s  %6.1f%%  %s" % (labels[metric], figure(hit, total),
                                          TARGETS[metric], result))
        if listed:
            continue
        passed += ok
        failed += not ok
    for key in cover_unhit:
        if key in known_misses:
            out("known miss: %s %s: %s" % (key[0], key[1], known_misses[key]))
        else:
            out("unhit cover point not listed: %s %s" % key)
    for key in sorted(set(known_misses) - set(cover_unhit)):
        out("listed known miss is hit now or gone, remove it: %s %s" % key)
    out()
    out("Uncovered points are listed in %s" % os.path.join(args.out, "uncovered.txt"))
    out("%d passed, %d failed" % (passed, failed))

    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report_lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
