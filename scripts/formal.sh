#!/usr/bin/env bash
# Run every SymbiYosys task under formal/; a bounded, undecided or missing proof fails
set -uo pipefail
out=${1:-build/formal}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
pass=0
fail=0
shopt -s nullglob
jobs=("$root"/formal/*/*.sby)
if [ ${#jobs[@]} -eq 0 ]; then
  echo "no proofs found under formal/"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi
for sby_file in "${jobs[@]}"; do
  name=$(basename "$sby_file" .sby)
  work=$out/$name
  rm -rf "$work" "$work.log"
  # A bounded run passes to its depth only, so it is no proof
  if ! grep -qx "mode prove" "$sby_file"; then
    echo "FAIL formal $name (bounded, not a proof)"
    fail=$((fail + 1))
    continue
  fi
  start=$SECONDS
  if (cd "$(dirname "$sby_file")" && sby -f -d "$work" "$(basename "$sby_file")" > "$work.log" 2>&1) \
      && grep -q "DONE (PASS" "$work.log"; then
    echo "PASS formal $name ($((SECONDS - start)) s)"
    pass=$((pass + 1))
  else
    echo "FAIL formal $name (log $work.log)"
    tail -5 "$work.log"
    fail=$((fail + 1))
  fi
done
echo "formal: $pass passed, $fail failed"
[ $fail -eq 0 ]
