#!/usr/bin/env bash
# Synthesis of one unit at the slow corner
# Arguments: unit top module, symbols per beat, output folder, and flat or kept.
set -euo pipefail

top=$1
symbols=$2
out=$3
hierarchy=${4:-flat}
threads=${SYNTH_THREADS:-4}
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

# Keep every module with the ports of its text, so that a repeated slice is
# built once and the unit is timed with it
case $hierarchy in
  flat) keep=() ;;
  kept) keep=(--hierarchical --keep-ports) ;;
  *) echo "synth: unknown hierarchy '$hierarchy' (flat or kept)"; exit 1 ;;
esac

name=${top}_p${symbols}_$hierarchy
log="$out/$name.log"
echo "synth: $top at SymbolsPerBeat=$symbols, hierarchy $hierarchy, $threads threads, started $(date -u +%H:%M)"
start=$(date +%s)
/usr/bin/time -f "%M" -o "$out/$name.peak_kb" \
  gatesyn --top "$top" -G SymbolsPerBeat="$symbols" "${libs[@]}" "${keep[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$root/syn/chd_synth.sdc" --same-polarity --threads "$threads" --profile \
  -o "$out/$name.v" --stat "$out/$name.stat" \
  "${units[@]}" "$root"/dv/macros/*.sv >"$log" 2>&1 || { tail -20 "$log"; exit 1; }
minutes=$(( ($(date +%s) - start + 30) / 60 ))
peak_gb=$(awk '{printf "%.1f", $1 / 1048576}' "$out/$name.peak_kb")

# Summary line from the timing note
summary=$(grep -h "\[FLOW-040\]" "$log" || true)
[ -n "$summary" ] || { echo "synth: no timing summary in $log"; exit 1; }
echo "synth: $top P=$symbols $hierarchy ${summary#*] } ($minutes min, peak $peak_gb GB)"
