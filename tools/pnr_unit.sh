#!/usr/bin/env bash
# Unit synthesis, layout and equivalence
set -euo pipefail

unit=$1
dir=$2
flow=$3
mkdir -p "$dir/synth"

# Read the file list and libraries from the flow settings
read_var() {
  $flow "print-$1" 2>/dev/null | sed -n "s/^$1: //p"
}
files=$(read_var VERILOG_FILES)
libs=$(read_var WC_LIB_FILES)
[ -n "$files" ] || { echo "pnr: error: no files for $unit" >&2; exit 1; }

# Synthesize at the slow corner, keeping stages for the equivalence check
echo "pnr: synthesis of $unit"
lib_args=()
for lib in $libs; do lib_args+=(--lib "$lib"); done
gatesyn --top "$unit" "${lib_args[@]}" --sdc syn/fxn.sdc --reset rst_n --same-polarity \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --threads "$(nproc)" --stages "$dir/synth/stages" --stat "$dir/synth/cells.txt" \
  -o "$dir/synth/$unit.v" $files 2>&1 | tee "$dir/synth/synth.log"

# Place and route in the stock flow from that netlist
echo "pnr: layout of $unit"
$flow SYNTH_NETLIST_FILES="$dir/synth/$unit.v" finish 2>&1 | tee "$dir/flow.log" | grep -E '^(\[|Elapsed|Error)' || true
final=$(find "$dir/results" -name 6_final.v | head -1)
[ -n "$final" ] || { echo "pnr: error: the flow wrote no routed netlist, see $dir/flow.log" >&2; exit 1; }

# Check routing and slack at both corners
report=$(find "$dir/logs" -name '6_report.json' | head -1)
status=0
if [ -n "$report" ]; then
  python3 - "$report" <<'PY' || status=1
import json, sys
metrics = json.load(open(sys.argv[1]))
bad = False
for key, value in sorted(metrics.items()):
    if any(word in key for word in ("setup__ws", "hold__ws", "drc_errors", "antenna")):
        print(f"pnr: {key} = {value}")
        if ("__ws" in key and float(value) < 0) or ("drc_errors" in key and float(value) > 0):
            bad = True
sys.exit(1 if bad else 0)
PY
else
  echo "pnr: error: no final report found" >&2
  status=1
fi

# Prove the routed netlist equal to the RTL
echo "pnr: equivalence of $unit"
work="$dir/eq"
mkdir -p "$work/in"
cp "$final" "$work/in/routed.v"
gatesyn ref --top "$unit" "${lib_args[@]}" -o "$work/in/ref.v" --findings "$work/in/ref.findings" $files
cp -r "$dir/synth/stages" "$work/in/stages"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  printf "liberty_files: ["
  first=1
  for lib in $libs; do
    [ $first = 1 ] || printf ", "
    printf "'%s'" "$lib"
    first=0
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: 1800"
} > "$work/job.yaml"
(cd "$work" && eqcheck --config job.yaml) 2>&1 | tee "$work/eqcheck.log" || status=1

[ $status -eq 0 ] && echo "pnr: $unit passed" || echo "pnr: $unit FAILED"
exit $status
