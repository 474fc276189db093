#!/usr/bin/env python3
"""Run every mutant of the table against its test"""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

import mutants_lib
import run_tests
from mutants_lib import ROOT
from run_command import kill_session, run_measured

BUILD = os.path.join(ROOT, "build", "mutants")

# lines that show a test failed by its own checks: its verdict, an ERROR
# line, a failed assertion or $error, or a $fatal (Verilator prefixes the
# last two with the simulation time in brackets)
CHECK_FAILURES = ("TEST FAILED", "ERROR")

# wall-clock limit of one equivalence proof or of the proof checks, in seconds
PROOF_TIMEOUT = 3600


def make_tree(name, row=None):
    """Copy rtl/ into the build folder, apply a mutant, link dv/ beside it."""
    tree = os.path.join(BUILD, name, "tree")
    shutil.rmtree(os.path.join(BUILD, name), ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(tree, "dv"))
    if row is None:
        return tree, None
    target = os.path.join(tree, row["file"])
    if not os.path.isfile(target):
        return tree, f"file {row['file']} is gone"
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    mutated = mutants_lib.mutate_lines(lines, row)
    if mutated is None:
        places = mutants_lib.moved_to(lines, row)
        where = f", the text is now at line {', '.join(map(str, places))}, renumber the row" if places else ""
        return tree, f"line {row['file']}:{row['line']} no longer reads '{row['old']}'{where}"
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(mutated))
    return tree, None


def kill_line(line):
    return line.startswith(CHECK_FAILURES) or bool(run_tests.ASSERTION.match(line))


def failed_by_checks(log_path):
    for line in run_tests.read_log(log_path):
        if kill_line(line):
            return line.strip()
    return None


def run_one(test, name, row):
    """Return (outcome, detail): killed, survived, or an error that is no kill."""
    tree, problem = make_tree(name, row)
    if problem:
        return "line gone", problem
    workdir = os.path.join(BUILD, name, "test")
    os.makedirs(workdir)
    try:
        command, run = run_tests.compile_command(test, tree, workdir, 1)
    except run_tests.FileListError as error:
        return "build error", str(error)
    compile_log = os.path.join(workdir, "compile.log")
    code, _, _, _ = run_measured(command, compile_log, run_tests.COMPILE_TIMEOUT, tree, run_tests.compile_environment())
    if code != 0:
        return "build error", os.path.relpath(compile_log, ROOT)
    run_log = os.path.join(workdir, "run.log")
    code, _, _, _ = run_measured(run, run_log, test.timeout, workdir, stop_at=None if row is None else kill_line)
    if code is None:
        return "time-out", os.path.relpath(run_log, ROOT)
    reason = failed_by_checks(run_log)
    if reason:
        return "killed", reason[:100]
    passed, detail = run_tests.judge(run_log, code)
    if passed:
        return "survived", os.path.relpath(run_log, ROOT)
    return "no check failed", f"{detail}, {os.path.relpath(run_log, ROOT)}"


def run_proof(command):
    """Run a proof script in its own process group and return (exit code, output), code None on a time-out."""
    process = subprocess.Popen(
        command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, text=True, start_new_session=True
    )
    try:
        output, _ = process.communicate(timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        kill_session(process.pid)
        output, _ = process.communicate()
        return None, output + f"\nERROR: no verdict within {PROOF_TIMEOUT} s, the proof was stopped"
    return process.returncode, output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--ids", default="", help="comma separated ids, all rows by default")
    options = parser.parse_args()

    try:
        rows = mutants_lib.read_table()
        waivers = mutants_lib.read_waivers()
        equivalent = mutants_lib.read_equivalent()
        tests = {test.name: test for test in run_tests.discover(ROOT)}
    except (ValueError, OSError, run_tests.TableError) as error:
        print(f"ERROR: {error}")
        return 1
    if options.ids:
        wanted = options.ids.split(",")
        unknown = sorted(set(wanted) - {row["id"] for row in rows})
        if unknown:
            print(f"ERROR: ids not in the table: {', '.join(unknown)}")
            return 1
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no unit has drawn mutant rows yet")
        print("0 passed, 0 failed")
        return 1
    if len(waivers) > mutants_lib.MAX_WAIVERS:
        print(f"ERROR: {len(waivers)} waivers, at most {mutants_lib.MAX_WAIVERS} are allowed")
        return 1
    missing = sorted({row["test"] for row in rows if row["test"] not in tests})
    if missing:
        print(f"ERROR: tests not in any tests.tsv: {', '.join(missing)}")
        return 1

    # Run the unmutated tests first, a kill means nothing if they fail already.
    # The rows of a test start as soon as its own baseline passes, longest tests
    # first, so that the run does not wait for the slowest baseline.
    names = sorted({row["test"] for row in rows}, key=lambda name: -tests[name].timeout)
    print(f"{len(rows)} mutants, {len(names)} tests, {options.jobs} at a time", flush=True)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        pending = {pool.submit(run_one, tests[name], f"baseline_{name}", None): ("baseline", name) for name in names}
        done = 0
        total = len(rows)
        while pending:
            finished, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                kind, item = pending.pop(future)
                if kind == "baseline":
                    try:
                        outcome, detail = future.result()
                    except Exception as error:  # a runner fault fails the baseline
                        outcome, detail = "runner error", repr(error)
                    mine = [row for row in rows if row["test"] == item]
                    if outcome != "survived":
                        print(f"baseline {item}: FAILS without a mutant ({outcome}: {detail})", flush=True)
                        for row in mine:
                            outcomes[row["id"]] = ("not run", f"test {item} fails without a mutant")
                        total -= len(mine)
                        continue
                    print(f"baseline {item}: passes", flush=True)
                    for row in mine:
                        pending[pool.submit(run_one, tests[item], row["id"], row)] = ("row", row)
                    continue
                row = item
                try:
                    outcomes[row["id"]] = future.result()
                except Exception as error:  # a runner fault is no kill
                    outcomes[row["id"]] = ("runner error", repr(error))
                done += 1
                outcome, detail = outcomes[row["id"]]
                print(
                    f"[{done}/{total}] {row['id']} {row['unit']} {row['file']}:{row['line']} "
                    f"{row['class']}: {outcome.upper()} ({detail})",
                    flush=True,
                )

    # Prove the listed survivors equivalent, a survivor without a proof stays
    # not killed. Only a row whose test ran to a pass on its mutant is a
    # survivor: a moved line, a build error or a time-out is neither proved nor waived.
    killed = [row for row in rows if outcomes[row["id"]][0] == "killed"]
    survived = [row for row in rows if outcomes[row["id"]][0] == "survived"]
    proved = []
    candidates = [row for row in survived if row["id"] in equivalent]

    # check the proof flow on known faults first, no proof counts when it gives a wrong verdict
    if candidates:
        print("checking the equivalence proof on known faults")
        code, output = run_proof(
            [sys.executable, os.path.join(ROOT, "scripts", "mutant_equiv_check.py"), "--jobs", str(options.jobs)]
        )
        for line in output.splitlines():
            if line.startswith(("check ", "ERROR")) or line.endswith("expected verdict"):
                print(line)
        if code != 0:
            print("ERROR: the equivalence proof fails its checks, no mutant counts as proved")
            candidates = []

    for row in candidates:
        code, output = run_proof(
            [sys.executable, os.path.join(ROOT, "scripts", "mutant_equiv.py"), row["id"], "--jobs", str(options.jobs)]
            + equivalent[row["id"]][0]
        )
        print(output.rstrip())
        if code == 0:
            proved.append(row)
            method = "from reset by abc pdr" if "--reset" in equivalent[row["id"]][0] else "by eqy, k-induction"
            print(f"proved equivalent {method}: {row['id']}, {equivalent[row['id']][1]}")

    # summarize
    waived = [row for row in survived if row not in proved and row["id"] in waivers]
    failed = [row for row in rows if row not in killed and row not in proved and row not in waived]
    for row in waived:
        print(f"waived: {row['id']} {outcomes[row['id']][0]}, {waivers[row['id']]}")
    for row in failed:
        outcome, detail = outcomes[row["id"]]
        print(f"not killed: {row['id']} {row['file']}:{row['line']} {outcome} ({detail})")
    for kind in ("control", "data"):
        count = sum(1 for row in rows if row["class"] == kind)
        print(f"{kind}: {count} rows")
    print(f"{len(waived)} waived survivors")
    print(f"{len(killed)} killed, {len(proved)} proved equivalent, {len(waived)} waived, {len(failed)} not killed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
