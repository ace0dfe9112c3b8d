#!/usr/bin/env bash
# Simulation hook that adds the property checkers
set -euo pipefail

file_list=$1
data_dir=$3
props=$(cd "$(dirname "$0")" && pwd)

# Add the checkers of every unit the test builds
list=$data_dir/props.f
{
  echo "-F $(cd "$(dirname "$file_list")" && pwd)/$(basename "$file_list")"
  if grep -q -E 'chd_(common|top)\.f' "$file_list"; then echo "$props/cfg_commit_props.sv"; fi
  if grep -q -E 'chd_(tr|top)\.f' "$file_list"; then echo "$props/tr_gearbox_props.sv"; fi
  if grep -q -E 'chd_(mon|top)\.f' "$file_list"; then echo "$props/mon_props.sv"; fi
  if grep -q -E 'chd_(ctl|top)\.f' "$file_list"; then echo "$props/ctl_axil_props.sv"; fi
} > "$list"
echo "formal: property checkers added:"
sed 1d "$list"

shift
exec "$CHD_FORMAL_BASE_HOOK" "$list" "$@"
