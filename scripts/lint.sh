#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build and on each unit file list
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
  run "slang_top_${branches}b" slang --quiet -Weverything -Wno-unused -f rtl/vb_top.f \
    --top vb_top -G NUM_BRANCHES=$branches
done

# Units that are not yet inside the top are linted on their own
for list in rtl/*.f; do
  unit=$(basename "$list" .f)
  [ "$unit" = vb_top ] && continue
  run "verilator_$unit" verilator --lint-only -Wall rtl/lint_waivers.vlt -f "$list" --top-module "vb_$unit"
  run "slang_$unit" slang --quiet -Weverything -Wno-unused -f "$list" --top "vb_$unit"
done

exit $fail
