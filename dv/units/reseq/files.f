rtl/ins_pkg.sv
rtl/common/ins_fifo.sv
rtl/common/ins_rr_arb.sv
rtl/common/ins_ram_sp.sv
rtl/common/ins_ram_2p.sv
rtl/common/ins_cellbuf_wait_free.sv
rtl/common/ins_cellbuf_wait.sv
rtl/reseq/ins_reseq_resv_claim.sv
rtl/reseq/ins_reseq_resv.sv
rtl/reseq/ins_reseq_ram.sv
rtl/reseq/ins_reseq_table.sv
rtl/reseq/ins_reseq_lists.sv
rtl/reseq/ins_reseq_front.sv
rtl/reseq/ins_reseq_elig.sv
rtl/reseq/ins_reseq_lanes.sv
rtl/reseq/ins_reseq_order.sv
rtl/reseq/ins_reseq_copy_pick.sv
rtl/reseq/ins_reseq_copy.sv
rtl/reseq/ins_reseq.sv
dv/units/reseq/tb_reseq.sv
