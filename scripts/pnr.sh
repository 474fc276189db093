#!/usr/bin/env bash
# Lay out every unit of the layout table, then run the netlist test
set -uo pipefail

cd "$(dirname "$0")/.."
export TMPDIR=/tmp
table=syn/pnr_units.tsv
only=${PNR_UNITS:-}

# lay out each unit in table order, or only those named in PNR_UNITS
failed=()
ran=()
while IFS=$'\t' read -r unit params reason; do
  case $unit in
    '' | '#'*) continue ;;
  esac
  if [ -n "$only" ] && [[ ",$only," != *",$unit,"* ]]; then
    echo "pnr: $unit not selected"
    continue
  fi
  [ "$params" = - ] && params=
  echo "pnr: $unit (${params:-shipped sizes}, $reason)"
  if LR_DESIGN=$unit LR_PARAMS=$params bash scripts/synth.sh pnr; then
    ran+=("$unit")
  else
    failed+=("$unit")
  fi
done <"$table"

# run the smoke test on the reduced lr_top netlist
if [ -z "$only" ] || [[ ",$only," == *",gate,"* ]]; then
  if bash scripts/gate_sim.sh; then
    ran+=(gate)
  else
    failed+=(gate)
  fi
fi

echo "pnr: passed: ${ran[*]:-none}"
if [ ${#failed[@]} -ne 0 ]; then
  echo "pnr: failed: ${failed[*]}"
  exit 1
fi
if [ -n "$only" ]; then
  echo "pnr: only $only selected, so this is not a full layout run"
  exit 1
fi
