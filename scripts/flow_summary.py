#!/usr/bin/env python3
"""Print the figures of a synthesis or layout run and fail on a missed target.

A missing report, a missing section or a figure that cannot be read fails the
run, as a negative slack, an unrouted net or a router DRC violation does.
"""

import argparse
import json
import re
import sys
from pathlib import Path

SYNTH_SECTIONS = ["results", "area", "cells", "worst setup slack", "setup paths", "layout estimate"]
SYNTH_FIGURES = [
    ("cells", r"^cells (\d+)$"),
    ("registers", r"^registers (\d+)$"),
    ("area (um2)", r"^area ([\d.]+)$"),
    ("worst setup slack (ps)", r"^worst slack (-?[\d.]+)$"),
    ("setup total negative slack (ps)", r"^total negative slack (-?[\d.]+)$"),
]

CORNERS = ["WC", "BC"]
LAYOUT_FIGURES = [
    ("standard cells", "finish__design__instance__count__stdcell"),
    ("macros", "finish__design__instance__count__macros"),
    ("cell area (um2)", "finish__design__instance__area__stdcell"),
    ("core area (um2)", "finish__design__core__area"),
    ("utilization", "finish__design__instance__utilization"),
]
CORNER_FIGURES = [
    ("worst setup slack (ps)", "setup_ws"),
    ("setup total negative slack (ps)", "setup_tns"),
    ("worst hold slack (ps)", "hold_ws"),
    ("hold total negative slack (ps)", "hold_tns"),
]
ROUTE_DRC = ("router DRC violations", "detailedroute__route__drc_errors")


class Missing(Exception):
    pass


def synth(log_path):
    if not log_path.is_file():
        raise Missing(f"no synthesis log {log_path}")
    text = log_path.read_text()
    sections = set(re.findall(r"^== (.+)$", text, re.M))
    for section in SYNTH_SECTIONS:
        if section not in sections:
            raise Missing(f"section '{section}' missing in {log_path}")
    results = text.split("== results", 1)[1].split("\n== ", 1)[0]
    figures = {}
    for label, pattern in SYNTH_FIGURES:
        match = re.search(pattern, results, re.M)
        if not match:
            raise Missing(f"'{label}' missing in the results of {log_path}")
        figures[label] = float(match.group(1))
        print(f"{label:<34} {match.group(1)}")
    estimate = text.split("== layout estimate", 1)[1].split("\n== ", 1)[0]
    slacks = [float(value) for value in re.findall(r"^Path from .* slack (-?[\d.]+)$", estimate, re.M)]
    unused = re.findall(r"^Module .* the aim leaves (-?[\d.]+) unused$", estimate, re.M)
    if not slacks or not unused:
        raise Missing(f"no path or aim in the layout estimate of {log_path}")
    # path slacks count against the aimed share of the period
    margin = min(slacks) + min(float(value) for value in unused)
    print(f"{'estimated slack in layout (ps)':<34} {margin:.4f}")
    return figures["worst setup slack (ps)"] >= 0 and margin >= 0


def metric(metrics, key, source):
    if key not in metrics:
        raise Missing(f"'{key}' missing in {source}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise Missing(f"'{key}' in {source} is not a number: {value!r}")
    return value


def corners(log_path):
    """Read the slacks of each corner and the unrouted nets from the corner report."""
    if not log_path.is_file():
        raise Missing(f"no corner report {log_path}")
    text = log_path.read_text()
    for section in ("corners", "routing"):
        if not re.search(rf"^== {section}$", text, re.M):
            raise Missing(f"section '{section}' missing in {log_path}")
    slacks = {}
    for line in re.findall(r"^corner .*$", text, re.M):
        words = line.split()
        if len(words) != 10:
            raise Missing(f"unparsed line in {log_path}: {line}")
        slacks[words[1]] = {words[i]: float(words[i + 1]) for i in range(2, 10, 2)}
    match = re.search(r"^unrouted nets (\d+)$", text, re.M)
    if not match:
        raise Missing(f"'unrouted nets' missing in {log_path}")
    return slacks, int(match.group(1))


def layout(run):
    logs = [p for p in (run / "logs").glob("*/*/*") if p.is_dir()]
    if len(logs) != 1:
        raise Missing(f"no single finished layout run in {run}")
    route = logs[0] / "5_2_route.json"
    finish = logs[0] / "6_report.json"
    metrics = {}
    for source in (route, finish):
        if not source.is_file():
            raise Missing(f"no report {source}")
        metrics[source] = json.loads(source.read_text())
    slacks, unrouted = corners(logs[0] / "6_corners.log")
    passed = True
    for label, key in LAYOUT_FIGURES:
        print(f"{label:<34} {metric(metrics[finish], key, finish)}")
    for corner in CORNERS:
        if corner not in slacks:
            raise Missing(f"corner {corner} missing in {logs[0] / '6_corners.log'}")
        for label, key in CORNER_FIGURES:
            value = slacks[corner][key]
            print(f"{label + ' ' + corner:<34} {value:.2f}")
            passed &= value >= 0
    label, key = ROUTE_DRC
    value = metric(metrics[route], key, route)
    print(f"{label:<34} {value}")
    print(f"{'unrouted nets':<34} {unrouted}")
    passed &= value == 0 and unrouted == 0
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=["synth", "layout"])
    parser.add_argument("path", type=Path, help="synthesis log, or the folder of a layout run")
    args = parser.parse_args()
    try:
        passed = synth(args.path) if args.kind == "synth" else layout(args.path)
    except (Missing, ValueError, json.JSONDecodeError) as error:
        print(f"FAIL: {error}")
        return 1
    print("PASS" if passed else "FAIL: a target is missed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
