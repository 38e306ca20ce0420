#!/usr/bin/env bash
# Yosys elaboration of each shipped build: no latch, loop, undriven or multiply driven net
set -uo pipefail
out=${1:-build/elab}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
cd "$root"
fail=0

for branches in 1 2; do
  log=$out/elab_${branches}b.log
  yosys -q -l "$log" -p "
    read_slang -D SYNTHESIS -G NUM_BRANCHES=$branches --top vb_top -f rtl/vb_top.f
    hierarchy -check -top vb_top
    proc
    check -nolatches -assert
    write_rtlil $out/elab_${branches}b.il
  " > /dev/null 2>&1
  status=$?

  # The slang frontend ties an undriven net to x, so look for such ties
  if [ $status -eq 0 ] && grep -nE "^\s*connect .*[0-9]+'x+" "$out/elab_${branches}b.il" > "$out/undriven_${branches}b.txt"; then
    echo "undriven nets:" >> "$log"
    cat "$out/undriven_${branches}b.txt" >> "$log"
    status=1
  fi
  if [ $status -eq 0 ]; then
    echo "PASS elab ${branches}b"
  else
    echo "FAIL elab ${branches}b (log $log)"
    grep -iE "error|warning|assert|undriven|connect" "$log" | head -20
    fail=1
  fi
done

exit $fail
