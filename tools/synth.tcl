# Synthesis of ins_switch, or of one unit as top, at the ASAP7 slow corner
# Usage: gatesyn tools/synth.tcl OUT_DIR [NAME=VALUE ..]
# Environment: SYNTH_TOP (default ins_switch), SYNTH_BLACKBOX, SYNTH_THREADS, SYNTH_EFFORT,
#   SYNTH_STAGES (folder for the inner stages that guide eqcheck), SYNTH_SAME_POLARITY (1 keeps
#   every register at the polarity of its source), SYNTH_KEEP (modules built once and instanced)
set out_dir [lindex $argv 0]
set params [lrange $argv 1 end]
set top [expr {[info exists ::env(SYNTH_TOP)] ? $::env(SYNTH_TOP) : "ins_switch"}]
set boxes [expr {[info exists ::env(SYNTH_BLACKBOX)] ? $::env(SYNTH_BLACKBOX) : ""}]
set keep [expr {[info exists ::env(SYNTH_KEEP)] ? $::env(SYNTH_KEEP) : ""}]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
file mkdir $out_dir
file delete $out_dir/units.rpt
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
puts "synth: $top in $out_dir, parameters {$params}, black boxes {$boxes}, built once {$keep}"

# Read the slow-corner RVT cells, then every macro the RAM wrappers can choose
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macros {
  fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_128x64
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Collect the file list
set files {}
set list_file [open rtl/ins_switch.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend files $line
  }
}
close $list_file

# Read the design with the RAM wrappers on macros
set read_args [list -top $top -define SYNTHESIS=1 -define INS_RAM_MACROS=1]
foreach macro $macros {
  lappend read_args -blackbox $macro
}
foreach box $boxes {
  lappend read_args -blackbox $box
}
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$files
set_reset_inputs [expr {$top eq "ins_switch" ? {i_rst_n i_mgmt_rst_n} : {i_rst_n}}]

# Build register arrays up to 64 Kbit from flops, so that a table left outside the RAM
# wrapper shows in the flop count instead of stopping the run
set_memory_limit 65536

# Keep each register at the polarity of its source where asked, for an equivalence
# check that pairs registers; it costs the balancer about 0.1 ns
if {[info exists ::env(SYNTH_SAME_POLARITY)] && $::env(SYNTH_SAME_POLARITY) eq "1"} {
  set_design_rules -same_polarity
}

# Build each kept module once and instance it in every place, with nothing optimized across
# its ports, so that sixteen ports cost one unit build each and the whole is still timed
if {$keep ne ""} {
  set_keep_hierarchy -ports {*}$keep
}
link_design $top
read_sdc syn/ins_switch.sdc
puts "synth: design linked, building"

# Build
set build_args [list -effort [expr {[info exists ::env(SYNTH_EFFORT)] ? $::env(SYNTH_EFFORT) : "low"}]]
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend build_args -stages $::env(SYNTH_STAGES)
}
synthesize {*}$build_args
report_results
report_results > $out_dir/results.rpt
write_netlist $out_dir/$top.v
puts "synth: netlist written"

# Write the reports
report_checks -path_count 50 -format end > $out_dir/endpoints.rpt
report_checks -path_count 20 > $out_dir/paths.rpt
report_design_area > $out_dir/area.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
stat > $out_dir/modules.rpt
puts "synth: reports written"

# Unit instance groups: the switch's units, or the unit on its own
set units {
  ins_rx    g_port*.u_rx
  ins_ibuf  g_port*.u_ibuf
  ins_seq   g_port*.u_seq
  ins_reseq g_port*.u_reseq
  ins_tx    g_port*.u_tx
  ins_plane g_plane*.u_plane
  ins_bal   u_bal
  ins_cfg   u_cfg
  ins_cong  u_cong
  ins_mgmt  u_mgmt
}
if {$top ne "ins_switch"} {
  set units [list $top ""]
}

# Read the cells of each module from the module report
proc module_cells {file} {
  set handle [open $file]
  set counts {}
  set module ""
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^=== (\S+) ===} $line -> module]} {
      set module [string trimleft $module "\\"]
    } elseif {$module ne "" && [regexp {^\s*([0-9]+)\s+[0-9.]+\s+cells$} $line -> count]} {
      dict set counts $module $count
      set module ""
    }
  }
  close $handle
  return $counts
}
set module_counts [module_cells $out_dir/modules.rpt]

# Name the group and instance of a register, by its kept instance or by pattern
set separator [expr {$keep ne "" ? "/" : "."}]
set instance_groups [dict create]
proc register_group {name} {
  global units separator keep instance_groups
  if {$keep ne ""} {
    set instance [lindex [split $name /] 0]
    if {[dict exists $instance_groups $instance]} {
      return [dict get $instance_groups $instance]
    }
  }
  set group [list top top]
  foreach {unit prefix} $units {
    if {$prefix eq ""} {
      return [list $unit $unit]
    }
    if {$keep ne ""} {
      if {[string match $prefix $instance]} {
        set group [list $unit $instance]
        break
      }
    } elseif {[string match $prefix$separator* $name]} {
      set depth [llength [split $prefix .]]
      return [list $unit [join [lrange [split $name .] 0 [expr {$depth - 1}]] .]]
    }
  }
  if {$keep ne ""} {
    dict set instance_groups $instance $group
  }
  return $group
}

# Words and width of a RAM macro, from its name
proc macro_shape {ref} {
  if {![regexp {^fake[a-z0-9]*_([0-9]+)x([0-9]+)$} $ref -> words width]} {
    error "RAM macro $ref has no words x width in its name"
  }
  return [list $words $width]
}

# Sort registers and macros into the groups, counting flop bits, and macros by kind. With
# kept modules, also take each group's worst setup slack from the register pins, because a
# report_checks limited to one group took about three minutes at full size.
set group_ends [dict create]
set group_bits [dict create]
set group_macros [dict create]
set group_copies [dict create]
set group_slack [dict create]
set group_worst [dict create]
set macro_count 0
foreach cell [all_registers -edge_triggered -cells] {
  set name [get_full_name $cell]
  lassign [register_group $name] unit instance
  set ref [get_property $cell ref_name]
  if {[string match "fake*" $ref]} {
    macro_shape $ref
    incr macro_count
    dict incr group_macros "$unit,$ref"
  } else {
    dict incr group_bits $unit
  }
  dict set group_copies $unit $instance 1
  if {$keep eq ""} {
    dict lappend group_ends $unit $name
    continue
  }
  dict set group_ends $unit 1
  foreach pin [get_pins -of_objects $cell -filter "direction==input"] {
    set slack [get_property $pin slack_max]
    if {$slack < 1e29 && (![dict exists $group_slack $unit] || $slack < [dict get $group_slack $unit])} {
      dict set group_slack $unit $slack
      dict set group_worst $unit [get_full_name $pin]
    }
  }
}
puts "synth: registers sorted into groups, $macro_count macros"

# Read the slack of the first endpoint from a report in end format
proc report_slack {file} {
  set handle [open $file]
  set text [read $handle]
  close $handle
  if {![regexp {slack (-?[0-9.]+)} $text -> slack]} {
    return ""
  }
  return [format %.1f $slack]
}

# List every failing endpoint with its start point, and count those whose path starts at a
# top-level port or in another unit instance
set failing [dict create]
set failing_port [dict create]
set failing_between [dict create]
set worst_between [dict create]
if {$keep ne ""} {
  report_checks -slack_max 0 -path_count 10000000 -format end > $out_dir/failing.rpt
  set handle [open $out_dir/failing.rpt]
  while {[gets $handle line] >= 0} {
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack start]} {
      continue
    }
    lassign [register_group $end] end_unit end_instance
    if {[string first / $start] < 0} {
      set start_instance port
    } else {
      lassign [register_group $start] start_unit start_instance
    }
    dict incr failing $end_unit
    if {$start_instance eq "port"} {
      dict incr failing_port $end_unit
    } elseif {$start_instance ne $end_instance} {
      dict incr failing_between $end_unit
      if {![dict exists $worst_between $end_unit] || $slack < [dict get $worst_between $end_unit]} {
        dict set worst_between $end_unit $slack
        dict set worst_between_path $end_unit $line
      }
    }
  }
  close $handle
  puts "synth: failing endpoints listed in $out_dir/failing.rpt"
}

# Count the RAM macros of one group by kind, or of every group with the group "*"
proc macro_kinds {unit} {
  global group_macros
  set kinds [dict create]
  dict for {key count} $group_macros {
    lassign [split $key ,] group ref
    if {[string match $unit $group]} {
      dict incr kinds $ref $count
    }
  }
  return $kinds
}

# Describe the RAM macros of a kind count dictionary, divided by the copies, as
# "RAM macros N (kind count, ..), RAM bits B"
proc macro_figures {kinds copies} {
  set total 0
  set bits 0
  set parts {}
  foreach ref [lsort [dict keys $kinds]] {
    set count [dict get $kinds $ref]
    if {$count % $copies != 0} {
      error "$count $ref macros do not divide into $copies copies"
    }
    set count [expr {$count / $copies}]
    lassign [macro_shape $ref] words width
    incr total $count
    incr bits [expr {$count * $words * $width}]
    lappend parts "$ref $count"
  }
  set text "RAM macros $total"
  if {$parts ne ""} {
    append text " ([join $parts {, }])"
  }
  return "$text, RAM bits $bits"
}

# Report flop bits a copy and the worst path into each group. With kept modules, also the
# copies, the cells a copy, the failing endpoints and those whose path starts at a port or
# in another unit.
set summary $out_dir/units.rpt
close [open $summary w]
set between_report $out_dir/between.rpt
close [open $between_report w]
foreach {unit prefix} $units {
  if {$unit in $boxes} {
    puts "synth: $unit is a black box, no figures"
    continue
  }
  if {![dict exists $group_ends $unit]} {
    error "no registers match $prefix for $unit"
  }
  set copies [dict size [dict get $group_copies $unit]]
  set bits [expr {[dict exists $group_bits $unit] ? [dict get $group_bits $unit] : 0}]
  set rams [macro_figures [macro_kinds $unit] $copies]
  if {$keep eq ""} {
    set ends [dict get $group_ends $unit]
    report_checks -to $ends -path_count 1 > $out_dir/path_$unit.rpt
    report_checks -to $ends -path_count 1 -format end > $out_dir/end_$unit.rpt
    set slack [report_slack $out_dir/end_$unit.rpt]
    if {$slack eq ""} {
      error "no slack in $out_dir/end_$unit.rpt"
    }
    set line "unit $unit: flop bits [expr {$bits / $copies}], worst slack $slack ps, $rams"
  } else {
    if {![dict exists $group_slack $unit]} {
      error "no timed register pin in $unit"
    }
    set slack [format %.1f [dict get $group_slack $unit]]
    set cells [expr {[dict exists $module_counts $unit] ? [dict get $module_counts $unit] : "unknown"}]
    set fails [expr {[dict exists $failing $unit] ? [dict get $failing $unit] : 0}]
    set fails_port [expr {[dict exists $failing_port $unit] ? [dict get $failing_port $unit] : 0}]
    set fails_between [expr {[dict exists $failing_between $unit] ? [dict get $failing_between $unit] : 0}]
    set line "unit $unit: flop bits [expr {$bits / $copies}], worst slack $slack ps, $rams,\
      copies $copies, cells $cells a copy, failing ends $fails, of which from a port\
      $fails_port and from another unit $fails_between"
    if {[dict exists $worst_between $unit]} {
      append line ", worst of these [format %.1f [dict get $worst_between $unit]] ps"
      set handle [open $between_report a]
      puts $handle "$unit: [dict get $worst_between_path $unit]"
      close $handle
    }
    set handle [open $out_dir/end_$unit.rpt w]
    puts $handle "Endpoint [dict get $group_worst $unit], slack $slack"
    close $handle
  }
  puts "synth: $line"
  set handle [open $summary a]
  puts $handle $line
  close $handle
}

# Reset paths of the switch, from the pin and from the registers of the reset tree
if {$top eq "ins_switch"} {
  set tree [concat [get_cells -quiet rst_*] [get_cells -quiet *_rst_n_r*]]
  if {[llength $tree] == 0} {
    error "no reset tree registers (rst_*, *_rst_n_r) in $top"
  }
  report_checks -from [get_ports i_rst_n] -path_count 5 > $out_dir/reset_pin.rpt
  report_checks -from [get_ports i_rst_n] -path_count 1 -format end > $out_dir/reset_pin_end.rpt
  report_checks -from $tree -path_count 20 > $out_dir/reset_tree.rpt
  report_checks -from $tree -path_count 1 -format end > $out_dir/reset_tree_end.rpt
  set pin_slack [report_slack $out_dir/reset_pin_end.rpt]
  set tree_slack [report_slack $out_dir/reset_tree_end.rpt]
  if {$pin_slack eq "" || $tree_slack eq ""} {
    error "no reset path slack in $out_dir/reset_pin_end.rpt or $out_dir/reset_tree_end.rpt"
  }
  set line "reset: from i_rst_n worst slack $pin_slack ps, from the tree's [llength $tree]\
    registers worst slack $tree_slack ps"
  puts "synth: $line"
  set handle [open $summary a]
  puts $handle $line
  close $handle
}

# Totals, with the cell count of the results
set handle [open $out_dir/results.rpt]
set results [read $handle]
close $handle
if {![regexp -line {^cells ([0-9]+)} $results -> cell_total]} {
  error "no cell count in $out_dir/results.rpt"
}
set total_bits 0
dict for {unit bits} $group_bits {
  incr total_bits $bits
}
set total "total: cells $cell_total, flop bits $total_bits,\
  worst slack [format %.1f [worst_slack -max]] ps, [macro_figures [macro_kinds *] 1], slow corner"
puts "synth: $total"
set handle [open $summary a]
puts $handle $total
close $handle
puts "synth: done"
