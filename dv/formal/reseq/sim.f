rtl/ins_pkg.sv
rtl/common/ins_rr_arb.sv
rtl/common/ins_ram_2p.sv
rtl/reseq/ins_reseq_ram.sv
rtl/reseq/ins_reseq_table.sv
rtl/reseq/ins_reseq_lists.sv
rtl/reseq/ins_reseq_front.sv
rtl/reseq/ins_reseq_elig.sv
rtl/reseq/ins_reseq_lanes.sv
rtl/reseq/ins_reseq_order.sv
dv/formal/reseq/fv_reseq_order.sv
dv/formal/reseq/sim_reseq_order.sv
