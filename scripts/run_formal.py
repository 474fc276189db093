#!/usr/bin/env python3
"""Run every SymbiYosys proof"""

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys
import time

from run_tests import kill_session

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TIMEOUT = 3600
SBY_DEPTH = 20
MODES = ("bmc", "prove", "cover")


class ProofError(Exception):
    pass


def read_tasks(path):
    """Return the mode and depth of every task of a .sby file, in file order."""
    sections = {}
    section = None
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            text = raw.split("#")[0].strip()
            match = re.fullmatch(r"\[(\w+)\]", text)
            if match:
                section = match.group(1)
                sections.setdefault(section, [])
            elif text and section:
                sections[section].append(text)
    # a task line is a task name, optionally followed by tags that option lines can name
    tasks = []
    tags = {}
    for text in sections.get("tasks") or [""]:
        words = text.split()
        if not all(re.fullmatch(r"\w+", word) for word in words):
            raise ProofError(f"task line '{text}' is not a task name with plain tags")
        task = words[0] if words else ""
        tasks.append(task)
        for name in [task] + words[1:]:
            tags.setdefault(name, []).append(task)
    settings = {task: {} for task in tasks}
    for text in sections.get("options", []):
        match = re.fullmatch(r"(?:(\w+):\s*)?(\w+)\s+(\S+)", text)
        if not match:
            raise ProofError(f"option line '{text}' not understood")
        if match.group(1) and match.group(1) not in tags:
            raise ProofError(f"option line '{text}' names no task or tag of the file")
        for name in tags[match.group(1)] if match.group(1) else tasks:
            settings[name][match.group(2)] = match.group(3)
    result = []
    for task in tasks:
        mode = settings[task].get("mode")
        if mode not in MODES:
            raise ProofError(f"task '{task}' has mode {mode}, not one of {', '.join(MODES)}")
        depth = settings[task].get("depth", str(SBY_DEPTH))
        if not depth.isdigit():
            raise ProofError(f"task '{task}' has depth {depth}")
        result.append((task, mode, int(depth)))
    return result


def check_bound(path, tasks):
    """A file named _bmcN holds bounded proofs to depth N, every other file unbounded ones."""
    match = re.search(r"_bmc(\d+)$", os.path.splitext(os.path.basename(path))[0])
    for task, mode, depth in tasks:
        if mode == "bmc" and not match:
            raise ProofError(f"task '{task}' is bounded, but the file name does not end in _bmc and its depth")
        if mode == "bmc" and depth != int(match.group(1)):
            raise ProofError(f"task '{task}' runs to depth {depth}, but the file name says {match.group(1)}")
        if mode == "prove" and match:
            raise ProofError(f"task '{task}' is unbounded, but the file name says it is bounded")
    if not any(mode != "cover" for _, mode, _ in tasks):
        raise ProofError("no task proves anything, only covers")


def describe(mode, depth):
    if mode == "prove":
        return "unbounded"
    if mode == "bmc":
        return f"bounded to depth {depth}"
    return f"cover within depth {depth}"


def run_proof(path, build):
    """Run one .sby file; return its verdict and a detail line per task."""
    name = os.path.splitext(os.path.basename(path))[0]
    prefix = os.path.join(build, name)
    try:
        tasks = read_tasks(path)
        check_bound(path, tasks)
    except (ProofError, OSError) as error:
        return False, [f"{os.path.basename(path)}: {error}"]
    folders = {task: prefix + (f"_{task}" if task else "") for task, _, _ in tasks}
    for folder in [prefix] + list(folders.values()):
        shutil.rmtree(folder, ignore_errors=True)
    log_path = prefix + ".log"
    env = dict(os.environ, TMPDIR="/tmp")
    print(f"start {os.path.basename(path)}", flush=True)
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(
            ["sby", "-f", "--prefix", prefix, os.path.basename(path)],
            cwd=os.path.dirname(path),
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            env=env,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            # end the solvers too, which run in the session of sby
            kill_session(process.pid)
            process.wait()
            return False, [f"time-out after {TIMEOUT} s"]

    # read the status of every task the file names
    details = []
    passed = code == 0
    for task, mode, depth in tasks:
        status_path = os.path.join(folders[task], "status")
        words = []
        if os.path.isfile(status_path):
            with open(status_path, encoding="utf-8") as handle:
                words = handle.read().split()
        verdict = words[0] if words else "no status file"
        passed = passed and verdict == "PASS"
        details.append(f"{task or name}: {verdict} ({describe(mode, depth)})")
    if not passed:
        details.append(f"sby exit code {code}, see {os.path.relpath(log_path, ROOT)}")
    return passed, details


def timed_proof(path, build):
    """Run one proof; return its verdict, details and wall time."""
    start = time.monotonic()
    ok, details = run_proof(path, build)
    return ok, details, time.monotonic() - start


def long_proofs(folder):
    """Read the names of the proofs that run only with --long."""
    path = os.path.join(folder, "long.txt")
    if not os.path.exists(path):
        return set()
    with open(path, encoding="utf-8") as handle:
        return {line.strip() for line in handle if line.strip() and not line.startswith("#")}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--root", default=ROOT)
    parser.add_argument("--long", action="store_true", help="run only the proofs in long.txt")
    parser.add_argument("--proofs", default="", help="file name glob(s) of the proofs, comma separated")
    options = parser.parse_args()

    # split the proofs into the regular and the long set
    root = os.path.abspath(options.root)
    folder = os.path.join(root, "dv", "formal")
    every = sorted(glob.glob(os.path.join(folder, "*.sby")))
    long_names = long_proofs(folder)
    unknown = long_names - {os.path.basename(path) for path in every}
    if unknown:
        print(f"ERROR: long.txt names missing proofs: {', '.join(sorted(unknown))}")
        print("0 passed, 1 failed")
        return 1
    proofs = [path for path in every if (os.path.basename(path) in long_names) == options.long]
    if options.proofs:
        patterns = options.proofs.split(",")
        proofs = [path for path in proofs if any(fnmatch.fnmatchcase(os.path.basename(path), item) for item in patterns)]
    build = os.path.join(root, "build", "formal")
    os.makedirs(build, exist_ok=True)
    if not proofs:
        print("ERROR: no proof selected, nothing was proved")
        print("0 passed, 0 failed")
        return 1

    print(f"running {len(proofs)} proofs, {options.jobs} at a time", flush=True)
    start = time.monotonic()
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(timed_proof, path, build): path for path in proofs}
        for future in concurrent.futures.as_completed(futures):
            name = os.path.basename(futures[future])
            try:
                ok, details, seconds = future.result()
            except Exception as error:  # a runner fault fails the proof
                ok, details, seconds = False, [repr(error)], 0.0
            passed += ok
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'} {name} in {seconds:.0f} s: {'; '.join(details)}", flush=True)
    print(f"formal took {time.monotonic() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
