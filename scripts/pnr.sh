#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:-build/pnr}")
block=${2:-slice}
jobs=${PNR_JOBS:-1}            # units laid out at once
routes=${PNR_ROUTES:-1}        # units in detailed route at once, up to 10 GB each
assembly=${PNR_ASSEMBLY:-1}    # 0 stops after the units
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
command -v flock > /dev/null || { echo "pnr: flock not found"; exit 1; }

# BLOCK
# Units longest first, so that the last units to finish are short ones. The
# assembly is built for the slice only.
slice_units="cml_data cml_mshr cml_req_in cml_tag_pipe cml_wbq cml_csr cml_blp"
mc_units="cml_mc_wrq cml_mc_rdq cml_mc_sched cml_mc_dfi cml_mc_host cml_mc_csr cml_mc_scrub
          cml_mc_clear_merge"
case $block in
  slice)
    name=pnr
    all_units=$slice_units
    config=("DESIGN_CONFIG=$repo/syn/config.mk" CML_SIZE=layout)
    ;;
  mc)
    name=mc_pnr
    all_units=$mc_units
    config=("DESIGN_CONFIG=$repo/syn/mc/config.mk")
    ;;
  *)
    echo "pnr: unknown block $block"
    exit 1
    ;;
esac
report() {
  python3 "$repo/scripts/pnr_report.py" --block "$block" "$@"
}

# Yosys abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

# UNITS TO LAY OUT
# Units of this block named in UNITS (or PNR_UNITS) are laid out even when the
# block's results file holds a passing row for their present sources, and a
# name of the other block is left to that block's run. Without UNITS every
# unit without such a row is laid out.
passed=$(report passed "$repo")
requested=${UNITS:-${PNR_UNITS:-}}
units=
for unit in $requested; do
  grep -qw -- "$unit" <<< "$slice_units $mc_units" || { echo "pnr: unknown unit $unit"; exit 1; }
  if grep -qw -- "$unit" <<< "$all_units"; then
    units="$units $unit"
  fi
done
if [ -z "$requested" ]; then
  for unit in $all_units; do
    if grep -qx "$unit" <<< "$passed"; then
      echo "pnr: $unit passed with its present sources, not laid out again"
    else
      units="$units $unit"
    fi
  done
fi

flow() {
  make -f "$FLOW_HOME/Makefile" "${config[@]}" "NUM_CORES=${NUM_CORES:-4}" "$@"
}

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

# RESULT OF ONE UNIT
# The row goes into syn/pnr_results.tsv as soon as the unit is done. A unit
# that passes also leaves its abstract and timing models in syn/pnr_results,
# where the assembly of a later run finds them.
record() {
  local unit=$1
  flock "$work/.results" python3 "$repo/scripts/pnr_report.py" --block "$block" units "$repo" "$work" "$unit" \
    > "$work/$unit/report.txt" 2>&1 || true
  grep "^FAIL $unit" "$work/$unit/report.txt" || true
  if ! grep -qx "$unit" <<< "$(report passed "$repo")"; then
    echo "pnr: $unit fails"
    return 0
  fi
  if flow "WORK_HOME=$work/$unit" "CML_UNIT=$unit" generate_abstract \
    > "$work/$unit/abstract.log" 2>&1 &&
    report export "$repo" "$unit" "$work/$unit/results/asap7/${unit}_layout/base"; then
    echo "pnr: $unit passes, abstract and timing models kept beside its row"
  else
    echo "pnr: $unit passes, but its abstract failed, see $work/$unit/abstract.log"
  fi
}

# ONE UNIT
# Through global route, then detailed route and the rest once a slot is
# free, then the sign-off timing of scripts/pnr_signoff.tcl. The hash of the
# sources is taken first, so that edits made during the run do not count.
lay_out() {
  local unit=$1
  local orfs=(flow "WORK_HOME=$work/$unit" "CML_UNIT=$unit")
  rm -rf "${work:?}/$unit"
  mkdir -p "$work/$unit"
  report hash "$repo" "$unit" > "$work/$unit/sources.txt"
  echo "pnr: $unit started $(date +%T) in $work/$unit"
  if ! "${orfs[@]}" grt > "$work/$unit/flow.log" 2>&1; then
    echo "pnr: $unit stopped before detailed route $(date +%T), see $work/$unit/flow.log"
    record "$unit"
    return 0
  fi
  take_route_slot
  echo "pnr: $unit detailed route $(date +%T)"
  if ! "${orfs[@]}" finish >> "$work/$unit/flow.log" 2>&1; then
    echo "pnr: $unit stopped $(date +%T), see $work/$unit/flow.log"
    record "$unit"
    return 0
  fi
  "${orfs[@]}" run "RUN_SCRIPT=$repo/scripts/pnr_signoff.tcl" RUN_LOG_NAME_STEM=7_signoff \
    > /dev/null 2>&1 || echo "pnr: $unit sign-off timing stopped"
  echo "pnr: $unit done $(date +%T)"
  record "$unit"
}

# UNITS
# A unit that fails does not stop the others.
mkdir -p "$work"
if [ -n "$units" ]; then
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
fi
status=0
report status "$repo" || status=$?
if [ "$status" -ne 0 ]; then
  if [ "$block" = slice ]; then
    echo "pnr: assembly not run, because not every unit has a passing row for its present sources"
  fi
  echo "$name FAIL"
  exit 1
fi
if [ "$block" = mc ]; then
  echo "pnr: every unit of the controller passes, no assembly is built for it"
  echo "$name PASS"
  exit 0
fi
if [ "$assembly" = 0 ]; then
  echo "pnr: assembly not run (PNR_ASSEMBLY=0)"
  echo "pnr FAIL"
  exit 1
fi

# ASSEMBLY
# Each unit's committed abstract and WC and BC models go where the BLOCKS
# rules of the flow look for them. The typical model the flow asks for is the
# slow corner's, and is only read by synthesis to black-box the unit. A unit's
# GDS is merged only when its layout is in this build folder.
top=$work/assembly
rm -rf "$top"
for unit in $all_units; do
  to=$top/results/asap7/cml_llc_layout_$unit/base
  mkdir -p "$to"
  report unpack "$repo" "$unit" "$to" ||
    { echo "pnr: no current abstract of $unit in syn/pnr_results"; echo "pnr FAIL"; exit 1; }
  cp "$to/${unit}_WC.lib" "$to/${unit}_typ.lib"
  gds=$work/$unit/results/asap7/${unit}_layout/base/6_final.gds
  if [ -f "$gds" ] && [ "$(cat "$work/$unit/sources.txt")" = "$(report hash "$repo" "$unit")" ]; then
    cp "$gds" "$to/6_final.gds"
  else
    echo "pnr: $unit laid out in an earlier run, its GDS is left out of the merge"
    printf 'import pya\npya.Layout().write(out)\n' > "$top/empty_gds.py"
    klayout -b -rd "out=$to/6_final.gds" -r "$top/empty_gds.py" > /dev/null ||
      { echo "pnr: no empty GDS for $unit"; echo "pnr FAIL"; exit 1; }
  fi
done

echo "pnr: assembly started $(date +%T) in $top"
assembled=1
flow "WORK_HOME=$top" CML_ASSEMBLY=1 finish > "$top/flow.log" 2>&1 || assembled=0
if [ "$assembled" = 1 ]; then
  flow "WORK_HOME=$top" CML_ASSEMBLY=1 run "RUN_SCRIPT=$repo/scripts/pnr_signoff.tcl" \
    RUN_LOG_NAME_STEM=7_signoff > /dev/null 2>&1 || echo "pnr: assembly sign-off timing stopped"
  flow "WORK_HOME=$top" CML_ASSEMBLY=1 run "RUN_SCRIPT=$repo/scripts/pnr_between.tcl" \
    RUN_LOG_NAME_STEM=7_between > /dev/null 2>&1 || echo "pnr: paths between units not timed"
else
  echo "pnr: assembly stopped $(date +%T), see $top/flow.log"
fi
if report assembly "$work"; then
  echo "pnr PASS"
else
  echo "pnr FAIL"
  exit 1
fi
