#!/usr/bin/env python3
"""Find the shipped builds and write one flat file list for each."""

import argparse
import shlex
import sys
from pathlib import Path

COMMON_LIST = Path("rtl/common/common.f")
DESIGN_LIST = Path("rtl/gv_venc.f")
DESIGN_TOP = "gv_venc_top"
NOT_UNITS = {"common", "top"}
LIST_OPTIONS = {"-f", "-F"}
VALUE_OPTIONS = {"-I", "-D", "-U", "-y", "-v"}


def expand(list_path, seen_lists=None):
    """Return the words of a file list with nested lists read in place."""
    if seen_lists is None:
        seen_lists = set()
    list_path = Path(list_path)
    if list_path in seen_lists:
        return []
    seen_lists.add(list_path)
    words = []
    for raw_line in list_path.read_text().splitlines():
        line = raw_line.split("//", 1)[0]
        if line.lstrip().startswith("#"):
            continue
        words.extend(shlex.split(line))
    result = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in LIST_OPTIONS and index + 1 < len(words):
            nested = Path(words[index + 1])
            if word == "-F":
                nested = list_path.parent / nested
            result.extend(expand(nested, seen_lists))
            index += 2
            continue
        if word in VALUE_OPTIONS and index + 1 < len(words):
            result.extend(words[index : index + 2])
            index += 2
            continue
        result.append(word)
        index += 1
    return result


def unique(words):
    """Drop repeated source files and options, keeping the first place."""
    kept = []
    seen = set()
    index = 0
    while index < len(words):
        word = words[index]
        item = (word,)
        step = 1
        if word in VALUE_OPTIONS and index + 1 < len(words):
            item = (word, words[index + 1])
            step = 2
        if item not in seen:
            seen.add(item)
            kept.extend(item)
        index += step
    return kept


def source_files(words):
    return {w for w in words if w.endswith((".sv", ".v", ".svh", ".vh"))}


def find_builds():
    """Return (name, top, words) for every shipped build."""
    builds = []
    design_files = set()
    if DESIGN_LIST.is_file():
        words = unique(expand(DESIGN_LIST))
        design_files = source_files(words)
        builds.append(("venc", DESIGN_TOP, words))
    for unit_list in sorted(Path("rtl").glob("*/*.f")):
        unit = unit_list.parent.name
        if unit in NOT_UNITS or unit_list.stem != unit:
            continue
        unit_words = expand(unit_list)
        if source_files(unit_words) & design_files:
            continue
        words = unique(expand(COMMON_LIST) + unit_words)
        builds.append((unit, f"gv_{unit}", words))
    return builds


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="build/lists", help="folder for the flat lists")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name, top, words in find_builds():
        (out / f"{name}.f").write_text("\n".join(words) + "\n")
        (out / f"{name}.top").write_text(top + "\n")
        print(name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
