"""Prove surviving mutants equivalent to the design with eqy.

Each row in state "equivalent" (or each row named with --ids) is applied to a
copy of the RTL, and eqy compares the unit's top module before and after the
change. A row passes only when eqy proves every partition equivalent. A row's
own file in dv/mutants/equiv is added after the common strategies, so the
strategies it adds are tried last.
"""

import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import mutants

EQUIVALENT = "equivalent"
# per-row additions to the proof, such as signals left unmatched
EXTRA = "dv/mutants/equiv/{}.eqy"


def file_list(root, unit):
    paths = []
    for name in ("rtl/common/common.f", f"rtl/{unit}/{unit}.f"):
        for line in (root / name).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("//"):
                paths.append(str((root / line).resolve()))
    return paths


def prove(row, args):
    folder = Path(args.out) / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    # both sides are copied at once, so a change to the tree during the
    # proof reaches neither
    gold_root = folder / "gold"
    gate_root = folder / "gate"
    shutil.copytree("rtl", gold_root / "rtl")
    shutil.copytree(gold_root / "rtl", gate_root / "rtl")
    target = gate_root / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "line gone"
    original = lines[number - 1]
    indentation = original[: len(original) - len(original.lstrip())]
    lines[number - 1] = indentation + row["new"] + "\n"
    target.write_text("".join(lines))

    unit = row["unit"]
    top = f"gv_{unit}"
    (folder / "gold.f").write_text("\n".join(file_list(gold_root, unit)) + "\n")
    (folder / "gate.f").write_text("\n".join(file_list(gate_root, unit)) + "\n")
    read = "read_slang -f {} --top {} --allow-toplevel-iface-ports"
    extra = Path(EXTRA.format(row["id"]))
    (folder / "proof.eqy").write_text(
        "[gold]\n"
        f"{read.format('gold.f', top)}\nprep -top {top}\nmemory_map\n\n"
        "[gate]\n"
        f"{read.format('gate.f', top)}\nprep -top {top}\nmemory_map\n\n"
        "[strategy sat]\nuse sat\ndepth 5\n\n"
        "[strategy sby]\nuse sby\ndepth 8\nengine smtbmc bitwuzla\n\n"
        + (extra.read_text() if extra.is_file() else "")
    )
    log_path = folder / "eqy.log"
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(
                ["eqy", "-f", "-j", str(args.jobs), "proof.eqy"],
                cwd=folder,
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=args.timeout,
            ).returncode
    except subprocess.TimeoutExpired:
        return "time-out"
    text = log_path.read_text()
    if code == 0 and "Successfully proved designs equivalent" in text:
        return "proved"
    return "not proved"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default=str(mutants.TABLE))
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--out", default="build/mutants-equiv")
    args = parser.parse_args()

    rows = mutants.read_table(args.table)
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
    else:
        chosen = [row for row in rows if row["state"] == EQUIVALENT]
    if not chosen:
        print("no mutant to prove")
        return 1
    Path(args.out).mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=2) as pool:
        outcomes = list(pool.map(lambda row: prove(row, args), chosen))
    failures = 0
    for row, outcome in zip(chosen, outcomes):
        print(f"{row['id']:<5} {row['file']}:{row['line']} {outcome}")
        failures += outcome != "proved"
    print(f"{len(chosen) - failures} proved, {failures} not proved")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
