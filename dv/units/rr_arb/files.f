rtl/common/ins_rr_arb.sv
