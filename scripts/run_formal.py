#!/usr/bin/env python3
"""Run every SymbiYosys proof"""

import argparse
import concurrent.futures
import glob
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TIMEOUT = 3600


def run_proof(path, build):
    """Run one .sby file; return its verdict and a detail line per task."""
    name = os.path.splitext(os.path.basename(path))[0]
    prefix = os.path.join(build, name)
    for old in glob.glob(prefix) + glob.glob(prefix + "_*"):
        shutil.rmtree(old, ignore_errors=True)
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
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, [f"time-out after {TIMEOUT} s"]

    # read the status of every task
    details = []
    statuses = sorted(glob.glob(os.path.join(prefix, "status")) + glob.glob(prefix + "_*/status"))
    for status_path in statuses:
        with open(status_path, encoding="utf-8") as handle:
            words = handle.read().split()
        verdict = words[0] if words else "EMPTY"
        details.append(f"{os.path.basename(os.path.dirname(status_path))}: {verdict}")
    passed = code == 0 and bool(statuses) and all(item.endswith(": PASS") for item in details)
    if not statuses:
        details.append(f"no status file, sby exit code {code}, see {os.path.relpath(log_path, ROOT)}")
    elif code != 0:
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
    options = parser.parse_args()

    # split the proofs into the regular and the long set
    folder = os.path.join(options.root, "dv", "formal")
    every = sorted(glob.glob(os.path.join(folder, "*.sby")))
    long_names = long_proofs(folder)
    unknown = long_names - {os.path.basename(path) for path in every}
    if unknown:
        print(f"ERROR: long.txt names missing proofs: {', '.join(sorted(unknown))}")
        print("0 passed, 1 failed")
        return 1
    proofs = [path for path in every if (os.path.basename(path) in long_names) == options.long]
    build = os.path.join(options.root, "build", "formal")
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
