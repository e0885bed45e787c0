rtl/ins_pkg.sv
rtl/common/ins_rr_arb.sv
rtl/cong/ins_cong.sv
dv/units/cong/tb_cong.sv
