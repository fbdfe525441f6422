#!/usr/bin/env bash
# Order the test list longest first
set -euo pipefail

usage() {
  echo "usage: $0 LIST RESULTS [TIMES]" >&2
  exit 2
}

[ $# -eq 2 ] || [ $# -eq 3 ] || usage
list=$1
results=$2
times=${3:-}

# Read the recorded seconds of each test, for a clean build that has no results yet
declare -A recorded=()
if [ -n "$times" ] && [ -f "$times" ]; then
  while read -r name value _; do
    case "$name" in ''|'#'*) continue ;; esac
    recorded[$name]=$value
  done < "$times"
fi

# Take each test's time from its last result, else from the record, and start tests with neither first
awk '{ sub(/#.*/, "") } NF >= 4 { print $1 }' "$list" | while read -r name; do
  seconds=""
  if [ -f "$results/$name/result" ]; then
    read -r _ seconds _ < "$results/$name/result" || true
  fi
  printf '%s %s\n' "${seconds:-${recorded[$name]:-999999}}" "$name"
done | sort -s -k1,1 -g -r | awk '{ print $2 }'
