#!/usr/bin/env bash
# Lay out every unit of the layout table, then run the netlist test
set -uo pipefail

cd "$(dirname "$0")/.."
export TMPDIR=/tmp
table=syn/pnr_units.tsv
only=${PNR_UNITS:-}

if [ ! -s "$table" ]; then
  echo "pnr: no layout table $table"
  exit 1
fi

# Lay out each unit in table order, or only those named in PNR_UNITS. The
# table is read on its own descriptor and the flow gets no input, because a
# tool of the flow that read the table would silently end the loop.
failed=()
ran=()
rows=0
units=,
while IFS=$'\t' read -r unit params reason <&3 || [ -n "$unit" ]; do
  case $unit in
    '' | '#'*) continue ;;
  esac
  rows=$((rows + 1))
  units+="$unit,"
  if [ -n "$only" ] && [[ ",$only," != *",$unit,"* ]]; then
    echo "pnr: $unit not selected"
    continue
  fi
  [ "$params" = - ] && params=
  echo "pnr: $unit (${params:-shipped sizes}${params:+, $reason})"
  if LR_DESIGN=$unit LR_PARAMS=$params bash scripts/synth.sh pnr </dev/null; then
    ran+=("$unit")
  else
    failed+=("$unit")
  fi
done 3<"$table"
if [ $rows -eq 0 ]; then
  echo "pnr: $table names no unit"
  failed+=(table)
fi
for name in ${only//,/ }; do
  if [ "$name" != gate ] && [[ $units != *",$name,"* ]]; then
    echo "pnr: $name is not in $table"
    failed+=("$name")
  fi
done

# run the smoke test on the reduced lr_top netlist
if [ -z "$only" ] || [[ ",$only," == *",gate,"* ]]; then
  if bash scripts/gate_sim.sh </dev/null; then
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
