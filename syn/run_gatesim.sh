#!/usr/bin/env bash
# Simulate the synthesized netlist of one unit from X in Icarus and check its outputs through reset
set -euo pipefail
unit=${1:-kd_adapter}
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=${KD_NETLIST:-$root/build/synth/$unit/results/asap7/$unit/base/1_2_yosys.v}
work=$root/build/gatesim/$unit
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
[ -f "$netlist" ] || { echo "no netlist $netlist (run make synth UNIT=$unit first)"; exit 1; }
rm -rf "$work"
mkdir -p "$work"

# TESTBENCH
python3 "$root/syn/gatesim.py" "$netlist" "$unit" "$root/syn/gatesim_data.txt" "$work/tb.v"

# BUILD AND RUN
# Icarus ignores the specify blocks of the cell models, so the run is zero-delay
iverilog -g2012 -o "$work/sim.vvp" -s kd_gatesim_tb "$work/tb.v" "$netlist" "$root/syn/gatesim_macros.v" \
  "$cells"/*RVT*.v "$cells/empty.v" > "$work/build.log" 2>&1 || { tail -n 30 "$work/build.log"; echo "gatesim build of $unit failed"; exit 1; }
vvp -n "$work/sim.vvp" > "$work/sim.log" 2>&1 || { tail -n 30 "$work/sim.log"; echo "gatesim run of $unit failed"; exit 1; }
grep -v "^VCD\|^\$finish" "$work/sim.log" | tail -n 40
grep -q "^gatesim $unit: PASS$" "$work/sim.log"
