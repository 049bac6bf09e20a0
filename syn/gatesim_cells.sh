#!/usr/bin/env bash
# Generate the cell models from the Liberty files of the flow and compare each with the PDK's Verilog model
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/gatesim_cells
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" KD_ROOT="$root" WORK_HOME="$work")
rm -rf "$work"
mkdir -p "$work"

# MODELS
# The slow-corner standard-cell files of synthesis; every corner gives the same cell functions
libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' | tr ' ' '\n' | grep '/asap7sc7p5t_' || true)
[ -n "$libs" ] || { echo "no standard-cell Liberty files"; exit 1; }
# shellcheck disable=SC2086
mkdir -p "$root/build/cells"
python3 "$root/syn/gatesim_cells.py" --out "$root/build/cells/gatesim_cells.v" --check "$work" $libs

# CHECK AGAINST THE PDK MODELS
iverilog -g2012 -o "$work/check.vvp" -s kd_cells_check "$work/check_tb.v" "$work/models.v" "$cells"/*RVT*.v \
  "$cells/empty.v" > "$work/build.log" 2>&1 || { tail -n 30 "$work/build.log"; echo "cell check build failed"; exit 1; }
vvp -n "$work/check.vvp" > "$work/check.log" 2>&1 || { tail -n 30 "$work/check.log"; echo "cell check run failed"; exit 1; }
grep "^gatesim_cells\|mismatches$" "$work/check.log"
grep -q "^gatesim_cells: PASS$" "$work/check.log"
