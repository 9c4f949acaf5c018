#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:-build/pnr}")
units=${PNR_UNITS:-cml_req_in cml_mshr cml_data cml_tag_pipe cml_wbq cml_csr cml_blp}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

# Yosys abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

# LAYOUT PER UNIT
# A unit that fails goes on to the next, and the report below fails the run.
for unit in $units; do
  mkdir -p "$work/$unit"
  echo "pnr: $unit in $work/$unit"
  orfs=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/syn/config.mk" "WORK_HOME=$work/$unit"
        CML_SIZE=layout "CML_UNIT=$unit" "NUM_CORES=${NUM_CORES:-4}")
  rm -f "$work/$unit/logs/asap7/${unit}_layout/base/7_signoff.log"
  if "${orfs[@]}" finish > "$work/$unit/flow.log" 2>&1; then
    "${orfs[@]}" run "RUN_SCRIPT=$repo/scripts/pnr_signoff.tcl" RUN_LOG_NAME_STEM=7_signoff \
      > /dev/null 2>&1 || echo "pnr: $unit sign-off timing stopped"
  else
    echo "pnr: $unit stopped, see $work/$unit/flow.log"
  fi
done

# shellcheck disable=SC2086
python3 "$repo/scripts/pnr_report.py" "$work" $units
