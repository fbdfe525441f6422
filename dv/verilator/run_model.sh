#!/usr/bin/env bash
# Run one test on its Verilator model
set -euo pipefail

usage() {
  echo "usage: $0 MODELS -f FILELIST --top TOP --seed N [--two-state=random:N --two-state-module M] [+plusargs]" >&2
  exit 2
}

[ $# -ge 1 ] || usage
models=$1
shift

filelist=""
top=""
seed=1
random_state=0
plusargs=()
while [ $# -gt 0 ]; do
  case "$1" in
    -f) filelist=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --two-state=random:*) random_state=1; shift ;;
    --two-state-module) shift 2 ;;
    +*) plusargs+=("$1"); shift ;;
    *) usage ;;
  esac
done
[ -n "$filelist" ] && [ -n "$top" ] || usage

# Find the model built from this file list
bench=$(basename "$filelist" .f)
model="$models/$bench/V$top"
if [ ! -x "$model" ]; then
  echo "ERROR: no Verilator model $model, build it first" >&2
  exit 1
fi

# Seed the model, and start it from random values where the test asks for a random state
runtime=(+verilator+seed+"$seed" +verilator+error+limit+1000)
if [ "$random_state" = 1 ]; then
  runtime+=(+verilator+rand+reset+2)
fi

# Write coverage to a file of its own when a coverage folder is given. Runs of one test
# differ in their seed or their other plusargs, so both go into the name.
if [ -n "${VERILATOR_COVERAGE_DIR:-}" ]; then
  name=$bench
  for word in "${plusargs[@]}"; do
    case "$word" in +test=*) name=$bench-${word#+test=} ;; esac
  done
  name=$name-seed$seed-$(printf '%s\n' "${plusargs[@]}" | cksum | cut -d ' ' -f 1)
  mkdir -p "$VERILATOR_COVERAGE_DIR"
  runtime+=(+verilator+coverage+file+"$VERILATOR_COVERAGE_DIR/$name.dat")
fi

# Limit the model's CPU time to the test's limit, 600 s or its +timeout. The runner's own limit
# counts wall time, which a loaded machine can stretch several times over.
cpu_limit=${VERILATOR_CPU_LIMIT:-600}
for word in "${plusargs[@]}"; do
  case "$word" in
    +timeout=*) [ "${word#+timeout=}" -le "$cpu_limit" ] || cpu_limit=${word#+timeout=} ;;
  esac
done

# Report Verilator's own errors and failed assertions as the simulator does
output=$(mktemp)
trap 'rm -f "$output"' EXIT
status=0
(
  ulimit -t "$cpu_limit"
  exec "$model" "${runtime[@]}" "${plusargs[@]}"
) 2>&1 | tee "$output" || status=$?
if [ $status -eq 152 ] || [ $status -eq 137 ]; then
  echo "ERROR: the model ran past its limit of $cpu_limit CPU seconds"
fi
if grep -q '%Error' "$output"; then
  echo "ERROR: the model reported an error or a failed assertion"
  [ $status -ne 0 ] || status=1
fi
exit $status
