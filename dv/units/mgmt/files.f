rtl/ins_pkg.sv
rtl/common/ins_fifo.sv
rtl/mgmt/ins_mgmt_counter.sv
rtl/mgmt/ins_mgmt_log.sv
rtl/mgmt/ins_mgmt.sv
dv/units/mgmt/tb_mgmt.sv
