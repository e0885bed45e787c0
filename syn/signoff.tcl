# Sign-off figures of a routed unit at one corner

set corner $::env(SIGNOFF_CORNER)
set results $::env(RESULTS_DIR)
set figures [open $::env(SIGNOFF_FIGURES) w]

# Link this corner's libraries alone. With several corners in one session the cells are
# linked to the first corner's library, and a timing group that only the other corner's
# cell has (the fast library's unconditional XOR2 and XNOR2 arcs) is left untimed.
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}

# Read the routed design and its extracted parasitics
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Count the cells other than fillers
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller]} {
    incr cells
  }
}
puts $figures "cells $cells"

# Count the signal nets of two or more pins that have no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted $unrouted"
puts $figures "routed [design_is_routed]"

# Find the worst slack over every timed endpoint, for setup and for hold
foreach {check delay} {setup max hold min} {
  set ends [find_timing_paths -path_delay $delay -group_path_count 100000000 -endpoint_path_count 1]
  set worst ""
  set worst_pin ""
  foreach end $ends {
    set slack [expr {[$end slack] * 1e12}]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
      set worst_pin [get_full_name [get_property $end endpoint]]
    }
  }
  if {$worst ne ""} {
    puts $figures [format "%s %s %.6f %d %s" $check $corner $worst [llength $ends] $worst_pin]
  }
}

puts $figures "done $corner"
close $figures
