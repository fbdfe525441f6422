#!/usr/bin/env bash
# Unit synthesis, layout and equivalence
set -euo pipefail

unit=$1
dir=$2
flow=$3
threads=${4:-2}
start=$(date +%s)

# Print a step with the time since the start
note() {
  echo "pnr: $unit: $* ($(($(date +%s) - start)) s)"
}

# Read the flow settings in one call
settings=$($flow print-VERILOG_FILES print-WC_LIB_FILES print-SDC_FILE print-RESULTS_DIR \
  print-REPORTS_DIR print-LOG_DIR 2>/dev/null)
read_var() {
  sed -n "s/^$1: //p" <<< "$settings"
}

files=$(read_var VERILOG_FILES)
libs=$(read_var WC_LIB_FILES)
sdc=$(read_var SDC_FILE)
results=$(read_var RESULTS_DIR)
reports=$(read_var REPORTS_DIR)
logs=$(read_var LOG_DIR)
[ -n "$files" ] || { echo "pnr: error: no files for $unit" >&2; exit 1; }
[ -n "$results" ] || { echo "pnr: error: the flow gave no results folder" >&2; exit 1; }

# Start from empty folders, so that no result of an earlier run is read
rm -rf "$dir"
mkdir -p "$dir/synth" "$results" "$logs" "$reports"

# Record each step's outcome for the layout report, one line a step
steps="$dir/steps.txt"
step() {
  echo "$*" >> "$steps"
}

lib_args=()
for lib in $libs; do lib_args+=(--lib "$lib"); done

# Synthesize at the slow corner, keeping stages for the equivalence check
note "synthesis"
gatesyn --top "$unit" "${lib_args[@]}" --sdc "$sdc" --reset rst_n --same-polarity \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --threads "$threads" --stages "$dir/synth/stages" --stat "$dir/synth/cells.txt" \
  -o "$dir/synth/$unit.v" $files > "$dir/synth/synth.log" 2>&1 || {
  grep -E '^(ERROR|Error)' "$dir/synth/synth.log" >&2
  echo "pnr: $unit FAILED in synthesis, see $dir/synth/synth.log" >&2
  step "synthesis fail"
  exit 1
}
grep -E '\[FLOW-040\]' "$dir/synth/synth.log" || true
synth_cells=$(awk '$NF == "cells" { print $1; exit }' "$dir/synth/cells.txt" 2>/dev/null || true)
step "synthesis pass ${synth_cells:-unknown}"

# Hand the netlist to the flow as its synthesis result, and keep make from rebuilding it
cp "$dir/synth/$unit.v" "$results/1_2_yosys.v"
cp "$sdc" "$results/1_2_yosys.sdc"

# Place and route in the stock flow
note "layout"
status=0
$flow -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$dir/flow.log" 2>&1 || status=$?
grep -E '^(Elapsed|\[ERROR)' "$dir/flow.log" | tail -40 || true
if [ $status -ne 0 ] || [ ! -f "$results/6_final.v" ]; then
  grep -h -E 'DRT-0199|unrouted nets' "$logs/5_2_route.log" 2>/dev/null | tail -2 || true
  echo "pnr: $unit FAILED in layout (exit $status), see $dir/flow.log" >&2
  step "layout fail"
  exit 1
fi
step "layout pass"

# Check routing and slack at both corners on the final layout
note "checks"
$flow -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" FXN_CHECK_OUT="$dir/checks.txt" \
  RUN_SCRIPT="$PWD/syn/unit_checks.tcl" RUN_LOG_NAME_STEM=unit_checks run > "$dir/checks.log" 2>&1 || status=1
if [ -f "$dir/checks.txt" ]; then
  cat "$dir/checks.txt"
  grep -q '^result pass$' "$dir/checks.txt" || status=1
else
  echo "pnr: error: the layout checks wrote no result, see $dir/checks.log" >&2
  status=1
fi
if [ $status -eq 0 ]; then step "checks pass"; else step "checks fail"; fi

# Prove the routed netlist equal to the RTL
note "equivalence"
work="$dir/eq"
mkdir -p "$work/in"
cp "$results/6_final.v" "$work/in/routed.v"
cp -r "$dir/synth/stages" "$work/in/stages"
gatesyn ref --top "$unit" "${lib_args[@]}" -o "$work/in/ref.v" --findings "$work/in/ref.findings" \
  $files > "$work/ref.log" 2>&1 || { cat "$work/ref.log" >&2; status=1; }
lib_list=$(printf "'%s', " $libs)
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 1800
EOF
eq_status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/eqcheck.log" 2>&1 || eq_status=$?
tail -5 "$work/eqcheck.log"
if [ $eq_status -eq 0 ]; then
  echo "equivalence pass"
  step "equivalence pass"
else
  echo "equivalence fail (exit $eq_status)"
  step "equivalence fail"
  status=1
fi

note "done"
if [ $status -eq 0 ]; then
  echo "pnr: $unit passed"
else
  echo "pnr: $unit FAILED"
fi
exit $status
