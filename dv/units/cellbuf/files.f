rtl/ins_pkg.sv
rtl/common/ins_ram_sp.sv
rtl/common/ins_cellbuf.sv
dv/units/cellbuf/tb_cellbuf.sv
