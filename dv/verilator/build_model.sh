#!/usr/bin/env bash
# Build one Verilator model
set -euo pipefail

usage() {
  echo "usage: $0 MODELS FILELIST TOP [verilator options]" >&2
  exit 2
}

[ $# -ge 3 ] || usage
models=$1
filelist=$2
top=$3
shift 3

bench=$(basename "$filelist" .f)
dir="$models/$bench"
log="$dir/build.log"
mkdir -p "$dir"
start=$(date +%s)
echo "verilator: building $bench ($top)"

# Flatten the list, because a shared unit is named by more than one unit list
rtl/flatten_list.sh "$filelist" > "$dir/files.f" || { echo "verilator: $bench has a list that cannot be read" >&2; exit 1; }

# Translate
if ! /usr/bin/time -f '%e %U %S' -o "$dir/translate.time" \
  verilator "$@" -f "$dir/files.f" --top-module "$top" --Mdir "$dir" > "$log" 2>&1; then
  tail -40 "$log"
  echo "verilator: $bench failed to translate, log $log" >&2
  exit 1
fi
translated=$(date +%s)

# Report the size of the C++ and its longest function, which sets the compile time of its file
cpp_bytes=$(cat "$dir"/*.cpp | wc -c)
longest=$(awk '
  FNR == 1 && name != "" { if (last - start > size) { size = last - start; top = name } name = "" }
  /^[A-Za-z].*\) *\{ *$/ { if (name != "" && FNR - start > size) { size = FNR - start; top = name } name = $0; start = FNR }
  { last = FNR }
  END {
    if (name != "" && last - start > size) { size = last - start; top = name }
    sub(/\(.*/, "", top); sub(/.* /, "", top); printf "%d %s", size, top
  }' "$dir"/*.cpp)
echo "verilator: $bench is $((cpp_bytes / 1000000)) MB of C++, longest function ${longest%% *} lines (${longest#* })"

# Compile under the caller's make so that its job slots are shared
if ! /usr/bin/time -f '%e %U %S' -o "$dir/compile.time" \
  ${MAKE:-make} -C "$dir" -f "V$top.mk" ${VERILATOR_CXX_OPT:-} >> "$log" 2>&1; then
  grep -m 20 -E 'error|Error' "$log" || tail -40 "$log"
  echo "verilator: $bench failed to compile, log $log" >&2
  exit 1
fi
end=$(date +%s)
cpu=$(awk '{ cpu += $2 + $3 } END { printf "%.0f", cpu }' "$dir/translate.time" "$dir/compile.time")
echo "verilator: built $bench in $((end - start)) s ($((translated - start)) s to translate), $cpu CPU s"
