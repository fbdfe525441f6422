#!/usr/bin/env bash
# Simulator test runner
set -euo pipefail

usage() {
  echo "usage: $0 --list FILE --known FILE --out DIR [--jobs N] [--timeout S] [--elab-first] [NAME...]" >&2
  exit 2
}

list=""
known=""
out=""
jobs=$(nproc)
timeout_s=${TEST_TIMEOUT:-1800}
elab_first=0
selected=()
while [ $# -gt 0 ]; do
  case "$1" in
    --list) list=$2; shift 2 ;;
    --known) known=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout_s=$2; shift 2 ;;
    --elab-first) elab_first=1; shift ;;
    -*) usage ;;
    *) selected+=("$1"); shift ;;
  esac
done
[ -n "$list" ] && [ -n "$out" ] || usage

sim_command=${TEST_COMMAND:-poppy sim --threads 1 --build-threads 1}
elab_command=${ELAB_COMMAND:-poppy elab}

# Read the known failures, each a name, a quoted pattern of its first error line and a reason
declare -A known_reason=()
declare -A known_pattern=()
if [ -n "$known" ]; then
  if [ ! -f "$known" ]; then
    echo "error: known-failing list $known does not exist" >&2
    exit 2
  fi
  quote="'"
  known_line="^([^[:space:]]+)[[:space:]]+${quote}([^${quote}]+)${quote}[[:space:]]+([^[:space:]].*)\$"
  line_number=0
  while IFS= read -r line || [ -n "$line" ]; do
    line_number=$((line_number + 1))
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ ! $line =~ $known_line ]]; then
      echo "error: $known:$line_number: a known failure needs NAME 'PATTERN' REASON: $line" >&2
      exit 2
    fi
    name=${BASH_REMATCH[1]}
    if [ -n "${known_pattern[$name]+set}" ]; then
      echo "error: $known:$line_number: test $name is listed twice" >&2
      exit 2
    fi
    # Reject a pattern that grep cannot read, which would otherwise never match
    rc=0
    grep -q -E -e "${BASH_REMATCH[2]}" <<< "" || rc=$?
    if [ $rc -gt 1 ]; then
      echo "error: $known:$line_number: the pattern of $name is not an extended regular expression" >&2
      exit 2
    fi
    known_pattern[$name]=${BASH_REMATCH[2]}
    known_reason[$name]=${BASH_REMATCH[3]}
  done < "$known"
fi

# Read the test list
names=()
declare -A spec=()
if [ -f "$list" ]; then
  while read -r line; do
    line=${line%%#*}
    read -r -a words <<< "$line" || true
    [ ${#words[@]} -eq 0 ] && continue
    if [ ${#words[@]} -lt 4 ]; then
      echo "error: $list: test line needs NAME FILELIST TOP SEED: $line" >&2
      exit 2
    fi
    name=${words[0]}
    if [ -n "${spec[$name]+set}" ]; then
      echo "error: $list: test $name is listed twice" >&2
      exit 2
    fi
    names+=("$name")
    spec[$name]="${words[*]:1}"
  done < "$list"
else
  echo "warning: $list does not exist" >&2
fi

# Pick the requested tests
if [ ${#selected[@]} -gt 0 ]; then
  for name in "${selected[@]}"; do
    if [ -z "${spec[$name]+set}" ]; then
      echo "error: test $name is not in $list" >&2
      exit 2
    fi
  done
  names=("${selected[@]}")
fi

mkdir -p "$out"

# Set cpu_seconds to the CPU time (user and system) of the finished children of this shell. The
# builtin writes to a file, because in a pipe or a command substitution it would run in a new
# process that has no children yet.
children_cpu() {
  times > "$1"
  cpu_seconds=$(awk 'NR == 2 {
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m")
      sub(/s$/, "", part[2])
      total += part[1] * 60 + part[2]
    }
    printf "%.2f", total
  }' "$1")
  rm -f "$1"
}

# Run one test and leave its verdict, wall seconds and CPU seconds in DIR/result
run_one() {
  local name=$1
  local dir="$out/$name"
  local -a words
  read -r -a words <<< "${spec[$name]}"
  local filelist=${words[0]} top=${words[1]} seed=${words[2]}
  local -a plusargs=("${words[@]:3}")
  local -a start_state=()
  local limit=$timeout_s
  # Start the design from random two-state values when the test asks for it, and take a
  # longer limit from +timeout=S
  for word in "${plusargs[@]}"; do
    if [ "$word" = +random_init ]; then
      start_state=(--two-state="random:$seed" --two-state-module fxn_top)
    fi
    case "$word" in
      +timeout=*)
        if [ "${word#+timeout=}" -gt "$limit" ]; then
          limit=${word#+timeout=}
        fi
        ;;
    esac
  done
  rm -rf "$dir"
  mkdir -p "$dir"
  local log="$dir/sim.log"
  local start end rc verdict detail cpu_start cpu_end cpu cpu_seconds
  start=$(date +%s.%N)
  children_cpu "$dir/times"
  cpu_start=$cpu_seconds

  if [ "$elab_first" = 1 ]; then
    if ! $elab_command -f "$filelist" --top "$top" > "$dir/elab.log" 2>&1; then
      end=$(date +%s.%N)
      children_cpu "$dir/times"
      cpu_end=$cpu_seconds
      printf '%s %s %s %s\n' BUILD-ERROR "$(awk -v a="$start" -v b="$end" 'BEGIN { printf "%.2f", b - a }')" \
        "$(awk -v a="$cpu_start" -v b="$cpu_end" 'BEGIN { printf "%.2f", b - a }')" "see $dir/elab.log" > "$dir/result"
      return 0
    fi
  fi

  # Limit the simulator's CPU time, which a loaded machine does not stretch, and stop one
  # that waits without running after ten times as long in wall time
  rc=0
  (
    ulimit -t "$limit"
    exec timeout --kill-after=10 "$((limit * 10))" \
      $sim_command -f "$filelist" --top "$top" --seed "$seed" "${start_state[@]}" "${plusargs[@]}"
  ) > "$log" 2>&1 < /dev/null || rc=$?
  end=$(date +%s.%N)
  children_cpu "$dir/times"
  cpu_end=$cpu_seconds
  cpu=$(awk -v a="$cpu_start" -v b="$cpu_end" 'BEGIN { printf "%.2f", b - a }')

  verdict=PASS
  detail=""
  if [ $rc -eq 124 ]; then
    verdict=TIMEOUT
    detail="no end after $((limit * 10)) s of wall time"
  elif [ $rc -eq 152 ]; then
    verdict=TIMEOUT
    detail="no end after ${limit} CPU seconds"
  elif [ $rc -eq 137 ]; then
    verdict=TIMEOUT
    detail="killed after ${limit} CPU seconds or $((limit * 10)) s of wall time"
  elif [ $rc -ne 0 ]; then
    verdict=FAIL
    detail="exit code $rc"
  fi
  if [ "$verdict" = PASS ] && grep -q -E '^(ERROR|FATAL):|ProcAssertFail' "$log"; then
    verdict=FAIL
    detail="error or assertion failure in the log"
  fi
  if [ "$verdict" = PASS ] && ! grep -q -E '^[[:space:]]*TEST PASSED[[:space:]]*$' "$log"; then
    verdict=FAIL
    detail="no TEST PASSED line"
  fi
  # Keep the first error line whole, for the known-failing patterns
  local first
  first=$(grep -m1 -E '^(ERROR|FATAL):|ProcAssertFail|%Error|error:' "$log" || true)
  printf '%s\n' "$first" > "$dir/first_error"
  if [ "$verdict" = FAIL ] && [ -n "$first" ]; then
    detail="$detail: ${first:0:160}"
  fi
  printf '%s %s %s %s\n' "$verdict" "$(awk -v a="$start" -v b="$end" 'BEGIN { printf "%.2f", b - a }')" "$cpu" "$detail" \
    > "$dir/result"
}

if [ ${#names[@]} -eq 0 ]; then
  echo "no test to run"
  echo "0 passed, 0 failed"
  exit 1
fi

echo "running ${#names[@]} tests, $jobs at a time, logs in $out"
run_start=$(date +%s)

passed=0
failed=0
known_failed=0
total_cpu=0
declare -A pid_name=()

# Report one finished test
report() {
  local name=$1
  local verdict seconds cpu detail
  read -r verdict seconds cpu detail < "$out/$name/result"
  seconds=$(printf '%.1f' "$seconds")
  cpu=$(printf '%.1f' "$cpu")
  total_cpu=$(awk -v a="$total_cpu" -v b="$cpu" 'BEGIN { printf "%.1f", a + b }')
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "${known_reason[$name]+set}" ]; then
      printf 'PASS        %-36s %7ss %7ss cpu  listed as known-failing: remove it from the list\n' "$name" "$seconds" "$cpu"
    else
      printf 'PASS        %-36s %7ss %7ss cpu\n' "$name" "$seconds" "$cpu"
    fi
  elif [ -n "${known_reason[$name]+set}" ] && [ "$verdict" = FAIL ] &&
    grep -q -E -e "${known_pattern[$name]}" "$out/$name/first_error"; then
    known_failed=$((known_failed + 1))
    printf 'KNOWN-FAIL  %-36s %7ss %7ss cpu  %s (%s)\n' "$name" "$seconds" "$cpu" "$verdict" "${known_reason[$name]}"
  elif [ -n "${known_reason[$name]+set}" ]; then
    failed=$((failed + 1))
    printf 'FAIL        %-36s %7ss %7ss cpu  %s %s, where its known failure is %s\n' "$name" "$seconds" "$cpu" \
      "$verdict" "${detail:-with no error line}" "'${known_pattern[$name]}'"
  else
    failed=$((failed + 1))
    printf 'FAIL        %-36s %7ss %7ss cpu  %s %s\n' "$name" "$seconds" "$cpu" "$verdict" "$detail"
  fi
}

# Run up to JOBS at once
running=0
for name in "${names[@]}"; do
  while [ $running -ge "$jobs" ]; do
    wait -n -p done_pid || true
    report "${pid_name[$done_pid]}"
    unset "pid_name[$done_pid]"
    running=$((running - 1))
  done
  run_one "$name" &
  pid_name[$!]=$name
  running=$((running + 1))
done
while [ $running -gt 0 ]; do
  wait -n -p done_pid || true
  report "${pid_name[$done_pid]}"
  unset "pid_name[$done_pid]"
  running=$((running - 1))
done

# Summarize
echo "all tests ended after $(( $(date +%s) - run_start )) s of wall time and $total_cpu s of CPU time"
if [ $known_failed -gt 0 ]; then
  echo "$known_failed known-failing"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
