#!/usr/bin/env bash
# Synthesized netlists in Icarus from unknown state: run.sh BLOCK OUTDIR NETLIST...
#   vb_top: the one-branch build from make synth, with the RAM macro models here
#   vb_seq: the sequencer from make pnr BLOCK=vb_seq
set -euo pipefail
block=$1
out=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

case $block in
  vb_top)
    source_step="make synth"
    sources=("$root"/dv/netlist/fake*.v "$root/dv/netlist/tb_netlist_top.sv")
    ;;
  vb_seq)
    source_step="make pnr BLOCK=vb_seq"
    sources=("$root/rtl/common/vb_pkg.sv" "$root/rtl/seq/vb_seq_pkg.sv"
      "$root/dv/netlist/tb_netlist_seq.sv")
    ;;
  *)
    echo "FAIL netlist: no netlist test for block $block"
    exit 2
    ;;
esac

status=0
for netlist in "$@"; do
  name=$block.$(basename "$netlist" .v)
  log=$out/$name.log
  if [ ! -f "$netlist" ]; then
    echo "FAIL netlist $name: $netlist is missing, run $source_step first"
    status=1
    continue
  fi

  # The cell models' specify blocks are not used, so their ifnone paths only
  # draw a notice. Any other warning, such as a port width mismatch, fails.
  start=$(date +%s)
  if ! iverilog -g2012 -o "$out/$name.vvp" -s "tb_netlist_${block#vb_}" \
    "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" "$netlist" "${sources[@]}" \
    > "$log" 2>&1; then
    echo "FAIL netlist $name: does not compile (log $log)"
    status=1
    continue
  fi
  if grep -v "sorry: ifnone with an edge-sensitive path" "$log" | grep -qi "warning\|error\|sorry"; then
    echo "FAIL netlist $name: compile warnings (log $log)"
    status=1
    continue
  fi
  compiled=$(date +%s)

  if vvp -n "$out/$name.vvp" >> "$log" 2>&1 && grep -q "^PASS netlist" "$log"; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  echo "$result netlist $name: compile $((compiled - start)) s, run $(($(date +%s) - compiled)) s (log $log)"
done
exit $status
