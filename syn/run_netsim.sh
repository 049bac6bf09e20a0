#!/usr/bin/env bash
# Run tests in Verilator with the synthesized netlist of one unit in place of its RTL
set -euo pipefail
unit=${1:?no unit given (UNIT=<module>)}
tests=${2:?no test given (TEST=<test>)}
seed=${3:-1}
build_jobs=${4:-$(nproc)}
phy_dly=${5:-8}
from=${6:-}
blocks=${7:-0}
root=$(cd "$(dirname "$0")/.." && pwd)
origin=${from:-$unit}
netlist=${KD_NETLIST:-$root/build/synth/$origin/results/asap7/$origin/base/1_2_yosys.v}
work=$root/build/netsim/$unit${from:+_in_$from}

# NETLIST
if [ ! -f "$netlist" ]; then
  [ -z "${KD_NETLIST:-}" ] || { echo "no netlist $netlist"; exit 1; }
  bash "$root/syn/run_synth.sh" "$origin"
  [ -f "$netlist" ] || { echo "synthesis left no netlist $netlist"; exit 1; }
fi

# CELL MODELS
# Generated from the PDK's Liberty files at build time and never committed
[ -f "$root/build/cells/gatesim_cells.v" ] || bash "$root/syn/gatesim_cells.sh"

# FILE LISTS
# The Verilator builds under $work stay, because the test runner rebuilds only when a listed file changes
mkdir -p "$work"
list=$work/tests_${tests//,/_}.list
python3 "$root/syn/netsim.py" --root "$root" --unit "$unit" --tests "$tests" --netlist "$netlist" --work "$work" \
  --out "$list" --from-top "$from" --blocks "$blocks"

# BLOCK LIBRARIES
if [ "$blocks" -gt 0 ]; then
  make -f "$work/blocks.mk" -j "$build_jobs" all
fi

# BUILD AND RUN
# No known-failure list applies, so any failing test fails the target
: > "$work/known_failures.list"
cd "$root"
python3 scripts/run_tests.py --test "$tests" --seed "$seed" --phy-dly "$phy_dly" --jobs 1 --build-jobs "$build_jobs" \
  --list "$list" --known "$work/known_failures.list" --build-root "$work"
