#!/usr/bin/env python3
"""Print the figures of a finished layout flow run from its report metrics."""

import json
import sys
from pathlib import Path

FIGURES = [
    ("standard cells", "finish__design__instance__count__stdcell"),
    ("cell area (um2)", "finish__design__instance__area__stdcell"),
    ("core area (um2)", "finish__design__core__area"),
    ("utilization", "finish__design__instance__utilization"),
    ("worst setup slack (ps)", "finish__timing__setup__ws"),
    ("setup total negative slack (ps)", "finish__timing__setup__tns"),
    ("worst hold slack (ps)", "finish__timing__hold__ws"),
    ("hold total negative slack (ps)", "finish__timing__hold__tns"),
]
ROUTE_DRC = "detailedroute__route__drc_errors"


def main():
    logs = Path(sys.argv[1])
    report = logs / "6_report.json"
    route = logs / "5_2_route.json"
    if not report.is_file() or not route.is_file():
        print(f"no finished layout run in {logs}")
        return 1
    metrics = json.loads(report.read_text())
    metrics.update(json.loads(route.read_text()))
    for label, key in FIGURES + [("router DRC violations", ROUTE_DRC)]:
        print(f"{label:<34} {metrics.get(key, 'not reported')}")
    failed = metrics.get(ROUTE_DRC, 1) != 0
    failed |= metrics.get("finish__timing__setup__ws", -1) < 0
    failed |= metrics.get("finish__timing__hold__ws", -1) < 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
