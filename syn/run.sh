#!/usr/bin/env bash
# OpenROAD flow on ASAP7: run.sh synth|pnr OUTDIR [BLOCK]
#   synth: the full-size vb_top (one branch), synthesis and timing only
#   pnr:   each unit from its own file list, or BLOCK alone, through routing
set -euo pipefail
step=$1
out=$2
only=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
mkdir -p "$out"
export TMPDIR=/tmp

flow() {
  local name=$1 list=$2 target=$3
  local dir=$out/$name
  mkdir -p "$dir"
  (cd "$dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$name" VB_FILE_LIST="$root/$list" VB_ROOT="$root" \
    WORK_HOME="$dir" NUM_CORES="$(nproc)" "$target") > "$dir/flow.log" 2>&1
}

case $step in
  synth)
    flow vb_top rtl/vb_top.f synth
    ;;
  pnr)
    for list in "$root"/rtl/*.f; do
      unit=$(basename "$list" .f)
      [ "$unit" = vb_top ] && continue
      [ -n "$only" ] && [ "$unit" != "$only" ] && continue
      flow "vb_$unit" "rtl/$unit.f" finish
      echo "routed vb_$unit"
    done
    ;;
  *)
    echo "usage: run.sh synth|pnr OUTDIR [BLOCK]"
    exit 2
    ;;
esac
