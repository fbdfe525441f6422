#!/usr/bin/env bash
# Draw mutant rows
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 N UNIT..." >&2
  exit 2
fi
count=$1
shift
units=("$@")
table=dv/mutants/mutants.tsv
tests=dv/tests.list

# Fixed operator list: old text and new text, separated by a tab
operators=(
  $'==\t!='
  $'!=\t=='
  $'&&\t||'
  $'||\t&&'
  $' >= \t > '
  $' > \t >= '
  $' < \t <= '
  $'1\'b1\t1\'b0'
  $'1\'b0\t1\'b1'
  $' + 1\t - 1'
  $' - 1\t + 1'
  $' & \t | '
  $' | \t & '
  $' ^ \t | '
  $'!(\t('
)

# Pick a line as control logic or data path
line_class() {
  if grep -q -E '\b(if|else|case)\b|state|valid|ready|enable|_en\b|grant|full|empty|busy|stall|pending' <<< "$1"; then
    echo control
  else
    echo data
  fi
}

# Candidate lines, outside comments and assertion blocks
candidates() {
  local file
  for unit in "${units[@]}"; do
    if ! ls rtl/"$unit"/fxn_"$unit"*.sv > /dev/null 2>&1; then
      echo "draw: error: no files for unit $unit" >&2
      exit 1
    fi
    for file in rtl/"$unit"/fxn_"$unit".sv rtl/"$unit"/fxn_"$unit"_*.sv; do
      [ -f "$file" ] || continue
      awk -v unit="$unit" -v file="$file" '
        /^[[:space:]]*`ifndef SYNTHESIS/ { skip = 1 }
        skip && /^[[:space:]]*`endif/ { skip = 0; next }
        skip { next }
        /^[[:space:]]*\/\// { next }
        /^[[:space:]]*(input|output|parameter|localparam|logic|typedef|import|module|endmodule)\b/ { next }
        /(assert|assume|cover) property/ { next }
        { print unit "\t" file "\t" NR "\t" $0 }
      ' "$file"
    done
  done
}

# Default test: the first listed test of the unit testbench, else the first test
test_for() {
  local unit=$1 name
  name=$(awk -v unit="$unit" '$1 !~ /^#/ && $2 ~ "^dv/unit/" unit "/" { print $1; exit }' "$tests" 2>/dev/null || true)
  if [ -z "$name" ]; then
    name=$(awk '$1 !~ /^#/ && NF >= 4 { print $1; exit }' "$tests" 2>/dev/null || true)
  fi
  echo "${name:--}"
}

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs: one-line faults put into a copy of the RTL to show that the tests catch them.\n' > "$table"
  printf '# They are never applied to the tree itself. Rows are only added, and a row leaves only if it does not build or its line is gone.\n' >> "$table"
  printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\twaiver\n' >> "$table"
fi
next_id=$(awk -F'\t' 'NR > 3 && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
candidates > "$work/all"

# Keep lines that some operator changes, split by class
: > "$work/control"
: > "$work/data"
while IFS=$'\t' read -r unit file line text; do
  for entry in "${operators[@]}"; do
    pattern=${entry%%$'\t'*}
    if grep -q -F -- "$pattern" <<< "$text"; then
      printf '%s\t%s\t%s\t%s\n' "$unit" "$file" "$line" "$text" >> "$work/$(line_class "$text")"
      break
    fi
  done
done < "$work/all"

# Skip lines already in the table
awk -F'\t' 'NR > 3 { print $3 "\t" $4 }' "$table" > "$work/taken"

control_count=$(( (count + 1) / 2 ))
data_count=$(( count - control_count ))
echo "draw: $(wc -l < "$work/control") control and $(wc -l < "$work/data") data lines in ${units[*]}"

added=0
for class in control data; do
  want=$control_count
  [ "$class" = data ] && want=$data_count
  got=0
  while IFS=$'\t' read -r unit file line text && [ $got -lt "$want" ]; do
    if grep -q -F -x "$file"$'\t'"$line" "$work/taken"; then
      continue
    fi
    # Pick one applicable operator at random
    mapfile -t usable < <(for entry in "${operators[@]}"; do
      pattern=${entry%%$'\t'*}
      grep -q -F -- "$pattern" <<< "$text" && echo "$entry"
    done | shuf)
    [ ${#usable[@]} -eq 0 ] && continue
    entry=${usable[0]}
    pattern=${entry%%$'\t'*}
    replacement=${entry#*$'\t'}
    old=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' <<< "$text")
    new=$(OLD=$old FROM=$pattern TO=$replacement perl -e '
      my $text = $ENV{OLD};
      my $at = index($text, $ENV{FROM});
      substr($text, $at, length($ENV{FROM})) = $ENV{TO} if $at >= 0;
      print $text;')
    [ "$new" = "$old" ] && continue
    printf 'm%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$unit" "$file" "$line" "$class" \
      "'$pattern' to '$replacement'" "$old" "$new" "$(test_for "$unit")" >> "$table"
    echo "draw: m$next_id $file:$line ($class)"
    next_id=$((next_id + 1))
    got=$((got + 1))
    added=$((added + 1))
  done < <(shuf "$work/$class")
  if [ $got -lt "$want" ]; then
    echo "draw: warning: only $got of $want $class lines found"
  fi
done
echo "draw: added $added rows to $table"
