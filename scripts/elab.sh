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
    write_rtlil $out/elab_${branches}b_front.il
    proc
    check -nolatches -assert
  " > /dev/null 2>&1
  status=$?

  # The slang frontend ties an undriven net to x through a buffer, which
  # check cannot see, so look for such buffers driving named nets
  if [ $status -eq 0 ]; then
    awk '/cell \$buf/ { inbuf = 1; a = ""; y = ""; next }
         inbuf && /connect \\A/ { a = $3 }
         inbuf && /connect \\Y/ { y = $3 " " $4 }
         inbuf && /^[[:space:]]*end/ { if (a ~ /^[0-9]+.x+$/ && y ~ /^\\/) print y; inbuf = 0 }' \
      "$out/elab_${branches}b_front.il" > "$out/undriven_${branches}b.txt"
    if [ -s "$out/undriven_${branches}b.txt" ]; then
      echo "undriven nets:" >> "$log"
      cat "$out/undriven_${branches}b.txt" >> "$log"
      status=1
    fi
  fi
  if [ $status -eq 0 ]; then
    echo "PASS elab ${branches}b"
  else
    echo "FAIL elab ${branches}b (log $log)"
    grep -iE "error|problem|latch|undriven|\\\\" "$log" | head -20
    fail=1
  fi
done

exit $fail
