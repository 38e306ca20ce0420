#!/usr/bin/env bash
# Equivalence proof of planted fault M27 on vb_tapest_recip, from reset: run.sh OUTDIR
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=$1
id=M27

# Gate is the product file with the table's row applied and the module renamed
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/table.tsv")
IFS=$'\t' read -r _ _ _ file line old new _ <<< "$row"
mkdir -p "$out"
gate=$out/vb_tapest_recip_gate.sv
if [ "$(sed -n "${line}p" "$root/$file")" != "$old" ]; then
  echo "FAILED: $id no longer matches $file:$line"
  exit 1
fi
OLD="$old" NEW="$new" LINE="$line" python3 - "$root/$file" "$gate" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
index = int(os.environ["LINE"]) - 1
assert lines[index] == os.environ["OLD"]
lines[index] = os.environ["NEW"]
text = "\n".join(lines).replace("module vb_tapest_recip", "module vb_tapest_recip_gate")
open(sys.argv[2], "w").write(text)
PY

sed -e "s|@ROOT@|$root|g" -e "s|@GATE@|$gate|g" -e "s|@HERE@|$here|g" "$here/$id.sby" > "$out/$id.sby"
cd "$out"
rm -rf "$id"
sby -f -d "$id" "$id.sby" > "$id.log" 2>&1 || true
tail -3 "$id.log"
if grep -q "DONE (PASS" "$id.log"; then
  echo "EQUIVALENT: $id"
  exit 0
fi
echo "FAILED: $id not proved equivalent"
exit 1
