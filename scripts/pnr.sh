#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ASAP7 place and route with sign-off checks
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

root=$(pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow directory}
variant=default
cores=${JOBS:-$(nproc)}
cores=$((cores > 4 ? 4 : cores))
export TMPDIR=/tmp

block=
run_flow=1
for arg in "$@"; do
  case $arg in
    --check-only) run_flow=0 ;;
    -*)
      echo "usage: $0 BLOCK [--check-only]" >&2
      exit 2
      ;;
    *) block=$arg ;;
  esac
done
value() { python3 scripts/block.py "${block:?usage: pnr.sh BLOCK [--check-only]}" "$@"; }

# flow settings and clock periods (ps) of the block
config=$(value pnr.config)
file_list=$(value pnr.file_list)
params=$(value pnr.params)
nickname=$(value pnr.nickname)
work=${PNR_WORK:-$root/$(value pnr.work)}
clocks=$(value pnr.clocks)
work=$(realpath -m "$work")

results=$work/results/asap7/$nickname/$variant
reports=$work/reports/asap7/$nickname/$variant
logs=$work/logs/asap7/$nickname/$variant
mkdir -p "$work"

# The flow runs serially, as in synth.sh, because its rules with two targets
# run their recipe once per target under -j. Its tools take NUM_CORES threads.
flow() {
  make -j1 -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/$config" \
    WORK_HOME="$work" \
    FLOW_VARIANT="$variant" \
    MLB_FILE_LIST="$root/$file_list" \
    VERILOG_TOP_PARAMS="$params" \
    NUM_CORES="$cores" \
    "$@"
}

# =============================================================================
# Flow, from synthesis to the final database
# =============================================================================
if ((run_flow)); then
  started=$SECONDS
  echo "pnr $block $variant (${params:-defaults}, $cores cores)"
  flow clean_all >"$work/flow.log" 2>&1
  if ! flow finish >>"$work/flow.log" 2>&1; then
    echo "flow stopped, see $work/flow.log and $logs" >&2
    exit 1
  fi
  echo "flow finished in $(((SECONDS - started) / 60)) min"
fi

for needed in "$results/3_place.odb" "$results/6_final.odb" "$results/6_final.sdc" \
  "$results/6_final.spef" "$reports/5_route_drc.rpt" "$logs/5_2_route.log"; do
  if [[ ! -f $needed ]]; then
    echo "missing $needed, the flow did not finish" >&2
    exit 1
  fi
done

# =============================================================================
# Sign-off script
# =============================================================================
signoff=$work/pnr_signoff.tcl
cat >"$signoff" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
if { $::env(PNR_STAGE) eq "place" } {
  load_design 3_place.odb 3_place.sdc
} else {
  load_design 6_final.odb 6_final.sdc
}
set_cmd_units -time ps
set block [ord::get_db_block]

# logic cells and their area
set physical [dict create]
foreach name [find_physical_only_masters] {
  dict set physical $name 1
}
set cells 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [dict exists $physical [$master getName]] } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] }]
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
puts "### cells $cells"
puts "### area [format %.1f [expr { $area / $dbu / $dbu }]]"
puts "### utilization [format %.1f [expr { 100.0 * $area / [$core dx] / [$core dy] }]]"
puts "### core [format %.2f [expr { double([$core dx]) / $dbu }]]\
  [format %.2f [expr { double([$core dy]) / $dbu }]]"
if { $::env(PNR_STAGE) eq "place" } {
  exit
}

# routed signal nets
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    puts "unrouted [$net getName]"
  } else {
    incr routed
  }
}
puts "### routed $routed"
puts "### unrouted $unrouted"

# extracted timing with propagated clocks
set clock_sources {}
foreach clock [all_clocks] {
  puts "### period_[get_name $clock] [format %.1f [get_property $clock period]]"
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
puts "### clock_sources $clock_sources"
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
foreach corner {WC BC} {
  puts "### setup_$corner [format %.1f [worst_slack -corner $corner -max]]"
  puts "### hold_$corner [format %.1f [worst_slack -corner $corner -min]]"
  puts "### tns_$corner [format %.1f [total_negative_slack -corner $corner -max]]"
  puts "### ths_$corner [format %.1f [total_negative_slack -corner $corner -min]]"
}
# Setup at flops and ports alone, because a boundary update latch that
# opens at the launching edge reports slack zero while it borrows time.
set flop_ends [concat [all_registers -edge_triggered -data_pins] [all_outputs]]
set latch_ends [all_registers -level_sensitive -data_pins]
foreach corner {WC BC} {
  set worst 1e30
  foreach path [find_timing_paths -corner $corner -path_delay max -to $flop_ends \
    -group_path_count 1] {
    set worst [expr { min($worst, [get_property $path slack]) }]
  }
  puts "### setup_flops_$corner [format %.1f $worst]"
  puts "### borrow_begin $corner"
  if { [llength $latch_ends] > 0 } {
    report_checks -corner $corner -path_delay max -to $latch_ends -group_path_count 1 -digits 1
  }
  puts "### borrow_end $corner"
}
puts "### unconstrained_begin"
check_setup -verbose -unconstrained_endpoints
puts "### unconstrained_end"

report_checks -corner WC -path_delay max -group_path_count 1 -digits 1
report_checks -corner BC -path_delay min -group_path_count 1 -digits 1

# electrical limits, the worst pin and then every violator of each
foreach corner {WC BC} {
  puts "### electrical_begin $corner"
  report_check_types -corner $corner -max_slew -max_capacitance -max_fanout
  puts "### electrical_end $corner"
  puts "### violators_begin $corner"
  report_check_types -corner $corner -max_slew -max_capacitance -max_fanout -violators \
    -max_count 1000000
  puts "### violators_end $corner"
}
EOF

stage_report() {
  local stage=$1
  PNR_STAGE=$stage flow RUN_SCRIPT="$signoff" RUN_LOG_NAME_STEM="pnr_signoff_$stage" run \
    >"$work/signoff_$stage.log" 2>&1 || {
    echo "sign-off script failed at $stage, see $work/signoff_$stage.log" >&2
    exit 1
  }
}
stage_report place
stage_report final

# =============================================================================
# Checks and table
# =============================================================================
python3 - "$work" "$reports/5_route_drc.rpt" "$logs/5_2_route.log" $clocks <<'EOF'
import re
import sys
from pathlib import Path

work, drc_report, route_log = (Path(p) for p in sys.argv[1:4])
periods = [(name, float(period)) for name, _, period in (c.partition(":") for c in sys.argv[4:])]


def values(path):
    found = {}
    for line in path.read_text().splitlines():
        if line.startswith("### "):
            key, _, value = line[4:].partition(" ")
            found[key] = value.strip()
    return found


place = values(work / "signoff_place.log")
final = values(work / "signoff_final.log")
text = (work / "signoff_final.log").read_text()
LIMIT_HEADERS = {"slew": "max slew", "capacitance": "max capacitance", "fanout": "max fanout"}
LIMIT_ROW = re.compile(r"^(\S+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)?\s*\((MET|VIOLATED)\)$")


def section(begin, end):
    if begin not in text or end not in text:
        return None
    return text.split(begin, 1)[1].split(end, 1)[0]


def limit_rows(report, header):
    """Rows of one check table (pin, limit, value, state), or None if a row does not parse."""
    lines = report.splitlines()
    rows = []
    for index, line in enumerate(lines):
        if line.strip() != header:
            continue
        body = lines[index + 1:]
        while body and not body[0].strip():
            body = body[1:]
        if len(body) < 2 or not body[0].startswith("Pin") or not set(body[1].strip()) <= {"-"}:
            return None
        for row in body[2:]:
            if not row.strip():
                break
            match = LIMIT_ROW.match(row.strip())
            if not match:
                return None
            rows.append((match.group(1), float(match.group(2)), float(match.group(3)), match.group(5)))
    return rows


def electrical(corner):
    """Worst row and violator count of each limit at one corner, None where a section is unparsed."""
    worst_block = section(f"### electrical_begin {corner}", f"### electrical_end {corner}")
    violator_block = section(f"### violators_begin {corner}", f"### violators_end {corner}")
    found = {}
    for check, header in LIMIT_HEADERS.items():
        if worst_block is None or violator_block is None:
            found[check] = None
            continue
        worst = limit_rows(worst_block, header)
        violators = limit_rows(violator_block, header)
        if worst is None or len(worst) != 1 or violators is None:
            found[check] = None
            continue
        count = sum(1 for row in violators if row[3] == "VIOLATED")
        if count != len(violators) or (worst[0][3] == "VIOLATED") != (count > 0):
            found[check] = None
            continue
        found[check] = (worst[0], count)
    return found

unconstrained = []
if "unconstrained_begin" in text:
    block = text.split("### unconstrained_begin", 1)[1].split("### unconstrained_end", 1)[0]
    unconstrained = sorted(set(re.findall(r"^  (\S+)$", block, re.M)) - set(final.get("clock_sources", "").split()))

violations = len(re.findall(r"^\s*violation type", drc_report.read_text(), re.M))
lengths = re.findall(r"Total wire length = ([\d.]+) um", route_log.read_text())
wire = float(lengths[-1]) if lengths else None

rows = []
failed = False


def check(item, value, limit, good):
    global failed
    failed |= not good
    rows.append((item, value, limit, "pass" if good else "FAIL"))


def number(key):
    if key not in final:
        return None
    return float(final[key])


routed, unrouted = int(final.get("routed", 0)), int(final.get("unrouted", -1))
check("signal nets routed", f"{routed}", "all", unrouted == 0 and routed > 0)
check("router DRC violations", f"{violations}", "0", violations == 0)
for corner in ("WC", "BC"):
    for kind, label in (("setup", "setup"), ("hold", "hold")):
        slack = number(f"{kind}_{corner}")
        check(f"worst {label} slack {corner} (ps)", "-" if slack is None else f"{slack:.1f}", ">= 0",
              slack is not None and slack >= 0)
for clock, period in periods:
    value = number(f"period_{clock}")
    check(f"{clock} period (ps)", "-" if value is None else f"{value:.0f}", f"{period:.0f}", value == period)
check("unconstrained endpoints", " ".join(unconstrained) or "none", "clock ports only", not unconstrained)
limits = {corner: electrical(corner) for corner in ("WC", "BC")}
for corner, found in limits.items():
    for check_name, result in found.items():
        label = f"max {check_name} violations {corner}"
        if result is None:
            check(label, "unparsed", "0", False)
        else:
            check(label, f"{result[1]}", "0", result[1] == 0)

info = [
    ("cells after placement", place.get("cells", "-")),
    ("cells after routing", final.get("cells", "-")),
    ("cell area after routing (um2)", final.get("area", "-")),
    ("utilization after placement (%)", place.get("utilization", "-")),
    ("utilization after routing (%)", final.get("utilization", "-")),
    ("core (um)", " x ".join(final.get("core", "- -").split())),
    ("wire length (um)", "-" if wire is None else f"{wire:.0f}"),
    ("TNS setup WC / BC (ps)", f"{final.get('tns_WC', '-')} / {final.get('tns_BC', '-')}"),
    ("TNS hold WC / BC (ps)", f"{final.get('ths_WC', '-')} / {final.get('ths_BC', '-')}"),
]
for corner in ("WC", "BC"):
    info.append((f"worst setup slack {corner}, flops and ports (ps)", final.get(f"setup_flops_{corner}", "-")))
    borrow = section(f"### borrow_begin {corner}", f"### borrow_end {corner}") or ""
    actual = re.search(r"actual time borrow\s+(-?[\d.]+)", borrow)
    most = re.search(r"max time borrow\s+(-?[\d.]+)", borrow)
    value = f"{actual.group(1)} of {most.group(1)}" if actual and most else "-"
    if borrow.strip():
        info.append((f"latch time borrow {corner} (ps)", value))
units = {"slew": "ps", "capacitance": "fF", "fanout": "pins"}
for corner, found in limits.items():
    for check_name, result in found.items():
        if result is not None:
            pin, limit, value, _ = result[0]
            info.append((f"worst {check_name} {corner} ({units[check_name]})", f"{value:g} of {limit:g}"))

width = max(len(r[0]) for r in rows + info)
print(f"{'Check':{width}}  {'Value':>12}  {'Limit':>13}  Result")
print(f"{'-' * width}  {'-' * 12}  {'-' * 13}  ------")
for item, value, limit, verdict in rows:
    print(f"{item:{width}}  {value:>12}  {limit:>13}  {verdict}")
print()
print(f"{'Figure':{width}}  {'Value':>12}")
print(f"{'-' * width}  {'-' * 12}")
for item, value in info:
    print(f"{item:{width}}  {value:>12}")
sys.exit(1 if failed else 0)
EOF
