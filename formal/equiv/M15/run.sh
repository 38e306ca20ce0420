#!/usr/bin/env bash
# Equivalence proof of planted fault M15 on vb_rotate: run.sh OUTDIR
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=$1
id=M15

# Gate is the product file with the table's row applied
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/table.tsv")
IFS=$'\t' read -r _ _ _ file line old new _ <<< "$row"
mkdir -p "$out"
gate=$out/$(basename "$file")
# A line that moved is found again by its text, when that text is unique
if [ "$(sed -n "${line}p" "$root/$file")" != "$old" ]; then
  matches=$(grep -nxF -- "$old" "$root/$file" | cut -d: -f1)
  if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
    echo "FAILED: $id no longer matches $file:$line"
    exit 1
  fi
  line=$matches
fi
OLD="$old" NEW="$new" LINE="$line" python3 - "$root/$file" "$gate" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
index = int(os.environ["LINE"]) - 1
assert lines[index] == os.environ["OLD"]
lines[index] = os.environ["NEW"]
open(sys.argv[2], "w").write("\n".join(lines))
PY

sed -e "s|@ROOT@|$root|g" -e "s|@GATE@|$gate|g" "$here/$id.eqy" > "$out/$id.eqy"
cd "$out"
rm -rf "$id"
eqy -f "$id.eqy" > "$id.log" 2>&1 || true
tail -3 "$id.log"
if grep -q "DONE (PASS" "$id.log"; then
  echo "EQUIVALENT: $id"
  exit 0
fi
echo "FAILED: $id not proved equivalent"
exit 1
