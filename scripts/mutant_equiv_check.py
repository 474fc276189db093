#!/usr/bin/env python3
"""Check that the mutant equivalence proof gives the expected verdict on known faults"""

import argparse
import os
import sys

import mutant_equiv
import mutants_lib
from mutants_lib import ROOT

CHECKS = os.path.join(ROOT, "dv", "mutants", "checks", "checks.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "options", "expect", "reason"]


def read_checks(path=CHECKS):
    rows = []
    for number, fields in mutants_lib.tsv_rows(path):
        if len(fields) != len(COLUMNS) or fields[6] not in ("pass", "fail"):
            raise mutants_lib.row_error(path, number, f"expected {len(COLUMNS)} columns and pass or fail")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=1, help="eqy partitions proved at a time")
    options = parser.parse_args()
    try:
        rows = read_checks()
    except (ValueError, OSError) as error:
        print(f"ERROR: {error}")
        return 1
    if not rows:
        print("ERROR: no proof checks in the table")
        return 1

    # run each check and compare its verdict
    wrong = []
    for row in rows:
        argv = [row["id"], "--jobs", str(options.jobs)]
        if row["options"] != "-":
            argv += row["options"].split()
        code = mutant_equiv.prove(row, mutant_equiv.parse(argv))
        verdict = "pass" if code == 0 else "fail"
        method = "reset miter" if "--reset" in argv else "eqy"
        if verdict == row["expect"]:
            print(f"check {row['id']} {method}: {verdict} as expected")
        else:
            print(f"check {row['id']} {method}: WRONG, {verdict} where {row['expect']} is expected, {row['reason']}")
            wrong.append(row["id"])

    print(f"{len(rows) - len(wrong)} of {len(rows)} proof checks give the expected verdict")
    if wrong:
        print(f"ERROR: the proof flow gives a wrong verdict on {', '.join(wrong)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
