#!/usr/bin/env bash
# Layout of one unit: synthesis, place and route, equivalence
# Arguments: unit name (mon, mimo ..), symbols per beat, build folder.
set -euo pipefail

unit=$1
symbols=$2
build=$3
top=chd_$unit
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=${FLOW_HOME:?FLOW_HOME must point to the layout flow}/platforms/asap7/lib/NLDM
threads=${NUM_CORES:-4}
resume=${PNR_RESUME:-0}
work=$(mkdir -p "$build/$unit" && cd "$build/$unit" && pwd)
syn=$work/syn
flow=$work/flow
eq=$work/eq
mkdir -p "$syn" "$flow" "$eq/in"
start=$(date +%s)

# Slow-corner cells and the RAM macros
libs=()
lib_files=()
for name in SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  lib_files+=("$lib_dir/asap7sc7p5t_$name")
done
boxes=()
for macro in "$root"/dv/macros/*.sv; do
  lib_files+=("$lib_dir/$(basename "$macro" .sv).lib")
  boxes+=(--blackbox "$(basename "$macro" .sv)")
done
for lib in "${lib_files[@]}"; do
  libs+=(--lib "$lib")
done
sources=(-F "$root/rtl/chd_common.f" -F "$root/rtl/$top.f" "$root"/dv/macros/*.sv)

# With PNR_RESUME=1 the flow goes on from its last finished stage, on the
# netlist and reference of the run that stopped
if [ "$resume" = 1 ]; then
  for needed in "$syn/$top.v" "$syn/synth.log" "$eq/in/ref.v" "$flow/flow.log"; do
    [ -e "$needed" ] || { echo "pnr: cannot resume $top, no $needed"; exit 1; }
  done
  echo "pnr: $top resumed from the stages finished before, started $(date -u +%H:%M)"
  echo "resumed $(date -u +%Y-%m-%dT%H:%M)" >>"$work/resumed.txt"
fi

# Synthesize with the stages kept for the equivalence hints
if [ "$resume" != 1 ]; then
  echo "pnr: $top synthesis at SymbolsPerBeat=$symbols"
  rm -rf "$eq/in/stages" "$work/resumed.txt"
  gatesyn --top "$top" -G SymbolsPerBeat="$symbols" "${libs[@]}" "${boxes[@]}" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc "$root/syn/chd_synth.sdc" --same-polarity --threads "$threads" \
    --stages "$eq/in/stages" -o "$syn/$top.v" --stat "$syn/$top.stat" \
    "${sources[@]}" >"$syn/synth.log" 2>&1 || { tail -20 "$syn/synth.log"; exit 1; }
  grep -h "\[FLOW-040\]" "$syn/synth.log" | sed 's/^[^]]*] /pnr: synthesis /'
  rm -rf "$flow"
fi

# Refuse a netlist too large for one run of the flow
rm -rf "$eq/result.txt" "$work/gate/result.txt" "$work/too_large.txt"
limit=${PNR_MAX_CELLS:-400000}
cells=$(grep -h "\[FLOW-040\]" "$syn/synth.log" | sed -E 's/.*] ([0-9]+) cells.*/\1/')
[[ $cells =~ ^[0-9]+$ ]] || { echo "pnr: no cell count in $syn/synth.log"; exit 1; }
if [ "$cells" -gt "$limit" ]; then
  echo "$cells $limit" >"$work/too_large.txt"
  echo "pnr: $top has $cells cells, over the limit of $limit for one layout run; not laid out"
  exit 1
fi

# Write the reference for the equivalence check
[ "$resume" = 1 ] || gatesyn ref --top "$top" -G SymbolsPerBeat="$symbols" "${libs[@]}" "${boxes[@]}" \
  --findings "$eq/in/ref.findings" -o "$eq/in/ref.v" \
  "${sources[@]}" >"$eq/ref.log" 2>&1 || { tail -20 "$eq/ref.log"; exit 1; }

# Place and route from a clean folder, since the flow does not track its settings
results=$flow/results/asap7/$unit/base
mkdir -p "$flow"
echo "pnr: $top place and route (log in $flow/flow.log)"
# The flow takes the netlist anew at every call, so a resumed call holds the
# copies it made before as up to date
keep_stages=()
if [ "$resume" = 1 ]; then
  mv "$flow/flow.log" "$flow/flow_before_resume.log"
  keep_stages=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
fi
make -C "$flow" -f "$FLOW_HOME/Makefile" "${keep_stages[@]}" \
  DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit" NETLIST="$syn/$top.v" \
  WORK_HOME="$flow" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" \
  >"$flow/flow.log" 2>&1 || { tail -30 "$flow/flow.log"; exit 1; }
flow_end=$(date +%s)
echo "pnr: $top place and route took $(( (flow_end - start) / 60 )) min"

# Prove the routed netlist equal to the synthesized one, register by
# register, and the synthesized netlist equal to the RTL. The RTL reference
# of chd_cpr is over the checker's default size limit, so the second job
# takes the largest size the checker reads.
cp "$results/6_final.v" "$eq/in/routed.v"
cp "$syn/$top.v" "$eq/in/synth.v"
lib_list=$(printf "'%s', " "${lib_files[@]}")
memory_budget=
[ -z "${EQ_BUDGET_GB:-}" ] || memory_budget="budget_rss_gb: $EQ_BUDGET_GB"
cat >"$eq/layout_job.yaml" <<JOB
input_paths:
  - ['in/synth.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
clock: ['clk']
threads: $threads
budget_wall_s: ${EQ_BUDGET_S:-1800}
$memory_budget
report_json: 'layout_report.json'
log_file: 'layout_eqcheck.log'
JOB
cat >"$eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/synth.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
max_size: 1073741824
threads: $threads
budget_wall_s: ${EQ_BUDGET_S:-1800}
$memory_budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Run one job and name its verdict
prove() {
  local job=$1 log=$2 status=0
  (cd "$eq" && eqcheck --config "$job" >"$log" 2>&1) || status=$?
  case $status in
    0) verdict=equivalent ;;
    1) verdict="not equivalent" ;;
    2) verdict="no answer" ;;
    *) verdict="refused (exit $status)" ;;
  esac
  [ "$status" -eq 0 ] || tail -5 "$eq/$log"
  return "$status"
}

echo "pnr: $top equivalence of the routed and the synthesized netlist"
status=0
layout_verdict="not run"
synthesis_verdict="not run"
step_start=$(date +%s)
if prove layout_job.yaml layout_run.log; then
  layout_verdict=$verdict
  echo "pnr: $top routed netlist: $layout_verdict in $(( $(date +%s) - step_start )) s"
  echo "pnr: $top equivalence of the synthesized netlist and the RTL"
  step_start=$(date +%s)
  prove job.yaml run.log || status=$?
  synthesis_verdict=$verdict
  echo "pnr: $top synthesized netlist: $synthesis_verdict in $(( $(date +%s) - step_start )) s"
else
  status=$?
  layout_verdict=$verdict
  echo "pnr: $top routed netlist: $layout_verdict; the synthesized netlist is not checked"
fi
if [ "$status" -eq 0 ]; then
  result=equivalent
else
  result="routed $layout_verdict, synthesized $synthesis_verdict"
fi
end=$(date +%s)
echo "$result" >"$eq/result.txt"
echo "$(( end - flow_end ))" >"$eq/seconds.txt"
echo "$(( flow_end - start ))" >"$flow/seconds.txt"
echo "pnr: $top equivalence: $result in $(( end - flow_end )) s"

# Reset from X on the synthesized netlist, where the unit has a testbench
testbench=$root/dv/gate/tb_${unit}_reset.sv
rm -f "$work/gate/result.txt"
if [ -f "$testbench" ]; then
  mkdir -p "$work/gate"
  if bash "$root/tools/gate_sim.sh" "$testbench" "$syn/$top.v" "$work/gate" >"$work/gate/sim.log" 2>&1 \
    && grep -q "^gate: PASS" "$work/gate/sim.log"; then
    echo pass >"$work/gate/result.txt"
  else
    echo fail >"$work/gate/result.txt"
    status=1
  fi
  grep "^gate:" "$work/gate/sim.log" || tail -5 "$work/gate/sim.log"
fi
exit "$status"
