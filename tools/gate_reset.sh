#!/usr/bin/env bash
# Netlist reset from unknown state
set -euo pipefail

top=$1
netlist=$2
dir=$3
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$dir"

# Write a bench that holds the inputs at zero and checks the outputs after reset
python3 dv/gate/reset_bench.py --netlist "$netlist" --top "$top" --out "$dir/gate_reset_tb.sv"

# Simulate with the kit's cell models and the macro models, all registers unknown at the start
{
  ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v"
  grep -v -E '^[[:space:]]*(#|//|$)' rtl/lib/macro/macro_models.f
  echo "$netlist"
  echo "$dir/gate_reset_tb.sv"
} > "$dir/files.f"
echo "gate_reset: simulating $top from unknown state"
status=0
poppy sim --threads 1 --build-threads 1 -nospecify -f "$dir/files.f" --top gate_reset_tb --seed 1 > "$dir/sim.log" 2>&1 || status=$?
grep -E '^gate_reset:|TEST PASSED|Error|error' "$dir/sim.log" | head -60
if [ $status -eq 0 ] && grep -q 'TEST PASSED' "$dir/sim.log"; then
  echo "gate_reset: $top passed"
else
  echo "gate_reset: $top FAILED (exit $status), see $dir/sim.log"
  exit 1
fi
