#!/usr/bin/env bash
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${FORMAL_BUILD:-$root/build/formal}")
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-300}  # wall-clock seconds per task

# Abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

give_up() {
  echo "formal: $1"
  echo "0 proved, 1 failed"
  exit 1
}

# TASK LIST
cd "$root/dv/formal" || give_up "no dv/formal folder"
mapfile -t sby_files < <(ls -- *.sby 2> /dev/null)
[ ${#sby_files[@]} -ne 0 ] || give_up "no .sby file in dv/formal"

for tool in sby yosys yosys-abc yosys-smtbmc timeout; do
  command -v "$tool" > /dev/null || give_up "$tool is not on PATH"
done

tasks=()
solvers=()
for file in "${sby_files[@]}"; do
  names=$(sby --dumptasks "$file" 2> /dev/null) || give_up "sby cannot read $file"
  [ -n "$names" ] || names=-
  for task in $names; do
    tasks+=("$file $task")
    [ "$task" = - ] && task=
    config=$(sby --dumpcfg "$file" $task 2> /dev/null) || give_up "sby cannot read $file $task"

    # Solvers named in the engines section
    while read -r engine solver _; do
      case "$engine" in
        smtbmc)
          case "${solver:-yices}" in
            yices) solvers+=(yices-smt2) ;;
            --*) solvers+=(yices-smt2) ;;
            *) solvers+=("$solver") ;;
          esac
          ;;
        abc) solvers+=(yosys-abc) ;;
        btor) solvers+=("${solver:-btormc}") ;;
        aiger)
          [ -n "$solver" ] || give_up "$file $task: aiger engine without a solver"
          solvers+=("$solver")
          ;;
        *) give_up "$file $task: unknown engine '$engine'" ;;
      esac
    done < <(awk '/^\[/ {on = ($0 == "[engines]"); next} on && NF' <<< "$config")
  done
done

for tool in $(printf '%s\n' "${solvers[@]}" | sort -u); do
  command -v "$tool" > /dev/null || give_up "solver $tool is not on PATH"
done

# PROOFS
# A task passes only when sby reports PASS within the limit and the model holds at least one
# property of the kind its mode checks, so a property that the front end dropped is caught.
run_task() {
  local file=$1 task=$2
  local name=${file%.sby} config mode depth engines kind count status what result
  local start seconds rc
  [ "$task" = - ] && task= || name=${name}_$task
  local dir=$out/$name
  config=$(sby --dumpcfg "$file" $task 2> /dev/null)
  mode=$(awk '$1 == "mode" {print $2}' <<< "$config")
  depth=$(awk '$1 == "depth" {print $2}' <<< "$config")
  engines=$(awk '/^\[/ {on = ($0 == "[engines]"); next} on && NF' <<< "$config")

  start=$(date +%s)
  timeout -k 10 "$limit" sby -f -d "$dir" "$file" $task > "$out/logs/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  status=$(awk 'NR == 1 {print $1}' "$dir/status" 2> /dev/null)
  kind=assert
  [ "$mode" = cover ] && kind=cover
  count=$(grep -c -E "FLAVOR \"$kind\"|cell .\\\$$kind " "$dir/model/design.il" 2> /dev/null)

  case "$mode" in
    prove) what="prove unbounded" ;;
    bmc | cover) what="$mode depth ${depth:-20}" ;;
    *) what="mode ${mode:-none}" ;;
  esac

  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    result="TIMEOUT"
  elif [ -z "$status" ]; then
    result="ERROR"
  elif [ "$status" != PASS ] || [ "$rc" -ne 0 ]; then
    result=$status
  elif [ "${count:-0}" -eq 0 ]; then
    result="NO-${kind^^}"
  elif [ "$mode" = prove ] && grep -q '^smtbmc' <<< "$engines" \
    && ! grep -q 'successful proof by k-induction' "$dir/logfile.txt"; then
    result="UNPROVED"
  elif [ "$mode" != prove ] && [ "$mode" != bmc ] && [ "$mode" != cover ]; then
    result="MODE"
  else
    result="PASS"
  fi
  printf '%-22s %-10s %-16s %-8s %5d s\n' "$file" "${task:--}" "$what" "$result" "$seconds"
}
export -f run_task
export out limit

mkdir -p "$out/logs"
begin=$(date +%s)
printf '%s\n' "${tasks[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"' \
  | tee "$out/results.txt"

# SUMMARY
# A task that printed no line counts as failed.
passed=$(grep -c -E ' PASS +[0-9]+ s$' "$out/results.txt")
failed=$((${#tasks[@]} - passed))
echo "formal: ${#tasks[@]} tasks in $(($(date +%s) - begin)) s with $jobs jobs"
echo "$passed proved, $failed failed"
[ "$failed" -eq 0 ]
