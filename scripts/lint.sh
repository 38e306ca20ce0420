#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build
set -uo pipefail
out=${1:-build/lint}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
cd "$root"
fail=0

run() {
  local label=$1
  shift
  if "$@" > "$out/$label.log" 2>&1; then
    echo "PASS lint $label"
  else
    echo "FAIL lint $label (log $out/$label.log)"
    tail -20 "$out/$label.log"
    fail=1
  fi
}

# Shipped builds
for branches in 1 2; do
  run "verilator_top_${branches}b" verilator --lint-only -Wall rtl/lint_waivers.vlt \
    -f rtl/vb_top.f --top-module vb_top -GNUM_BRANCHES=$branches
  # slang's default warning set, every warning an error; the pedantic sign
  # and width groups of -Weverything are covered by Verilator's WIDTH checks
  run "slang_top_${branches}b" slang --quiet -Werror -f rtl/vb_top.f \
    --top vb_top -G NUM_BRANCHES=$branches
done

exit $fail
