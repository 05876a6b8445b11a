#!/usr/bin/env python3
"""Sign-off table of the unit layouts, one row per unit, from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")

METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "area": "finish__design__instance__area",
    "macros": "finish__design__instance__count__macros",
    "utilization": "finish__design__instance__utilization",
}
DRC_METRIC = "detailedroute__route__drc_errors"

SIGNOFF_LINES = (
    (re.compile(r"^corner (\w+) (max|min) worst_slack (-?[0-9]+\.[0-9]+)$"), "slack"),
    (re.compile(r"^(routed_nets|unrouted_nets|wiring_faults) ([0-9]+)$"), "count"),
)


class ReportError(Exception):
    pass


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    values = {}
    for name, key in keys.items():
        if key not in metrics:
            raise ReportError(f"{path} has no {key}")
        value = metrics[key]
        if not isinstance(value, (int, float)):
            raise ReportError(f"{path}: {key} is {value!r}, not a number")
        values[name] = value
    return values


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    slacks = {}
    counts = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for pattern, kind in SIGNOFF_LINES:
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        if kind == "slack":
            slacks[(match[1], match[2])] = float(match[3])
        else:
            counts[match[1]] = int(match[2])
    for corner in CORNERS:
        for side in ("max", "min"):
            if (corner, side) not in slacks:
                raise ReportError(f"{path} has no {side} slack at corner {corner}")
    for name in ("routed_nets", "unrouted_nets", "wiring_faults"):
        if name not in counts:
            raise ReportError(f"{path} has no {name}")
    return slacks, counts


def unit_row(unit, work):
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT
    results = work / "results" / PLATFORM / unit / VARIANT
    drc = read_metrics(logs / "5_2_route.json", {"drc": DRC_METRIC})
    try:
        row = read_metrics(logs / "6_report.json", METRICS)
    except ReportError as error:
        raise ReportError(f"{error} (router DRC violations: {drc['drc']})") from error
    row.update(drc)
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise ReportError(f"{drc_report} is missing")
    slacks, counts = read_signoff(reports / "6_signoff.rpt")
    row["setup_wc"] = slacks[("WC", "max")]
    row["hold_wc"] = slacks[("WC", "min")]
    row["hold_bc"] = slacks[("BC", "min")]
    row["unrouted"] = counts["unrouted_nets"]
    row["wiring"] = counts["wiring_faults"]
    row["gds"] = (results / "6_final.gds").is_file()
    misses = []
    if row["setup_wc"] < 0 or slacks[("BC", "max")] < 0:
        misses.append("setup")
    if row["hold_wc"] < 0 or row["hold_bc"] < 0:
        misses.append("hold")
    if row["drc"] > 0:
        misses.append("drc")
    if row["unrouted"] > 0 or row["wiring"] > 0:
        misses.append("routing")
    if not row["gds"]:
        misses.append("gds")
    row["result"] = "pass" if not misses else "miss: " + ",".join(misses)
    return row


HEADER = ("unit", "cells", "area um2", "macros", "util", "setup WC", "hold WC",
          "hold BC", "DRC", "unrouted", "result")
ROW = "{:<14} {:>8} {:>10} {:>6} {:>6} {:>9} {:>8} {:>8} {:>5} {:>8}  {}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", metavar="UNIT=FOLDER",
                        help="a unit and the flow's work folder of its layout")
    args = parser.parse_args()

    print(ROW.format(*HEADER))
    status = 0
    for entry in args.units:
        unit, _, folder = entry.partition("=")
        if not folder:
            print(f"pnr-report: '{entry}' is not UNIT=FOLDER", file=sys.stderr)
            return 1
        try:
            row = unit_row(unit, Path(folder))
        except ReportError as error:
            print(ROW.format(unit, *["-"] * 9, f"no result: {error}"))
            status = 1
            continue
        print(ROW.format(unit, row["cells"], f"{row['area']:.0f}", row["macros"],
                         f"{row['utilization']:.2f}", f"{row['setup_wc']:.2f}",
                         f"{row['hold_wc']:.2f}", f"{row['hold_bc']:.2f}", row["drc"],
                         row["unrouted"], row["result"]))
        if row["result"] != "pass":
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
