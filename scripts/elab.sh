#!/usr/bin/env bash
# Elaborate the design in Yosys and check its structure
set -uo pipefail

cd "$(dirname "$0")/.."
export TMPDIR=/tmp
out=build/elab
rm -rf "$out"
mkdir -p "$out"

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/lib/NLDM" ]; then
  echo "elab: FLOW_HOME does not point at the OpenROAD flow with asap7"
  exit 1
fi
libs=("$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeram*.lib)

# builds: name, then parameter overrides
builds=(
  "full:"
  "2x8:NPORT=2 NALLOC=8"
)

status=0
for build in "${builds[@]}"; do
  name=${build%%:*}
  params=${build#*:}
  script="$out/$name.ys"
  log="$out/$name.log"

  # write the script
  {
    for lib in "${libs[@]}"; do
      echo "read_liberty -lib $lib"
    done
    printf 'read_slang -D SYNTHESIS -f rtl/lr_top.f --top lr_top'
    for param in $params; do
      printf ' -G %s' "$param"
    done
    printf '\n'
    echo "hierarchy -check -top lr_top"
    echo "proc"
    echo "tee -o $out/${name}_latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr"
    echo "tee -o $out/${name}_check_raw.txt check"
    echo "flatten"
    echo "opt_clean"
    echo "tee -o $out/${name}_check.txt check"
    echo "select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr"
    echo "check -assert"
    echo "stat"
  } >"$script"

  # run it
  echo "elab $name"
  yosys -q -l "$log" -s "$script" >/dev/null 2>&1
  code=$?

  # An undriven net before clean-up fails the build too, because clean-up
  # drops undriven unit outputs that nothing reads yet. Loop variables shared
  # by two always blocks show as multiply driven only before clean-up, so
  # driver conflicts count after it.
  raw=$out/${name}_check_raw.txt
  if ! grep -q '^Found and reported [0-9]* problems' "$raw" 2>/dev/null; then
    [ $code -eq 0 ] && code=2
  elif grep -q 'is used but has no driver' "$raw"; then
    [ $code -eq 0 ] && code=3
  fi
  if [ $code -ne 0 ]; then
    status=1
    echo "  FAIL: yosys exit code $code"
    grep -E '^ERROR' "$log" | head -5 | sed 's/^/  /'
    if [ -s "$out/${name}_latches.txt" ]; then
      echo "  latches:"
      sed 's/^/    /' "$out/${name}_latches.txt" | head -20
    fi
    if [ -f "$out/${name}_check.txt" ]; then
      problems=$(grep -c '^Warning' "$out/${name}_check.txt")
      echo "  check found $problems problems:"
      # group the per-bit reports by wire
      grep -E '^Warning' "$out/${name}_check.txt" |
        sed -E 's/^Warning: //; s/ \[[0-9]+\]//; s/\.$//' |
        sort | uniq -c | sort -rn | head -40 | sed 's/^/    /'
      echo "    full list in $out/${name}_check.txt"
    fi
    if [ -f "$raw" ]; then
      problems=$(grep -c 'is used but has no driver' "$raw")
      echo "  check before clean-up found $problems undriven bits:"
      grep -E '^Warning: .*is used but has no driver' "$raw" |
        sed -E 's/^Warning: //; s/ \[[0-9]+\]//; s/\.$//' |
        sort | uniq -c | sort -rn | head -60 | sed 's/^/    /'
      echo "    full list in $raw"
    else
      echo "  no check report before clean-up"
    fi
  else
    echo "  no latch, no undriven or multiply driven net, no combinational loop"
  fi
done

if [ $status -ne 0 ]; then
  echo "elab failed, logs in $out"
else
  echo "elab passed"
fi
exit $status
