#!/usr/bin/env python3
"""Merge the Verilator coverage of the last test run and check the RTL against the target."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

# the runner's rules for runs and known issues, without a bytecode cache in scripts/
sys.dont_write_bytecode = True
from run_tests import (  # noqa: E402
    COVERAGE_FILE,
    TB_ROOT,
    find_testbenches,
    judge,
    read_known_issues,
    verilator_seeds,
    read_words,
)

RTL_ROOT = "rtl/"
HEADER = "# SystemC::Coverage-3"
TYPES = ("line", "branch")
COVER_TYPES = ("covergroup", "user")
WAIVER_LINE = re.compile(r'(\S+)\s+"([^"]+)"\s+(\S+)\s+(.+)')


def parse_key(key):
    """Fields of one coverage point key, written as \\x01name\\x02value pairs."""
    fields = {}
    for pair in key.split("\x01")[1:]:
        name, _, value = pair.partition("\x02")
        fields[name] = value
    return fields


def read_data(path):
    """Return [(fields, count)] of a coverage data file, or raise ValueError."""
    lines = path.read_text(errors="strict").splitlines()
    if not lines or lines[0].strip() != HEADER:
        raise ValueError("not a Verilator coverage file")
    points = []
    for line in lines[1:]:
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        points.append((parse_key(key), int(count)))
    if not points:
        raise ValueError("no coverage point")
    return points


def write_data(path, points):
    with open(path, "w") as out:
        out.write(HEADER + "\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def find_data(tests, known):
    """Return the coverage files of the last test run and the runs left out."""
    files, left_out, errors = [], [], []
    names, _ = find_testbenches([])
    for name in names:
        # a testbench of a C reference alone holds no RTL to count
        if not read_words(TB_ROOT / name / "dut"):
            left_out.append(f"{name}: no RTL under test (no dut file), not counted")
            continue
        for seed in verilator_seeds(name):
            run = f"{name}.verilator.{seed}"
            data = tests / name / f"verilator.{seed}" / COVERAGE_FILE
            log = tests / f"{run}.log"
            if not log.is_file():
                errors.append(f"{run}: not run, no {log}")
                continue
            verdict = judge(log)
            if verdict is None:
                if data.is_file():
                    files.append(data)
                else:
                    errors.append(f"{run}: passed but wrote no {data}")
            elif any(fnmatch.fnmatchcase(run, pattern) for pattern in known):
                left_out.append(f"{run}: failed ({verdict}), a known issue, not counted")
            else:
                errors.append(f"{run}: failed ({verdict}), not a known issue")
    return files, left_out, errors


def read_waivers(path):
    """Return [(file, text, kind, reason, place)] of the exclusion list."""
    waivers = []
    for number, raw_line in enumerate(path.read_text().splitlines(), 1):
        if not raw_line.strip() or raw_line.lstrip().startswith("#"):
            continue
        match = WAIVER_LINE.match(raw_line.strip())
        if not match:
            sys.exit(f"{path}:{number}: want a file, the line text in quotes, the kind and a reason")
        waivers.append(match.groups() + (f"{path}:{number}",))
    return waivers


def apply_waivers(points, waivers, listing):
    """Drop the excluded points; return the errors of stale or reached exclusions."""
    errors = []
    for file, text, kind, reason, where in waivers:
        source = Path(file)
        if not source.is_file():
            errors.append(f"{where}: no file {file}")
            continue
        lines = {
            number
            for number, line in enumerate(source.read_text().splitlines(), 1)
            if text in line
        }
        point_type, _, name = kind.partition(".")
        matched = [
            key
            for key in points
            if key[0] == file
            and key[1] in lines
            and key[3] == point_type
            and (not name or key[4] == name)
        ]
        if not matched:
            errors.append(f"{where}: no {kind} point on a line of {file} with '{text}'")
        for key in matched:
            if points[key][1] > 0:
                errors.append(f"{where}: {file}:{key[1]} {kind} is reached {points[key][1]} times")
            listing.write(f"{file}:{key[1]} {key[3]} {key[4]}: {reason}\n")
            del points[key]
    return errors


def span_lines(spans):
    """Line numbers of a list of spans such as 12-13,15."""
    numbers = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def figures(points):
    """Return {unit: {type: [covered, total]}}, with the whole RTL as unit 'all'."""
    table = defaultdict(lambda: {kind: [0, 0] for kind in TYPES})
    for key, (_fields, count) in points.items():
        unit = key[0].split("/")[1]
        for name in (unit, "all"):
            table[name][key[3]][0] += count > 0
            table[name][key[3]][1] += 1
    return table


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def fold(data):
    """Return the RTL points by source place, and the hits of every cover point.

    The counts of every instance and parameter set of a source point are added.
    """
    points, cover = {}, defaultdict(int)
    for fields, count in read_data(data):
        kind = fields.get("t", "")
        if kind in TYPES and fields.get("f", "").startswith(RTL_ROOT):
            key = (fields["f"], int(fields["l"]), int(fields["n"]), kind, fields.get("o", ""))
            if key not in points:
                fields["h"] = fields["page"].split("/", 1)[1]
                points[key] = [fields, 0]
            points[key][1] += count
        elif kind == "covergroup":
            cover[(kind, fields["h"])] += count
        elif kind == "user":
            cover[(kind, f"{fields['page'].split('/', 1)[1]}.{fields['o']}")] += count
    return points, cover


def list_uncovered(points, path):
    """Write every point never reached.

    Verilator counts a point at the end of its statements, so an arm that ends
    in a return is never counted, and it is marked.
    """
    sources = {}
    with open(path, "w") as listing:
        for key in sorted(points):
            if points[key][1] == 0:
                lines = sources.setdefault(key[0], Path(key[0]).read_text().splitlines())
                spans = points[key][0].get("S") or str(key[1])
                text = [lines[number - 1] for number in span_lines(spans)]
                note = " (ends in a return)" if any("return" in line for line in text) else ""
                listing.write(f"{key[0]}:{key[1]} {key[3]} {key[4]}{note}\n")


def check_figures(points, known, target):
    """Print the figures of every unit and the whole RTL; return True on a miss."""
    failed = False
    table = figures(points)
    print(f"{'unit':<8} {'line':>18}  {'branch':>18}")
    for unit in sorted(table, key=lambda name: (name == "all", name)):
        cells = []
        for kind in TYPES:
            covered, total = table[unit][kind]
            cells.append(f"{percent(covered, total):5.1f}% {covered:>5}/{total:<5}")
        print(f"{unit:<8} {cells[0]}  {cells[1]}")
    for unit in sorted(table):
        for kind in TYPES:
            value = percent(*table[unit][kind])
            name = f"coverage.{kind}" + ("" if unit == "all" else f".{unit}")
            listed = [pattern for pattern in known if fnmatch.fnmatchcase(name, pattern)]
            if value >= target:
                if listed:
                    print(f"PASS   {name} {value:.1f}%, listed as a known issue, can be removed")
            elif listed:
                print(f"KNOWN  {name} {value:.1f}% below {target:.0f}% ({known[listed[0]]})")
            else:
                print(f"FAIL   {name} {value:.1f}% below {target:.0f}%")
                failed = True
    return failed


def check_cover(cover, known):
    """Print the cover points never hit; return True on a miss that is not listed."""
    for kind in COVER_TYPES:
        hit = sum(1 for (k, _), count in cover.items() if k == kind and count > 0)
        total = sum(1 for k, _ in cover if k == kind)
        print(f"{kind:<10} {hit} of {total} hit")
    if not any(kind == "covergroup" for kind, _ in cover):
        print("FAIL   coverage.cover: no covergroup in the coverage data")
        return True
    missed = sorted(name for (_, name), count in cover.items() if count == 0)
    if not missed:
        return False
    listed = [pattern for pattern in known if fnmatch.fnmatchcase("coverage.cover", pattern)]
    if listed:
        print(f"KNOWN  coverage.cover {len(missed)} never hit ({known[listed[0]]})")
    else:
        print(f"FAIL   coverage.cover {len(missed)} never hit")
    for name in missed:
        print(f"       {name}")
    return not listed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="build/test", help="output folder of make test")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    known = read_known_issues()

    # coverage files of the last test run
    files, left_out, errors = find_data(Path(args.tests), known)
    for line in left_out:
        print(f"LEFT OUT  {line}")
    for data in files:
        try:
            read_data(data)
        except (OSError, UnicodeDecodeError, ValueError) as error:
            errors.append(f"{data}: unreadable ({error})")
    if errors or not files:
        for line in errors or ["no coverage file found"]:
            print(f"MISSING   {line}")
        print("coverage: failed, coverage data is missing")
        return 1

    merged = out / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged)] + [str(data) for data in files]
    subprocess.run(command, check=True)
    points, cover = fold(merged)

    # exclusions
    failed = False
    waivers = read_waivers(Path(args.waivers))
    with open(out / "excluded.txt", "w") as listing:
        for line in apply_waivers(points, waivers, listing):
            print(f"EXCLUSION {line}")
            failed = True
    print(f"{len(waivers)} exclusions applied from {args.waivers}")

    # annotated sources and the misses
    rtl_data = out / "rtl.dat"
    write_data(rtl_data, [(fields, count) for fields, count in points.values()])
    annotated = out / "annotated"
    command = ["verilator_coverage", "--annotate", str(annotated), "--annotate-all"]
    command += ["--annotate-min", "1", str(rtl_data)]
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
    list_uncovered(points, out / "uncovered.txt")

    failed = check_figures(points, known, args.target) or failed
    failed = check_cover(cover, known) or failed
    print(f"data in {out}, misses in {out / 'uncovered.txt'}")
    print(f"coverage: {'failed' if failed else 'passed'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
