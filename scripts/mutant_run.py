#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of the repository and run its test."""

import argparse
import contextlib
import os
import shlex
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants  # noqa: E402

COPIED = ["rtl", "dv", "lint", "scripts", "tools", "Makefile"]
PASS_LINE = "TB_RESULT: PASS"
RESULT_TAG = "TB_RESULT:"
MAX_WAIVERS = 2
SEED = 1


def run_logged(command, cwd, log_path, timeout):
    """Run a command into a log; return its exit code, or None on time-out."""
    with open(log_path, "a") as log:
        log.write(f"$ {command}\n")
        log.flush()
        try:
            process = subprocess.Popen(
                shlex.split(command),
                cwd=cwd,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                start_new_session=True,
            )
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return -1
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            with contextlib.suppress(ProcessLookupError):
                os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def test_passes(log_path, code):
    results = [
        line.strip()
        for line in open(log_path, errors="replace")
        if line.strip().startswith(RESULT_TAG)
    ]
    return code == 0 and results == [PASS_LINE]


def run_test(test, cwd, log_path, args):
    """Return 'no build', 'time-out', 'fail' or 'pass'."""
    fields = {"filelist": f"dv/tb/{test}/tb.f", "top": f"tb_{test}", "seed": SEED}
    if not (Path(cwd) / fields["filelist"]).is_file():
        return "no test"
    if run_logged(args.sim_build.format(**fields), cwd, log_path, args.timeout) != 0:
        return "no build"
    code = run_logged(args.sim_run.format(**fields) + " +out_dir=out", cwd, log_path, args.timeout)
    if code is None:
        return "time-out"
    return "pass" if test_passes(log_path, code) else "fail"


def make_copy(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    ignore = shutil.ignore_patterns("build", "__pycache__")
    for name in COPIED:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, folder / name, ignore=ignore)
        elif source.is_file():
            shutil.copy2(source, folder / name)


def run_mutant(row, args):
    folder = Path(args.out) / row["id"]
    make_copy(folder)
    log_path = folder / "mutant.log"
    target = folder / row["file"]
    number = int(row["line"])
    lines = target.read_text().splitlines(keepends=True) if target.is_file() else []
    if number < 1 or number > len(lines) or lines[number - 1].strip() != row["old"]:
        # a line that only moved stays in the table, at its new number
        moved = [str(index + 1) for index, line in enumerate(lines) if line.strip() == row["old"]]
        return f"moved to {' or '.join(moved)}" if moved else "line gone"
    original = lines[number - 1]
    indentation = original[: len(original) - len(original.lstrip())]
    lines[number - 1] = indentation + row["new"] + "\n"
    target.write_text("".join(lines))
    outcome = run_test(row["test"], folder, log_path, args)
    return {"fail": "killed", "pass": "survived"}.get(outcome, outcome)


def run_baseline(test, args):
    folder = Path(args.out) / f"base-{test}"
    make_copy(folder)
    return run_test(test, folder, folder / "baseline.log", args)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default=str(mutants.TABLE))
    parser.add_argument("--ids", nargs="*", default=[], help="rows to run whatever their state")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300, help="seconds a step")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--sim-run", required=True)
    parser.add_argument("--sim-build", required=True)
    args = parser.parse_args()

    rows = mutants.read_table(args.table)
    waived = [row for row in rows if row["waiver"]]
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
    else:
        chosen = [row for row in rows if row["state"] == mutants.ENABLED]
    print(f"{len(rows)} mutants in {args.table}, {len(chosen)} to run")
    equivalent = [row["id"] for row in rows if row["state"] == "equivalent"]
    if equivalent:
        print(f"proved equivalent by make mutants-equiv, not run here: {' '.join(equivalent)}")
    if not chosen:
        return 0
    Path(args.out).mkdir(parents=True, exist_ok=True)

    tests = sorted({row["test"] for row in chosen})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = dict(zip(tests, pool.map(lambda test: run_baseline(test, args), tests)))
        outcomes = list(pool.map(lambda row: run_mutant(row, args), chosen))

    failures = 0
    for test, outcome in baselines.items():
        if outcome != "pass":
            failures += 1
            print(f"baseline of {test}: {outcome}, log {args.out}/base-{test}/baseline.log")

    width = max(len(row["file"]) for row in chosen) + 6
    print(f"{'id':<5} {'line':<{width}} {'class':<8} {'test':<10} result")
    to_remove = []
    for row, outcome in zip(chosen, outcomes):
        note = ""
        if outcome in ("survived", "time-out"):
            if row["waiver"]:
                note = f"waived: {row['waiver']}"
            else:
                failures += 1
                note = f"log {args.out}/{row['id']}/mutant.log"
        elif outcome in ("line gone", "no build"):
            # the row cannot run, so it fails until it leaves the table
            to_remove.append(row["id"])
            failures += 1
        elif outcome == "no test" or outcome.startswith("moved"):
            failures += 1
        place = f"{row['file']}:{row['line']}"
        print(f"{row['id']:<5} {place:<{width}} {row['class']:<8} {row['test']:<10} {outcome} {note}".rstrip())

    killed = outcomes.count("killed")
    if to_remove:
        print(f"to be removed from the table: {' '.join(to_remove)}")
    if len(waived) > MAX_WAIVERS:
        failures += 1
        print(f"{len(waived)} waivers in the table, at most {MAX_WAIVERS} allowed")
    print(f"{killed} killed, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
