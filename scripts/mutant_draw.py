#!/usr/bin/env python3
"""Draw one-line faults in a unit's RTL and append them to the mutant table."""

import argparse
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants  # noqa: E402

CLASSES = ["control", "data"]


def shuf_pick(items):
    """One item drawn by shuf, or None."""
    if not items:
        return None
    text = "".join(f"{index}\n" for index in range(len(items)))
    drawn = subprocess.run(["shuf", "-n", "1"], input=text, capture_output=True, text=True, check=True)
    return items[int(drawn.stdout)]


def candidates(unit, kind, operators, taken):
    """Lines of the unit where an operator of this class applies."""
    found = []
    for path in sorted(Path("rtl", unit).glob("*.sv")):
        for number, indentation, code in mutants.code_lines(path):
            if (str(path), number) in taken:
                continue
            faults = [(op, op.apply(code)) for op in operators if op.kind == kind]
            faults = [(op, new) for op, new in faults if new is not None]
            if faults:
                found.append((str(path), number, code, faults))
    return found


def next_id(rows):
    numbers = [int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()]
    return max(numbers, default=0) + 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, default=2, help="rows to draw, half of them control")
    parser.add_argument("--test", help="catching testbench, the unit's own by default")
    parser.add_argument("--table", default=str(mutants.TABLE))
    args = parser.parse_args()

    if not Path("rtl", args.unit).is_dir():
        sys.exit(f"no unit rtl/{args.unit}")
    test = args.test or args.unit
    if not Path("dv/tb", test, "tb.f").is_file():
        print(f"note: no testbench dv/tb/{test} yet")

    operators = mutants.read_operators()
    rows = mutants.read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    number = next_id(rows)
    drawn = []
    for index in range(args.count):
        kind = CLASSES[index % len(CLASSES)]
        line = shuf_pick(candidates(args.unit, kind, operators, taken))
        if line is None:
            print(f"no {kind} line left in rtl/{args.unit}")
            continue
        path, line_number, code, faults = line
        operator, new = shuf_pick(faults)
        taken.add((path, line_number))
        drawn.append(
            {
                "id": f"M{number:03d}",
                "unit": args.unit,
                "file": path,
                "line": line_number,
                "class": kind,
                "operator": operator.name,
                "test": test,
                "state": mutants.PENDING,
                "waiver": "",
                "old": code,
                "new": new,
            }
        )
        number += 1

    mutants.append_rows(drawn, args.table)
    for row in drawn:
        print(f"{row['id']} {row['file']}:{row['line']} {row['class']} {row['operator']}")
        print(f"    - {row['old']}")
        print(f"    + {row['new']}")
    return 0 if len(drawn) == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
