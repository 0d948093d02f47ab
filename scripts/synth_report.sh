#!/usr/bin/env bash
# Report cell count, macro count and slow-corner slack of the synthesized netlist
set -euo pipefail
work=$1
base=$work/results/asap7/fhd/base
netlist=$base/1_synth.v
[ -f "$netlist" ] || netlist=$base/1_2_yosys.v
sdc=$base/1_synth.sdc
[ -f "$netlist" ] || { echo "synth: no netlist at $netlist"; exit 1; }
[ -f "$sdc" ] || sdc=syn/constraints.sdc
platform=$FLOW_HOME/platforms/asap7
report=$work/synth_report.txt

# Time the netlist at the slow corner with OpenSTA
cat > "$work/sta_wc.tcl" <<TCL
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib* $platform/lib/NLDM/fakeram7_2048x39.lib $platform/lib/NLDM/fakeram7_256x256.lib] {
  read_liberty \$lib
}
read_verilog $netlist
link_design fhd_top
read_sdc $sdc
report_checks -path_delay max -group_path_count 5 -format end
puts "worst setup slack (ps): [format %.0f [expr {[sta::worst_slack_cmd max] * 1e12}]]"
puts "total negative setup slack (ps): [format %.0f [expr {[sta::total_negative_slack_cmd max] * 1e12}]]"
TCL
echo "synth: timing the netlist at the slow corner"
sta -no_splash -exit "$work/sta_wc.tcl" > "$work/sta_wc.log" 2>&1 || { tail -20 "$work/sta_wc.log"; exit 1; }

stat=$work/reports/asap7/fhd/base/synth_stat.txt
cells=$(sed -n '/=== design hierarchy ===/,$p' "$stat" | awk '$3 == "fhd_top" {print $1; exit}')
macros=$(grep -cE '^ *fakeram7_' "$netlist" || true)
slack=$(grep 'worst setup slack' "$work/sta_wc.log" | awk '{print $NF}')
tns=$(grep 'total negative setup slack' "$work/sta_wc.log" | awk '{print $NF}')
[ -n "$cells" ] && [ -n "$slack" ] || { echo "synth: report incomplete"; exit 1; }
{
  echo "cells: $cells"
  echo "macros: $macros"
  echo "worst setup slack at the slow corner (ps): $slack"
  echo "total negative setup slack (ps): $tns"
} | tee "$report"
