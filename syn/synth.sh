#!/usr/bin/env bash
# Synthesis and early timing
set -euo pipefail

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
repo=$(cd "$(dirname "$0")/.." && pwd)
work=$(mkdir -p "${SYN_WORK:-$repo/build/syn}" && cd "${SYN_WORK:-$repo/build/syn}" && pwd)
stop=${SYN_STOP:-floorplan}
target=${1:?usage: syn/synth.sh <file list .f | unit name> [PARAM=VALUE ...]}
shift

# Collect parameters, nested file lists and include folders from a file list
params=()
incdirs=()
read_list() {
  local word
  for word in $(sed -e 's://.*$::' "$1"); do
    case $word in
      -G*) params+=("${word#-G}") ;;
      +incdir+*) incdirs+=("${word#+incdir+}") ;;
    esac
  done
  while read -r word; do
    read_list "$word"
  done < <(sed -n 's/^-f[[:space:]]*//p' "$1")
}

# Name the run
if [[ $target == *.f ]]; then
  target=$(realpath --relative-to="$repo" "$target")
  name=$(basename "$target" .f)
else
  name=$target
fi
for param in "$@"; do
  name+="_${param//[^A-Za-z0-9]/}"
done
suffix=
if [[ ${SYNTH_HIERARCHICAL:-0} == 1 ]]; then
  suffix+=_hier
fi
if [[ ${ABC_AREA:-0} == 1 ]]; then
  suffix+=_area
fi
name+=$suffix
run=$work/$name
mkdir -p "$run"

# Copy the RTL into the run, so that edits made during a run neither change nor restart it. A block
# takes its copy from the run that needs it, so that every level sees the same RTL.
rm -rf "$run/rtl"
cp -rp "${SYN_RTL:-$repo/rtl}" "$run/rtl"
cd "$run"

# Note the commit and the RTL files that differ from it at the time of the copy
{
  echo "commit $(git -C "$repo" rev-parse HEAD 2>/dev/null || echo unknown)"
  git -C "$repo" status --porcelain -- rtl 2>/dev/null | sed 's/^/changed /'
} >rtl_state.txt

# Pick the top and its sources
if [[ $target == *.f ]]; then
  top=${SYN_TOP:-lk_hbmc}
  read_list "$target"
  slang_input=(-f "$target")
else
  top=$target
  unit_file=$(find rtl -name "$top.sv" | head -1)
  [[ -n $unit_file ]] || { echo "synth: no rtl file for unit $top"; exit 1; }
  incdirs=(rtl/common)
  libdirs=$(find rtl -mindepth 1 -type d | paste -sd,)
  slang_input=(rtl/*/*_pkg.sv "$unit_file" -y "$libdirs" -Y .sv)
fi
params+=("$@")

echo "synth: $name, top $top, stop after $stop, work $run"

# Check elaboration and write the flat source list
top_params=()
slang_args=(-q --top "$top" -D SYNTHESIS "$repo/syn/fakeregfile_64x64.v")
for dir in "${incdirs[@]}"; do slang_args+=(+incdir+"$dir"); done
for param in "${params[@]}"; do
  slang_args+=(-G "$param")
  top_params+=("${param%%=*}" "${param#*=}")
done
echo "synth: elaborating with slang"
slang "${slang_args[@]}" "${slang_input[@]}" --Mmodule deps.txt --depfile-trim >slang.log 2>&1 || {
  echo "synth: $name does not elaborate"
  head -20 slang.log
  exit 1
}
grep -v 'fakeregfile_64x64.v$' deps.txt | sed "s|^\([^/]\)|$run/\1|" >sources.txt
echo "synth: $(wc -l <sources.txt) source files"

# Keep the blocks that lie below this top
blocks=()
for block in ${SYN_BLOCKS:-}; do
  if [[ $block != "$top" ]] && grep -q "/$block\.sv\$" sources.txt; then
    blocks+=("$block")
  fi
done

# Write the timing script, which reports both corners of data pins only
cat >timing.tcl <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(LK_TIMING_DB).odb $::env(LK_TIMING_DB).sdc

# Time the release of every asynchronous clear
set sta_recovery_removal_checks_enabled 1

set reports $::env(REPORTS_DIR)
set summary [open $reports/lk_timing.txt w]

source $::env(LK_SYN_DIR)/lk_async_slack.tcl
puts $summary "stage $::env(LK_TIMING_DB)"
puts $summary "instances [llength [get_cells *]]"

# Count the macros by master, and the cells in the first two levels of a kept hierarchy
set macros [dict create]
set parts [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
  }
  set path [split [$inst getName] /]
  if {[llength $path] > 1} {
    dict incr parts [lindex $path 0]
  }
  if {[llength $path] > 2} {
    dict incr parts [join [lrange $path 0 1] /]
  }
}
dict for {master count} $macros {
  puts $summary "macro $master $count"
}
dict for {part count} $parts {
  puts $summary "part $part $count"
}

# Count the registers and latches
puts $summary "registers [llength [all_registers -edge_triggered]]"
puts $summary "latches [llength [all_registers -level_sensitive]]"

# Report slack and the worst paths at each corner
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set wns [worst_slack $flag -corner $corner]
    set tns [total_negative_slack $flag -corner $corner]
    puts $summary "corner $corner $check wns $wns tns $tns"
  }
  lk_async_slack $summary $corner
  report_checks -path_delay max -scenes $corner -group_path_count $::env(LK_PATHS) -format json \
    > $reports/lk_paths_${corner}.json
  report_checks -path_delay min -scenes $corner -group_path_count $::env(LK_PATHS) -format json \
    > $reports/lk_hold_${corner}.json
}
report_checks -path_delay max -scenes WC -from [all_registers] -to [all_registers] \
  -group_path_count $::env(LK_PATHS) -format json > $reports/lk_internal_WC.json

# Report the worst paths into and out of each focus instance, and the worst one between registers
foreach focus $::env(LK_FOCUS) {
  set cells [get_cells -quiet *${focus}*]
  if {[llength $cells] == 0} {
    puts $summary "focus $focus none"
    continue
  }
  report_checks -path_delay max -scenes WC -to $cells -format json \
    > $reports/lk_focus_${focus}_to.json
  report_checks -path_delay max -scenes WC -from $cells -format json \
    > $reports/lk_focus_${focus}_from.json
  report_checks -path_delay max -scenes WC -from [all_registers] -to $cells -format json \
    > $reports/lk_focus_${focus}_reg.json
  puts $summary "focus $focus [llength $cells]"
}
close $summary
EOF

# Write the abstract script. The pins are placed at random only to give the abstract its pin shapes.
cat >abstract.tcl <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(LK_TIMING_DB).odb $::env(LK_TIMING_DB).sdc
set sta_recovery_removal_checks_enabled 1

# Keep the clock's source latency out of the models
set_clock_latency -source 0 [all_clocks]
foreach corner $::env(CORNERS) {
  write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
    $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$corner.lib
}

# Give the pins shapes
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V) -random
write_abstract_lef -bloat_occupied_layers $::env(RESULTS_DIR)/$::env(DESIGN_NAME).lef
EOF

# Write the layout report script, which times the routed unit at both corners with extracted parasitics
cat >pnr.tcl <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set reports $::env(REPORTS_DIR)
set summary [open $reports/lk_pnr.txt w]
source $::env(LK_SYN_DIR)/lk_async_slack.tcl
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]

# Measure the die and the core
set die [$block getDieArea]
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / $dbu / $dbu}]
puts $summary "die [expr {[$die dx] / $dbu}] [expr {[$die dy] / $dbu}]"
puts $summary "core [expr {[$core dx] / $dbu}] [expr {[$core dy] / $dbu}]"

# Count the cells, leaving out fill, decap and tap cells
set cells 0
set physical 0
set cell_area 0.0
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set cell_area [expr {$cell_area + $area}]
  } elseif {[string match CORE_* [$master getType]] || [string match ENDCAP* [$master getType]]} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $summary "cells $cells"
puts $summary "physical $physical"
dict for {master count} $macros {
  puts $summary "macro $master $count"
}
puts $summary "utilization [expr {100.0 * $cell_area / $core_area}]"

# Count the signal nets without wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"
puts $summary "antenna [check_antennas -report_file $reports/lk_antennas.txt]"

# Extract the parasitics of the routes
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/lk_pnr.spef
read_spef $::env(RESULTS_DIR)/lk_pnr.spef

# Report slack, skew and the worst paths at each corner
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set wns [worst_slack $flag -corner $corner]
    set tns [total_negative_slack $flag -corner $corner]
    puts $summary "corner $corner $check wns $wns tns $tns"
    report_clock_skew -$check -scenes $corner > $reports/lk_skew_${check}_${corner}.txt
  }
  lk_async_slack $summary $corner
  report_checks -path_delay max -path_group asynchronous -scenes $corner \
    > $reports/lk_route_recovery_${corner}.txt
  report_checks -path_delay min -path_group asynchronous -scenes $corner \
    > $reports/lk_route_removal_${corner}.txt
  report_checks -path_delay max -scenes $corner -group_path_count 3 > $reports/lk_route_setup_${corner}.txt
  report_checks -path_delay min -scenes $corner -group_path_count 3 > $reports/lk_route_hold_${corner}.txt
}
close $summary
EOF

# Run the stock flow serially. A make that calls this script passes its job server in MAKEFLAGS, and the
# flow's steps then race for the files that one step leaves to the next.
flow=(env -u MAKEFLAGS -u MFLAGS make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$repo/syn/config.mk"
  WORK_HOME="$run"
  DESIGN_NAME="$top"
  DESIGN_NICKNAME="$name"
  LK_SOURCE_LIST="$run/sources.txt"
  LK_INCLUDE_DIRS="${incdirs[*]/#/$run/}"
  VERILOG_TOP_PARAMS="${top_params[*]}")
reports=$run/reports/asap7/$name/base
results=$run/results/asap7/$name/base

block_lefs=()
block_wc=()
block_bc=()
if [[ ${#blocks[@]} -eq 0 ]]; then
  echo "synth: yosys, log in $run/logs"
  "${flow[@]}" synth >flow_synth.log 2>&1 || {
    echo "synth: synthesis FAILED"
    tail -20 flow_synth.log
    exit 1
  }
else
  # Synthesize the top with the blocks as black boxes
  top_nick=${name}_top
  top_netlist=$run/results/asap7/$top_nick/base/1_2_yosys.v
  echo "synth: yosys on the top without ${blocks[*]}, log in $run/logs"
  "${flow[@]}" DESIGN_NICKNAME="$top_nick" SYNTH_BLACKBOXES="${blocks[*]}" "$top_netlist" \
    >flow_synth_top.log 2>&1 || {
    echo "synth: synthesis of the top FAILED"
    tail -20 flow_synth_top.log
    exit 1
  }

  # Take each block's parameters from its first instance
  "$repo/syn/netlist.py" instances "$top_netlist" "${blocks[@]}" >block_instances.txt
  cat block_instances.txt

  # Check that every source file of an earlier block run is unchanged here
  same_sources() {
    local file
    [[ -s $1/sources.txt ]] || return 1
    while read -r file; do
      cmp -s "$file" "$run/${file#"$1"/}" || return 1
    done <"$1/sources.txt"
  }

  # Run each block used here as its own unit, SYN_JOBS at a time, or reuse a run made from the same sources
  : >block_runs.txt
  pids=()
  names=()
  while read -r block count block_params; do
    read -ra block_args <<<"$block_params"
    block_run=$block
    for param in "${block_args[@]}"; do
      block_run+="_${param//[^A-Za-z0-9]/}"
    done
    block_run+=$suffix
    block_results=$work/$block_run/results/asap7/$block_run/base
    if [[ -s $block_results/${block}_WC.lib && -s $block_results/$block.lef ]] &&
      same_sources "$work/$block_run"; then
      echo "synth: block $block reused from $work/$block_run"
    else
      while [[ $(jobs -rp | wc -l) -ge ${SYN_JOBS:-1} ]]; do
        wait -n || true
      done
      echo "synth: block $block ${block_args[*]} for $count instances, log in $run/block_$block.log"
      SYN_RTL="$run/rtl" SYN_ABSTRACT=1 SYN_STOP=floorplan "$repo/syn/synth.sh" "$block" \
        "${block_args[@]}" </dev/null >"$run/block_$block.log" 2>&1 &
      pids+=($!)
      names+=("$block")
    fi
    echo "$block $count $work/$block_run" >>block_runs.txt
    block_lefs+=("$block_results/$block.lef")
    block_wc+=("$block_results/${block}_WC.lib")
    block_bc+=("$block_results/${block}_BC.lib")
  done <block_instances.txt

  # Wait for every block
  failed=0
  for index in "${!pids[@]}"; do
    if wait "${pids[$index]}"; then
      echo "synth: block ${names[$index]} done"
    else
      echo "synth: block ${names[$index]} FAILED"
      tail -20 "$run/block_${names[$index]}.log"
      failed=1
    fi
  done
  [[ $failed == 0 ]] || exit 1

  # Drop the parameters from the block instances, which the timer's netlist reader refuses
  "$repo/syn/netlist.py" strip "$top_netlist" "${blocks[@]}" >top_netlist.v
  echo "synth: reading the top netlist with block models"
  "${flow[@]}" SYNTH_NETLIST_FILES="$run/top_netlist.v" LK_BLOCK_LEFS="${block_lefs[*]}" \
    LK_WC_MODELS="${block_wc[*]}" LK_BC_MODELS="${block_bc[*]}" synth >flow_synth.log 2>&1 || {
    echo "synth: reading the top netlist FAILED"
    tail -20 flow_synth.log
    exit 1
  }

  # Stand in for the Yosys checkpoint and date the results in order, so that later steps do not
  # synthesize again
  touch "$results/1_1_yosys_canonicalize.rtlil"
  touch "$results/1_2_yosys.v" "$results/1_2_yosys.sdc"
  touch "$results/1_synth.odb" "$results/1_synth.sdc"
  mkdir -p "$reports"
  cp "$run/reports/asap7/$top_nick/base/synth_stat.txt" "$reports/synth_stat.txt"
  cp block_runs.txt "$reports/block_runs.txt"
fi
flow+=(LK_BLOCK_LEFS="${block_lefs[*]}" LK_WC_MODELS="${block_wc[*]}" LK_BC_MODELS="${block_bc[*]}")

if [[ $stop == route ]]; then
  echo "synth: layout on ${NUM_CORES:-all} cores, log in $run/flow_route.log"
  start=$SECONDS
  "${flow[@]}" route >flow_route.log 2>&1 || {
    echo "synth: layout FAILED after $(((SECONDS - start) / 60)) minutes"
    tail -20 flow_route.log
    exit 1
  }
  echo "synth: routed in $(((SECONDS - start) / 60)) minutes"

  echo "synth: extraction and timing of the routed unit"
  "${flow[@]}" run RUN_SCRIPT="$run/pnr.tcl" RUN_LOG_NAME_STEM=lk_pnr >flow_pnr.log 2>&1 || {
    echo "synth: layout report FAILED"
    tail -20 flow_pnr.log
    exit 1
  }
  "$repo/syn/pnr_report.py" "$run"
  echo "synth: $name done"
  exit 0
fi

if [[ $stop == floorplan ]]; then
  echo "synth: floorplan"
  "${flow[@]}" SKIP_REPORT_METRICS=1 2_1_floorplan >flow_floorplan.log 2>&1 || {
    echo "synth: floorplan FAILED"
    tail -20 flow_floorplan.log
    exit 1
  }
  stage=2_1_floorplan
else
  stage=1_synth
fi

echo "synth: timing of $stage at both corners"
LK_TIMING_DB=$stage LK_FOCUS="${SYN_FOCUS:-}" LK_PATHS="${SYN_PATHS:-3}" \
  "${flow[@]}" run RUN_SCRIPT="$run/timing.tcl" RUN_LOG_NAME_STEM=lk_timing >flow_timing.log 2>&1 || {
  echo "synth: timing FAILED"
  tail -20 flow_timing.log
  exit 1
}

# Write the block's timing models and abstract for the level above
if [[ ${SYN_ABSTRACT:-0} == 1 ]]; then
  echo "synth: timing models and abstract of $top"
  LK_TIMING_DB=$stage "${flow[@]}" run RUN_SCRIPT="$run/abstract.tcl" RUN_LOG_NAME_STEM=lk_abstract \
    >flow_abstract.log 2>&1 || {
    echo "synth: abstract FAILED"
    tail -20 flow_abstract.log
    exit 1
  }
  for model in "$results/${top}_WC.lib" "$results/${top}_BC.lib" "$results/$top.lef"; do
    [[ -s $model ]] || { echo "synth: missing $model"; exit 1; }
  done
fi

# Every report must be there
for report in "$reports/synth_stat.txt" "$reports/lk_timing.txt" \
  "$reports/lk_paths_WC.json" "$reports/lk_paths_BC.json" "$results/$stage.odb"; do
  [[ -s $report ]] || { echo "synth: missing $report"; exit 1; }
done

"$repo/syn/report.py" "$reports"
echo "synth: $name done"
