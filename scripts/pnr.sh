#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:-build/pnr}")
units=${PNR_UNITS:-cml_req_in cml_mshr cml_data cml_tag_pipe cml_wbq cml_csr cml_blp}
jobs=${PNR_JOBS:-1}       # units laid out at once
routes=${PNR_ROUTES:-1}   # units in detailed route at once, up to 10 GB each
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
command -v flock > /dev/null || { echo "pnr: flock not found"; exit 1; }

# Yosys abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

# ROUTE SLOTS
# Holds one of PNR_ROUTES lock files for the rest of the calling subshell.
take_route_slot() {
  local k fd
  while :; do
    for k in $(seq 1 "$routes"); do
      exec {fd}> "$work/.route_slot_$k"
      if flock -n "$fd"; then
        return 0
      fi
      exec {fd}>&-
    done
    sleep 15
  done
}

# ONE UNIT
# Through global route, then detailed route and the rest once a slot is
# free, then the sign-off timing of scripts/pnr_signoff.tcl.
lay_out() {
  local unit=$1
  local orfs=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/syn/config.mk"
              "WORK_HOME=$work/$unit" CML_SIZE=layout "CML_UNIT=$unit"
              "NUM_CORES=${NUM_CORES:-4}")
  mkdir -p "$work/$unit"
  rm -f "$work/$unit/logs/asap7/${unit}_layout/base/7_signoff.log"
  echo "pnr: $unit started $(date +%T) in $work/$unit"
  if ! "${orfs[@]}" grt > "$work/$unit/flow.log" 2>&1; then
    echo "pnr: $unit stopped before detailed route $(date +%T), see $work/$unit/flow.log"
    return 0
  fi
  take_route_slot
  echo "pnr: $unit detailed route $(date +%T)"
  if ! "${orfs[@]}" finish >> "$work/$unit/flow.log" 2>&1; then
    echo "pnr: $unit stopped $(date +%T), see $work/$unit/flow.log"
    return 0
  fi
  "${orfs[@]}" run "RUN_SCRIPT=$repo/scripts/pnr_signoff.tcl" RUN_LOG_NAME_STEM=7_signoff \
    > /dev/null 2>&1 || echo "pnr: $unit sign-off timing stopped"
  echo "pnr: $unit done $(date +%T)"
}

# ALL UNITS
# A unit that fails does not stop the others; the report below fails the run.
mkdir -p "$work"
running=0
for unit in $units; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
  lay_out "$unit" &
  running=$((running + 1))
done
wait

# shellcheck disable=SC2086
python3 "$repo/scripts/pnr_report.py" "$work" $units
