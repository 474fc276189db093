#!/usr/bin/env python3
"""Run the registered tests"""

import argparse
import concurrent.futures
import fnmatch
import glob
import hashlib
import os
import re
import shutil
import sys
import threading

from filelist import FileListError, flatten_filelist
# the proof runner takes kill_session from here
from run_command import kill_session, run_measured  # noqa: F401

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COLUMNS = ["name", "sim", "top", "filelist", "args", "timeout", "status"]
SIMULATORS = ("verilator", "icarus")
STATUSES = ("ok", "known")
VERILATOR_SEED = 7
COMPILE_TIMEOUT = 1200

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wno-fatal",
    "--x-initial",
    "unique",
    "--x-assign",
    "unique",
    "-O2",
]

# The full-size top-level testbench takes most of the CPU time of the suite,
# so its C++ is built at -O2, which cuts its CPU time by about 30% against the
# default -Os. Every other image keeps -Os, because it compiles faster and its
# tests are short. Coverage images keep -Os too: with the coverage counters
# the -O2 code of the block runs about 40% slower than at -Os.
OPTIMIZED_FILELISTS = (
    "dv/top/top.f",
    "dv/top/top_core_win.f",
    "dv/top/top_share_fair.f",
    "dv/top/top_mon_cap.f",
    "dv/top/top_closure.f",
)
OPTIMIZED_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O2", "-MAKEFLAGS", "OPT_GLOBAL=-O2"]

# Verilator unrolls every loop of up to 64 passes by default. In the reduced
# build (LR_TB_SMALL) the loops over the 64 allocations of a port are
# unrolled, and the model's share arithmetic, inlined into every call of the
# share verdict, grows the process of a test group past 150,000 lines of C++.
# A lower limit keeps those loops rolled. The simulation is the same.
REDUCED_DEFINE = "LR_TB_SMALL"
REDUCED_FLAGS = ["--unroll-count", "16"]

# line points, which also cover every arm of if, case and ?:, and the
# cover properties of the bound checkers
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_CONFIG = "dv/coverage/testbench.vlt"
COVERAGE_FILE = "coverage.dat"

FAIL_PREFIXES = ("ERROR", "TEST FAILED", "FATAL")
SIMULATOR_ERROR = re.compile(r"^(\[[^\]]*\]\s*)?%(Error|Fatal)")
VERDICT_PREFIXES = ("TEST PASSED", "TEST FAILED")
PASSED_VERDICT = re.compile(r"TEST PASSED: ([1-9][0-9]*) checks")

# lines by which a testbench reports a failed check: its verdict, an ERROR
# line (the cycle watchdog included), a failed assertion or a $fatal
CHECK_PREFIXES = ("TEST FAILED", "ERROR", "FATAL")
ASSERTION = re.compile(r"^(\[[^\]]*\]\s*)?(%Error: .*Assertion failed|%Fatal:)")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class TableError(Exception):
    pass



class Test:
    def __init__(self, table, line, fields):
        self.table = table
        self.line = line
        (
            self.name,
            self.sim,
            self.top,
            self.filelist,
            args,
            timeout,
            self.status,
        ) = fields
        self.args = [] if args == "-" else args.split()
        where = f"{table}:{line}"
        # a leading underscore would clash with the image folder _compile
        if not re.fullmatch(r"[A-Za-z0-9][A-Za-z0-9_.-]*", self.name):
            raise TableError(f"{where}: bad test name '{self.name}'")
        if self.sim not in SIMULATORS:
            raise TableError(f"{where}: unknown simulator '{self.sim}'")
        if self.status not in STATUSES:
            raise TableError(f"{where}: unknown status '{self.status}'")
        try:
            self.timeout = float(timeout)
        except ValueError:
            raise TableError(f"{where}: bad timeout '{timeout}'") from None
        if self.timeout <= 0:
            raise TableError(f"{where}: timeout must be positive")

    @property
    def known(self):
        return self.status == "known"

    @property
    def unit(self):
        return os.path.basename(os.path.dirname(self.table))


def read_table(path):
    tests = []
    rel = os.path.relpath(path, ROOT)
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("\t")]
            if len(fields) != len(COLUMNS):
                raise TableError(
                    f"{rel}:{number}: expected {len(COLUMNS)} tab-separated "
                    f"columns, found {len(fields)}"
                )
            tests.append(Test(rel, number, fields))
    return tests


def discover(root):
    tables = sorted(glob.glob(os.path.join(root, "dv", "**", "tests.tsv"), recursive=True))
    tests = []
    for table in tables:
        tests.extend(read_table(table))
    return unique_names(tests)


def unique_names(tests):
    names = {}
    for test in tests:
        if test.name in names:
            raise TableError(
                f"{test.table}:{test.line}: test name '{test.name}' already "
                f"used at {names[test.name]}"
            )
        names[test.name] = f"{test.table}:{test.line}"
    return tests



def unique(items):
    return list(dict.fromkeys(items))


def sva_files(root):
    return sorted(
        os.path.relpath(path, root) for path in glob.glob(os.path.join(root, "dv", "sva", "*.sv"))
    )


def compile_command(test, root, workdir, build_jobs, coverage=False):
    incdirs, defines, files = flatten_filelist(test.filelist, root)
    incdirs = unique(incdirs)
    defines = unique(defines)
    if test.sim == "verilator":
        files = unique(files + sva_files(root))
        command = ["verilator"] + VERILATOR_FLAGS
        if test.filelist in OPTIMIZED_FILELISTS and not coverage:
            command += OPTIMIZED_FLAGS
        if REDUCED_DEFINE in defines:
            command += REDUCED_FLAGS
        if coverage:
            command += COVERAGE_FLAGS + [COVERAGE_CONFIG]
        command += ["--build-jobs", str(build_jobs), "--Mdir", os.path.join(workdir, "obj")]
        command += ["--top-module", test.top, "-o", "sim"]
        command += [f"+incdir+{item}" for item in incdirs]
        command += [f"+define+{item}" for item in defines]
        command += files
        run = [os.path.join(workdir, "obj", "sim")]
        run += [f"+verilator+rand+reset+2", f"+verilator+seed+{VERILATOR_SEED}"]
        if coverage:
            run += [f"+verilator+coverage+file+{COVERAGE_FILE}"]
    else:
        # Icarus has no concurrent assertions, so bound checkers are left out
        files = [item for item in unique(files) if not item.startswith("dv/sva/")]
        image = os.path.join(workdir, "sim.vvp")
        command = ["iverilog", "-g2012", "-o", image, "-s", test.top]
        command += [f"-I{os.path.join(root, item)}" for item in incdirs]
        command += [f"-D{item}" for item in defines]
        command += [os.path.join(root, item) for item in files]
        run = ["vvp", "-n", image]
    return command, run + test.args


def compile_environment():
    """Use ccache for the C++ of Verilator images when it is installed."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        # keep the cache outside the tree, so that a fresh clone on the same
        # machine reuses the objects of earlier builds
        env.setdefault("CCACHE_DIR", os.path.join(os.environ.get("XDG_CACHE_HOME") or "/var/tmp", "linarite-ccache"))
        env["CCACHE_NOHASHDIR"] = "1"
    return env


def read_log(log_path):
    """Return the lines of a run log after its command line."""
    with open(log_path, encoding="utf-8", errors="replace") as log:
        return log.read().splitlines()[1:]


def judge(log_path, code):
    """Apply the pass rule to a finished simulation."""
    lines = read_log(log_path)
    verdicts = [line for line in lines if line.startswith(VERDICT_PREFIXES)]
    failed_line = next(
        (line for line in lines if line.startswith(FAIL_PREFIXES) or SIMULATOR_ERROR.match(line)),
        None,
    )
    if code is None:
        return False, "time-out"
    if failed_line:
        return False, failed_line.strip()[:120]
    if code != 0:
        return False, f"exit code {code}"
    if not verdicts:
        return False, "no TEST PASSED line"
    if len(verdicts) > 1:
        return False, f"{len(verdicts)} verdict lines"
    if not PASSED_VERDICT.fullmatch(verdicts[0].rstrip()):
        return False, f"verdict without a count of checks: {verdicts[0].strip()[:80]!r}"
    return True, "passed"


def check_line(line):
    return line.startswith(CHECK_PREFIXES) or bool(ASSERTION.match(line))


def failed_by_check(log_path, code):
    """Tell whether a failed run ended on its own after a failed check.

    A run that timed out, was ended by a signal or could not start did not
    finish its checks, whatever it printed before.
    """
    if code is None or code < 0 or code == 127:
        return False
    return any(check_line(line) for line in read_log(log_path))


class Compiles:
    """Compile one image per simulator, top and sources, shared by its tests."""

    def __init__(self, build_root, coverage=False):
        self.build_root = build_root
        self.coverage = coverage
        self.image_jobs = {}
        self.results = {}
        self.loads = {}

    def key(self, test, root):
        incdirs, defines, files = flatten_filelist(test.filelist, root)
        text = "\n".join([test.sim, test.top] + incdirs + defines + files)
        if self.coverage and test.sim == "verilator":
            text += "\n" + " ".join(COVERAGE_FLAGS + [COVERAGE_CONFIG])
        return f"{test.top}_{test.sim}_{hashlib.sha1(text.encode()).hexdigest()[:10]}"

    def build(self, key, test, root, build_jobs):
        """Compile the image of a key; return (run command or None, problem, wall s, CPU s)."""
        workdir = os.path.join(self.build_root, "_compile", key)
        shutil.rmtree(workdir, ignore_errors=True)
        os.makedirs(workdir)
        jobs = self.image_jobs.get(key, build_jobs)
        command, run = compile_command(test, root, workdir, jobs, self.coverage)
        log = os.path.join(workdir, "compile.log")
        # Verilator runs from the tree root with relative source paths,
        # so that copies of the tree generate the same C++ for ccache.
        before = os.getloadavg()[0]
        code, seconds, cpu, _ = run_measured(command, log, COMPILE_TIMEOUT, root, compile_environment())
        self.loads[key] = (before, os.getloadavg()[0])
        if code != 0:
            reason = "compile time-out" if code is None else "compile error"
            return None, f"{reason}, see {os.path.relpath(log, root)}", seconds, cpu
        return run[: len(run) - len(test.args)], None, seconds, cpu


def run_test(test, root, compiles, run):
    """Run one test from its compiled image; return (passed, by check, reason, wall s, CPU s)."""
    workdir = os.path.join(compiles.build_root, test.name)
    shutil.rmtree(workdir, ignore_errors=True)
    os.makedirs(workdir)
    run_log = os.path.join(workdir, "run.log")
    code, seconds, cpu, _ = run_measured(run + test.args, run_log, test.timeout, workdir)
    passed, reason = judge(run_log, code)
    by_check = not passed and failed_by_check(run_log, code)
    # Fail a coverage run that wrote no data, known issues included, so that
    # make coverage never works from a silently shorter set of tests.
    if compiles.coverage and test.sim == "verilator" and code is not None:
        if not os.path.isfile(os.path.join(workdir, COVERAGE_FILE)):
            missing = f"no {COVERAGE_FILE} written"
            passed, by_check, reason = False, False, missing if passed else f"{reason}, {missing}"
    if not passed:
        reason += f", see {os.path.relpath(run_log, root)}"
    return passed, by_check, reason, seconds, cpu


def select(tests, patterns, unit):
    chosen = tests
    if patterns:
        globs = patterns.split(",")
        chosen = [test for test in chosen if any(fnmatch.fnmatchcase(test.name, item) for item in globs)]
    if unit:
        unit = unit.strip("/")
        chosen = [
            test
            for test in chosen
            if test.unit == unit or os.path.dirname(test.table) in (unit, f"dv/{unit}")
        ]
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="", help="name glob(s), comma separated")
    parser.add_argument("--unit", default="", help="dv folder of one unit")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--list", action="store_true", help="list the selected tests and stop")
    parser.add_argument("--table", default="", help="read this test table instead of every dv/**/tests.tsv")
    parser.add_argument(
        "--coverage",
        action="store_true",
        help="build Verilator images with line and cover-property coverage, one .dat per test",
    )
    options = parser.parse_args()

    root = ROOT
    try:
        tests = unique_names(read_table(os.path.join(root, options.table))) if options.table else discover(root)
    except (TableError, OSError) as error:
        say(f"ERROR: {error}")
        say("0 passed, 1 failed")
        return 1
    tests = select(tests, options.tests, options.unit)
    if options.list:
        for test in tests:
            say(f"{test.name}\t{test.sim}\t{test.status}\t{test.table}")
        return 0
    if not tests:
        say("ERROR: no test selected")
        say("0 passed, 0 failed")
        return 1

    jobs = max(1, min(options.jobs, len(tests)))
    build_root = os.path.abspath(options.build)
    compiles = Compiles(build_root, options.coverage)
    keys = {}
    problems = {}
    for test in tests:
        try:
            keys[test.name] = compiles.key(test, root)
        except FileListError as error:
            problems[test.name] = f"file list: {error}"
    images = {}
    for test in tests:
        if test.name in keys:
            images.setdefault(keys[test.name], []).append(test)
    # Share the cores among the images that compile at once. The images that
    # carry at least half the test time of the heaviest one, the top-level
    # images in a full run, share all cores among them, because most tests wait for them.
    cores = os.cpu_count() or 1
    build_jobs = max(1, cores // max(1, min(jobs, len(images))))
    weight = {key: sum(test.timeout for test in members) for key, members in images.items()}
    heavy = [key for key in weight if weight[key] * 2 >= max(weight.values())]
    compiles.image_jobs = {key: max(build_jobs, cores // len(heavy)) for key in heavy}
    os.makedirs(build_root, exist_ok=True)
    mode = ", with coverage" if options.coverage else ""
    say(f"running {len(tests)} tests from {len(images)} compiled images, {jobs} at a time{mode}")

    # Start the longest tests first, judged by their time-outs and then by
    # their order in the tables, so that the run does not end on one long
    # test. A test starts only once its image is built, and a free slot with
    # no such test compiles the next image, the image of the longest test
    # first. No slot waits for a compile.
    queue = sorted(tests, key=lambda test: -test.timeout)
    image_order = sorted(images, key=lambda key: (-max(test.timeout for test in images[key]), -weight[key]))
    runs = {}
    results = {}
    totals = {"test": 0.0, "test_cpu": 0.0, "compile": 0.0, "compile_cpu": 0.0}
    compile_seconds = {}
    finished = 0

    def report(test, passed, reason, seconds, cpu, by_check=False):
        nonlocal finished
        if test.name in results:
            raise RuntimeError(f"{test.name} finished twice")
        results[test.name] = (test, passed, by_check, reason)
        finished += 1
        verdict = "PASS" if passed else "FAIL"
        tag = " (known issue)" if test.known else ""
        detail = "" if passed else f": {reason}"
        say(f"[{finished}/{len(tests)}] {verdict} {test.name}{tag} {seconds:.1f} s, cpu {cpu:.1f} s{detail}")

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        running = {}
        while queue or running:
            while len(running) < jobs:
                # tests whose image failed, or that have no image, fail at once
                for test in [item for item in queue if item.name in problems or runs.get(keys.get(item.name), ()) is None]:
                    queue.remove(test)
                    reason = problems.get(test.name) or compiles.results[keys[test.name]]
                    # drop the folder of an earlier run, so no old coverage data stays behind
                    shutil.rmtree(os.path.join(build_root, test.name), ignore_errors=True)
                    report(test, False, reason, 0.0, 0.0)
                ready = next((test for test in queue if keys[test.name] in runs), None)
                if ready:
                    queue.remove(ready)
                    future = pool.submit(run_test, ready, root, compiles, runs[keys[ready.name]])
                    running[future] = ("test", ready)
                    continue
                waiting = {keys[test.name] for test in queue}
                image = next((key for key in image_order if key in waiting and key not in compiles.results), None)
                if image is None:
                    break
                compiles.results[image] = "compiling"
                future = pool.submit(compiles.build, image, images[image][0], root, build_jobs)
                running[future] = ("compile", image)
            if not running:
                break
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = running.pop(future)
                if kind == "compile":
                    try:
                        run, problem, seconds, cpu = future.result()
                    except Exception as error:  # a runner fault fails the image
                        run, problem, seconds, cpu = None, f"runner error: {error!r}", 0.0, 0.0
                    totals["compile"] += seconds
                    totals["compile_cpu"] += cpu
                    runs[item] = run
                    compiles.results[item] = problem
                    compile_seconds[item] = seconds
                    state = "compiled" if run else "FAILED to compile"
                    before, after = compiles.loads.get(item, (0.0, 0.0))
                    first = images[item][0]
                    jobs_text = f"{compiles.image_jobs.get(item, build_jobs)} make jobs, " if first.sim == "verilator" else ""
                    say(
                        f"{state} {item} ({first.filelist}) in {seconds:.1f} s, cpu {cpu:.1f} s, "
                        f"{jobs_text}load {before:.1f} to {after:.1f}, for {len(images[item])} tests"
                    )
                    continue
                try:
                    passed, by_check, reason, seconds, cpu = future.result()
                except Exception as error:  # a runner fault fails the test
                    passed, by_check, reason, seconds, cpu = False, False, f"runner error: {error!r}", 0.0, 0.0
                totals["test"] += seconds
                totals["test_cpu"] += cpu
                report(item, passed, reason, seconds, cpu, by_check)

    say(
        f"test runs took {totals['test']:.0f} s and {totals['test_cpu']:.0f} CPU s in total, "
        f"compiles {totals['compile']:.0f} s and {totals['compile_cpu']:.0f} CPU s"
    )
    if compile_seconds:
        slowest = max(compile_seconds, key=compile_seconds.get)
        say(
            f"slowest compile: {slowest} ({images[slowest][0].filelist}) in {compile_seconds[slowest]:.1f} s "
            f"of the {COMPILE_TIMEOUT} s limit"
        )
    # A known issue is a test that runs to its checks and fails one. A known
    # test that times out, crashes, gives no verdict or has no image counts
    # as failed like any other, because its own issue was not reached.
    unfinished = [test.name for test in tests if test.name not in results]
    known = [item for item in results.values() if item[0].known and (item[1] or item[2])]
    counted = [item for item in results.values() if item not in known]
    passed = sum(1 for _, ok, _, _ in counted if ok)
    failed = len(counted) - passed
    for test, ok, _, _ in sorted(known, key=lambda item: item[0].name):
        if ok:
            say(f"known issue now passes: {test.name}")
        else:
            say(f"known issue: {test.name} failed")
    if known:
        known_failed = sum(1 for _, ok, _, _ in known if not ok)
        say(f"{known_failed} known issues failed, {len(known) - known_failed} known issues passed")
    for test, ok, _, reason in sorted(counted, key=lambda item: item[0].name):
        if not ok and test.known:
            say(f"failed: {test.name} (known issue that did not reach its checks: {reason})")
        elif not ok:
            say(f"failed: {test.name}")
    for name in unfinished:
        say(f"ERROR: {name} was selected but never ran")
    if not any(not item[0].known for item in counted):
        say("ERROR: no test outside the known-issue list ran")
    say(f"{len(results)} of {len(tests)} selected tests ran, {len(known)} of them known issues")
    say(f"{passed} passed, {failed + len(unfinished)} failed")
    if unfinished or not any(not item[0].known for item in counted):
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
