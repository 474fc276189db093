#!/usr/bin/env bash
# Lint every shipped build
set -uo pipefail

cd "$(dirname "$0")/.."
out=build/lint
rm -rf "$out"
mkdir -p "$out"

# builds: name, then parameter overrides; the synthesis build takes the
# macro branch of the RAM wrapper, with the macro models standing in
builds=(
  "full:"
  "2x8:NPORT=2 NALLOC=8"
  "full-synthesis:"
)

status=0
for build in "${builds[@]}"; do
  name=${build%%:*}
  params=${build#*:}
  vparams=()
  sparams=()
  for param in $params; do
    vparams+=("-G$param")
    sparams+=(-G "$param")
  done
  if [ "$name" = full-synthesis ]; then
    vparams+=(-DSYNTHESIS -f dv/macros/macros.f)
    sparams+=(-D SYNTHESIS -f dv/macros/macros.f)
  fi

  # run Verilator with every warning on
  echo "lint $name: verilator -Wall"
  verilator --lint-only -Wall rtl/lint/verilator.vlt -f rtl/lr_top.f --top-module lr_top \
    "${vparams[@]}" >"$out/verilator_$name.log" 2>&1
  code=$?
  warnings=$(grep -c '^%Warning' "$out/verilator_$name.log")
  errors=$(grep -c '^%Error' "$out/verilator_$name.log")
  if [ $code -ne 0 ] || [ "$warnings" -ne 0 ] || [ "$errors" -ne 0 ]; then
    echo "  FAIL: $warnings warnings, $errors errors, exit code $code"
    grep -oE '^%(Warning|Error)-?[A-Z0-9_]*: [^:]+' "$out/verilator_$name.log" | sort | uniq -c | sed 's/^/  /'
    status=1
  else
    echo "  clean"
  fi

  # run slang, any warning fails
  echo "lint $name: slang"
  slang -Werror -f rtl/lr_top.f --top lr_top "${sparams[@]}" >"$out/slang_$name.log" 2>&1
  code=$?
  if [ $code -ne 0 ] || ! grep -q 'Build succeeded: 0 errors, 0 warnings' "$out/slang_$name.log"; then
    echo "  FAIL: exit code $code"
    grep -E 'error|warning' "$out/slang_$name.log" | head -20 | sed 's/^/  /'
    status=1
  else
    echo "  clean"
  fi
done

# check the C register header against the RTL include files
echo "lint: register header"
if python3 scripts/gen_regs_h.py --check >"$out/regs_header.log" 2>&1; then
  echo "  clean"
else
  echo "  FAIL: sw/lr_regs.h differs from scripts/gen_regs_h.py output"
  head -20 "$out/regs_header.log" | sed 's/^/  /'
  status=1
fi

# check the test plan and design review against the test tables
echo "lint: test documents"
python3 scripts/check_docs.py >"$out/docs.log" 2>&1
code=$?
if [ $code -eq 0 ]; then
  echo "  clean"
else
  echo "  FAIL: scripts/check_docs.py exit code $code"
  head -40 "$out/docs.log" | sed 's/^/  /'
  status=1
fi

if [ $status -ne 0 ]; then
  echo "lint failed, logs in $out"
else
  echo "lint passed"
fi
exit $status
