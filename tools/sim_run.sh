#!/usr/bin/env bash
# Simulator hook for the test runner
# Arguments: file list, symbols per beat, data folder, seed, then test features.
set -euo pipefail

file_list=$1
symbols=$2
data_dir=$3
seed=$4
shift 4

# Map test features to simulator options
extra=()
for feature in "$@"; do
  case $feature in
    random_init) extra+=(--two-state=random:"$seed" --two-state-module chd_top) ;;
    build_only) extra+=(--lint-only) ;;
    *) echo "sim_run.sh: unknown test feature '$feature'" >&2; exit 2 ;;
  esac
done

exec poppy sim -F "$file_list" --top tb -G SymbolsPerBeat="$symbols" \
  +data_dir="$data_dir" --seed "$seed" "${extra[@]}"
