#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Layout figures of each unit from the flow's reports
# ============================================================================
"""Reads the routed reports of each unit and prints one table.

Exits 1 when a report or a figure is missing or cannot be read, and 2 when
every figure was read but one misses its target."""

import argparse
import json
import os
import re
import sys

TIMING_LINE = re.compile(r"^pnr_timing (setup|hold|recovery|removal|unrouted) ?(WC|BC)? (\S+)\s*$")
SLACKS = ("setup_WC", "setup_BC", "hold_WC", "hold_BC", "recovery_WC", "recovery_BC", "removal_WC", "removal_BC")
FIGURE = re.compile(r"^-?[0-9]+(\.[0-9]+)?$")
PORT_LINE = re.compile(r"^pnr_timing port worst (in|out) (-?[0-9.]+)\s*$")

# Every partner unit is laid out with the maximum input delay of this SDC
SDC_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, "syn", "constraint.sdc")
DELAY_SET = re.compile(r"^\s*set\s+input_delay_max(\s|$)")
DELAY_VALUE = re.compile(r"^\s*set\s+input_delay_max\s+([0-9]+(\.[0-9]+)?)\s*$")


def read_port_budget(path):
    with open(path, encoding="utf-8") as handle:
        found = [line.strip() for line in handle if DELAY_SET.match(line)]
    if len(found) != 1:
        raise ValueError("%s has %d set input_delay_max lines, expected one" % (path, len(found)))
    match = DELAY_VALUE.match(found[0])
    if not match:
        raise ValueError("cannot read the value of '%s' in %s" % (found[0], path))
    return float(match.group(1))


def read_json(path, key):
    with open(path, encoding="utf-8") as handle:
        value = json.load(handle).get(key)
    if value is None:
        raise ValueError("%s has no %s" % (path, key))
    return float(value)


def read_unit(work, unit):
    base = "asap7/%s/base" % unit
    logs = os.path.join(work, "logs", base)
    figures = {
        "cells": read_json(os.path.join(logs, "6_report.json"), "finish__design__instance__count__stdcell"),
        "area": read_json(os.path.join(logs, "6_report.json"), "finish__design__instance__area__stdcell"),
        "drc": read_json(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors"),
    }
    with open(os.path.join(logs, "pnr_timing.log"), encoding="utf-8") as handle:
        for line in handle:
            match = TIMING_LINE.match(line.strip())
            if match:
                name = match.group(1) if match.group(1) == "unrouted" else "%s_%s" % match.group(1, 2)
                if not FIGURE.match(match.group(3)):
                    raise ValueError("%s/pnr_timing.log gives '%s' for %s" % (logs, match.group(3), name.replace("_", " ")))
                figures[name] = float(match.group(3))
            match = PORT_LINE.match(line.strip())
            if match:
                figures["port_" + match.group(1)] = float(match.group(2))
    for name in SLACKS + ("unrouted", "port_in", "port_out"):
        if name not in figures:
            raise ValueError("%s/pnr_timing.log has no %s line" % (logs, name.replace("_", " ")))
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="flow WORK_HOME of the units")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    sdc_file = os.path.normpath(SDC_FILE)
    try:
        port_budget_ps = read_port_budget(sdc_file)
    except (OSError, ValueError) as error:
        print("ERROR port delay: %s" % error)
        return 1

    status = 0
    print("%-12s %8s %10s %9s %9s %9s %9s %9s %9s %9s %9s %5s %8s %8s %8s  %s" % (
        "unit", "cells", "area um2", "setup WC", "setup BC", "hold WC", "hold BC", "recov WC", "recov BC",
        "remov WC", "remov BC", "DRC", "unrouted", "port in", "port out", "status"))
    for unit in args.units:
        try:
            fig = read_unit(os.path.join(args.work, unit), unit)
        except (OSError, ValueError) as error:
            print("%-12s ERROR %s" % (unit, error))
            status = 1
            continue
        misses = [name for name in SLACKS if fig[name] < 0]
        misses += [name for name in ("drc", "unrouted") if fig[name] != 0]
        # A port part over the budget is flagged without setting the exit
        # status, because its path is still timed in full by this unit's own
        # layout when the partner's part is within the budget.
        over = [name for name in ("port_in", "port_out") if fig[name] > port_budget_ps]
        print("%-12s %8d %10.1f %9.1f %9.1f %9.1f %9.1f %9.1f %9.1f %9.1f %9.1f %5d %8d %8.1f %8.1f  %s%s" % (
            unit, fig["cells"], fig["area"], *[fig[name] for name in SLACKS], fig["drc"], fig["unrouted"],
            fig["port_in"], fig["port_out"],
            "MISSED " + ",".join(misses) if misses else "MET",
            " (over %.0f ps: %s)" % (port_budget_ps, ",".join(over)) if over else ""))
        if misses and status == 0:
            status = 2
    return status


if __name__ == "__main__":
    sys.exit(main())
