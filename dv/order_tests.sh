#!/usr/bin/env bash
# Order the test list longest first
set -euo pipefail

usage() {
  echo "usage: $0 LIST TIMES [LEAVE_OUT]" >&2
  exit 2
}

[ $# -eq 2 ] || [ $# -eq 3 ] || usage
list=$1
times=$2
leave_out=${3:-}

# Read the recorded seconds of each test
declare -A seconds=()
if [ -f "$times" ]; then
  while read -r name value _; do
    case "$name" in ''|'#'*) continue ;; esac
    seconds[$name]=$value
  done < "$times"
fi

# Read the names to leave out, each of which must be in the list
declare -A skip=()
if [ -n "$leave_out" ]; then
  [ -f "$leave_out" ] || { echo "error: $leave_out is missing" >&2; exit 1; }
  while read -r name _; do
    case "$name" in ''|'#'*) continue ;; esac
    awk -v name="$name" '{ sub(/#.*/, "") } NF >= 4 && $1 == name { found = 1 } END { exit !found }' "$list" ||
      { echo "error: $leave_out names $name, which is not in $list" >&2; exit 1; }
    skip[$name]=1
  done < "$leave_out"
fi

# Start tests without a record first, since they may be long, then the rest by time
awk '{ sub(/#.*/, "") } NF >= 4 { print $1 }' "$list" | while read -r name; do
  [ -z "${skip[$name]:-}" ] || continue
  printf '%s %s\n' "${seconds[$name]:-999999}" "$name"
done | sort -s -k1,1 -g -r | awk '{ print $2 }'
