#!/usr/bin/env bash
# Lock model runs
set -euo pipefail

out=${1:-build/model}
mkdir -p "$out"
for command in rumur cc; do
  command -v "$command" > /dev/null || { echo "model: error: $command is not installed (apt package rumur)" >&2; exit 1; }
done

failures=0

# Generate, compile and run one model, then compare with the expected result
check() {
  local name=$1 source=$2 expect=$3 switch=${4:-}
  local model="$out/$name.m"
  if [ -n "$switch" ]; then
    sed "s/$switch: true;/$switch: false;/" "$source" > "$model"
    grep -q "$switch: false;" "$model" || { echo "model: error: switch $switch not found in $source" >&2; exit 1; }
  else
    cp "$source" "$model"
  fi
  echo "model: $name, expecting $expect"
  rumur --quiet --output "$out/$name.c" "$model"
  cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  local start=$SECONDS rc=0
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1 || rc=$?
  local took=$((SECONDS - start))
  local found
  found=$(grep -A2 'error trace for the error' "$out/$name.log" | sed -n 3p | sed 's/^[[:space:]]*//' || true)
  local states
  states=$(grep -E '^[[:space:]]*[0-9]+ states' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//' || true)
  if [ $rc -eq 124 ]; then
    echo "model: FAIL $name ran past five minutes"
    failures=$((failures + 1))
  elif [ "$expect" = pass ] && [ $rc -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "model: PASS $name in ${took}s ($states)"
  elif [ "$expect" != pass ] && [ $rc -ne 0 ] && [ "$found" = "$expect" ]; then
    echo "model: PASS $name found the expected error \"$found\" in ${took}s, trace in $out/$name.log"
  else
    echo "model: FAIL $name: exit code $rc, error \"${found:-none}\", see $out/$name.log"
    failures=$((failures + 1))
  fi
}

check lock_protocol model/lock_protocol.m pass
check lock_protocol_barrier_deadlock model/lock_protocol.m deadlock SECOND_PASSES_BARRIER
check lock_pipeline model/lock_pipeline.m pass
check lock_pipeline_no_write_forward model/lock_pipeline.m "bucket holders differ from the abstract lock" FORWARD_WRITE_REGISTER
check lock_pipeline_late_count model/lock_pipeline.m 'invariant "barrier running with a piece past the gate" failed' COUNT_AT_GATE
check lock_pipeline_late_raise model/lock_pipeline.m 'invariant "piece issued after the barrier command passed the gate" failed' RAISE_AT_ADMISSION

[ $failures -eq 0 ]
