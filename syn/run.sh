#!/usr/bin/env bash
# OpenROAD flow on ASAP7: run.sh synth|pnr OUTDIR [BLOCK]
#   synth: synthesis and timing before placement of the full one-branch
#          vb_top, of the two-branch build (BLOCK=vb_top_2b), of every unit
#          (BLOCK=units) or of BLOCK alone
#   pnr:   each unit, or BLOCK alone, through routing and the sign-off checks
set -euo pipefail
step=$1
out=$2
only=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
mkdir -p "$out"
export TMPDIR=/tmp

# Top module and file list of each unit
units=(
  vb_ingress:front
  vb_gisync:front
  vb_fft:fft
  vb_pilot:pilot
  vb_tint:tint
  vb_fint:fint
  vb_tapest:tapest
  vb_tapest_pilot_ls:tapest
  vb_eq:eq
  vb_loops:loops
  vb_seq:seq
  vb_regs:regs
  vb_dd:dd
)
full=vb_top:vb_top
full_two=vb_top_2b:vb_top

# Other simulations share the machine, so the flow gets four cores at most
cores=$(nproc)
[ "$cores" -gt 4 ] && cores=4

flow() {
  local name=$1 list=$2
  shift 2
  local dir=$out/$name
  local design=$name
  local params=()

  # The two-branch build is vb_top with its branch count set, under its own name
  if [ "$name" = vb_top_2b ]; then
    design=vb_top
    params=(VERILOG_TOP_PARAMS="NUM_BRANCHES 2")
  fi

  mkdir -p "$dir"
  if ! (cd "$dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$design" DESIGN_NICKNAME="$name" VB_FILE_LIST="$root/rtl/$list.f" \
    VB_ROOT="$root" WORK_HOME="$dir" NUM_CORES="$cores" "${params[@]}" "$@") \
    >> "$dir/flow.log" 2>&1; then
    echo "flow failed for $name: see $dir/flow.log"
    tail -n 20 "$dir/flow.log"
    return 1
  fi
}

blocks=()
if [ -z "$only" ] && [ "$step" = synth ]; then
  blocks=("$full")
elif [ -z "$only" ] || [ "$only" = units ]; then
  blocks=("${units[@]}")
elif [ "$only" = vb_top ]; then
  blocks=("$full")
elif [ "$only" = vb_top_2b ]; then
  blocks=("$full_two")
else
  for entry in "${units[@]}"; do
    [ "${entry%%:*}" = "$only" ] && blocks=("$entry")
  done
  if [ ${#blocks[@]} -eq 0 ]; then
    echo "unknown block $only"
    exit 2
  fi
fi

case $step in
  synth)
    names=()
    for entry in "${blocks[@]}"; do
      name=${entry%%:*}
      rm -f "$out/$name/flow.log" "$out/$name/reports/asap7/$name/base/vb_timing.rpt"
      start=$(date +%s)
      flow "$name" "${entry#*:}" synth || exit 1
      flow "$name" "${entry#*:}" run RUN_SCRIPT="$root/syn/timing.tcl" RUN_LOG_NAME_STEM=vb_timing \
        || exit 1
      echo "synthesized $name in $(($(date +%s) - start)) s"
      names+=("$name")
    done
    python3 "$root/syn/report.py" "$out" "${names[@]}"
    ;;
  pnr)
    # A unit that fails stays in the summary, which then fails
    names=()
    for entry in "${blocks[@]}"; do
      name=${entry%%:*}
      rm -f "$out/$name/flow.log" "$out/$name/reports/asap7/$name/base/vb_route.rpt"
      start=$(date +%s)
      if flow "$name" "${entry#*:}" finish; then
        flow "$name" "${entry#*:}" run RUN_SCRIPT="$root/syn/route_check.tcl" \
          RUN_LOG_NAME_STEM=vb_route || true
        echo "routed $name in $(($(date +%s) - start)) s"
      fi
      names+=("$name")
    done
    python3 "$root/syn/report.py" --pnr "$out" "${names[@]}"
    ;;
  *)
    echo "usage: run.sh synth|pnr OUTDIR [BLOCK]"
    exit 2
    ;;
esac
