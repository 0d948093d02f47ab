#!/usr/bin/env bash
# Layout sign-off figures of the reduced-size build
set -euo pipefail
work=$1
nickname=${2:-fhd_reduced}
results=$work/results/asap7/$nickname/base
reports=$work/reports/asap7/$nickname/base
logs=$work/logs/asap7/$nickname/base
report=$work/pnr_report.txt
root=$(cd "$(dirname "$0")/.." && pwd)
failed=0

fail() {
  echo "pnr: $*"
  failed=1
}

# Check the flow's outputs
for file in "$results/6_final.odb" "$results/6_final.sdc" "$results/6_final.spef" \
  "$reports/5_route_drc.rpt" "$logs/5_2_route.log" "$reports/6_finish.rpt"; do
  [ -f "$file" ] || { echo "pnr: missing $file"; exit 1; }
done

# Count router DRC violations
echo "pnr: reading $reports/5_route_drc.rpt"
drc=$(grep -c 'violation type' "$reports/5_route_drc.rpt" || true)
last_iteration=$(grep -E 'Number of violations = [0-9]+' "$logs/5_2_route.log" | tail -n 1 |
  sed -E 's/.*Number of violations = ([0-9]+).*/\1/')
[ -n "$last_iteration" ] || fail "no violation count in 5_2_route.log"
[ "$drc" = "${last_iteration:-x}" ] || fail "DRC report lists $drc, router log $last_iteration"

# Time both corners and count unrouted nets on the final database
lib_files() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" FHD_ROOT="$root" \
    FHD_REDUCED=1 WORK_HOME="$work" "print-$1" | sed -n "s/^$1: //p"
}
wc_libs=$(lib_files WC_LIB_FILES)
bc_libs=$(lib_files BC_LIB_FILES)
[ -n "$wc_libs" ] && [ -n "$bc_libs" ] || { echo "pnr: no Liberty files for the corners"; exit 1; }

# Time one corner on the final database: worst slacks, the clock arrival at the tiles and at the
# flip-flops, and the routing and size figures
sta_script() {
  local corner=$1 libs=$2
  cat <<TCL
read_db $results/6_final.odb
foreach lib {$libs} { read_liberty \$lib }
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
foreach check {max min} {
  puts "slack $corner \$check [format %.3f [expr {[sta::worst_slack_cmd \$check] * 1e12}]]"
}

# Clock arrival at the register clock pins, tiles apart from flip-flops
set arrivals [dict create tile {} flop {} port {}]
set cell_arrival [dict create]
foreach pin [all_registers -clock_pins] {
  set cell [get_cells -of_objects \$pin]
  set master [get_property \$cell ref_name]
  set group [expr {[string match fakeram* \$master] ? "tile" : "flop"}]
  set arrival [get_property \$pin arrival_max_rise]
  dict lappend arrivals \$group \$arrival
  dict set cell_arrival [get_full_name \$cell] \$arrival
}

# The same at the registers that meet a port, where the top level balances the units. rst_n meets
# every register, so it is left out here.
set port_cells [dict create]
foreach port [all_inputs] {
  if {[get_name \$port] in {clk rst_n}} {
    continue
  }
  foreach cell [get_fanout -from \$port -endpoints_only -only_cells -flat] {
    dict set port_cells [get_full_name \$cell] 1
  }
}
foreach port [all_outputs] {
  foreach cell [get_fanin -to \$port -startpoints_only -only_cells -flat] {
    dict set port_cells [get_full_name \$cell] 1
  }
}
foreach name [dict keys \$port_cells] {
  if {[dict exists \$cell_arrival \$name]} {
    dict lappend arrivals port [dict get \$cell_arrival \$name]
  }
}
dict for {group values} \$arrivals {
  if {[llength \$values] == 0} {
    puts "latency $corner \$group none"
    continue
  }
  set sum 0.0
  foreach value \$values {
    set sum [expr {\$sum + \$value}]
  }
  set sorted [lsort -real \$values]
  puts [format "latency $corner %s %d %.1f %.1f %.1f" \$group [llength \$values] [lindex \$sorted 0] \
    [expr {\$sum / [llength \$values]}] [lindex \$sorted end]]
}
report_clock_skew -digits 1

set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [\$block getNets] {
  if {[\$net getSigType] ne "SIGNAL" || [llength [\$net getITerms]] + [llength [\$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[\$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "nets \$signal_nets"
puts "unrouted \$unrouted"
puts "cells [llength [\$block getInsts]]"
report_design_area
set die [\$block getDieArea]
set microns [expr {double([\$block getDbUnitsPerMicron])}]
puts "die [format %.1f [expr {[\$die dx] / \$microns}]] [format %.1f [expr {[\$die dy] / \$microns}]]"
TCL
}

# Run each corner alone, so that every arrival and slack belongs to that corner
declare -A value spread
for corner in WC BC; do
  libs=$wc_libs
  [ "$corner" = BC ] && libs=$bc_libs
  sta_script "$corner" "$libs" > "$work/pnr_sta_$corner.tcl"
  echo "pnr: timing 6_final.odb at $corner"
  openroad -no_splash -no_init -exit "$work/pnr_sta_$corner.tcl" > "$work/pnr_sta_$corner.log" 2>&1 ||
    { tail -20 "$work/pnr_sta_$corner.log"; exit 1; }

  # Parse every summary line
  while read -r line; do
    case "$line" in
      slack\ *\ m??\ *)
        set -- $line
        [[ $4 =~ ^-?[0-9]+\.[0-9]{3}$ ]] || fail "unparsed line: $line"
        value[$2_$3]=$4
        ;;
      latency\ *\ none)
        set -- $line
        value[latency_$2_$3]="none in this unit"
        ;;
      latency\ *)
        set -- $line
        [[ $# = 7 && $4 =~ ^[0-9]+$ && $5 =~ ^-?[0-9.]+$ && $6 =~ ^-?[0-9.]+$ && $7 =~ ^-?[0-9.]+$ ]] ||
          { fail "unparsed line: $line"; continue; }
        value[latency_$2_$3]="$5 to $7, mean $6 over $4 pins"
        [ "$3" = port ] && spread[$2]="$5 $6 $7"
        ;;
      nets\ * | unrouted\ * | cells\ *)
        set -- $line
        [[ $2 =~ ^[0-9]+$ ]] || fail "unparsed line: $line"
        value[$1]=$2
        ;;
      Design\ area\ *)
        [[ $line =~ ^Design\ area\ ([0-9.]+)\ um\^2\ ([0-9.]+)%\ utilization ]] ||
          fail "unparsed line: $line"
        value[area]=${BASH_REMATCH[1]:-}
        value[utilization]=${BASH_REMATCH[2]:-}
        ;;
      die\ *)
        set -- $line
        [[ $2 =~ ^[0-9]+\.[0-9]$ && $3 =~ ^[0-9]+\.[0-9]$ ]] || fail "unparsed line: $line"
        value[die]="$2 x $3"
        ;;
      *) ;;
    esac
  done < <(grep -E '^(slack|latency|nets|unrouted|cells|die|Design area) ' "$work/pnr_sta_$corner.log")
done
for key in WC_max WC_min BC_max BC_min nets unrouted cells area utilization die \
  latency_WC_tile latency_WC_flop latency_WC_port latency_BC_tile latency_BC_flop latency_BC_port; do
  [ -n "${value[$key]:-}" ] || fail "no $key figure in the timing logs"
done

# Sum stage runtimes and take the peak memory
runtime=0
peak=0
for log in "$logs"/[1-6]_*.log; do
  while read -r line; do
    [[ $line =~ Elapsed\ time:\ ([0-9:.]+)\[h:\]min:sec\..*Peak\ memory:\ ([0-9]+)KB ]] ||
      { fail "unparsed line in $(basename "$log"): $line"; continue; }
    seconds=$(awk -F: '{s = 0; for (i = 1; i <= NF; i++) s = s * 60 + $i; printf "%d", s}' \
      <<< "${BASH_REMATCH[1]}")
    runtime=$((runtime + seconds))
    ((BASH_REMATCH[2] > peak)) && peak=${BASH_REMATCH[2]}
  done < <(grep 'Elapsed time' "$log")
done

[ "$failed" = 0 ] || exit 1
commit=$(cat "$work/commit.txt" 2>/dev/null || echo "not recorded")
{
  echo "commit: $commit"
  echo "cells after layout: ${value[cells]}"
  echo "cell area (um^2): ${value[area]}, core utilization ${value[utilization]}%"
  echo "die (um): ${value[die]}"
  echo "signal nets: ${value[nets]}, unrouted: ${value[unrouted]}"
  echo "router DRC violations: $drc"
  echo "worst setup slack WC (ps): ${value[WC_max]}"
  echo "worst hold slack WC (ps): ${value[WC_min]}"
  echo "worst setup slack BC (ps): ${value[BC_max]}"
  echo "worst hold slack BC (ps): ${value[BC_min]}"
  echo "clock arrival at the tiles WC (ps): ${value[latency_WC_tile]}"
  echo "clock arrival at the flip-flops WC (ps): ${value[latency_WC_flop]}"
  echo "clock arrival at the registers that meet a port WC (ps): ${value[latency_WC_port]}"
  echo "clock arrival at the tiles BC (ps): ${value[latency_BC_tile]}"
  echo "clock arrival at the flip-flops BC (ps): ${value[latency_BC_flop]}"
  echo "clock arrival at the registers that meet a port BC (ps): ${value[latency_BC_port]}"
  echo "flow runtime (s): $runtime"
  echo "peak memory of a stage (MB): $((peak / 1024))"
} | tee "$report"

# Judge the layout
verdict=0
[ "${value[unrouted]}" = 0 ] || { echo "pnr: ${value[unrouted]} nets unrouted"; verdict=1; }
[ "$drc" = 0 ] || { echo "pnr: $drc router DRC violations"; verdict=1; }
for key in WC_max WC_min BC_max BC_min; do
  awk -v slack="${value[$key]}" 'BEGIN { exit !(slack < 0) }' &&
    { echo "pnr: negative slack at ${key/_/ }"; verdict=1; }
done

# Port registers within 40 ps of their mean clock arrival, the share of the inter-unit skew
# that syn/constraints.sdc leaves to each unit
for corner in WC BC; do
  [ -n "${spread[$corner]:-}" ] || { echo "pnr: no registers meet a port at $corner"; verdict=1; continue; }
  awk -v figures="${spread[$corner]}" 'BEGIN { split(figures, f, " "); exit !(f[2] - f[1] > 40 || f[3] - f[2] > 40) }' &&
    { echo "pnr: port registers spread more than 40 ps from their mean at $corner"; verdict=1; }
done
[ "$verdict" = 0 ] && echo "pnr: passed" || echo "pnr: failed"
exit $verdict
