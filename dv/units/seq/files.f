rtl/ins_pkg.sv
rtl/common/ins_rr_arb.sv
rtl/seq/ins_seq_bind.sv
rtl/seq/ins_seq.sv
dv/units/seq/tb_seq.sv
