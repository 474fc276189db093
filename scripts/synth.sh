#!/usr/bin/env bash
# Synthesize or lay out lr_top on ASAP7
set -uo pipefail

cd "$(dirname "$0")/.."
root=$PWD
stage=${1:-synth}
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "$stage: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi

case $stage in
  synth) work=$root/build/synth ;;
  pnr) work=$root/build/pnr ;;
  *)
    echo "usage: synth.sh synth|pnr"
    exit 2
    ;;
esac
rm -rf "$work"
mkdir -p "$work"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work")
reports=$work/reports/asap7/lr_top/base
logs=$work/logs/asap7/lr_top/base

# run the flow
echo "$stage: OpenROAD flow in $work, log in $work/flow.log"
if [ "$stage" = synth ]; then
  "${flow[@]}" synth >"$work/flow.log" 2>&1
else
  "${flow[@]}" >"$work/flow.log" 2>&1
fi
code=$?
if [ $code -ne 0 ]; then
  echo "$stage: flow failed with exit code $code"
  tail -20 "$work/flow.log"
  exit 1
fi

# report the standard cells against the limit
python3 scripts/cell_count.py "$reports/synth_stat.txt" --top lr_top || exit 1
[ "$stage" = synth ] && exit 0

# check routing and timing of the finished layout
python3 - "$logs" <<'PYTHON'
import glob
import json
import sys

metrics = {}
for path in sorted(glob.glob(sys.argv[1] + "/*.json")):
    try:
        with open(path, encoding="utf-8") as handle:
            data = json.load(handle)
    except (OSError, ValueError):
        continue
    if isinstance(data, dict):
        metrics.update(data)

failures = []
checks = [
    ("detailedroute__route__drc_errors", lambda value: value == 0, "router DRC violations"),
    ("finish__timing__setup__ws", lambda value: value >= 0, "worst setup slack"),
    ("finish__timing__hold__ws", lambda value: value >= 0, "worst hold slack"),
]
for key, good, label in checks:
    found = {name: value for name, value in metrics.items() if name == key or name.startswith(key + "__corner")}
    if not found:
        failures.append(f"{label}: metric {key} missing")
        continue
    for name, value in sorted(found.items()):
        ok = isinstance(value, (int, float)) and good(value)
        print(f"{label} ({name}): {value} {'ok' if ok else 'FAIL'}")
        if not ok:
            failures.append(f"{label} ({name}) = {value}")
for failure in failures:
    print(f"ERROR: {failure}")
sys.exit(1 if failures else 0)
PYTHON
