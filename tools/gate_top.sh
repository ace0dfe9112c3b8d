#!/usr/bin/env bash
# Top-level test on the units' synthesized netlists
# Arguments: test folder, folder of make synth, symbols per beat, hierarchy, build folder.
set -euo pipefail

test_dir=$(realpath "$1")
netlists=$2
symbols=$3
hierarchy=$4
build=$(mkdir -p "$5" && cd "$5" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME must point to the layout flow}/platforms/asap7/verilog/stdcell
name=$(basename "$test_dir")
seed=$(awk -v name="$name" '$1 == name {print $3}' "$root/dv/tests.list")
[ -n "$seed" ] || { echo "gate-top: $name is not in dv/tests.list"; exit 1; }

# Test data, as the test runner makes it
echo "gate-top: $name at SymbolsPerBeat=$symbols, seed $seed, $hierarchy netlists"
if [ -f "$test_dir/gen.py" ]; then
  (cd "$test_dir" && PYTHONPATH="$root/dv/model" python3 gen.py --out "$build" \
    --symbols-per-beat "$symbols" --seed "$seed")
fi

# Netlists, the top's wiring and the testbench
# GATE_RTL_UNITS names units that stay RTL, for a run that does not fit in memory
read -r -a rtl_units <<<"${GATE_RTL_UNITS:-}"
python3 "$root/dv/gate/top_files.py" --netlists "$netlists" --symbols-per-beat "$symbols" \
  --hierarchy "$hierarchy" --test "$test_dir" --out "$build/files" --rtl-units "${rtl_units[@]}"

# Cell models without timing, from unknown values
echo "gate-top: simulation started $(date -u +%H:%M)"
start=$(date +%s)
cd "$build"
status=0
/usr/bin/time -f "%M" -o "$build/peak_kb" \
  poppy sim -nospecify --top tb -G SymbolsPerBeat="$symbols" \
  -v "$cells"/asap7sc7p5t_*_RVT_*.v -v "$cells/empty.v" \
  -f "$build/files/gate_top.f" +data_dir="$build" --seed "$seed" >"$build/sim.log" 2>&1 || status=$?
# Read the peak from the last line, as time puts a note of a signal above it
peak_gb=$(tail -n 1 "$build/peak_kb" | awk '{printf "%.1f", $1 / 1048576}')
echo "gate-top: simulation took $(( ($(date +%s) - start) / 60 )) min, peak $peak_gb GB, exit $status"
grep -E "TEST (PASSED|FAILED)|Error|error:" "$build/sim.log" | head -20 || true
[ "$status" -eq 0 ] || { tail -20 "$build/sim.log"; exit 1; }
grep -q "TEST PASSED" "$build/sim.log" || { echo "gate-top: no TEST PASSED line"; exit 1; }

# Judge the outputs with the test's own check, as on RTL
if [ -f "$test_dir/check.py" ]; then
  echo "gate-top: check.py on the netlist run's outputs"
  check_status=0
  (cd "$test_dir" && PYTHONPATH="$root/dv/model" python3 check.py --out "$build" \
    --symbols-per-beat "$symbols") >"$build/check.log" 2>&1 || check_status=$?
  cat "$build/check.log"
  [ "$check_status" -eq 0 ] || { echo "gate-top: check.py exit $check_status"; exit 1; }
  grep -q "^check: passed" "$build/check.log" || { echo "gate-top: no check pass line"; exit 1; }
else
  echo "gate-top: $name has no check.py, the simulation's verdict alone decides"
fi
echo "gate-top: $name PASS"
