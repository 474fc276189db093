#!/usr/bin/env python3
"""Check a finished layout: routing, router DRC, port delays and slack per corner"""

import argparse
import glob
import json
import math
import os
import re
import subprocess
import sys
import tempfile

# run inside OpenROAD's Python on the final database
NET_CHECK = """
import sys
from openroad import Design, Tech
# keep the technology referenced, or OpenROAD crashes when it is freed
tech = Tech()
design = Design(tech)
design.readDb(sys.argv[1])
total = 0
unrouted = []
for net in design.getBlock().getNets():
    if net.isSpecial() or net.getSigType() in ("POWER", "GROUND"):
        continue
    if len(net.getITerms()) + len(net.getBTerms()) < 2:
        continue
    total += 1
    if net.getWire() is None:
        unrouted.append(net.getName())
print(f"NETS {total} {len(unrouted)}")
for name in unrouted[:10]:
    print(f"UNROUTED {name}")
"""

# time the final database at each corner with the parasitics of the flow's extraction
CORNER_TIMING = """
define_corners {*}$::env(LR_CORNERS)
foreach corner $::env(LR_CORNERS) {
  foreach lib $::env(LR_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(LR_ODB)
read_sdc $::env(LR_SDC)
read_spef $::env(LR_SPEF)
foreach port [all_inputs -no_clocks] {
  puts "INPUT [get_full_name $port]"
}
foreach port [all_outputs] {
  puts "OUTPUT [get_full_name $port]"
}
foreach corner $::env(LR_CORNERS) {
  puts "SLACK $corner [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]"
}
"""

CHECKS = [
    ("detailedroute__route__drc_errors", lambda value: value == 0, "router DRC violations"),
    ("finish__timing__setup__ws", lambda value: value >= 0, "worst setup slack"),
    ("finish__timing__hold__ws", lambda value: value >= 0, "worst hold slack"),
]

OPENROAD_TIMEOUT = 1800
STAGE_TIME = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
PORT_DELAY = re.compile(r"^set_(input|output)_delay .*-(min|max) .*\[get_ports \{(.*)\}\]\s*$")


def is_number(value):
    return isinstance(value, (int, float)) and not isinstance(value, bool) and math.isfinite(value)


def run_openroad(command, env=None):
    """Run OpenROAD on a script; return its result, or None with a reason when it could not run."""
    try:
        result = subprocess.run(
            command, capture_output=True, text=True, stdin=subprocess.DEVNULL, timeout=OPENROAD_TIMEOUT, env=env
        )
    except subprocess.TimeoutExpired:
        return None, f"no result within {OPENROAD_TIMEOUT} s"
    except OSError as error:
        return None, str(error)
    return result, None


def read_metrics(logs):
    metrics = {}
    if not os.path.isdir(logs):
        raise OSError(f"no log folder {logs}")
    for path in sorted(glob.glob(os.path.join(logs, "*.json"))):
        with open(path, encoding="utf-8") as handle:
            data = json.load(handle)
        if not isinstance(data, dict):
            raise ValueError(f"{path} holds no metric table")
        metrics.update(data)
    return metrics


def check_nets(odb):
    """Count signal nets of two or more pins that have no routed wire."""
    with tempfile.NamedTemporaryFile("w", suffix=".py", delete=False) as handle:
        handle.write(NET_CHECK)
        script = handle.name
    try:
        result, problem = run_openroad(["openroad", "-python", "-exit", "-no_splash", script, odb])
    finally:
        os.unlink(script)
    if problem:
        return [f"net check did not run: {problem}"]
    counts = [line.split() for line in result.stdout.splitlines() if line.startswith("NETS ")]
    if result.returncode != 0 or len(counts) != 1:
        return [f"net check did not run (exit code {result.returncode})"]
    if len(counts[0]) != 3 or not all(item.isdigit() for item in counts[0][1:]):
        return [f"unparsed line of the net check: {' '.join(counts[0])}"]
    total, unrouted = int(counts[0][1]), int(counts[0][2])
    if total == 0:
        return ["the net check found no signal net"]
    print(f"nets routed: {total - unrouted} of {total} {'ok' if unrouted == 0 else 'FAIL'}")
    for line in result.stdout.splitlines():
        if line.startswith("UNROUTED "):
            print(f"  {line}")
    return [f"{unrouted} nets without a routed wire"] if unrouted else []


def read_port_delays(sdc):
    """Collect the ports that carry a minimum and a maximum delay, and the port delay lines that do not parse."""
    delays = {}
    unparsed = []
    with open(sdc, encoding="utf-8") as handle:
        for line in handle:
            match = PORT_DELAY.match(line)
            if match:
                for port in match.group(3).split():
                    delays.setdefault((match.group(1), port.strip("{}")), set()).add(match.group(2))
            elif re.match(r"\s*set_(input|output)_delay\b", line):
                unparsed.append(line.strip())
    return delays, unparsed


def check_corners(odb, corners):
    """Time every corner on its own and check that every port has a minimum and a maximum delay."""
    results = os.path.dirname(odb)
    sdc = os.path.join(results, "6_final.sdc")
    spef = os.path.join(results, "6_final.spef")
    for path in (sdc, spef):
        if not os.path.isfile(path):
            return [f"no {path}"]
    for name, libs in corners:
        if not libs.split():
            return [f"corner {name} has no Liberty file"]
        absent = [lib for lib in libs.split() if not os.path.isfile(lib)]
        if absent:
            return [f"corner {name}: no Liberty file {absent[0]}"]
    env = dict(os.environ, LR_CORNERS=" ".join(name for name, _ in corners), LR_ODB=odb, LR_SDC=sdc, LR_SPEF=spef)
    for name, libs in corners:
        env[f"LR_LIBS_{name}"] = libs
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as handle:
        handle.write(CORNER_TIMING)
        script = handle.name
    try:
        result, problem = run_openroad(["openroad", "-exit", "-no_splash", script], env)
    finally:
        os.unlink(script)
    if problem:
        return [f"corner timing did not run: {problem}"]
    lines = [line.split() for line in result.stdout.splitlines()]
    unparsed = [line for line in lines if line[:1] in (["SLACK"], ["INPUT"], ["OUTPUT"]) and len(line) != (4 if line[0] == "SLACK" else 2)]
    if unparsed:
        return [f"unparsed line of the corner timing: {' '.join(unparsed[0])}"]
    slack_lines = [line for line in lines if line[:1] == ["SLACK"]]
    slacks = {line[1]: line[2:] for line in slack_lines}
    if len(slacks) != len(slack_lines):
        return ["the corner timing gave a corner more than one slack line"]
    ports = [(line[0].lower(), line[1]) for line in lines if line[:1] in (["INPUT"], ["OUTPUT"])]
    if result.returncode != 0 or sorted(slacks) != sorted(name for name, _ in corners) or not ports:
        missing = sorted({name for name, _ in corners} - set(slacks))
        where = f", no slack for {', '.join(missing)}" if missing else ""
        return [f"corner timing did not run (exit code {result.returncode}{where})"]

    failures = []
    for name, _ in corners:
        for label, text in zip(("setup", "hold"), slacks[name]):
            try:
                value = float(text)
            except ValueError:
                value = math.nan
            # OpenSTA gives INF when no path is constrained, which times nothing
            if not math.isfinite(value):
                failures.append(f"{label} slack at {name} not a finite number: {text}")
                continue
            print(f"worst {label} slack at {name}: {value:.1f} ps {'ok' if value >= 0 else 'FAIL'}")
            if value < 0:
                failures.append(f"worst {label} slack at {name} = {value:.1f} ps")

    delays, unparsed = read_port_delays(sdc)
    if unparsed:
        failures.append(f"{len(unparsed)} unparsed port delay lines in {sdc}, first: {unparsed[0]}")
    missing = [f"{kind} {port}" for kind, port in ports if delays.get((kind, port)) != {"min", "max"}]
    print(f"ports with a minimum and a maximum delay: {len(ports) - len(missing)} of {len(ports)} "
          f"{'ok' if not missing else 'FAIL'}")
    for port in missing[:10]:
        print(f"  MISSING {port}")
    if missing:
        failures.append(f"{len(missing)} ports without both a minimum and a maximum delay")
    return failures


def report_run(logs):
    """Print the flow's run time and peak memory, summed and maximized over its stage logs."""
    seconds = 0.0
    peak = 0
    steps = 0
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if "Elapsed time:" not in line:
                    continue
                match = STAGE_TIME.search(line)
                if not match:
                    return [f"unparsed step time in {path}: {line.strip()}"]
                hours, minutes, rest, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
                peak = max(peak, int(memory))
                steps += 1
    if not steps:
        return [f"no step time in the logs of {logs}"]
    print(f"flow run time: {seconds / 60:.1f} min over {steps} steps, peak memory: {peak / 1048576:.2f} GB")
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", help="log folder of the flow run, with its metric files")
    parser.add_argument("odb", help="final OpenROAD database of the run")
    parser.add_argument("--corner", nargs=2, action="append", required=True, metavar=("NAME", "LIBS"),
                        help="a timing corner and its Liberty files, separated by spaces")
    options = parser.parse_args()

    failures = []
    try:
        metrics = read_metrics(options.logs)
    except (OSError, ValueError) as error:
        print(f"ERROR: metrics cannot be read: {error}")
        return 1
    if not os.path.isfile(options.odb):
        print(f"ERROR: no final database {options.odb}")
        return 1

    # the finish metrics are the worst over the corners, and each corner is timed again below
    for key, good, label in CHECKS:
        found = {name: value for name, value in metrics.items() if name == key or name.startswith(key + "__corner")}
        if not found:
            failures.append(f"{label}: metric {key} missing")
            continue
        for name, value in sorted(found.items()):
            ok = is_number(value) and good(value)
            print(f"{label} ({name}): {value} {'ok' if ok else 'FAIL'}")
            if not ok:
                failures.append(f"{label} ({name}) = {value}")
    failures += check_corners(options.odb, options.corner)
    failures += check_nets(options.odb)
    failures += report_run(options.logs)
    for failure in failures:
        print(f"ERROR: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
