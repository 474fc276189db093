#!/usr/bin/env bash
# Synthesize one unit and time it with its port budgets
set -uo pipefail

cd "$(dirname "$0")/.."
root=$PWD
export TMPDIR=/tmp

if [ $# -lt 1 ]; then
  echo "usage: unit_timing.sh lr_<unit> [build folder]"
  exit 2
fi
unit=$1
build=${2:-$root/build}
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "unit_timing: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi

# synthesize the unit alone
work=$build/ut_$unit
rm -rf "$work"
mkdir -p "$work"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  LR_DESIGN="$unit")

# keep the submodules apart as make synth does for its per-unit timing
if [ "${LR_HIER:-0}" = 1 ]; then
  flow+=(SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0)
fi
echo "unit_timing: synthesizing $unit in $work, log in $work/flow.log"
if ! "${flow[@]}" synth >"$work/flow.log" 2>&1; then
  echo "unit_timing: synthesis of $unit failed"
  tail -20 "$work/flow.log"
  exit 1
fi
stat=$work/reports/asap7/$unit/base/synth_stat.txt
if [ -f "$stat" ]; then
  if [ "${LR_HIER:-0}" = 1 ]; then
    python3 scripts/cell_count.py "$stat" --top "$unit" --units
  else
    python3 scripts/cell_count.py "$stat" --top "$unit"
  fi
fi

# time the netlist at the slow corner
echo "unit_timing: timing $unit, log in $work/timing.log"
LR_LIBS=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
if [ -z "$LR_LIBS" ]; then
  echo "unit_timing: the flow names no slow-corner libraries"
  exit 1
fi
export LR_LIBS
export LR_NETLIST=$work/results/asap7/$unit/base/1_2_yosys.v
export LR_TOP=$unit
export LR_SDC=$root/syn/constraint.sdc
export LR_PATHS=1
export LR_UNIT=$unit
export DESIGN_NAME=$unit
if ! sta -no_init -exit scripts/synth_timing.tcl >"$work/timing.log" 2>&1; then
  echo "unit_timing: timing run of $unit failed"
  tail -20 "$work/timing.log"
  exit 1
fi
line=$(grep "^timing: unit $unit " "$work/timing.log")
if [ -z "$line" ]; then
  echo "unit_timing: no slack line for $unit in $work/timing.log"
  exit 1
fi
echo "$line"
