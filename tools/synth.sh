#!/usr/bin/env bash
# Synthesis of one unit at the slow corner
# Arguments: unit top module, symbols per beat, output folder.
set -euo pipefail

top=$1
symbols=$2
out=$3
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=${FLOW_HOME:?FLOW_HOME must point to the layout flow}/platforms/asap7/lib/NLDM
unit=${top#chd_}
mkdir -p "$out"

libs=()
for name in SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$name")
done
for macro in "$root"/dv/macros/*.sv; do
  libs+=(--lib "$lib_dir/$(basename "$macro" .sv).lib" --blackbox "$(basename "$macro" .sv)")
done

units=(-F "$root/rtl/chd_common.f")
if [ "$top" = chd_top ]; then
  units+=(-F "$root/rtl/chd_top.f")
else
  units+=(-F "$root/rtl/chd_$unit.f")
fi

log="$out/${top}_p$symbols.log"
echo "synth: $top at SymbolsPerBeat=$symbols"
gatesyn --top "$top" -G SymbolsPerBeat="$symbols" "${libs[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$root/syn/chd.sdc" --same-polarity --threads "$(nproc)" \
  -o "$out/${top}_p$symbols.v" --stat "$out/${top}_p$symbols.stat" \
  "${units[@]}" "$root"/dv/macros/*.sv >"$log" 2>&1 || { tail -20 "$log"; exit 1; }

# Summary line from the timing note
summary=$(grep -h "\[FLOW-040\]" "$log" || true)
[ -n "$summary" ] || { echo "synth: no timing summary in $log"; exit 1; }
echo "synth: $top P=$symbols ${summary#*] }"
