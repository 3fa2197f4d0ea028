#!/usr/bin/env python3
"""Run every testbench under dv/tb in the simulator and in Verilator."""

import argparse
import contextlib
import fnmatch
import os
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TB_ROOT = Path("dv/tb")
KNOWN_ISSUES = Path("dv/known_issues.txt")
DEFAULT_SEEDS = [1, 2]
COVERAGE_FILE = "coverage.dat"
RESULT_TAG = "TB_RESULT:"
PASS_LINE = "TB_RESULT: PASS"

running = set()
running_lock = threading.Lock()
stopping = threading.Event()


def read_words(path):
    """Lines of a small list file, without blanks and # comments."""
    if not path.is_file():
        return []
    lines = []
    for raw_line in path.read_text().splitlines():
        line = raw_line.split("#", 1)[0].strip()
        if line:
            lines.append(line)
    return lines


def read_known_issues():
    """Return {run name or pattern: reason} from the known-issues list."""
    issues = {}
    for line in read_words(KNOWN_ISSUES):
        pattern, _, reason = line.partition(" ")
        issues[pattern] = reason.strip() or "no reason given"
    return issues


def find_testbenches(only):
    """Names with a tb.f, and names whose tb_<name>.sv has no tb.f beside it."""
    names = sorted(p.parent.name for p in TB_ROOT.glob("*/tb.f"))
    sources = TB_ROOT.glob("*/tb_*.sv")
    unlisted = sorted(p.parent.name for p in sources if p.stem == f"tb_{p.parent.name}")
    unlisted = [name for name in unlisted if name not in names]
    if only:
        missing = [name for name in only if name not in names + unlisted]
        if missing:
            sys.exit(f"no testbench named {' '.join(missing)} under {TB_ROOT}")
        names = [name for name in names if name in only]
        unlisted = [name for name in unlisted if name in only]
    return names, unlisted


SIM_ONLY = "sim-only"


def read_seed_table(name):
    """Return [(seed, runs in Verilator)] from a seeds file.

    A seed followed by the word sim-only runs in the simulator alone, for cases
    too long for a Verilator build without optimization; the seeds file gives the
    reason beside it.
    """
    table = []
    for line in read_words(TB_ROOT / name / "seeds"):
        words = line.split()
        if len(words) > 2 or (len(words) == 2 and words[1] != SIM_ONLY):
            sys.exit(f"{TB_ROOT / name / 'seeds'}: cannot read the line '{line}'")
        table.append((int(words[0]), len(words) == 1))
    if table and not any(in_verilator for _, in_verilator in table):
        sys.exit(f"{TB_ROOT / name / 'seeds'}: no seed runs in Verilator")
    return table or [(seed, True) for seed in DEFAULT_SEEDS]


def read_seeds(name):
    return [seed for seed, _ in read_seed_table(name)]


def verilator_seeds(name):
    return [seed for seed, in_verilator in read_seed_table(name) if in_verilator]


def plan_runs(names, args):
    """Return the runs, Verilator builds first because they take longest.

    Every run gets a folder of its own, passed to the testbench as +out_dir, so
    runs of one seed in the simulator and in Verilator never share a file. The
    Verilator build runs with the first seed, and the runs of the other seeds
    come last and wait for it. A coverage file left by an earlier run is
    removed, so that a run that writes none is seen.
    """
    out = Path(args.out)
    builds, simulations, later = [], [], []

    def add_run(runs, name, kind, seed, steps, template, fields):
        run_dir = out / name / f"{kind}.{seed}"
        run_dir.mkdir(parents=True, exist_ok=True)
        (run_dir / COVERAGE_FILE).unlink(missing_ok=True)
        command = template.format(**fields, seed=seed, out_dir=run_dir)
        steps.append((f"{command} +out_dir={run_dir}", args.timeout))
        run = {"name": f"{name}.{kind}.{seed}", "steps": steps}
        runs.append(run)
        return run

    for name in names:
        folder = TB_ROOT / name
        fields = {"filelist": str(folder / "tb.f"), "top": f"tb_{name}"}
        seeds = read_seeds(name)
        built_seeds = verilator_seeds(name)
        dut = read_words(folder / "dut")

        build_dir = out / name / "verilator"
        build_dir.mkdir(parents=True, exist_ok=True)
        build_fields = dict(fields, dir=str(build_dir))
        build_step = (args.verilator_build.format(**build_fields), args.build_timeout)
        build = {"done": threading.Event(), "ok": False}
        first = add_run(
            builds, name, "verilator", built_seeds[0], [build_step], args.verilator_run, build_fields
        )
        first["builds"] = build
        for seed in built_seeds[1:]:
            run = add_run(later, name, "verilator", seed, [], args.verilator_run, build_fields)
            run["needs"] = build
        if dut:
            command = f"{args.sim_run} {args.sim_random_state}"
            add_run(simulations, name, "random", seeds[0], [], command, dict(fields, dut=dut[0]))
        for seed in seeds:
            add_run(simulations, name, "sim", seed, [], args.sim_run, fields)
    return builds + simulations + later


def run_step(command, log, timeout):
    """Run one command into the open log; return its exit code, or None on time-out."""
    log.write(f"$ {command}\n")
    log.flush()
    if stopping.is_set():
        log.write("not started, the test run was stopped\n")
        return -1
    try:
        process = subprocess.Popen(
            shlex.split(command),
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
    except OSError as error:
        log.write(f"cannot start: {error}\n")
        return -1
    with running_lock:
        running.add(process)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        with contextlib.suppress(ProcessLookupError):
            os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None
    finally:
        with running_lock:
            running.discard(process)


def judge(log_path):
    """Return the reason a finished run did not pass, or None."""
    results = []
    with open(log_path, errors="replace") as log:
        for line in log:
            line = line.strip()
            if line.startswith(RESULT_TAG):
                results.append(line)
    if not results:
        return "no TB_RESULT line"
    if len(results) > 1:
        return f"{len(results)} TB_RESULT lines"
    if results[0] != PASS_LINE:
        return results[0]
    return None


def execute(run, out):
    log_path = out / f"{run['name']}.log"
    run["log"] = str(log_path)
    run["reason"] = None
    needs = run.get("needs")
    if needs:
        needs["done"].wait()
        if not needs["ok"]:
            run["steps"] = []
            run["reason"] = "build failed"
    start = time.monotonic()
    built = run.get("builds")
    with open(log_path, "w") as log:
        if run["reason"]:
            log.write("not started, the Verilator build failed\n")
        try:
            for index, (command, timeout) in enumerate(run["steps"]):
                code = run_step(command, log, timeout)
                if built and index == 0:
                    built["ok"] = code == 0
                    built["done"].set()
                if code is None:
                    run["reason"] = f"time-out after {timeout} s"
                    break
                if code != 0:
                    last = index == len(run["steps"]) - 1
                    run["reason"] = f"exit code {code}" if last else "build failed"
                    break
        finally:
            if built:
                built["done"].set()
    run["seconds"] = time.monotonic() - start
    verdict = judge(log_path)
    if run["reason"] is None:
        run["reason"] = verdict
    elif verdict and verdict.startswith(RESULT_TAG):
        run["reason"] += f", {verdict}"
    return run


def stop(signal_number, _frame):
    """Kill every running step's process group, then leave."""
    stopping.set()
    with running_lock:
        for process in running:
            with contextlib.suppress(ProcessLookupError):
                os.killpg(process.pid, signal.SIGKILL)
    sys.exit(128 + signal_number)


def report(runs):
    """Print one line a run and the summary; return the count of unexpected failures."""
    known = read_known_issues()
    passed = failed = known_failed = known_passed = 0
    width = max(len(run["name"]) for run in runs)
    for run in sorted(runs, key=lambda r: r["name"]):
        listed = [pattern for pattern in known if fnmatch.fnmatchcase(run["name"], pattern)]
        head = f"{run['name']:<{width}} {run['seconds']:6.1f} s"
        if run["reason"] is None:
            passed += 1
            if listed:
                known_passed += 1
                print(f"PASS   {head}  listed as a known issue, can be removed from the list")
            else:
                print(f"PASS   {head}")
        elif listed:
            known_failed += 1
            print(f"KNOWN  {head}  {run['reason']} ({known[listed[0]]})")
        else:
            failed += 1
            print(f"FAIL   {head}  {run['reason']}, log {run['log']}")

    if known_passed:
        print(f"{known_passed} runs listed in {KNOWN_ISSUES} passed")
    print(f"{known_failed} known issues failed ({len(known)} listed in {KNOWN_ISSUES})")
    print(f"{passed} passed, {failed} failed")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300, help="seconds a simulation")
    parser.add_argument("--build-timeout", type=int, default=600, help="seconds a Verilator build")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--only", nargs="*", default=[], help="testbench names")
    parser.add_argument("--sim-run", required=True)
    parser.add_argument("--sim-random-state", required=True)
    parser.add_argument("--verilator-build", required=True)
    parser.add_argument("--verilator-run", required=True)
    args = parser.parse_args()

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names, unlisted = find_testbenches(args.only)
    if not names and not unlisted:
        print(f"no testbench found under {TB_ROOT}")
        print("0 passed, 1 failed")
        return 1
    runs = plan_runs(names, args)
    print(f"{len(runs)} runs of {len(names)} testbenches on {args.jobs} jobs")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = list(pool.map(lambda run: execute(run, out), runs))
    for name in unlisted:
        reason = f"no {TB_ROOT / name / 'tb.f'}"
        runs.append({"name": f"{name}.files", "reason": reason, "seconds": 0.0, "log": "none"})

    return 1 if report(runs) else 0


if __name__ == "__main__":
    sys.exit(main())
