# Figurehead-FIB timing constraints, ASAP7 units (ps)

# Clock, 360 MHz
set clk_period 2778
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] == 0} {
  error "constraints.sdc: the top has no clk port"
}
create_clock -name clk -period $clk_period $clock_port

# Port budgets
#
# Every port is assumed to meet a register of the neighbouring block in the same clock, with
# only a short wire between. The neighbour's clock-to-output and wire take at most 30 percent of
# the cycle (833 ps) before our inputs and after our outputs, which leaves the block 70 percent
# for its own first or last stage. The minimum delays model the same neighbour at its fastest:
# its register launches no earlier than 5 percent of the cycle (139 ps) after the edge, and its
# capture register assumes the same of us, so our outputs must not change before 5 percent of the
# cycle after the edge (a minimum output delay of minus 139 ps).
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set hold_min [expr {-0.05 * $clk_period}]

# Every port but the clock meets the neighbour's registers, reset (rst_n) included
set inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ne "clk"} {
    lappend inputs $port
  }
}
set outputs [all_outputs]

# Input delays
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs

# Output delays
set_output_delay -max $io_max -clock clk $outputs
set_output_delay -min $hold_min -clock clk $outputs

# Port loads and drives
set_load 10.0 $outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# Refuse a port that neither list above covers
set covered {}
foreach port [concat $inputs $outputs] {
  lappend covered [get_name $port]
}
foreach port [get_ports *] {
  set name [get_name $port]
  if {$name ne "clk" && [lsearch -exact $covered $name] < 0} {
    error "constraints.sdc: port $name has no input or output delay"
  }
}
