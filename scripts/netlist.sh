#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:-build/netlist}")
mc_flow=$(realpath -m "${2:-$work/mc_flow}")
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
stdcells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$work"

# Yosys abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

flow=(make -f "$FLOW_HOME/Makefile" "NUM_CORES=${NUM_CORES:-2}")

# The cell models are read where the flow keeps them. Timing checks are off
# because the netlists have no delays.
cells=("$stdcells"/*RVT*.v "$stdcells/empty.v")
results=()
failed=0

# ONE BLOCK
# Compiles the testbench with the netlist and runs it. The test passes only on
# its own PASS line.
run_test() {
  local block=$1 netlist=$2 top=$3
  shift 3
  local out=$work/$block start status=0
  mkdir -p "$out"
  echo "netlist: $block, testbench $top on $netlist"
  if [ ! -f "$netlist" ]; then
    echo "netlist: $block has no netlist at $netlist"
    results+=("$block FAIL (no netlist)")
    failed=1
    return
  fi

  start=$(date +%s)
  if ! iverilog -g2012 -gno-specify -s "$top" -o "$out/netlist.vvp" "$@" \
    "$repo/syn/fakeram_models.sv" "${cells[@]}" "$netlist" > "$out/compile.log" 2>&1; then
    cat "$out/compile.log"
    results+=("$block FAIL (compile)")
    failed=1
    return
  fi
  echo "netlist: $block compile took $(($(date +%s) - start)) s"

  start=$(date +%s)
  vvp -n "$out/netlist.vvp" 2>&1 | tee "$out/sim.log" || status=1
  echo "netlist: $block simulation took $(($(date +%s) - start)) s"
  if [ "$status" -ne 0 ] || ! grep -q "^$top PASS\$" "$out/sim.log"; then
    results+=("$block FAIL")
    failed=1
    return
  fi
  results+=("$block PASS")
}

# SLICE
# NETLIST names an existing netlist of the layout build, otherwise the flow
# synthesizes one (and skips the step when it is up to date).
slice_netlist=${NETLIST:-}
if [ -z "$slice_netlist" ]; then
  slice_netlist=$work/flow/results/asap7/cml_llc_layout/base/1_2_yosys.v
  if ! "${flow[@]}" "DESIGN_CONFIG=$repo/syn/config.mk" "WORK_HOME=$work/flow" \
    "CML_SIZE=layout" "CML_UNIT=" synth; then
    echo "netlist: synthesis of the 256 KiB build failed"
    rm -f "$slice_netlist"
  fi
fi
run_test slice "$slice_netlist" cml_netlist_tb \
  "$repo/dv/netlist/cml_netlist_tb.sv" "$repo/dv/netlist/cml_netlist_mem.sv"

# MEMORY CONTROLLER
# NETLIST_MC names an existing controller netlist, otherwise the flow synthesizes
# one in the folder of make mc_synth, so a netlist made there is reused.
mc_netlist=${NETLIST_MC:-}
if [ -z "$mc_netlist" ]; then
  mc_netlist=$mc_flow/results/asap7/cml_mc/base/1_2_yosys.v
  if ! "${flow[@]}" "DESIGN_CONFIG=$repo/syn/mc/config.mk" "WORK_HOME=$mc_flow" synth; then
    echo "netlist: synthesis of the memory controller failed"
    rm -f "$mc_netlist"
  fi
fi
run_test mc "$mc_netlist" cml_mc_netlist_tb \
  "$repo/dv/netlist/cml_mc_netlist_tb.sv" "$repo/dv/netlist/cml_mc_netlist_axi.sv" \
  "$repo/dv/netlist/cml_mc_netlist_dram.sv"

# RESULT
for result in "${results[@]}"; do
  echo "netlist: $result"
done
if [ "$failed" -ne 0 ]; then
  echo "netlist FAIL"
  exit 1
fi
echo "netlist PASS"
