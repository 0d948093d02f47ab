# Macro placement of the unit layouts

# Column plans
#
# A plan lists columns of macros from the left core edge. Each column gives the width of the
# standard-cell channel before it (um, or "right" to sit against the right core edge) and its
# macros from bottom to top, each as an orientation and a regular expression that names it. Every
# fakeram pin sits on M4 along the left edge of the tile, so a mirrored (MY or R180) column faces
# the unmirrored column after it across one channel. The two tiles that one read multiplexer
# selects between are placed on either side of that channel with their pins at the same height.
#
# The upper tile of each stack is flipped about the x axis (R180 or MX), because the clock,
# enable and address pins sit at the top of a 256x256 tile. Folded this way, the clock pins of
# the four tiles of one way lie within one channel width of each other, and one clock buffer
# drives them over a short wire. Unfolded, the clock wire ran up each 170 um column, and the
# clock reached the nine tiles between 398 and 661 ps at the slow corner.
#
# A number between two macros of a column is a gap (um) left below the next one. A 10.8 um
# band across the middle of a folded floorplan joins its channels, so clock buffers placed
# between the channels have rows to sit in rather than being pushed off the macros into one
# channel.
set plans [dict create]
dict set plans fhd_res_layout {
  {0 {{MY {g_way\[0\].*g_tile\[0\]\.g_column\[0\]}} 10.8 {R180 {g_way\[0\].*g_tile\[0\]\.g_column\[1\]}}}}
  {16.2 {{R0 {g_way\[0\].*g_tile\[1\]\.g_column\[0\]}} 10.8 {MX {g_way\[0\].*g_tile\[1\]\.g_column\[1\]}}}}
  {0 {{MY {g_way\[1\].*g_tile\[0\]\.g_column\[0\]}} 10.8 {R180 {g_way\[1\].*g_tile\[0\]\.g_column\[1\]}}}}
  {16.2 {{R0 {g_way\[1\].*g_tile\[1\]\.g_column\[0\]}} 10.8 {MX {g_way\[1\].*g_tile\[1\]\.g_column\[1\]}}}}
  {0 {{MY {u_result\.}}}}
}
dict set plans fhd_trie_head_layout {
  {0 {{MY {g_level\[0\]\..*g_tile\[0\]\.}} 10.8 {R180 {g_level\[1\]\..*g_tile\[0\]\.}}}}
  {16.2 {{R0 {g_level\[0\]\..*g_tile\[1\]\.}} 10.8 {MX {g_level\[1\]\..*g_tile\[1\]\.}}}}
  {0 {{MY {g_level\[2\]\..*g_tile\[0\]\.}} 10.8 {R180 {g_level\[3\]\..*g_tile\[0\]\.}}}}
  {16.2 {{R0 {g_level\[2\]\..*g_tile\[1\]\.}} 10.8 {MX {g_level\[3\]\..*g_tile\[1\]\.}}}}
  {0 {{MY {g_level\[4\]\..*g_tile\[0\]\.}} 10.8 {R180 {g_level\[5\]\..*g_tile\[0\]\.}}}}
  {16.2 {{R0 {g_level\[4\]\..*g_tile\[1\]\.}} 10.8 {MX {g_level\[5\]\..*g_tile\[1\]\.}}}}
}
dict set plans fhd_trie_tail_layout {
  {0 {{MY {g_level\[0\]\..*g_tile\[0\]\.}} 10.8 {R180 {g_level\[1\]\..*g_tile\[0\]\.}}}}
  {16.2 {{R0 {g_level\[0\]\..*g_tile\[1\]\.}} 10.8 {MX {g_level\[1\]\..*g_tile\[1\]\.}}}}
  {0 {{MY {g_level\[2\]\..*g_tile\[0\]\.}} 10.8 {R180 {g_level\[3\]\..*g_tile\[0\]\.}}}}
  {16.2 {{R0 {g_level\[2\]\..*g_tile\[1\]\.}} 10.8 {MX {g_level\[3\]\..*g_tile\[1\]\.}}}}
  {0 {{MY {g_level\[4\]\..*g_tile\[0\]\.}}}}
  {16.2 {{R0 {g_level\[4\]\..*g_tile\[1\]\.}}}}
}
dict set plans fhd_acl_lookup_layout {
  {0 {{MY {g_bank\[0\]\..*g_column\[0\]\.}} 10.8 {R180 {g_bank\[0\]\..*g_column\[1\]\.}}}}
  {16.2 {{R0 {g_bank\[1\]\..*g_column\[0\]\.}} 10.8 {MX {g_bank\[1\]\..*g_column\[1\]\.}}}}
  {0 {{MY {g_bank\[2\]\..*g_column\[0\]\.}} 10.8 {R180 {g_bank\[2\]\..*g_column\[1\]\.}}}}
  {16.2 {{R0 {g_bank\[3\]\..*g_column\[0\]\.}} 10.8 {MX {g_bank\[3\]\..*g_column\[1\]\.}}}}
}
dict set plans fhd_key_layout {
  {right {{R0 {u_root\.}}}}
}

set design $::env(DESIGN_NAME)
if {![dict exists $plans $design]} {
  error "fhd_macro_place.tcl: no macro plan for $design"
}

set block [ord::get_db_block]
set microns [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / $microns}]
set core_right [expr {[$core xMax] / $microns}]
set core_bottom [expr {[$core yMin] / $microns}]
set site [[lindex [$block getRows] 0] getSite]
set site_width [expr {[$site getWidth] / $microns}]

# Stack macros on a 2.16 um grid from the core bottom, the least common multiple of the row
# height (0.27 um) and the M4 pitch (0.048 um), so every macro pin lands on an M4 track.
set stack_grid 2.16

# Round up to a grid from an origin
proc snap_up {value origin step} {
  return [expr {$origin + ceil(($value - $origin) / $step - 1e-6) * $step}]
}

# Collect the macros by name without escapes
set macros [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set macros [string map {\\ {}} [$inst getName]] $inst
  }
}

# Place each column
set x $core_left
set placed 0
foreach column [dict get $plans $design] {
  lassign $column gap entries

  # Find the macros of the column
  set members {}
  set orientations {}
  set gaps {}
  set gap_before 0.0
  set width 0.0
  foreach entry $entries {
    if {[string is double -strict $entry]} {
      set gap_before $entry
      continue
    }
    lassign $entry orientation pattern
    set matches {}
    dict for {name inst} $macros {
      if {[regexp -- $pattern $name]} {
        lappend matches $inst
      }
    }
    if {[llength $matches] != 1} {
      error "fhd_macro_place.tcl: $pattern names [llength $matches] macros in $design, not one"
    }
    set inst [lindex $matches 0]
    lappend members $inst
    lappend orientations $orientation
    lappend gaps $gap_before
    set gap_before 0.0
    set width [expr {max($width, [[$inst getMaster] getWidth] / $microns)}]
  }

  # Set the column edge
  if {$gap eq "right"} {
    set x [expr {floor(($core_right - $width - $core_left) / $site_width) * $site_width + $core_left}]
  } else {
    set x [snap_up [expr {$x + $gap}] $core_left $site_width]
  }

  # Stack from the core bottom
  set y $core_bottom
  foreach inst $members orientation $orientations stack_gap $gaps {
    set y [snap_up [expr {$y + $stack_gap}] $core_bottom $stack_grid]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    set y [snap_up [expr {$y + [[$inst getMaster] getHeight] / $microns}] $core_bottom $stack_grid]
    incr placed
  }
  set x [expr {$x + $width}]
}

# Check that every macro has a place inside the core
if {$placed != [dict size $macros]} {
  error "fhd_macro_place.tcl: the plan of $design places $placed of [dict size $macros] macros"
}
dict for {name inst} $macros {
  set box [$inst getBBox]
  if {[$box xMax] > [$core xMax] || [$box yMax] > [$core yMax]} {
    error "fhd_macro_place.tcl: $name reaches outside the core"
  }
}
puts "fhd_macro_place.tcl: placed $placed macros of $design"
