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
libs=("$FLOW_HOME"/platforms/asap7/lib/NLDM/fake*.lib)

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
    echo "tee -q -o $out/${name}_latches.txt dump t:\$dlatch t:\$adlatch t:\$dlatchsr"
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
  reasons=()
  [ $code -ne 0 ] && reasons+=("yosys exit code $code")

  # A latch right after proc fails, even one that clean-up would drop
  # because nothing reads it. An undriven net before clean-up fails too,
  # because clean-up drops undriven unit outputs that nothing reads yet.
  # Loop variables shared by two always blocks show as multiply driven only
  # before clean-up, so driver conflicts count after it.
  raw=$out/${name}_check_raw.txt
  latches=$out/${name}_latches.txt
  if [ ! -f "$latches" ]; then
    reasons+=("no latch report")
  elif grep -q '^  cell ' "$latches"; then
    reasons+=("latches after proc")
  fi
  if ! grep -q '^Found and reported [0-9]* problems' "$raw" 2>/dev/null; then
    reasons+=("no check report before clean-up")
  elif grep -q 'is used but has no driver' "$raw"; then
    reasons+=("undriven nets before clean-up")
  fi
  if [ ${#reasons[@]} -ne 0 ]; then
    status=1
    echo "  FAIL: $(IFS=,; echo "${reasons[*]}" | sed 's/,/, /g')"
    grep -E '^ERROR' "$log" | head -5 | sed 's/^/  /'
    if grep -q '^  cell ' "$latches" 2>/dev/null; then
      echo "  latches, by source line and latched signal:"
      awk '/^  attribute \\src/ { src = $3 } /connect \\Q / { print src, $3 }' \
        "$latches" | sort | uniq -c | head -20 | sed 's/^/    /'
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
