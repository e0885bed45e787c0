# Synthesis of ins_switch at the ASAP7 slow corner
# Words: output folder, then -parameter settings (NAME=VALUE), if any
set out_dir [lindex $argv 0]
set params [lrange $argv 1 end]
set platform $::env(FLOW_HOME)/platforms/asap7
file mkdir $out_dir

# Read the slow-corner libraries and the RAM macro
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram7_64x256.lib

# Read the design with the macros mapped
set files {}
foreach line [split [read [open rtl/ins_switch.f]] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
set read_args [list -top ins_switch -define SYNTHESIS=1 -define INS_RAM_MACROS=1 -blackbox fakeram7_64x256]
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args $platform/verilog/fakeram7_64x256.sv {*}$files
link_design ins_switch
read_sdc syn/ins_switch.sdc
set_reset_inputs {i_rst_n i_mgmt_rst_n}

# Build and report
synthesize -effort low
report_results
report_checks -path_count 20 -group_path_count 20 > $out_dir/paths.rpt
report_design_area > $out_dir/area.rpt
write_netlist $out_dir/ins_switch.v
