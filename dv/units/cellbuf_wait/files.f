rtl/common/ins_ram_sp.sv
rtl/common/ins_cellbuf_wait_free.sv
rtl/common/ins_cellbuf_wait.sv
dv/units/cellbuf_wait/tb_cellbuf_wait.sv
