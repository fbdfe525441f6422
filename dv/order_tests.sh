#!/usr/bin/env bash
# Order the test list longest first
set -euo pipefail

usage() {
  echo "usage: $0 LIST TIMES" >&2
  exit 2
}

[ $# -eq 2 ] || usage
list=$1
times=$2

# Read the recorded seconds of each test
declare -A seconds=()
if [ -f "$times" ]; then
  while read -r name value _; do
    case "$name" in ''|'#'*) continue ;; esac
    seconds[$name]=$value
  done < "$times"
fi

# Start tests without a record first, since they may be long, then the rest by time
awk '{ sub(/#.*/, "") } NF >= 4 { print $1 }' "$list" | while read -r name; do
  printf '%s %s\n' "${seconds[$name]:-999999}" "$name"
done | sort -s -k1,1 -g -r | awk '{ print $2 }'
