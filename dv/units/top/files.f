-f rtl/ins_switch.f
dv/tb/tb_switch.sv
dv/tb/tb_cover.sv
