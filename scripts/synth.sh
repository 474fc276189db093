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
design=${LR_DESIGN:-lr_top}
if [ "$stage" = synth ] && [ "$design" != lr_top ]; then
  echo "synth: the cell count and timing run on lr_top only"
  exit 2
fi
if [ "$stage" = pnr ] && [ "$design" != lr_top ]; then
  work=$root/build/pnr_$design
  rm -rf "$work"
  mkdir -p "$work"
  flow+=(WORK_HOME="$work" LR_DESIGN="$design")
fi
reports=$work/reports/asap7/$design/base
logs=$work/logs/asap7/$design/base

# run the flow, and for synth a second run that keeps the unit hierarchy for the per-unit count
echo "$stage: OpenROAD flow in $work, log in $work/flow.log"
if [ "$stage" = synth ]; then
  hier=$root/build/synth_hier
  rm -rf "$hier"
  mkdir -p "$hier"
  echo "$stage: hierarchical run in $hier, log in $hier/flow.log"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$hier" \
    SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 synth >"$hier/flow.log" 2>&1 &
  hier_pid=$!
  "${flow[@]}" synth >"$work/flow.log" 2>&1
  code=$?
  wait $hier_pid
  hier_code=$?
  if [ $hier_code -ne 0 ]; then
    echo "$stage: hierarchical run failed with exit code $hier_code"
    tail -20 "$hier/flow.log"
    exit 1
  fi
else
  "${flow[@]}" >"$work/flow.log" 2>&1
  code=$?
fi
if [ $code -ne 0 ]; then
  echo "$stage: flow failed with exit code $code"
  tail -20 "$work/flow.log"
  exit 1
fi

# report the standard cells against the limit
python3 scripts/cell_count.py "$reports/synth_stat.txt" --top "$design"
count_code=$?
if [ "$stage" = synth ]; then
  python3 scripts/cell_count.py "$hier/reports/asap7/lr_top/base/synth_stat.txt" --top lr_top --units || exit 1

  # time the flat netlist at the slow corner
  echo "synth: slow-corner timing of the flat netlist, log in $work/timing.log"
  LR_LIBS=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  export LR_LIBS
  export LR_NETLIST=$work/results/asap7/lr_top/base/1_2_yosys.v
  export LR_SDC=$root/syn/constraint.sdc
  export LR_TOP=lr_top
  export LR_PATHS=5000
  if [ -z "$LR_LIBS" ] || ! sta -no_init -exit scripts/synth_timing.tcl >"$work/timing.log" 2>&1; then
    echo "synth: timing run failed"
    tail -20 "$work/timing.log"
    exit 1
  fi
  grep '^timing:' "$work/timing.log"
  slack=$(sed -n 's/^timing: worst setup slack \(-\{0,1\}[0-9.]*\) ps$/\1/p' "$work/timing.log")
  if [ -z "$slack" ]; then
    echo "synth: no worst slack line in the timing log"
    exit 1
  fi
  failed=0
  if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
    echo "synth: negative setup slack at the slow corner"
    failed=1
  fi

  # time each unit of the hierarchical netlist alone with its port budgets
  hier_netlist=$hier/results/asap7/lr_top/base/1_2_yosys.v
  units=$(sed -n 's/^\(lr_[a-z]*\)\t.*/\1/p' syn/pnr_units.tsv)
  if [ -z "$units" ]; then
    echo "synth: syn/pnr_units.tsv names no unit"
    exit 1
  fi
  echo "synth: slow-corner timing of each unit with its port budgets, logs in $hier/timing_<unit>.log"
  for unit in $units; do
    module=$(grep -o "^module \\\\$unit\\\$lr_top\.u_[a-z]*" "$hier_netlist" | sed 's/^module \\//')
    if [ "$(printf '%s\n' "$module" | grep -c .)" -ne 1 ]; then
      echo "synth: no single module of $unit in $hier_netlist"
      exit 1
    fi
    LR_NETLIST=$hier_netlist LR_TOP=$module LR_UNIT=$unit DESIGN_NAME=$unit \
      sta -no_init -exit scripts/synth_timing.tcl >"$hier/timing_$unit.log" 2>&1 &
  done
  wait
  for unit in $units; do
    line=$(grep "^timing: unit $unit " "$hier/timing_$unit.log")
    if [ -z "$line" ]; then
      echo "synth: timing run of $unit failed"
      tail -5 "$hier/timing_$unit.log"
      exit 1
    fi
    echo "$line"
    unit_slack=$(printf '%s\n' "$line" | awk '{ print $4 }')
    if awk -v slack="$unit_slack" 'BEGIN { exit !(slack < 0) }'; then
      failed=1
    fi
  done
  if [ $failed -ne 0 ]; then
    echo "synth: negative setup slack at the slow corner"
    exit 1
  fi
  exit $count_code
fi
[ $count_code -eq 0 ] || exit 1

# check routing and timing of the finished layout at every corner
corners=()
for corner in $("${flow[@]}" -s print-CORNERS | sed -n 's/^CORNERS: //p'); do
  libs=$("${flow[@]}" -s "print-${corner}_LIB_FILES" | sed -n "s/^${corner}_LIB_FILES: //p")
  corners+=(--corner "$corner" "$libs")
done
if [ ${#corners[@]} -eq 0 ]; then
  echo "$stage: the flow names no timing corners"
  exit 1
fi
python3 scripts/pnr_check.py "$logs" "$work/results/asap7/$design/base/6_final.odb" "${corners[@]}"
