#!/usr/bin/env python3
# ============================================================================
# synth_report.py
# Synthesis figures checked against the area targets
# ============================================================================

import argparse
import collections
import re
import sys

# Area targets of the specification
FLOP_LIMIT = 24000
AREA_LIMIT_UM2 = 30000.0

FLOP_CELL = re.compile(r"^DFF")
LATCH_CELL = re.compile(r"^DHL|^DLL")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
STAT_CELL = re.compile(r"^\s*(\d+)\s+\S+\s+([A-Za-z_][\w]*)\s*$")
STAT_TOTAL = re.compile(r"^\s*\d+\s+\S+\s+cells\s*$")
WARNING = re.compile(r"^Warning: (.*)$")
CHIP_AREA = re.compile(r"Chip area for module '\\?(\S+)':\s*([0-9.]+)")
LIB_CELL = re.compile(r"\bcell\s*\(\s*\"?([\w]+)\"?\s*\)")
LIB_AREA = re.compile(r"\barea\s*:\s*([0-9.]+)")
SLACK_LINE = re.compile(r"^synth_timing (setup|hold) (\w+) (-?[0-9.]+)\s*$")
CROSS_COUNT = re.compile(r"^synth_timing cross_pairs (\d+) over (\d+)\s*$")
CROSS_LINE = re.compile(r"^synth_timing cross (u_\w+) (u_\w+) ([0-9.]+) (\S+)\s*$")


class ReportError(Exception):
    pass


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}")


# ----------------------------------------------------------------------------
# Parsers
# ----------------------------------------------------------------------------
def macro_areas(lib_paths):
    areas = {}
    for path in lib_paths:
        text = read_text(path)
        cell = LIB_CELL.search(text)
        area = LIB_AREA.search(text, cell.end()) if cell else None
        if not area:
            raise ReportError(f"no cell area in {path}")
        areas[cell.group(1)] = float(area.group(1))
    return areas


def stat_counts(path, design):
    text = read_text(path)
    # The statistic is printed once per module; the last block is the one kept
    block = text.rsplit(f"=== {design} ===", 1)
    if len(block) != 2:
        raise ReportError(f"no statistic for {design} in {path}")
    counts = collections.Counter()
    in_cells = False
    for line in block[1].splitlines():
        if STAT_TOTAL.match(line):
            in_cells = True
            continue
        match = STAT_CELL.match(line)
        if in_cells and match:
            counts[match.group(2)] += int(match.group(1))
    area = CHIP_AREA.search(block[1])
    if not counts or not area or area.group(1) != design:
        raise ReportError(f"no cell list or chip area for {design} in {path}")
    return counts, float(area.group(2))


def netlist_flops(path):
    # Flops keep the name of the register they hold, so the first part of an
    # instance name is the unit instance. A flop named after a net of the top
    # level, or left unnamed by the mapper, is counted as top level.
    per_unit = collections.Counter()
    latches = 0
    for line in read_text(path).splitlines():
        match = INSTANCE.match(line)
        if not match:
            continue
        cell, name = match.group(1), match.group(2).lstrip("\\")
        if LATCH_CELL.match(cell):
            latches += 1
        if not FLOP_CELL.match(cell):
            continue
        head, dot, _ = name.partition(".")
        per_unit[head if dot and head.startswith("u_") else "top level"] += 1
    return per_unit, latches


def yosys_warnings(paths):
    # Bit-indexed repeats of one warning are folded into one line
    warnings = []
    for path in paths:
        for line in read_text(path).splitlines():
            match = WARNING.match(line)
            if match:
                warnings.append(re.sub(r"\s*\[\d+\]", "[*]", match.group(1)))
    return collections.Counter(warnings)


def timing_slacks(path):
    slacks = {}
    for line in read_text(path).splitlines():
        match = SLACK_LINE.match(line.strip())
        if match:
            slacks[match.group(1)] = (match.group(2), float(match.group(3)))
    for check in ("setup", "hold"):
        if check not in slacks:
            raise ReportError(f"no {check} slack line in {path}")
    return slacks


def cross_paths(path):
    count = None
    rows = []
    for line in read_text(path).splitlines():
        match = CROSS_COUNT.match(line.strip())
        if match:
            count, budget = int(match.group(1)), int(match.group(2))
        match = CROSS_LINE.match(line.strip())
        if match:
            rows.append((float(match.group(3)), match.group(1), match.group(2), match.group(4)))
    if count is None or count != len(rows):
        raise ReportError(f"no complete list of paths between units in {path}")
    return budget, sorted(rows, reverse=True)


def worst_paths(path, count):
    lines = read_text(path).splitlines()
    rows = []
    for line in lines[2:]:
        if not line.strip():
            break
        rows.append(line.rstrip())
    if not rows:
        raise ReportError(f"no path summary in {path}")
    return lines[0], rows[:count]


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def status(met):
    return "MET" if met else "MISSED"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--design", required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--timing-log", required=True)
    parser.add_argument("--timing-report", required=True)
    parser.add_argument("--macro-libs", nargs="+", required=True)
    parser.add_argument("--yosys-logs", nargs="+", required=True)
    args = parser.parse_args()

    try:
        areas = macro_areas(args.macro_libs)
        counts, chip_area = stat_counts(args.stat, args.design)
        per_unit, latches = netlist_flops(args.netlist)
        slacks = timing_slacks(args.timing_log)
        cross_budget, cross_rows = cross_paths(args.timing_log)
        path_header, path_rows = worst_paths(args.timing_report, 5)
        warnings = yosys_warnings(args.yosys_logs)
    except ReportError as error:
        print(f"ERROR synth report: {error}")
        return 1

    stat_flops = sum(n for cell, n in counts.items() if FLOP_CELL.match(cell))
    flops = sum(per_unit.values())
    if flops != stat_flops:
        print(f"ERROR synth report: netlist holds {flops} flops, statistic {stat_flops}")
        return 1

    macros = {cell: counts[cell] for cell in sorted(areas) if counts[cell]}
    macro_area = sum(areas[cell] * n for cell, n in macros.items())
    cell_area = chip_area - macro_area
    setup_corner, setup = slacks["setup"]
    hold_corner, hold = slacks["hold"]

    print(f"Synthesis of {args.design}")
    print()
    print(f"  {'Unit':<16}{'Flip-flops':>12}")
    for unit in sorted(per_unit, key=lambda u: (u == "top level", u)):
        print(f"  {unit:<16}{per_unit[unit]:>12}")
    print(f"  {'total':<16}{flops:>12}")
    print()
    print(f"  {'Macro':<22}{'Count':>6}{'Area um^2':>12}")
    for cell, n in macros.items():
        print(f"  {cell:<22}{n:>6}{areas[cell] * n:>12.1f}")
    print()
    print(f"  {'Figure':<34}{'Result':>12}  {'Target':<14}Status")
    print(f"  {'flip-flops':<34}{flops:>12}  {'< ' + str(FLOP_LIMIT):<14}"
          f"{status(flops < FLOP_LIMIT)}")
    print(f"  {'standard-cell area (um^2)':<34}{cell_area:>12.1f}  "
          f"{'< ' + format(AREA_LIMIT_UM2, '.0f'):<14}{status(cell_area < AREA_LIMIT_UM2)}")
    print(f"  {'setup slack ' + setup_corner + ', ideal clock (ps)':<34}{setup:>12.1f}  "
          f"{'>= 0':<14}{status(setup >= 0)}")
    print(f"  {'hold slack ' + hold_corner + ', ideal clock (ps)':<34}{hold:>12.1f}  "
          f"{'-':<14}not checked before CTS")
    print()
    if latches:
        print(f"  NOTE {latches} latch cells in the netlist")
    for cell in sorted(set(areas) - set(macros)):
        print(f"  NOTE {cell} is listed in the config but not instantiated")
    for text, n in sorted(warnings.items()):
        print(f"  NOTE yosys warning ({n} bits or times): {text}")
    print(f"  Paths between units over {cross_budget} ps at {setup_corner}, worst per pair")
    print(f"    {'From':<10}{'To':<10}{'Length ps':>10}  Endpoint")
    for length, source, sink, endpoint in cross_rows:
        print(f"    {source:<10}{sink:<10}{length:>10.1f}  {endpoint}")
    print(f"  Worst setup paths at {setup_corner}")
    print(f"    {path_header}")
    for row in path_rows:
        print(f"    {row}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
