`verilator_config
// Package constants are shared by every unit and each unit uses only some
lint_off -rule UNUSEDPARAM -file "*ins_pkg.sv"
