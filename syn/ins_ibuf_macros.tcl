# Macro placement of ins_ibuf

# Every macro has all its pins on M4 along one long edge, on the left in R0 and on the
# right in MY. The cell banks stand in two columns at the sides of the core with their pins
# towards the middle. The small tables stand in rows across the middle part, in pairs
# whose pin edges face each other across a channel, so that no pin edge faces the back of
# another macro. MACRO_ROWS_HALO_X keeps the channels and the strip along the bank pins
# free of rows.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# Grids
# A macro's y stays on 2.16 um, where rows (0.27 um) and M4 tracks (0.048 um) meet, so
# that every pin lies on an M4 track. Its x stays on the 0.054 um site grid.
set site_w 0.054
set y_step 2.16
set m5_pitch 0.048
set m5_offset 0.012
set pin_track_gap 0.012
set back_gap 1.08

# Channel widths
# A channel between two small macros takes the pins of both (up to 608) upwards and
# downwards, on M3, M5 and M7 between the M5 straps. Small macros stay further from the
# bank pins, which fan out over the middle part.
set edge_channel 18.0
set middle_channel 12.0
set bank_clearance 12.0
set middle_clearance 12.0
set inner_gap 5.4

proc snap {value origin step} {
  expr {$origin + floor(($value - $origin) / $step + 1e-6) * $step}
}

# Move x right by whole sites until the nearest M5 track lies the given gap outside the
# pin edge. The pins are 24 nm long, and the wide supply rails and the obstruction start
# 24 nm to 76 nm inside them. A track over the pin or on its edge draws the router to
# vias whose landings come too near them, which left hundreds of violations per macro.
proc align_pins {x width orient} {
  global site_w m5_pitch m5_offset pin_track_gap
  for {set step 0} {$step < 8} {incr step} {
    set try [expr {$x + $step * $site_w}]
    if {$orient eq "R0"} {
      set gap [expr {$try - $m5_offset}]
    } else {
      set gap [expr {$m5_offset - $try - $width}]
    }
    set gap [expr {$gap - floor($gap / $m5_pitch) * $m5_pitch - $pin_track_gap}]
    if {abs($gap) < 0.0035 || abs($gap - $m5_pitch) < 0.0035} {
      return $try
    }
  }
  error "no site puts an M5 track [expr {$pin_track_gap * 1000}] nm outside the pins at x $x"
}

proc macro_width {name} {
  set inst [[ord::get_db_block] findInst $name]
  set master [$inst getMaster]
  expr {[$master getWidth] / double([[ord::get_db_block] getDbUnitsPerMicron])}
}

proc macro_height {name} {
  set inst [[ord::get_db_block] findInst $name]
  set master [$inst getMaster]
  expr {[$master getHeight] / double([[ord::get_db_block] getDbUnitsPerMicron])}
}

proc put_macro {name x y orient} {
  global site_w core_lx
  set width [macro_width $name]
  set x [align_pins [snap $x $core_lx $site_w] $width $orient]
  place_macro -macro_name $name -location [list $x $y] -orientation $orient -exact
  [[ord::get_db_block] findInst $name] setPlacementStatus FIRM
  return [expr {$x + $width}]
}

# Find macros by a glob on their names with the escapes taken out
proc macros_like {pattern} {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    set plain [string map {\\ {}} [$inst getName]]
    if {[[$inst getMaster] isBlock] && [string match $pattern $plain]} {
      lappend names [$inst getName]
    }
  }
  lsort -dictionary $names
}

# Stack a group of macros upwards from y
proc put_stack {names x y orient} {
  global y_step
  set right $x
  foreach name $names {
    set right [put_macro $name $x $y $orient]
    set y [expr {$y + ceil(([macro_height $name] + 0.1) / $y_step) * $y_step}]
  }
  return $right
}

proc stack_width {names} {
  macro_width [lindex $names 0]
}

# Lay a row of pairs centred between x_left and x_right, with the spare width spread over
# the gaps between pairs up to max_gap each. A pair is two stacks, the left one in MY and
# the right one in R0, so that their pins face each other across the channel.
proc put_row {pairs x_left x_right y max_gap channel} {
  global back_gap
  set used 0.0
  foreach pair $pairs {
    lassign $pair left right
    set used [expr {$used + [stack_width $left] + $channel + [stack_width $right]}]
  }
  set count [llength $pairs]
  set spare [expr {$x_right - $x_left - $used}]
  if {$spare < $count * $back_gap} {
    error "macro row at y $y needs [expr {$used + $count * $back_gap}] um, has [expr {$x_right - $x_left}]"
  }
  set gap [expr {min($spare / $count, $max_gap)}]
  set x [expr {($x_left + $x_right - $used - ($count - 1) * $gap) / 2}]
  foreach pair $pairs {
    lassign $pair left right
    set edge [put_stack $left $x $y MY]
    set edge [put_stack $right [expr {$edge + $channel}] $y R0]
    set x [expr {$edge + $gap}]
  }
}

# Cell banks
set banks [macros_like "u_cells.g_bank*"]
set bank_count [llength $banks]
set per_column [expr {($bank_count + 1) / 2}]
set bank_w [macro_width [lindex $banks 0]]
set bank_h [macro_height [lindex $banks 0]]
set edge_gap [expr {2 * $y_step}]
set pitch [expr {floor(($core_uy - $core_ly - 2 * $edge_gap - $bank_h) / ($per_column - 1) / $y_step) * $y_step}]
if {$pitch < $bank_h} {
  error "cell banks do not fit in a column of $per_column"
}
set column_h [expr {($per_column - 1) * $pitch + $bank_h}]
set bank_y0 [snap [expr {($core_ly + $core_uy - $column_h) / 2}] $core_ly $y_step]
set left_edge $core_lx
set right_x [snap [expr {$core_ux - $bank_w - 8 * $site_w}] $core_lx $site_w]
set index 0
foreach bank $banks {
  set column [expr {$index / $per_column}]
  set y [expr {$bank_y0 + ($index % $per_column) * $pitch}]
  if {$column == 0} {
    set left_edge [put_macro $bank $core_lx $y MY]
  } else {
    put_macro $bank $right_x $y R0
  }
  incr index
}

# Middle part between the bank pins, less the room the bank pins fan out into
set x_left [expr {$left_edge + $bank_clearance}]
set x_right [expr {$right_x - $bank_clearance}]

# Pending descriptors: each row tile is four macros, stacked two by two
set pending_pairs {}
foreach bank {0 1} {
  foreach row {0 1 2 3} {
    set tiles [macros_like "u_enq.u_pending.g_bank?$bank?.*g_row_tiles?$row?.*"]
    lappend pending_pairs [list [lrange $tiles 0 1] [lrange $tiles 2 3]]
  }
}

# Descriptors and metadata, one macro a stack
proc single_pairs {names} {
  set pairs {}
  foreach {left right} $names {
    lappend pairs [list [list $left] [list $right]]
  }
  return $pairs
}
set store_pairs [concat [single_pairs [macros_like "g_store*.u_desc.*"]] \
                   [single_pairs [macros_like "g_store*.u_meta.*"]]]
set ready_pairs [concat [single_pairs [macros_like "u_ready.*"]] \
                   [single_pairs [macros_like "u_local.*"]]]

# Rows along the bottom and top edges, spread over the middle part
set row_h 33.6
set bottom_y [expr {$core_ly + $edge_gap}]
set top_y [snap [expr {$core_uy - $edge_gap - $row_h}] $core_ly $y_step]
put_row $pending_pairs $x_left $x_right $bottom_y 1000 $edge_channel
put_row $ready_pairs $x_left $x_right $top_y 1000 $edge_channel

# One row of the stores across the middle, with narrower channels that open both ways.
# Its ends keep far from the banks, because the bank pins take their wires across
# towards the middle, and a row end 11 um from them left a crowded passage.
set middle_y [snap [expr {($core_ly + $core_uy - $row_h) / 2}] $core_ly $y_step]
put_row $store_pairs [expr {$x_left + $middle_clearance}] [expr {$x_right - $middle_clearance}] \
  $middle_y $inner_gap $middle_channel

# Check that every macro is placed
set placed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {[$inst getPlacementStatus] ne "FIRM"} {
      error "macro [$inst getName] was not placed"
    }
    incr placed
  }
}
puts "ins_ibuf macros: $placed placed, channels $edge_channel um and $middle_channel um"
