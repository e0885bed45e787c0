rtl/ins_pkg.sv
rtl/common/ins_ram_2p.sv
rtl/seq/ins_seq_table.sv
rtl/seq/ins_seq_rr.sv
rtl/seq/ins_seq_pick.sv
rtl/seq/ins_seq_met.sv
rtl/seq/ins_seq_flight.sv
rtl/seq/ins_seq_bind.sv
rtl/seq/ins_seq.sv
dv/units/seq/tb_seq.sv
