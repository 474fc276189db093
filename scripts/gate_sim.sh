#!/usr/bin/env bash
# Gate-level runs of the reduced lr_top
set -uo pipefail

cd "$(dirname "$0")/.."
root=$PWD
begin=$(date +%s)
export TMPDIR=/tmp
work=$root/build/gate
params="NPORT 2 NALLOC 64 NONU 16 NGRANT 64 NBURST 32"
smoke_args=(+test=smoke +seed=1 +frame_cycles=10000 +co_offset=8000)
reset_args=(+test=reset_state +seed=1 +frame_cycles=10000 +co_offset=8000)
reset_limit=${LR_GATE_RESET_LIMIT:-3600}
smoke_limit=${LR_GATE_SMOKE_LIMIT:-3600}
build_limit=${LR_GATE_BUILD_LIMIT:-3600}
x_frames=${LR_GATE_X_FRAMES:-0}
x_limit=${LR_GATE_X_LIMIT:-14400}
power_up_seed=${LR_GATE_POWER_UP_SEED:-1}
power_up=${LR_GATE_POWER_UP:-1}
run_verilator=${LR_GATE_VERILATOR:-1}

# Synthesis and the Verilator build use two cores, because the layout runs share the machine.
cores=2

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "gate: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi
platform=$FLOW_HOME/platforms/asap7
cells=$platform/verilog/stdcell
for tool in iverilog vvp verilator yosys; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "gate: $tool is missing"
    exit 1
  fi
done

# run a step under GNU time when it is installed, for its peak memory
measure() {
  local report=$1
  shift
  rm -f "$report"
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f %M -o "$report" "$@"
  else
    "$@"
  fi
}
peak() {
  if [ -s "$1" ]; then
    echo "$(($(tail -1 "$1") / 1024)) MB"
  else
    echo "not measured"
  fi
}

# synthesize lr_top at the sizes of the Icarus testbench, unless LR_GATE_NETLIST names one
netlist=${LR_GATE_NETLIST:-}
if [ -z "$netlist" ]; then
  rm -rf "$work"
  mkdir -p "$work"
  echo "gate: synthesis of lr_top with $params on $cores cores, log in $work/flow.log"
  start=$(date +%s)
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    LR_PARAMS="$params" NUM_CORES=$cores synth >"$work/flow.log" 2>&1; then
    echo "gate: synthesis failed"
    tail -20 "$work/flow.log"
    exit 1
  fi
  echo "gate: synthesis took $(($(date +%s) - start)) s"
  netlist=$work/results/asap7/lr_top/base/1_2_yosys.v
  python3 scripts/cell_count.py "$work/reports/asap7/lr_top/base/synth_stat.txt" --top lr_top
fi
mkdir -p "$work"
if [ ! -s "$netlist" ]; then
  echo "gate: no netlist at $netlist"
  exit 1
fi

# collect the testbench sources of the reduced build, without the RTL
incdirs=()
defines=()
sources=()
while read -r line; do
  case $line in
    '' | '#'*) ;;
    -f*) ;;
    +incdir+*) incdirs+=("${line#+incdir+}") ;;
    +define+*) defines+=("${line#+define+}") ;;
    *) sources+=("$line") ;;
  esac
done <dv/top/top_small.f
incdirs+=(rtl/include)
macros=()
while read -r line; do
  case $line in
    '' | '#'*) ;;
    *) macros+=("$line") ;;
  esac
done <dv/macros/macros.f

# write the power-up values of the unreset arrays, which only the smoke test from X applies
if ! python3 dv/gate/power_up.py "$netlist" dv/gate/power_up.tsv "$work/power_up.v" \
  --seed "$power_up_seed"; then
  echo "gate: no power-up values for the arrays of dv/gate/power_up.tsv"
  exit 1
fi

# check that every control output is known after reset, from X, in Icarus with the cell models
echo "gate: compiling the netlist in Icarus"
if ! iverilog -g2012 -gno-specify -o "$work/icarus.vvp" -s lr_top_tb -s lr_gate_power_up -DLR_TB_GATE \
  "${incdirs[@]/#/-I}" "${defines[@]/#/-D}" "${sources[@]}" "${macros[@]}" "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" "$work/power_up.v" >"$work/icarus_compile.log" 2>&1; then
  echo "gate: Icarus compile failed"
  tail -20 "$work/icarus_compile.log"
  exit 1
fi
echo "gate: running the reset check, log in $work/reset.log"
start=$(date +%s)
measure "$work/reset.mem" timeout "$reset_limit" vvp -n "$work/icarus.vvp" "${reset_args[@]}" \
  >"$work/reset.log" 2>&1
code=$?
tail -2 "$work/reset.log"
if [ $code -ne 0 ] || ! grep -Eq '^TEST PASSED: [1-9][0-9]* checks' "$work/reset.log" || grep -q '^ERROR' "$work/reset.log"; then
  echo "gate: the reset check failed on the netlist (exit $code)"
  exit 1
fi
echo "gate: the reset check passed on the netlist in $(($(date +%s) - start)) s, peak memory $(peak "$work/reset.mem")"

# run the smoke test from X in Icarus, with power-up values in the unreset arrays
# It takes about three hours at 10 frames, so it runs only when LR_GATE_X_FRAMES asks for it.
if [ "$x_frames" -gt 0 ]; then
  power_up_args=(+power_up)
  if [ "$power_up" -eq 0 ]; then
    power_up_args=()
    echo "gate: the arrays of dv/gate/power_up.tsv start unknown as well, LR_GATE_POWER_UP is 0"
  fi
  echo "gate: running the smoke test from X in Icarus for $x_frames frames, log in $work/smoke_x.log"
  start=$(date +%s)
  measure "$work/smoke_x.mem" timeout "$x_limit" stdbuf -oL vvp -n "$work/icarus.vvp" "${power_up_args[@]}" \
    "${smoke_args[@]}" +frames="$x_frames" >"$work/smoke_x.log" 2>&1
  code=$?
  grep -E '^power-up|^ERROR|^cycle [0-9]+: [0-9]+ of [0-9]+ frames|^port [0-9]+: [0-9]+ maps compared|^TEST' \
    "$work/smoke_x.log"
  if [ $code -ne 0 ] || ! grep -Eq '^TEST PASSED: [1-9][0-9]* checks' "$work/smoke_x.log" || grep -q '^ERROR' "$work/smoke_x.log"; then
    echo "gate: the smoke test from X failed on the netlist (exit $code)"
    exit 1
  fi
  echo "gate: the smoke test from X passed on the netlist in $(($(date +%s) - start)) s, peak memory $(peak "$work/smoke_x.mem")"
else
  echo "gate: the smoke test from X in Icarus was not run, LR_GATE_X_FRAMES is 0"
fi
if [ "$run_verilator" -eq 0 ]; then
  echo "gate: the smoke test in Verilator was not run, LR_GATE_VERILATOR is 0, so the run is not complete"
  exit 1
fi

# map the cells onto generic gates from their Liberty functions, because Verilator
# cannot run the user-defined primitives of the cell models
libs=()
for lib in "$platform"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz \
  "$platform"/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib; do
  name=$(basename "$lib" .gz)
  if [[ $lib == *.gz ]]; then
    gzip -dc "$lib" >"$work/$name"
  else
    cp "$lib" "$work/$name"
  fi
  libs+=("$work/$name")
done
echo "gate: flattening the netlist onto generic gates, log in $work/flatten.log"
start=$(date +%s)
script="$work/flatten.ys"
{
  for lib in "${libs[@]}"; do
    echo "read_liberty -ignore_miss_func $lib"
  done
  for macro in "${macros[@]}"; do
    echo "read_verilog -lib $root/$macro"
  done
  echo "read_verilog $netlist"
  echo "hierarchy -top lr_top"
  echo "flatten"
  echo "opt_clean"
  echo "stat"
  echo "write_verilog -noattr $work/flat.v"
} >"$script"
if ! yosys -q -l "$work/flatten.log" -s "$script" >/dev/null 2>&1; then
  echo "gate: flattening failed"
  tail -20 "$work/flatten.log"
  exit 1
fi
echo "gate: flattened in $(($(date +%s) - start)) s"

# build the testbench with the flattened netlist in Verilator
# Files and functions are split, gcc runs without optimization and loops stay rolled, because
# at these sizes the model's unrolled loops make the test process one coroutine of 600,000 lines.
echo "gate: compiling the smoke test in Verilator with $cores jobs, log in $work/verilator.log"
start=$(date +%s)
rm -rf "$work/obj"
if ! measure "$work/verilator.mem" timeout "$build_limit" verilator --binary --timing \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  -O1 --unroll-count 1 --output-split 20000 --output-split-cfuncs 2000 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --build-jobs "$cores" --verilate-jobs 1 \
  --Mdir "$work/obj" --top-module lr_top_tb -o sim -DLR_TB_GATE \
  "${incdirs[@]/#/+incdir+}" "${defines[@]/#/+define+}" "${sources[@]}" "${macros[@]}" \
  "$work/flat.v" >"$work/verilator.log" 2>&1; then
  echo "gate: Verilator compile failed or passed its limit of $build_limit s"
  tail -20 "$work/verilator.log"
  exit 1
fi
echo "gate: Verilator compile took $(($(date +%s) - start)) s, peak memory $(peak "$work/verilator.mem")"

# run the smoke test with the arguments of top_smoke_iv, from random initial state
echo "gate: running the smoke test, log in $work/smoke.log"
start=$(date +%s)
measure "$work/smoke.mem" timeout "$smoke_limit" "$work/obj/sim" +verilator+rand+reset+2 +verilator+seed+7 \
  "${smoke_args[@]}" >"$work/smoke.log" 2>&1
code=$?
grep -E '^cycle [0-9]+: [0-9]+ of [0-9]+ frames|^port [0-9]+: [0-9]+ maps compared|^TEST' "$work/smoke.log"
if [ $code -ne 0 ] || ! grep -Eq '^TEST PASSED: [1-9][0-9]* checks' "$work/smoke.log" || grep -q '^ERROR' "$work/smoke.log"; then
  echo "gate: the smoke test failed on the netlist (exit $code)"
  exit 1
fi
echo "gate: the smoke test passed on the netlist in $(($(date +%s) - start)) s, peak memory $(peak "$work/smoke.mem")"
if [ "$x_frames" -gt 0 ]; then
  echo "gate: the three tests passed, $(($(date +%s) - begin)) s in all"
else
  echo "gate: both tests passed, $(($(date +%s) - begin)) s in all"
fi
