#!/usr/bin/env bash
# Property proofs
set -uo pipefail

usage() {
  echo "usage: $0 [JOB[:TASK] ...], run from the top of the tree" >&2
  exit 2
}

[ -d formal ] || usage
out=${FORMAL_OUT:-build/formal}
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

failed=0
summary=()
total_start=$(date +%s)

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
  (cd "$(dirname "$config")" && sby -f -d "$workdir" "$(basename "$config")" ${task/#-/}) > "$log" 2>&1
  seconds=$(( $(date +%s) - start ))

  # Take the verdict from the last line sby writes
  verdict=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | sed 's/DONE (//')
  [ -n "$verdict" ] || verdict=ERROR
  if [ "$verdict" != "PASS" ]; then
    failed=1
    grep -E 'Assert failed|summary: ' "$log" | tail -n 8
    echo "formal: see $log"
  fi
  line=$(printf '%-22s %-9s %-11s %-6s %5d s' "$name" "$mode" "$reach" "$verdict" "$seconds")
  echo "formal: $line"
  summary+=("$line")
done

echo "formal: summary"
for line in "${summary[@]}"; do
  echo "  $line"
done
echo "formal: ${#runs[@]} jobs in $(( $(date +%s) - total_start )) s"
exit $failed
