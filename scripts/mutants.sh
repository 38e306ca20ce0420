#!/usr/bin/env bash
# Planted faults: mutants.sh draw UNIT COUNT TEST FILE... | run OUTDIR [UNIT...] | one ID OUTDIR
#   draw appends COUNT rows for UNIT to dv/mutants/table.tsv, half of them on
#   control lines, from whole files or FILE:FIRST-LAST ranges; run applies
#   each row to a copy of the tree and runs its test
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/table.tsv
cmd=${1:-}
cd "$root"

# Fault operators, tried in this order on the drawn line
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  " 1'b1@ 1'b0"
  " 1'b0@ 1'b1"
  ' + @ - '
  ' - @ + '
  ' < @ >= '
  ' > @ <= '
  ' >= @ < '
  ' & @ | '
  ' | @ & '
  ' ^ @ & '
  '>>> @>> '
  '!@'
  '~@'
)

mutate() {
  local text=$1
  for op in "${operators[@]}"; do
    local from=${op%%@*}
    local to=${op#*@}
    if [[ "$text" == *"$from"* ]]; then
      printf '%s' "${text/"$from"/"$to"}"
      return 0
    fi
  done
  return 1
}

# Logic lines of a unit: no comments, declarations or assertion blocks. A file
# given as FILE:FIRST-LAST offers only the lines of that range.
candidates() {
  for entry in "$@"; do
    local file=${entry%%:*} first=1 last=0
    if [[ "$entry" == *:*-* ]]; then
      first=${entry##*:}
      last=${first#*-}
      first=${first%-*}
    fi
    awk -v f="${file#"$root"/}" -v first="$first" -v last="$last" '
      NR < first || (last > 0 && NR > last) { next }
      /`ifndef SYNTHESIS/ { skip = 1 }
      /`endif/ { if (skip) { skip = 0; next } }
      skip { next }
      /^[[:space:]]*\/\// { next }
      /i_rst_n/ { next }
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
    shift 4
    [ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
    next=$(($(tail -n +2 "$table" | cut -c2- | cut -f1 | sort -n | tail -1 | sed "s/^0*//") + 1))
    all=$(candidates "$@")
    control=$(printf '%s\n' "$all" | while IFS=$'\t' read -r file line; do
      sed -n "${line}p" "$root/$file" | grep -qE '\b(if|case|state|valid|ready|start|done|busy|en|count|cnt|last)\b|_(valid|ready|state|cnt|count|en)' \
        && printf '%s\t%s\n' "$file" "$line"
    done)
    data=$(printf '%s\n' "$all" | grep -vxF -f <(printf '%s\n' "$control"))
    half=$(((count + 1) / 2))
    pick() {
      local kind=$1 want=$2 lines=$3 taken=0
      while IFS=$'\t' read -r file line; do
        [ "$taken" -lt "$want" ] || break
        [ -n "$file" ] || continue
        old=$(sed -n "${line}p" "$root/$file")
        new=$(mutate "$old") || continue
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$kind" "$file" "$line" "$old" "$new" "$test"
        taken=$((taken + 1))
      done < <(printf '%s\n' "$lines" | shuf --random-source=<(yes "vb-$unit-$kind"))
    }
    { pick control "$half" "$control"; pick data $((count - half)) "$data"; } | while IFS= read -r row; do
      printf 'M%02d\t%s\n' "$next" "$row" >> "$table"
      next=$((next + 1))
    done
    ;;
  one)
    # One row by id: apply it to a copy of the tree and run its test
    id=$2
    out=$3
    row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
    IFS=$'\t' read -r _ unit kind file line old new test <<< "$row"
    copy=$out/$id
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -r "$root"/rtl "$root"/dv "$root"/scripts "$root"/Makefile "$copy"/
    # A line that moved is found again by its text, when that text is unique
    if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
      matches=$(grep -nxF -- "$old" "$copy/$file" | cut -d: -f1)
      if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
        echo "GONE $id $file:$line"
        exit 0
      fi
      line=$matches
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
    case $? in
      0) echo "SURVIVED $id $unit $kind $file:$line ($test)" ;;
      1) echo "KILLED $id $unit $kind ($test)" ;;
      *) echo "NOBUILD $id $unit $file:$line (a build error or time-out is not a kill)" ;;
    esac
    ;;
  run)
    # Every row, or the rows of the named units, in parallel
    out=$2
    shift 2
    units=" $* "
    mkdir -p "$out"
    tail -n +2 "$table" | awk -F'\t' -v units="$units" \
        'units == "  " || index(units, " " $2 " ") { print $1 }' \
      | xargs -P "$(nproc)" -I{} bash "$0" one {} "$out" | sort > "$out/summary.txt"
    cat "$out/summary.txt"
    killed=$(grep -c '^KILLED' "$out/summary.txt")
    waived=0
    survived=0
    while read -r status id _; do
      [ "$status" = SURVIVED ] || continue
      if grep -q "^$id " "$root/dv/mutants/waived.txt" 2> /dev/null; then
        echo "WAIVED $id: $(grep "^$id " "$root/dv/mutants/waived.txt" | cut -d' ' -f2-)"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
    done < "$out/summary.txt"
    other=$(grep -cvE '^(KILLED|SURVIVED)' "$out/summary.txt")
    echo "mutants: $killed killed, $survived survived, $waived waived, $other did not build or are gone"
    [ "$survived" -eq 0 ] && [ "$other" -eq 0 ] && [ "$killed" -gt 0 ] && [ "$waived" -le 2 ]
    ;;
  *)
    echo "usage: mutants.sh draw UNIT COUNT TEST FILE[:FIRST-LAST]... | run OUTDIR [UNIT...] | one ID OUTDIR"
    exit 2
    ;;
esac
