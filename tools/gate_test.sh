#!/usr/bin/env bash
# Top-level test on a netlist
set -euo pipefail

test_name=$1
netlist=$2
dir=$3
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$dir"

# Take the test's line from the list, with the netlist's file list in place of its own
line=$(awk -v name="$test_name" '$1 == name' dv/tests.list)
[ -n "$line" ] || { echo "gate_test: error: $test_name is not in dv/tests.list" >&2; exit 1; }
read -r -a words <<< "$line"
bench_list=${words[1]}
echo "${words[0]} $dir/files.f ${words[*]:2}" > "$dir/tests.list"

# Build the file list from the cell models, macro models, package, netlist and testbench
{
  ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v"
  grep -v -E '^[[:space:]]*(#|//|$)' rtl/lib/macro/macro_models.f
  echo rtl/pkg/fxn_pkg.sv
  echo "$netlist"
  grep -v -E '^[[:space:]]*(#|//|$)|^-f rtl/' "$bench_list"
} > "$dir/files.f"

echo "gate_test: $test_name on $netlist"
TEST_COMMAND='poppy sim --threads 1 --build-threads 1 -nospecify' tools/run_tests.sh --list "$dir/tests.list" \
  --known dv/known_failing.list --out "$dir/run" --jobs 1 --timeout 3600 "$test_name"
