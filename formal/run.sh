#!/usr/bin/env bash
# Property proofs
set -uo pipefail

usage() {
  echo "usage: $0 [JOB[:TASK] ...], run from the top of the tree" >&2
  exit 2
}

[ -d formal ] || usage
out=${FORMAL_OUT:-build/formal}
task_limit=${FORMAL_TIMEOUT:-1800}

# Fail at once without the proof tools, since a proof that cannot run is no pass
for command in sby yosys yosys-smtbmc yosys-abc; do
  if ! command -v "$command" > /dev/null; then
    echo "formal: error: required command $command is not installed" >&2
    exit 1
  fi
done
mkdir -p "$out"
out=$(cd "$out" && pwd)

# List the tasks of one job, or the job alone when it has none
tasks_of() {
  local tasks
  tasks=$(sby --dumptasks "$1" 2>/dev/null)
  if [ -n "$tasks" ]; then echo "$tasks"; else echo "-"; fi
}

# Collect what to run, every job folder by default
runs=()
if [ $# -eq 0 ]; then
  for config in formal/*/*.sby; do
    case "$config" in formal/mutants/*) continue ;; esac
    for task in $(tasks_of "$config"); do runs+=("$config:$task"); done
  done
else
  for request in "$@"; do
    job=${request%%:*}
    config=formal/$job/$job.sby
    [ -f "$config" ] || { echo "formal: no job $job" >&2; exit 2; }
    if [ "$request" != "$job" ]; then
      runs+=("$config:${request#*:}")
    else
      for task in $(tasks_of "$config"); do runs+=("$config:$task"); done
    fi
  done
fi

if [ ${#runs[@]} -eq 0 ]; then
  echo "formal: error: no proof task found" >&2
  exit 1
fi

# Set cpu_seconds to the CPU time of the finished children of this shell, solvers included
children_cpu() {
  times > "$out/times"
  cpu_seconds=$(awk 'NR == 2 {
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m")
      sub(/s$/, "", part[2])
      total += part[1] * 60 + part[2]
    }
    printf "%.0f", total
  }' "$out/times")
  rm -f "$out/times"
}

failed=0
summary=()
total_start=$(date +%s)
children_cpu
total_cpu_start=$cpu_seconds

for run in "${runs[@]}"; do
  config=${run%%:*}
  task=${run#*:}
  job=$(basename "$config" .sby)
  name=$job
  [ "$task" != "-" ] && name="$job $task"

  # Read the mode and depth that the task sets
  mode=$(sby --dumpcfg "$config" ${task/#-/} 2>/dev/null | awk '$1 == "mode" { print $2; exit }')
  depth=$(sby --dumpcfg "$config" ${task/#-/} 2>/dev/null | awk '$1 == "depth" { print $2; exit }')
  if [ "$mode" = "prove" ]; then
    reach="unbounded"
  else
    reach="depth ${depth:-20}"
  fi

  echo "formal: $name, $mode, $reach"
  start=$(date +%s)
  workdir=$out/$job
  [ "$task" != "-" ] && workdir=${workdir}_$task
  log=$workdir.log
  children_cpu
  cpu_start=$cpu_seconds
  (cd "$(dirname "$config")" && timeout --kill-after=30 "$task_limit" sby -f -d "$workdir" "$(basename "$config")" ${task/#-/}) \
    > "$log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  children_cpu
  cpu=$(( cpu_seconds - cpu_start ))

  # Take the verdict from the last line sby writes, and fail a task that ran out of time or
  # reached no verdict
  verdict=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | sed 's/DONE (//')
  [ -n "$verdict" ] || verdict=ERROR
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    verdict=TIMEOUT
  elif [ $status -ne 0 ] && [ "$verdict" = PASS ]; then
    verdict=ERROR
  fi
  if [ "$verdict" != "PASS" ]; then
    failed=1
    grep -E 'Assert failed|summary: ' "$log" | tail -n 8
    echo "formal: see $log"
  fi
  line=$(printf '%-22s %-9s %-11s %-7s %5d s %6d CPU s' "$name" "$mode" "$reach" "$verdict" "$seconds" "$cpu")
  echo "formal: $line"
  summary+=("$line")
done

echo "formal: summary"
for line in "${summary[@]}"; do
  echo "  $line"
done
children_cpu
echo "formal: ${#runs[@]} tasks in $(( $(date +%s) - total_start )) s of wall time and $(( cpu_seconds - total_cpu_start )) s of CPU time"
exit $failed
