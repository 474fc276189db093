#!/usr/bin/env python3
"""Draw mutants of one unit"""

import argparse
import glob
import hashlib
import os
import shutil
import subprocess
import sys

import mutants_lib
from mutants_lib import ROOT, TABLE, TABLE_HEADER

BUILD = os.path.join(ROOT, "build", "mutants", "draw")


def random_source(seed, path):
    """Write a fixed byte stream for shuf, so the same seed gives the same draw."""
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def unit_files(unit):
    folder = unit[3:] if unit.startswith("lr_") else unit
    files = sorted(glob.glob(os.path.join(ROOT, "rtl", folder, "*.v")))
    return [os.path.relpath(path, ROOT) for path in files]


def known_tests():
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import run_tests

    return {test.name for test in run_tests.discover(ROOT)}


def builds(relpath, number, new_text, top):
    """Lint a copy of rtl/ with the mutant applied; errors refuse the row."""
    tree = os.path.join(BUILD, "tree")
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    target = os.path.join(tree, relpath)
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    lines[number - 1] = new_text
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    command = [
        "verilator",
        "--lint-only",
        "-Wno-fatal",
        "rtl/lint/verilator.vlt",
        "-f",
        "rtl/lr_top.f",
        "--top-module",
        top,
    ]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    return result.returncode == 0, result.stderr


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", help="unit name, for example lr_asg")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--test", required=True, help="test that must fail on these mutants")
    parser.add_argument("--seed", default=None, help="draw seed, the unit name by default")
    parser.add_argument("--top", default=None, help="module linted with the mutant, the unit by default")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, change nothing")
    parser.add_argument("--first-id", type=int, default=0, help="number the new rows from here at least")
    options = parser.parse_args()

    unit = options.unit if options.unit.startswith("lr_") else f"lr_{options.unit}"
    seed = options.seed or unit
    files = unit_files(unit)
    if not files:
        print(f"ERROR: no RTL files for {unit}")
        return 1
    if options.test not in known_tests():
        print(f"ERROR: test {options.test} is not in any tests.tsv")
        return 1
    rows = mutants_lib.read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max(options.first_id, 1 + max((int(row["id"][1:]) for row in rows), default=0))

    # list the candidate lines
    candidates = []
    contents = {}
    for relpath in files:
        with open(os.path.join(ROOT, relpath), encoding="utf-8") as handle:
            contents[relpath] = handle.read().split("\n")
        for number, text in enumerate(contents[relpath], 1):
            if (relpath, number) not in taken and mutants_lib.is_candidate(text):
                if mutants_lib.find_mutations(text):
                    candidates.append(f"{relpath}:{number}")
    print(f"{unit}: {len(candidates)} candidate lines in {len(files)} files")

    # shuffle them with a fixed random source
    os.makedirs(BUILD, exist_ok=True)
    source = os.path.join(BUILD, "random_source")
    random_source(seed, source)
    shuffled = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(candidates) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()

    # take lines in shuffled order, half control and half data
    quota = {"control": (options.count + 1) // 2, "data": options.count // 2}
    added = []
    for item in shuffled:
        if sum(quota.values()) == 0:
            break
        relpath, number = item.rsplit(":", 1)
        number = int(number)
        text = contents[relpath][number - 1]
        mutations = mutants_lib.find_mutations(text)
        digest = hashlib.sha256(f"{seed}:{item}".encode()).digest()
        mutation = mutations[digest[0] % len(mutations)]
        kind = mutants_lib.classify(text, mutation)
        if quota[kind] == 0:
            continue
        new_text = mutation.apply(text)
        ok, log = builds(relpath, number, new_text, options.top or unit)
        if not ok:
            first = log.strip().splitlines()[0] if log.strip() else "lint failed"
            print(f"refused {item} ({mutation.operator}): mutant does not build: {first}")
            continue
        row = [
            f"M{next_id:03d}",
            unit,
            relpath,
            str(number),
            kind,
            text.strip(),
            new_text.strip(),
            options.test,
        ]
        next_id += 1
        quota[kind] -= 1
        added.append(row)
        print(f"drew {row[0]} {item} {kind} {mutation.operator}: {row[6]}")

    if sum(quota.values()) != 0:
        print(f"WARNING: only {len(added)} of {options.count} rows could be drawn")
    if options.dry_run:
        print("dry run, table unchanged")
        return 0 if added else 1
    if not os.path.exists(TABLE):
        os.makedirs(os.path.dirname(TABLE), exist_ok=True)
        with open(TABLE, "w", encoding="utf-8") as handle:
            handle.write(TABLE_HEADER)
    with open(TABLE, "a", encoding="utf-8") as handle:
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"added {len(added)} rows to {os.path.relpath(TABLE, ROOT)}")
    return 0 if len(added) == options.count else 1


if __name__ == "__main__":
    sys.exit(main())
