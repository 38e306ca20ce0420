#!/usr/bin/env bash
# Planted faults: mutants.sh draw UNIT COUNT TEST | run OUTDIR [UNIT...]
#   draw appends COUNT rows for UNIT to dv/mutants/table.tsv, half of them on
#   control lines; run applies each row to a copy of the tree and runs its test
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/table.tsv
cmd=${1:-}

# Fault operators, tried in this order on the drawn line
operators=(
  ' == | != '
  ' != | == '
  ' && | || '
  ' || | && '
  " 1'b1| 1'b0"
  " 1'b0| 1'b1"
  ' + | - '
  ' - | + '
  ' < | >= '
  ' > | <= '
  ' >= | < '
  ' & | | '
  ' | | & '
  ' ^ | & '
  '>>> |>> '
  '!| '
  '~| '
)

mutate() {
  local text=$1
  for op in "${operators[@]}"; do
    local from=${op%%|*}
    local to=${op#*|}
    if [[ "$text" == *"$from"* ]]; then
      printf '%s' "${text/"$from"/"$to"}"
      return 0
    fi
  done
  return 1
}

# Logic lines of a unit: no comments, declarations or assertion blocks
candidates() {
  local unit=$1
  for file in "$root"/rtl/"$unit"/*.sv; do
    awk -v f="${file#"$root"/}" '
      /`ifndef SYNTHESIS/ { skip = 1 }
      /`endif/ { if (skip) { skip = 0; next } }
      skip { next }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(localparam|parameter|input|output|logic|typedef|import|module|endmodule|assert|assume|cover)/ { next }
      /(==|!=|&&|\|\||1.b[01]| \+ | - | < | > | >= | & | \| | \^ |>>>|!|~)/ { print f "\t" NR }
    ' "$file"
  done
}

case $cmd in
  draw)
    unit=$2
    count=$3
    test=$4
    [ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
    next=$(($(tail -n +2 "$table" | wc -l) + 1))
    all=$(candidates "$unit")
    control=$(printf '%s\n' "$all" | while IFS=$'\t' read -r file line; do
      sed -n "${line}p" "$root/$file" | grep -qE '\b(if|case|state|valid|ready|start|done|busy|en|count|cnt|last)\b|_(valid|ready|state|cnt|count|en)' \
        && printf '%s\t%s\n' "$file" "$line"
    done)
    data=$(printf '%s\n' "$all" | grep -vxF -f <(printf '%s\n' "$control"))
    half=$(((count + 1) / 2))
    picks=$( (printf '%s\n' "$control" | shuf --random-source=<(yes "vb-$unit-control") -n "$half" | sed 's/$/\tcontrol/'
              printf '%s\n' "$data" | shuf --random-source=<(yes "vb-$unit-data") -n $((count - half)) | sed 's/$/\tdata/') )
    printf '%s\n' "$picks" | while IFS=$'\t' read -r file line kind; do
      [ -n "$file" ] || continue
      old=$(sed -n "${line}p" "$root/$file")
      new=$(mutate "$old") || continue
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test" >> "$table"
      next=$((next + 1))
    done
    ;;
  run)
    out=$2
    shift 2
    units=" $* "
    mkdir -p "$out"
    killed=0
    survived=0
    broken=0
    while IFS=$'\t' read -r id unit kind file line old new test; do
      [ "$id" = id ] && continue
      [ "$units" = "  " ] || [[ "$units" == *" $unit "* ]] || continue
      copy=$out/$id
      rm -rf "$copy"
      mkdir -p "$copy"
      cp -r "$root"/rtl "$root"/dv "$root"/scripts "$root"/Makefile "$copy"/
      if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
        echo "GONE $id $file:$line"
        broken=$((broken + 1))
        continue
      fi
      OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
assert lines[index] == os.environ["OLD"]
lines[index] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
      bash "$copy/scripts/run_test.sh" "$test" "$copy/build" 1 > "$copy/run.log" 2>&1
      status=$?
      case $status in
        0) echo "SURVIVED $id $unit $file:$line ($test)"; survived=$((survived + 1)) ;;
        1) echo "KILLED $id $unit ($test)"; killed=$((killed + 1)) ;;
        *) echo "NO BUILD $id $unit $file:$line (not a kill)"; broken=$((broken + 1)) ;;
      esac
    done < "$table"
    echo "mutants: $killed killed, $survived survived, $broken did not build or are gone"
    [ $survived -eq 0 ] && [ $broken -eq 0 ]
    ;;
  *)
    echo "usage: mutants.sh draw UNIT COUNT TEST | run OUTDIR [UNIT...]"
    exit 2
    ;;
esac
