[tasks]
packed
lanes

[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
packed: read_slang -DSYNTHESIS --top fv_cellbuf ins_pkg.sv ins_ram_sp.sv ins_cellbuf.sv fv_cellbuf.sv
lanes: read_slang -DSYNTHESIS --top fv_cellbuf -G LANE_BANKS=1 ins_pkg.sv ins_ram_sp.sv ins_cellbuf.sv fv_cellbuf.sv
prep -top fv_cellbuf
flatten
memory_map

[files]
../../../rtl/ins_pkg.sv
../../../rtl/common/ins_ram_sp.sv
../../../rtl/common/ins_cellbuf.sv
fv_cellbuf.sv
