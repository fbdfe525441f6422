#!/usr/bin/env bash
# Mutant runs
set -euo pipefail

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
enabled=dv/mutants/units.enabled
times=dv/test_times.list
out=${MUTANT_BUILD:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
# A row's limit is far above its test's recorded CPU time, so that a mutant that hangs its test
# is ended by the test's own cycle watchdog. The runner counts it in CPU seconds and stops a
# simulator at ten times as long in wall time, so a loaded machine changes no verdict.
timeout_floor=${MUTANT_TIMEOUT:-900}
timeout_factor=20
selected=("$@")

# Enabled units
declare -A unit_on=()
if [ -f "$enabled" ]; then
  while read -r unit _; do
    case "$unit" in ''|'#'*) continue ;; esac
    unit_on[$unit]=1
  done < "$enabled"
fi
if [ ${#unit_on[@]} -eq 0 ] && [ ${#selected[@]} -eq 0 ]; then
  echo "mutants: no unit enabled in $enabled, nothing to run"
  exit 0
fi
if [ ! -f "$table" ]; then
  echo "mutants: error: units are enabled but $table does not exist" >&2
  exit 1
fi

# Recorded test times, so that the rows with the longest tests start first
declare -A seconds=()
if [ -f "$times" ]; then
  while read -r name value _; do
    case "$name" in ''|'#'*) continue ;; esac
    seconds[$name]=$value
  done < "$times"
fi

rows=()
while IFS= read -r row; do
  case "$row" in ''|'#'*|id$'\t'*) continue ;; esac
  IFS=$'\t' read -r id unit _ _ _ _ _ _ test _ <<< "$row"
  if [ ${#selected[@]} -gt 0 ]; then
    [[ " ${selected[*]} " == *" $id "* ]] && rows+=("${seconds[$test]:-0}"$'\t'"$row")
    continue
  fi
  [ -n "${unit_on[$unit]+set}" ] && rows+=("${seconds[$test]:-0}"$'\t'"$row")
done < "$table"
if [ ${#rows[@]} -gt 0 ]; then
  mapfile -t rows < <(printf '%s\n' "${rows[@]}" | sort -s -t $'\t' -k1,1 -g -r | cut -f2-)
fi
if [ ${#selected[@]} -gt 0 ] && [ ${#rows[@]} -ne ${#selected[@]} ]; then
  echo "mutants: error: some of the rows ${selected[*]} are not in $table" >&2
  exit 1
fi
echo "mutants: ${#rows[@]} rows of units ${!unit_on[*]}, $jobs at a time, in $out"
mkdir -p "$out"

# Apply one row to a copy of the tree and run its test
run_row() {
  local row=$1
  local id unit file line class operator old new test waiver
  IFS=$'\t' read -r id unit file line class operator old new test waiver <<< "$row"
  local copy="$out/$id"
  local result="$out/$id.result"
  rm -rf "$copy"
  mkdir -p "$copy"
  rsync -a --exclude /build --exclude /.git ./ "$copy/"

  if [ "$test" = - ] || [ -z "$test" ]; then
    echo "NO-TEST" > "$result"
    return 0
  fi

  # Find the line by number, else by its unique text
  local target
  target=$(OLD=$old LINE=$line perl -ne '
    BEGIN { $want = $ENV{OLD}; }
    chomp; s/^\s+|\s+$//g;
    push @hits, $. if $_ eq $want;
    $at_line = 1 if $. == $ENV{LINE} && $_ eq $want;
    END { print $at_line ? $ENV{LINE} : (@hits == 1 ? $hits[0] : 0); }
  ' "$copy/$file" 2> /dev/null || echo 0)
  if [ "$target" = 0 ]; then
    echo "GONE" > "$result"
    return 0
  fi
  OLD=$old NEW=$new TARGET=$target perl -i -pe '
    if ($. == $ENV{TARGET}) { my ($lead) = /^(\s*)/; $_ = $lead . $ENV{NEW} . "\n"; }
  ' "$copy/$file"

  local verdict limit
  limit=$(awk -v s="${seconds[$test]:-0}" -v f="$timeout_factor" -v m="$timeout_floor" \
    'BEGIN { l = s * f; if (l < m) l = m; printf "%d", l }')
  echo "$limit" > "$out/$id.limit"
  make --no-print-directory -C "$copy" test TEST="$test" TEST_ELAB_FIRST=1 JOBS=1 \
    TEST_TIMEOUT="$limit" > "$out/$id.log" 2>&1 || true
  if [ ! -f "$copy/build/test/$test/result" ]; then
    echo "NO-RESULT" > "$result"
    return 0
  fi
  read -r verdict _ < "$copy/build/test/$test/result"
  case "$verdict" in
    PASS) echo SURVIVED ;;
    FAIL) echo KILLED ;;
    TIMEOUT) echo TIMEOUT ;;
    BUILD-ERROR) echo NOT-BUILT ;;
    *) echo NO-RESULT ;;
  esac > "$result"
  rm -rf "$copy"
}

killed=0
survived=0
equivalent=0
waived=0
timed_out=0
not_built=0
gone=0
broken=0
declare -A pid_row=()

# Report one finished row
report() {
  local row=$1
  local id unit file line class operator old new test waiver status
  IFS=$'\t' read -r id unit file line class operator old new test waiver <<< "$row"
  status=$(cat "$out/$id.result")
  case "$status" in
    KILLED)
      killed=$((killed + 1))
      printf 'KILLED     %-5s %-8s %s:%s by %s\n' "$id" "$unit" "$file" "$line" "$test" ;;
    TIMEOUT)
      # A time-out is no kill, whatever the row's waiver says
      timed_out=$((timed_out + 1))
      printf 'TIMEOUT    %-5s %-8s %s:%s, %s ran past %s CPU seconds without its watchdog ending it\n' \
        "$id" "$unit" "$file" "$line" "$test" "$(cat "$out/$id.limit")" ;;
    SURVIVED)
      # A proof of equivalence is no waiver, but its script must be there
      if [[ "$waiver" == equivalent,* ]] && { [ -f "formal/mutants/$id/proof.eqy" ] || [ -f "formal/mutants/$id/proof.sby" ]; }; then
        equivalent=$((equivalent + 1))
        printf 'EQUIVALENT %-5s %-8s %s:%s (%s)\n' "$id" "$unit" "$file" "$line" "$waiver"
      elif [ -n "$waiver" ]; then
        waived=$((waived + 1))
        printf 'WAIVED     %-5s %-8s %s:%s %s (%s)\n' "$id" "$unit" "$file" "$line" "$status" "$waiver"
      else
        survived=$((survived + 1))
        printf 'SURVIVED   %-5s %-8s %s:%s, %s still passes: %s\n' "$id" "$unit" "$file" "$line" "$test" "$new"
      fi ;;
    NOT-BUILT)
      not_built=$((not_built + 1))
      printf 'NOT-BUILT  %-5s %-8s %s:%s, remove the row\n' "$id" "$unit" "$file" "$line" ;;
    GONE)
      gone=$((gone + 1))
      printf 'GONE       %-5s %-8s %s:%s, line no longer there, remove the row\n' "$id" "$unit" "$file" "$line" ;;
    *)
      broken=$((broken + 1))
      printf 'ERROR      %-5s %-8s %s, see %s\n' "$id" "$unit" "$status" "$out/$id.log" ;;
  esac
}

running=0
for row in "${rows[@]}"; do
  while [ $running -ge "$jobs" ]; do
    wait -n -p done_pid || true
    report "${pid_row[$done_pid]}"
    unset "pid_row[$done_pid]"
    running=$((running - 1))
  done
  run_row "$row" &
  pid_row[$!]=$row
  running=$((running + 1))
done
while [ $running -gt 0 ]; do
  wait -n -p done_pid || true
  report "${pid_row[$done_pid]}"
  unset "pid_row[$done_pid]"
  running=$((running - 1))
done

echo "mutants: $killed killed, $survived survived, $equivalent proved equivalent, $timed_out timed out, $waived waived, $not_built not built, $gone gone, $broken without a result"
status=0
if [ $survived -gt 0 ] || [ $timed_out -gt 0 ] || [ $broken -gt 0 ]; then
  status=1
fi
if [ $waived -gt 2 ]; then
  echo "mutants: error: $waived waivers, at most 2 are allowed" >&2
  status=1
fi
exit $status
