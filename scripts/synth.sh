#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis, post-synthesis timing and area tables
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

root=$(pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow directory}
block=${1:?usage: synth.sh BLOCK}
export TMPDIR=/tmp
value() { python3 scripts/block.py "$block" "$@"; }

config=$(value synth.config)
work=${SYNTH_WORK:-$root/$(value synth.work)}
timing=$(value synth.timing)
paths=$(value synth.paths)
mapfile -t variants < <(value synth.variants name file_list hierarchical params)
if [[ ${#variants[@]} -eq 0 ]]; then
  echo "no synthesis variants for $block" >&2
  exit 1
fi

mkdir -p "$work"

# The flow runs serially, because under -j its rules with two targets run
# their recipe once per target, and two Yosys runs then share one folder.
# Its tools take their threads from NUM_CORES.
flow() {
  local variant=$1
  shift
  make -j1 -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/$config" \
    WORK_HOME="$work" \
    FLOW_VARIANT="$variant" \
    "$@"
}

# =============================================================================
# Post-synthesis timing script
# =============================================================================
sta_script=$work/post_synth_sta.tcl
cat > "$sta_script" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set_cmd_units -time ps

puts "### worst per group"
report_checks -corner WC -path_delay max -group_path_count 1 \
  -fields {fanout} -digits 1

puts "### worst register to register"
report_checks -corner WC -path_delay max -group_path_count 1 \
  -from [all_registers] -to [all_registers] -fields {fanout} -digits 1

puts "### endpoints"
report_checks -corner WC -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -format end -digits 1

puts "### hold"
report_checks -corner BC -path_delay min -group_path_count 1 \
  -format end -digits 1

puts "### summary"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1

puts "### setup check"
check_setup -verbose

puts "### clock sources"
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    puts "  [get_full_name $source]"
  }
}

puts "### clock periods"
foreach clock [all_clocks] {
  puts "  [get_name $clock] [get_property $clock period]"
}

# A path between two clocks is reported only where the constraints time it,
# as with a maximum delay.
puts "### clock crossings"
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    if {$launch ne $capture} {
      report_checks -corner WC -path_delay max -from $launch -to $capture \
        -group_path_count 1000 -endpoint_path_count 1 -digits 1
    }
  }
}
EOF

# A block that times its hierarchical builds also lists the units on each
# path, from the cell names, and the failing paths in full.
if [[ $paths == 1 ]]; then
  cat >>"$sta_script" <<'EOF'

puts "### worst input to register"
report_checks -corner WC -path_delay max -group_path_count 1 \
  -from [all_inputs] -to [all_registers -data_pins] -fields {net fanout} -digits 1

puts "### worst register to output"
report_checks -corner WC -path_delay max -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_outputs] -fields {net fanout} -digits 1

puts "### worst input to output"
report_checks -corner WC -path_delay max -group_path_count 1 \
  -from [all_inputs] -to [all_outputs] -fields {net fanout} -digits 1

puts "### failing endpoints"
puts [llength [find_timing_paths -corner WC -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]]

puts "### failing paths"
report_checks -corner WC -path_delay max -slack_max 0 -group_path_count 20 \
  -endpoint_path_count 1 -fields {net fanout} -digits 1
EOF
fi

# =============================================================================
# Synthesis and timing, one build at a time
# =============================================================================
for entry in "${variants[@]}"; do
  IFS='|' read -r variant file_list hierarchical params <<<"$entry"
  log=$work/$variant.log
  echo "synth $variant (${params:-defaults})"

  flow "$variant" clean_synth >"$log" 2>&1
  if ! flow "$variant" \
    MLB_FILE_LIST="$root/$file_list" \
    SYNTH_HIERARCHICAL="$hierarchical" \
    VERILOG_TOP_PARAMS="$params" \
    synth >>"$log" 2>&1; then
    echo "synthesis of $variant failed, see $log" >&2
    exit 1
  fi

  if [[ $variant == flat_* || $timing == all ]]; then
    if ! flow "$variant" \
      MLB_FILE_LIST="$root/$file_list" \
      RUN_SCRIPT="$sta_script" \
      RUN_LOG_NAME_STEM=post_synth_sta \
      run >"$work/$variant.sta.log" 2>&1; then
      echo "timing of $variant failed, see $work/$variant.sta.log" >&2
      exit 1
    fi
  fi
done

# =============================================================================
# Tables
# =============================================================================
python3 scripts/synth_report.py --block "$block" --work "$work" | tee "$work/synth_report.txt"
