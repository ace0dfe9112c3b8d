#!/usr/bin/env bash
# Layout of one unit: synthesis, place and route, equivalence
# Arguments: unit name (mon, mimo ..), symbols per beat, build folder, and the
# unit's block modules, if it is laid out in parts.
set -euo pipefail

unit=$1
symbols=$2
build=$3
shift 3
blocks=("$@")
top=chd_$unit
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=${FLOW_HOME:?FLOW_HOME must point to the layout flow}/platforms/asap7/lib/NLDM
threads=${NUM_CORES:-4}
jobs=${PNR_JOBS:-2}
resume=${PNR_RESUME:-0}
limit=${PNR_MAX_CELLS:-400000}
work=$(mkdir -p "$build/$unit" && cd "$build/$unit" && pwd)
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
dont_use=(--dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*')
for block in "${blocks[@]}"; do
  boxes+=(--blackbox "$block")
done
[ ${#blocks[@]} -eq 0 ] || boxes+=(--boxes-by-parameters)

# Synthesize one part and write its reference: folder, module, then -G settings
synthesize() {
  local dir=$1 module=$2
  shift 2
  mkdir -p "$dir/syn" "$dir/eq/in"
  rm -rf "$dir/eq/in/stages"
  gatesyn --top "$module" "$@" "${libs[@]}" "${part_boxes[@]}" "${dont_use[@]}" \
    --sdc "$root/syn/chd_synth.sdc" --same-polarity --threads "$threads" \
    --stages "$dir/eq/in/stages" -o "$dir/syn/part.v" --stat "$dir/syn/part.stat" \
    "${sources[@]}" >"$dir/syn/synth.log" 2>&1 || { tail -20 "$dir/syn/synth.log"; return 1; }
  gatesyn ref --top "$module" "$@" "${libs[@]}" "${part_boxes[@]}" \
    --findings "$dir/eq/in/ref.findings" -o "$dir/eq/in/ref.v" \
    "${sources[@]}" >"$dir/eq/ref.log" 2>&1 || { tail -20 "$dir/eq/ref.log"; return 1; }
  grep -h "\[FLOW-040\]" "$dir/syn/synth.log" | sed "s/^[^]]*] /pnr: synthesis of $module /"
}

# Refuse a part too large for one run of the flow
check_size() {
  local dir=$1 cells
  rm -f "$dir/too_large.txt"
  cells=$(grep -h "\[FLOW-040\]" "$dir/syn/synth.log" | sed -E 's/.*] ([0-9]+) cells.*/\1/')
  [[ $cells =~ ^[0-9]+$ ]] || { echo "pnr: no cell count in $dir/syn/synth.log"; return 1; }
  if [ "$cells" -gt "$limit" ]; then
    echo "$cells $limit" >"$dir/too_large.txt"
    echo "pnr: $dir has $cells cells, over the limit of $limit for one layout run; not laid out"
    return 1
  fi
}

# Place and route one part: folder, part name, netlist module, role, block views
lay_out() {
  local dir=$1 part=$2 design=$3 role=$4 views=$5 part_threads=$6 utilization=${7:-} target=
  local flow=$dir/flow
  local results=$flow/results/asap7/$part/base
  local keep_stages=()
  [ "$role" != block ] || target=generate_abstract
  if [ "$resume" = 1 ] && [ -e "$flow/done.txt" ]; then
    echo "pnr: $part was laid out before"
    return 0
  fi
  if [ "$resume" = 1 ] && [ -e "$flow/flow.log" ]; then
    mv "$flow/flow.log" "$flow/flow_before_resume.log"
    keep_stages=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
  else
    rm -rf "$flow"
  fi
  mkdir -p "$flow"
  echo "pnr: $part place and route ($role, log in $flow/flow.log), started $(date -u +%H:%M)"
  local part_start
  part_start=$(date +%s)
  local settings=()
  [ -z "$utilization" ] || settings=(CORE_UTILIZATION="$utilization")
  make -C "$flow" -f "$FLOW_HOME/Makefile" "${keep_stages[@]}" "${settings[@]}" \
    DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit" PART="$part" PART_TOP="$design" \
    PART_ROLE="$role" PART_VIEWS="$views" NETLIST="$dir/syn/$design.v" \
    WORK_HOME="$flow" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$part_threads" $target \
    >"$flow/flow.log" 2>&1 || { echo "pnr: $part place and route failed"; tail -30 "$flow/flow.log"; return 1; }
  echo "$(( $(date +%s) - part_start ))" >"$flow/seconds.txt"

  # Keep the final views only, since every stage leaves a database of its own
  rm -f "$results"/[1-5]_*.odb "$results"/6_1_*.odb "$results"/6_1_merged.gds \
    "$results/route.guide" "$results/maze.log"
  date -u +%Y-%m-%dT%H:%M >"$flow/done.txt"
  echo "pnr: $part place and route took $(( ($(date +%s) - part_start) / 60 )) min"
}

# Run one equivalence job and name its verdict
prove() {
  local dir=$1 job=$2 log=$3 status=0
  (cd "$dir/eq" && eqcheck --config "$job" >"$log" 2>&1) || status=$?
  case $status in
    0) verdict=equivalent ;;
    1) verdict="not equivalent" ;;
    2) verdict="no answer" ;;
    *) verdict="refused (exit $status)" ;;
  esac
  [ "$status" -eq 0 ] || tail -5 "$dir/eq/$log"
  return "$status"
}

# Prove the routed netlist equal to the synthesized one, register by
# register, and the synthesized netlist equal to the RTL: folder, part,
# netlist module, RTL module
prove_part() {
  local dir=$1 part=$2 design=$3 module=$4 status=0
  local results=$dir/flow/results/asap7/$part/base
  local eq=$dir/eq
  local lib_list memory_budget= boxes_file=
  cp "$results/6_final.v" "$eq/in/routed.v"
  cp "$dir/syn/$design.v" "$eq/in/synth.v"
  cp "$dir/syn/part.v" "$eq/in/synth_rtl_names.v"
  lib_list=$(printf "'%s', " "${lib_files[@]}")
  [ -z "${EQ_BUDGET_GB:-}" ] || memory_budget="budget_rss_gb: $EQ_BUDGET_GB"
  cat >"$eq/layout_job.yaml" <<JOB
input_paths:
  - ['in/synth.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$design'
verilog_design2_top: '$design'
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
  - ['in/synth_rtl_names.v', 'in/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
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
  # A resumed call keeps the proofs of parts that were not laid out again
  if [ "$resume" = 1 ] && [ "$eq/result.txt" -nt "$dir/flow/done.txt" ] \
    && [ "$(cat "$eq/result.txt")" = equivalent ]; then
    echo "pnr: $part proved before: equivalent"
    return 0
  fi
  local layout_verdict="not run" synthesis_verdict="not run" step_start
  rm -f "$eq/result.txt"
  step_start=$(date +%s)
  echo "pnr: $part equivalence of the routed and the synthesized netlist"
  if prove "$dir" layout_job.yaml layout_run.log; then
    layout_verdict=$verdict
    echo "pnr: $part routed netlist: $layout_verdict in $(( $(date +%s) - step_start )) s"
    step_start=$(date +%s)
    prove "$dir" job.yaml run.log || status=$?
    synthesis_verdict=$verdict
    echo "pnr: $part synthesized netlist against the RTL: $synthesis_verdict in $(( $(date +%s) - step_start )) s"
  else
    status=$?
    layout_verdict=$verdict
    echo "pnr: $part routed netlist: $layout_verdict; the synthesized netlist is not checked"
  fi
  if [ "$status" -eq 0 ]; then
    echo equivalent >"$eq/result.txt"
  else
    echo "routed $layout_verdict, synthesized $synthesis_verdict" >"$eq/result.txt"
  fi
  return "$status"
}

# Run commands in the background, at most $jobs at a time, and collect
# their status
pids=()
wait_all() {
  local failed=0 pid
  for pid in "${pids[@]}"; do
    wait "$pid" || failed=1
  done
  pids=()
  return "$failed"
}
spawn() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  "$@" &
  pids+=($!)
}

if [ "$resume" = 1 ]; then
  for needed in "$work/syn/$top.v" "$work/eq/in/ref.v"; do
    [ -e "$needed" ] || { echo "pnr: cannot resume $top, no $needed"; exit 1; }
  done
  echo "pnr: $top resumed from the stages finished before, started $(date -u +%H:%M)"
  echo "resumed $(date -u +%Y-%m-%dT%H:%M)" >>"$work/resumed.txt"
else
  rm -rf "$work/resumed.txt" "$work/blocks" "$work/parts.txt"
fi
rm -f "$work/gate/result.txt"

# Synthesize the unit, with its blocks as boxes named by their parameters
part_boxes=("${boxes[@]}")
if [ "$resume" != 1 ]; then
  echo "pnr: $top synthesis at SymbolsPerBeat=$symbols"
  synthesize "$work" "$top" -G SymbolsPerBeat="$symbols"
  cp "$work/syn/part.v" "$work/syn/$top.v"
fi
status=0
check_size "$work" || status=1
echo "$unit $top $top ." >"$work/parts.txt"

# Synthesize each block once for each set of parameters that the unit gives it
part_boxes=()
for macro in "$root"/dv/macros/*.sv; do
  part_boxes+=(--blackbox "$(basename "$macro" .sv)")
done
for box in $(sed -n 's/^module \([A-Za-z0-9_]*\)(.*/\1/p' "$work/eq/in/ref.v.boxes"); do
  module=${box%%__*}
  [[ " ${blocks[*]} " == *" $module "* ]] || continue
  dir=$work/blocks/$box
  part=${module#chd_}
  [ "$box" = "$module" ] || part=${part}_${box##*__}
  part=${part:0:24}
  settings=()
  declaration=$(grep -h "^// $box: " "$work/eq/in/ref.v.boxes" || true)
  if [ -n "$declaration" ]; then
    values=${declaration#*#(}
    values=${values%)}
    while read -r setting; do
      name=${setting%%(*}
      value=${setting#*(}
      settings+=(-G "${name#.}=${value%)}")
    done < <(grep -oE "\.[A-Za-z0-9_]+\([^()]*\)" <<<"$values")
    [ "$(grep -o "\.[A-Za-z0-9_]*(" <<<"$values" | wc -l)" -eq $(( ${#settings[@]} / 2 )) ] \
      || { echo "pnr: cannot read the parameters of $box: $values"; exit 1; }
  fi
  if [ "$resume" != 1 ] || [ ! -e "$dir/syn/$box.v" ]; then
    echo "pnr: $box is $module ${settings[*]}"
    synthesize "$dir" "$module" "${settings[@]}"
    sed "s/^module $module(/module $box(/" "$dir/syn/part.v" >"$dir/syn/$box.v"
  fi
  check_size "$dir" || status=1
  echo "$part $box $module $dir" >>"$work/parts.txt"
done
[ "$status" -eq 0 ] || exit 1

# Lay out the blocks, several at a time, and then the unit around them
block_threads=$(( threads / jobs > 0 ? threads / jobs : 1 ))
views=()
while read -r part design module dir; do
  [ "$dir" != . ] || continue
  views+=("$dir/flow/results/asap7/$part/base")
  spawn lay_out "$dir" "$part" "$design" block "" "$block_threads"
done <"$work/parts.txt"
wait_all || exit 1

# Size the unit around its blocks for the blocks at 55 % of their area and
# its own cells at the utilization of config.mk, so that the blocks stand
# close together
role=whole
utilization=
if [ ${#blocks[@]} -gt 0 ]; then
  role=parent
  cell_area=$(grep -h "\[FLOW-040\]" "$work/syn/synth.log" | sed -E 's/.*area ([0-9.]+);.*/\1/')
  block_area=0
  while read -r part design module dir; do
    [ "$dir" != . ] || continue
    size=$(sed -n 's/^ *SIZE \([0-9.]*\) BY \([0-9.]*\) ;/\1 \2/p' "$dir/flow/results/asap7/$part/base/$design.lef")
    count=$(grep -c "^ *$design " "$work/syn/$top.v")
    block_area=$(awk -v size="$size" -v count="$count" -v sum="$block_area" \
      'BEGIN { split(size, side, " "); print sum + count * side[1] * side[2] }')
  done <"$work/parts.txt"
  utilization=$(awk -v blocks="$block_area" -v cells="$cell_area" -v share="${CORE_UTILIZATION:-40}" \
    'BEGIN { printf "%d", 100 * (blocks + cells) / (blocks / 0.55 + cells * 100 / share) }')
  echo "pnr: $top around blocks of $block_area um2 and cells of $cell_area um2, at $utilization % utilization"
fi
lay_out "$work" "$unit" "$top" "$role" "${views[*]}" "$threads" "$utilization" || exit 1
flow_end=$(date +%s)
echo "$(( flow_end - start ))" >"$work/flow/seconds.txt"

# Prove every part, several at a time
while read -r part design module dir; do
  [ "$dir" != . ] || dir=$work
  spawn prove_part "$dir" "$part" "$design" "$module"
done <"$work/parts.txt"
wait_all || status=1
end=$(date +%s)
echo "pnr: $top equivalence proofs took $(( end - flow_end )) s"

# Reset from X on the synthesized netlist with its blocks, where the unit has
# a testbench
testbench=$root/dv/gate/tb_${unit}_reset.sv
if [ -f "$testbench" ]; then
  mkdir -p "$work/gate"
  cp "$work/syn/$top.v" "$work/gate/netlist.v"
  while read -r part design module dir; do
    [ "$dir" = . ] || cat "$dir/syn/$design.v" >>"$work/gate/netlist.v"
  done <"$work/parts.txt"
  if bash "$root/tools/gate_sim.sh" "$testbench" "$work/gate/netlist.v" "$work/gate" >"$work/gate/sim.log" 2>&1 \
    && grep -q "^gate: PASS" "$work/gate/sim.log"; then
    echo pass >"$work/gate/result.txt"
  else
    echo fail >"$work/gate/result.txt"
    status=1
  fi
  grep "^gate:" "$work/gate/sim.log" || tail -5 "$work/gate/sim.log"
fi
exit "$status"
