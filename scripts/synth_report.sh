#!/usr/bin/env bash
# Cells, macros and slow-corner slack of the synthesized netlist
set -euo pipefail
work=$1
nickname=${2:-fhd}
judge=${3:-}
base=$work/results/asap7/$nickname/base
stat=$work/reports/asap7/$nickname/base/synth_stat.txt
netlist=$base/1_2_yosys.v
sdc=$base/1_synth.sdc
platform=$FLOW_HOME/platforms/asap7
report=$work/synth_report.txt

for file in "$netlist" "$sdc" "$stat"; do
  [ -f "$file" ] || { echo "synth: missing $file"; exit 1; }
done

# Take the top from the first row of the design hierarchy
top=$(sed -n '/=== design hierarchy ===/,$p' "$stat" | awk '/^ +[0-9]+ / {print $3; exit}')
[ -n "$top" ] || { echo "synth: no design hierarchy in $stat"; exit 1; }

# Time the netlist at the slow corner with OpenSTA
cat > "$work/sta_wc.tcl" <<TCL
foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* \
    $platform/lib/NLDM/fakeram7_2048x39.lib $platform/lib/NLDM/fakeram7_256x256.lib \
    $platform/lib/NLDM/fakeregfile_32x46.lib] {
  read_liberty \$lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# Leave out paths from rst_n, whose net reaches every register unbuffered before placement
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -fields {fanout cap slew} -digits 1
puts "worst setup slack (ps): [format %.0f [expr {[sta::worst_slack_cmd max] * 1e12}]]"
puts "total negative setup slack (ps): [format %.0f [expr {[sta::total_negative_slack_cmd max] * 1e12}]]"
TCL
echo "synth: timing the netlist at the slow corner, data pins only"
sta -no_splash -exit "$work/sta_wc.tcl" > "$work/sta_wc.log" 2>&1 || { tail -20 "$work/sta_wc.log"; exit 1; }

# Read the hierarchy. The top's row counts every cell, and each other row counts a kept module's
# cells without its kept submodules.
hierarchy=$work/synth_hierarchy.txt
sed -n '/=== design hierarchy ===/,$p' "$stat" | awk 'rows && /^$/ {exit} /^ +[0-9]+ / {rows = 1; print}' \
  > "$hierarchy"
[ -s "$hierarchy" ] || { echo "synth: no design hierarchy in $stat"; exit 1; }
while read -r line; do
  [[ $line =~ ^[0-9]+\ +[-0-9.E+]+\ +[^\ ]+$ ]] || { echo "synth: unparsed line: $line"; exit 1; }
done < "$hierarchy"

cells=$(awk 'NR == 1 {print $1}' "$hierarchy")
macros=$(grep -cE '^ *(fakeram7_|fakeregfile_)' "$netlist" || true)
slack=$(grep 'worst setup slack' "$work/sta_wc.log" | awk '{print $NF}')
tns=$(grep 'total negative setup slack' "$work/sta_wc.log" | awk '{print $NF}')
[ -n "$cells" ] && [ -n "$slack" ] && [ -n "$tns" ] || { echo "synth: report incomplete"; exit 1; }

# Sum each unit of fhd_top and the stash
units=$(awk 'NR > 1 {
    path = $3; sub(/^[^$]*\$/, "", path); split(path, part, ".");
    total[part[2]] += $1
  }
  END {for (unit in total) printf "%d %s\n", total[unit], unit}' "$hierarchy" | sort -rn)
stash=$(awk -v top="$top" 'index($3, "$" top ".u_acl.u_stash") {sum += $1} END {print sum + 0}' "$hierarchy")
largest=$(awk 'NR > 1 {print $1, $3}' "$hierarchy" | sort -rn | awk 'NR <= 10')

{
  echo "cells: $cells"
  echo "macros: $macros ($(grep -cE '^ *fakeram7_2048x39 ' "$netlist" || true) fakeram7_2048x39," \
    "$(grep -cE '^ *fakeram7_256x256 ' "$netlist" || true) fakeram7_256x256," \
    "$(grep -cE '^ *fakeregfile_32x46 ' "$netlist" || true) fakeregfile_32x46)"
  echo "stash cells (u_acl.u_stash): $stash"
  echo "worst setup slack at the slow corner, data pins (ps): $slack"
  echo "total negative setup slack (ps): $tns"
  echo "ten largest kept modules, cells without their kept submodules:"
  echo "$largest" | sed 's/^/  /'
  echo "cells per unit of $top, with submodules:"
  echo "$units" | sed 's/^/  /'
} | tee "$report"

# Fail a negative setup slack when asked to judge
if [ "$judge" = --judge ]; then
  if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
    echo "synth: FAILED, negative setup slack at the slow corner"
    exit 1
  fi
  echo "synth: passed"
fi
