#!/usr/bin/env bash
# Netlist of vb_seq in Icarus from unknown state: run.sh OUTDIR NETLIST...
set -euo pipefail
out=$1
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

status=0
for netlist in "$@"; do
  name=$(basename "$netlist" .v)
  log=$out/$name.log
  if [ ! -f "$netlist" ]; then
    echo "FAIL netlist $name: $netlist is missing, run make pnr BLOCK=vb_seq first"
    status=1
    continue
  fi

  # The cell models' specify blocks are not used, so their ifnone paths only
  # draw a notice. Any other warning, such as a port width mismatch, fails.
  if ! iverilog -g2012 -o "$out/$name.vvp" -s tb_netlist_seq \
    "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" "$netlist" \
    "$root/rtl/common/vb_pkg.sv" "$root/rtl/seq/vb_seq_pkg.sv" \
    "$root/dv/netlist/tb_netlist_seq.sv" > "$log" 2>&1; then
    echo "FAIL netlist $name: does not compile (log $log)"
    status=1
    continue
  fi
  if grep -v "sorry: ifnone with an edge-sensitive path" "$log" | grep -qi "warning\|error\|sorry"; then
    echo "FAIL netlist $name: compile warnings (log $log)"
    status=1
    continue
  fi

  if vvp -n "$out/$name.vvp" >> "$log" 2>&1 && grep -q "^PASS netlist" "$log"; then
    echo "PASS netlist $name"
  else
    echo "FAIL netlist $name (log $log)"
    status=1
  fi
done
exit $status
