#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:-build/pnr_budgets}")
block=${2:-slice}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
case $block in
  slice)
    units="cml_data cml_mshr cml_req_in cml_tag_pipe cml_wbq cml_csr cml_blp"
    config=(DESIGN_CONFIG=$repo/syn/config.mk CML_SIZE=layout)
    ;;
  mc)
    # The budget files do not exist before the first run, and synthesis does
    # not read the port delays, so the units are synthesized without them.
    units="cml_mc_wrq cml_mc_sched cml_mc_rdq cml_mc_dfi cml_mc_host cml_mc_csr cml_mc_scrub
           cml_mc_clear_merge"
    config=(DESIGN_CONFIG=$repo/syn/mc/config.mk CML_PORT_BUDGET=)
    ;;
  *)
    echo "pnr_budgets: unknown block $block"
    exit 1
    ;;
esac
jobs=${PNR_BUDGET_JOBS:-$(wc -w <<< "$units")}   # units synthesized at once

# Yosys abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

flow() {
  make -f "$FLOW_HOME/Makefile" "${config[@]}" "NUM_CORES=${NUM_CORES:-1}" "$@"
}

# SYNTHESIS OF EACH UNIT
mkdir -p "$work"
failed=0
running=0
for unit in $units; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n || failed=1
    running=$((running - 1))
  fi
  flow "WORK_HOME=$work/$unit" "CML_UNIT=$unit" synth > "$work/$unit.log" 2>&1 &
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  wait -n || failed=1
  running=$((running - 1))
done
if [ "$failed" -ne 0 ]; then
  echo "pnr_budgets: a unit's synthesis failed, see $work/*.log"
  echo "pnr_budgets FAIL"
  exit 1
fi

# BUDGETS
first=${units%% *}
libs=$(flow "WORK_HOME=$work/$first" "CML_UNIT=$first" --no-print-directory print-WC_LIB_FILES |
  sed -n 's/^WC_LIB_FILES: //p')
python3 "$repo/scripts/pnr_budgets.py" --block "$block" "$repo" "$work" "$libs"
