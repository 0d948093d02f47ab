# Figurehead-FIB timing constraints, ASAP7 units (ps)

# Clock, 360 MHz
set clk_period 2778
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] == 0} {
  error "constraints.sdc: the top has no clk port"
}
create_clock -name clk -period $clk_period $clock_port

# Clock margins
#
# Each unit is laid out with a clock tree of its own, so a port path runs from a register on one
# tree to a register on another. Each side of a boundary charges unit_skew to its port delays, on
# the setup and the hold side, so the clock arrivals at the two registers of a port path may
# differ by up to twice unit_skew (100 ps) at either corner. make pnr checks that the registers
# that meet a port are clocked within 40 ps of the unit's mean clock arrival, which leaves the top
# level 20 ps to balance the units' means. Jitter is held back on every path for setup.
set unit_skew 50
set jitter 20
set_clock_uncertainty -setup $jitter [get_clocks clk]

# Port budgets
#
# A signal that crosses a unit boundary changes at a boundary time within the cycle, which both
# units use. The driving unit must have its output valid by then, and the receiving unit takes
# its input no earlier, so any path from a register in one unit through both units' logic to a
# register in the other is timed against one period, less the wire between the units, the skew
# and the jitter. This holds whether or not either side registers the port. The default boundary
# is mid-cycle. A signal that passes through a unit from an input to an output without a register
# needs an earlier boundary at that input and a later one at that output, so that the three
# pieces add up to one period. Those ports, and only those, are listed in boundary_times by
# design and port name patterns, as a fraction of the cycle, and a through path left at the
# default gets no time at all and fails timing. A signal keeps its name in the wrappers at both
# of its ends, so an entry for every design gives both ends the same boundary.
#
# Every delay is counted from the clock edge at the clock pin of our own register that captures
# the input or launches the output (its reference pin), not from the ideal clock, so the unit's
# own insertion delay cancels and only the skew between the two trees remains. Before clock tree
# synthesis the reference edge is the ideal clock.
#
# Through paths: rst_n gates the control unit's ready and valid outputs and the result valid,
# and a bank's update request and the sweep flag reach its acknowledge without a register.
set boundary_default 0.50
set boundary_times {
  * rst_n           0.30
  * slot_sweep      0.25
  * *_port_req*     0.35
  * *_port_ack*     0.65
}

# Wire between two units: 60 ps on each side of the boundary
set wire_half 60

# Earliest change at an input: the neighbour's register switches no sooner than 20 ps after its
# own clock edge, below the fastest ASAP7 flip-flop clock-to-output at the fast corner (about
# 29 ps), and that edge can come unit_skew before ours
set in_min [expr {20 - $unit_skew}]

# Earliest change allowed at an output: 20 ps after the neighbour's clock edge, which covers the
# ASAP7 flip-flop hold time at the slow corner (about 20 ps), and that edge can come unit_skew
# after ours. A negative minimum output delay means our output must stay stable that long.
set out_min [expr {-20 - $unit_skew}]

# Boundary time of one port of this design
if {[info exists ::env(DESIGN_NAME)]} {
  set design_name $::env(DESIGN_NAME)
} else {
  set design_name [current_design]
}
proc boundary_time {port} {
  global boundary_times boundary_default design_name clk_period
  set name [get_name $port]
  foreach {design pattern fraction} $boundary_times {
    if {[string match $design $design_name] && [string match $pattern $name]} {
      return [expr {$fraction * $clk_period}]
    }
  }
  return [expr {$boundary_default * $clk_period}]
}

# Clock pins of the registers, flip-flops before memory macros
set flop_clock {}
set macro_clock {}
foreach register [all_registers -edge_triggered -cells] {
  set name [get_full_name $register]
  set master [get_property $register ref_name]
  if {[string match DFF* $master]} {
    dict set flop_clock $name "$name/CLK"
  } elseif {[string match fakeram* $master]} {
    dict set macro_clock $name "$name/clk"
  }
}
if {[dict size $flop_clock] == 0} {
  error "constraints.sdc: the design has no flip-flop to serve as a reference pin"
}

# Registers whose outputs reach a port, a memory tile or another such register. The flow removes
# dead logic after this file is read, and a reference pin on a removed register crashed the
# timer at the first timing update (signal 11 in seedInputDelayArrival). Two kinds of dead
# register look loaded here: command bits of the ACL update unit's row store that only hold their
# own value through an enable loop, and trie address pipelines whose last gate drives nothing (its
# unloaded output counts as a path end). A register is marked dead while its own fanout is traced,
# which ends the search around loops. It can pass over a live register in a loop but never picks a
# dead one.
set register_live [dict create]
proc register_live {cell} {
  global register_live
  set name [get_full_name $cell]
  if {[dict exists $register_live $name]} {
    return [dict get $register_live $name]
  }
  dict set register_live $name 0
  set live 0
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    foreach end [get_fanout -from $pin -endpoints_only -flat] {
      if {[get_property $end is_port]} {
        set live 1
        break
      }
      if {[get_property $end direction] ne "input"} {
        continue
      }
      set owner [get_cells -of_objects $end]
      if {[get_full_name $owner] eq $name} {
        continue
      }
      if {![string match DFF* [get_property $owner ref_name]] || [register_live $owner]} {
        set live 1
        break
      }
    }
    if {$live} {
      break
    }
  }
  dict set register_live $name $live
  return $live
}

# Fallback reference: the first live flip-flop by name, for a port that meets no register
set fallback_pin {}
foreach pin [lsort [dict values $flop_clock]] {
  if {[register_live [get_cells -of_objects [get_pins $pin]]]} {
    set fallback_pin $pin
    break
  }
}
if {$fallback_pin eq {}} {
  error "constraints.sdc: the design has no live flip-flop to serve as a reference pin"
}

# Pick the reference pin of one port from the registers at the far end of its paths. A
# flip-flop is preferred, because the register of the neighbouring unit is a flip-flop too.
proc reference_pin {cells flop_clock macro_clock} {
  set flops [dict create]
  set macros {}
  foreach cell $cells {
    set name [get_full_name $cell]
    if {[dict exists $flop_clock $name]} {
      dict set flops [dict get $flop_clock $name] $cell
    } elseif {[dict exists $macro_clock $name]} {
      lappend macros [dict get $macro_clock $name]
    }
  }
  foreach pin [lsort [dict keys $flops]] {
    if {[register_live [dict get $flops $pin]]} {
      return $pin
    }
  }
  if {[llength $macros] > 0} {
    return [lindex [lsort $macros] 0]
  }
  return {}
}

# Every port but the clock meets the neighbour's registers, reset (rst_n) included
set inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ne "clk"} {
    lappend inputs $port
  }
}
set outputs [all_outputs]

# Input delays from the capturing register
set fallback_ports 0
foreach port $inputs {
  set cells [get_fanout -from $port -endpoints_only -only_cells -flat]
  set pin [reference_pin $cells $flop_clock $macro_clock]
  if {$pin eq {}} {
    set pin $fallback_pin
    incr fallback_ports
  }
  set reference [get_pins $pin]
  set input_max [expr {[boundary_time $port] + $wire_half + $unit_skew}]
  set_input_delay -max $input_max -clock clk -reference_pin $reference $port
  set_input_delay -min $in_min -clock clk -reference_pin $reference $port
}

# Output delays from the launching register
foreach port $outputs {
  set cells [get_fanin -to $port -startpoints_only -only_cells -flat]
  set pin [reference_pin $cells $flop_clock $macro_clock]
  if {$pin eq {}} {
    set pin $fallback_pin
    incr fallback_ports
  }
  set reference [get_pins $pin]
  set output_max [expr {$clk_period - [boundary_time $port] + $wire_half + $unit_skew}]
  set_output_delay -max $output_max -clock clk -reference_pin $reference $port
  set_output_delay -min $out_min -clock clk -reference_pin $reference $port
}
puts "constraints.sdc: [expr {[llength $inputs] + [llength $outputs]}] ports timed from their own\
  registers, $fallback_ports of them from the fallback pin $fallback_pin"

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
