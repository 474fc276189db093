#!/usr/bin/env bash
# Gate-level run of the reduced lr_top
set -uo pipefail

cd "$(dirname "$0")/.."
root=$PWD
export TMPDIR=/tmp
work=$root/build/gate
params="NPORT 2 NALLOC 64 NONU 16 NGRANT 64 NBURST 32"
test_args=(+test=smoke +seed=1 +frame_cycles=10000 +co_offset=8000)

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "gate: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
for tool in iverilog vvp; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "gate: $tool is missing"
    exit 1
  fi
done

# synthesize lr_top at the sizes of the Icarus testbench
rm -rf "$work"
mkdir -p "$work"
echo "gate: synthesis of lr_top with $params, log in $work/flow.log"
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
  LR_PARAMS="$params" synth >"$work/flow.log" 2>&1; then
  echo "gate: synthesis failed"
  tail -20 "$work/flow.log"
  exit 1
fi
netlist=$work/results/asap7/lr_top/base/1_2_yosys.v
if [ ! -s "$netlist" ]; then
  echo "gate: no netlist at $netlist"
  exit 1
fi
python3 scripts/cell_count.py "$work/reports/asap7/lr_top/base/synth_stat.txt" --top lr_top

# build the testbench around the netlist, with the cell and macro models
sources=()
while read -r line; do
  case $line in
    '' | '#'*) ;;
    -f*) ;;
    +incdir+*) sources+=("-I${line#+incdir+}") ;;
    +define+*) sources+=("-D${line#+define+}") ;;
    *) sources+=("$line") ;;
  esac
done <dv/top/top_small.f
echo "gate: compiling the testbench with the netlist"
if ! iverilog -g2012 -gno-specify -o "$work/tb.vvp" -s lr_top_tb -DLR_TB_GATE \
  "${sources[@]}" -f dv/macros/macros.f "$netlist" "$cells"/*RVT*.v "$cells/empty.v" \
  >"$work/compile.log" 2>&1; then
  echo "gate: compile failed"
  tail -20 "$work/compile.log"
  exit 1
fi

# run the smoke test from unknown state
echo "gate: running the smoke test, log in $work/sim.log"
vvp -n "$work/tb.vvp" "${test_args[@]}" >"$work/sim.log" 2>&1
code=$?
tail -3 "$work/sim.log"
if [ $code -ne 0 ] || ! grep -q '^TEST PASSED' "$work/sim.log"; then
  echo "gate: the smoke test failed on the netlist"
  exit 1
fi
echo "gate: the smoke test passed on the netlist"
