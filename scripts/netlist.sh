#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:-build/netlist}")
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
stdcells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$work"

# Yosys abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

# NETLIST
# NETLIST names an existing netlist of the layout build, otherwise the flow
# synthesizes one (and skips the step when it is up to date).
netlist=${NETLIST:-}
if [ -z "$netlist" ]; then
  make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/syn/config.mk" "WORK_HOME=$work/flow" \
    "CML_SIZE=layout" "CML_UNIT=" "NUM_CORES=${NUM_CORES:-2}" synth
  netlist=$work/flow/results/asap7/cml_llc_layout/base/1_2_yosys.v
fi
[ -f "$netlist" ] || { echo "netlist: no netlist at $netlist"; exit 1; }

# COMPILE
# The cell models are read where the flow keeps them. Timing checks are off
# because the netlist has no delays.
cells=("$stdcells"/*RVT*.v "$stdcells/empty.v")
start=$(date +%s)
if ! iverilog -g2012 -gno-specify -o "$work/netlist.vvp" \
  "$repo/dv/netlist/cml_netlist_tb.sv" "$repo/dv/netlist/cml_netlist_mem.sv" \
  "$repo/syn/fakeram_models.sv" "${cells[@]}" "$netlist" > "$work/compile.log" 2>&1; then
  cat "$work/compile.log"
  echo "netlist FAIL: compile"
  exit 1
fi
echo "netlist: compile took $(($(date +%s) - start)) s"

# SIMULATE
start=$(date +%s)
status=0
vvp -n "$work/netlist.vvp" 2>&1 | tee "$work/sim.log" || status=1
echo "netlist: simulation took $(($(date +%s) - start)) s"
if [ "$status" -ne 0 ] || ! grep -q '^cml_netlist_tb PASS$' "$work/sim.log"; then
  echo "netlist FAIL"
  exit 1
fi
echo "netlist PASS"
