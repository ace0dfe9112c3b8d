#!/usr/bin/env bash
# Coverage hook for the test runner
set -euo pipefail

file_list=$1
symbols=$2
data_dir=$3
seed=$4
shift 4

# Map test features to Verilator options
build_options=()
run_options=()
build_only=0
for feature in "$@"; do
  case $feature in
    random_init)
      build_options+=(--x-initial unique --x-assign unique)
      run_options+=(+verilator+rand+reset+2) ;;
    build_only) build_only=1 ;;
    *) echo "verilator_run.sh: unknown test feature '$feature'" >&2; exit 2 ;;
  esac
done

# Build the testbench with line, branch and user coverage
# Compile without optimization: the builds take far longer than the runs.
object_dir=$data_dir/verilator
rm -f "$data_dir/coverage.dat"
echo "coverage: building $file_list at SymbolsPerBeat=$symbols"
verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  -j "${CHD_BUILD_JOBS:-2}" \
  --top-module tb -GSymbolsPerBeat="$symbols" \
  -Mdir "$object_dir" -o tb "${build_options[@]}" -F "$file_list"

if (( build_only )); then
  echo "coverage: build only, nothing to run"
  exit 0
fi

# Run with the simulator's plusargs and seed
echo "coverage: running seed $seed"
"$object_dir/tb" +data_dir="$data_dir" +verilator+seed+"$seed" \
  +verilator+coverage+file+"$data_dir/coverage.dat" "${run_options[@]}"
