#!/usr/bin/env bash
# Gate-level simulation of one unit netlist from unknown values
# Arguments: testbench, netlist, build folder.
set -euo pipefail

testbench=$(realpath "$1")
netlist=$(realpath "$2")
build=$3
root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME must point to the layout flow}/platforms/asap7/verilog/stdcell
mkdir -p "$build"

# Packages the testbench imports, for the port types
packages=("$root/rtl/chd_pkg.sv")
for name in $(grep -o "import chd_[a-z0-9_]*_pkg" "$testbench" | sed 's/import //' | sort -u); do
  packages+=("$root/rtl/$name.sv")
done

# Cell models without timing, the macro models and the netlist
echo "gate: $(basename "$testbench" .sv) on $(basename "$netlist")"
cd "$build"
poppy sim -nospecify --top "$(basename "$testbench" .sv)" \
  -v "$cells"/asap7sc7p5t_*_RVT_*.v -v "$cells/empty.v" \
  "$root"/dv/macros/*.sv "${packages[@]}" "$netlist" "$testbench" --seed 1
