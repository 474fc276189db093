#!/usr/bin/env python3
"""Check a finished layout: routing, router DRC, and setup and hold slack"""

import argparse
import glob
import json
import os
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

CHECKS = [
    ("detailedroute__route__drc_errors", lambda value: value == 0, "router DRC violations"),
    ("finish__timing__setup__ws", lambda value: value >= 0, "worst setup slack"),
    ("finish__timing__hold__ws", lambda value: value >= 0, "worst hold slack"),
]


def read_metrics(logs):
    metrics = {}
    for path in sorted(glob.glob(os.path.join(logs, "*.json"))):
        with open(path, encoding="utf-8") as handle:
            data = json.load(handle)
        if isinstance(data, dict):
            metrics.update(data)
    return metrics


def check_nets(odb):
    """Count signal nets of two or more pins that have no routed wire."""
    if not os.path.isfile(odb):
        return [f"no final database {odb}"]
    with tempfile.NamedTemporaryFile("w", suffix=".py", delete=False) as handle:
        handle.write(NET_CHECK)
        script = handle.name
    try:
        result = subprocess.run(
            ["openroad", "-python", "-exit", "-no_splash", script, odb],
            capture_output=True,
            text=True,
            stdin=subprocess.DEVNULL,
            timeout=1800,
        )
    finally:
        os.unlink(script)
    counts = [line.split() for line in result.stdout.splitlines() if line.startswith("NETS ")]
    if result.returncode != 0 or len(counts) != 1:
        return [f"net check did not run (exit code {result.returncode})"]
    total, unrouted = int(counts[0][1]), int(counts[0][2])
    print(f"nets routed: {total - unrouted} of {total} {'ok' if unrouted == 0 else 'FAIL'}")
    for line in result.stdout.splitlines():
        if line.startswith("UNROUTED "):
            print(f"  {line}")
    return [f"{unrouted} nets without a routed wire"] if unrouted else []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", help="log folder of the flow run, with its metric files")
    parser.add_argument("odb", help="final OpenROAD database of the run")
    options = parser.parse_args()

    failures = []
    try:
        metrics = read_metrics(options.logs)
    except (OSError, ValueError) as error:
        print(f"ERROR: metrics cannot be read: {error}")
        return 1
    # the finish metrics are the worst over the slow and fast corners of the run
    for key, good, label in CHECKS:
        found = {name: value for name, value in metrics.items() if name == key or name.startswith(key + "__corner")}
        if not found:
            failures.append(f"{label}: metric {key} missing")
            continue
        for name, value in sorted(found.items()):
            ok = isinstance(value, (int, float)) and good(value)
            print(f"{label} ({name}): {value} {'ok' if ok else 'FAIL'}")
            if not ok:
                failures.append(f"{label} ({name}) = {value}")
    failures += check_nets(options.odb)
    for failure in failures:
        print(f"ERROR: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
