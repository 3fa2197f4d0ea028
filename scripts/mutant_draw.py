#!/usr/bin/env python3
"""Draw one-line faults in the RTL of one or more units and append them to the mutant table."""

import argparse
import fnmatch
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants  # noqa: E402

CLASSES = ["control", "data"]
TESTS = Path("dv/mutants/tests.txt")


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


def catching_test(path, unit):
    """The testbench named for the file in the test list, or the unit's own."""
    for line in TESTS.read_text().splitlines() if TESTS.is_file() else []:
        fields = line.split("#", 1)[0].split()
        if len(fields) == 2 and fnmatch.fnmatch(path, fields[0]):
            return fields[1]
    return unit


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--unit", required=True, nargs="+", help="one row each, then rows from all of them")
    parser.add_argument("--count", type=int, help="rows to draw, one per unit by default")
    parser.add_argument("--test", help="catching testbench of every row, else from the test list")
    parser.add_argument("--table", default=str(mutants.TABLE))
    args = parser.parse_args()

    for unit in args.unit:
        if not Path("rtl", unit).is_dir():
            sys.exit(f"no unit rtl/{unit}")
    count = len(args.unit) if args.count is None else args.count

    operators = mutants.read_operators()
    rows = mutants.read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    number = next_id(rows)
    drawn = []
    for index in range(count):
        # each row takes the class that the whole table has fewer of
        classes = [row["class"] for row in rows + drawn]
        kind = min(CLASSES, key=classes.count)
        units = [args.unit[index]] if index < len(args.unit) else args.unit
        found = [line for unit in units for line in candidates(unit, kind, operators, taken)]
        line = shuf_pick(found)
        if line is None:
            print(f"no {kind} line left in {' '.join('rtl/' + unit for unit in units)}")
            continue
        path, line_number, code, faults = line
        operator, new = shuf_pick(faults)
        unit = Path(path).parent.name
        test = args.test or catching_test(path, unit)
        if not Path("dv/tb", test, "tb.f").is_file():
            print(f"note: no testbench dv/tb/{test} yet")
        taken.add((path, line_number))
        drawn.append(
            {
                "id": f"M{number:03d}",
                "unit": unit,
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
        print(f"{row['id']} {row['file']}:{row['line']} {row['class']} {row['operator']} {row['test']}")
        print(f"    - {row['old']}")
        print(f"    + {row['new']}")
    return 0 if len(drawn) == count else 1

if __name__ == "__main__":
    sys.exit(main())
