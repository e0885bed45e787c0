[options]
mode bmc
depth 10
multiclock off

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS ins_pkg.sv ins_rr_arb.sv ins_ram_2p.sv ins_reseq_ram.sv ins_reseq_table.sv ins_reseq_lists.sv ins_reseq_front.sv ins_reseq_elig.sv ins_reseq_lanes.sv ins_reseq_order.sv fv_reseq_order.sv --top fv_reseq_order
prep -top fv_reseq_order

[files]
../../../rtl/ins_pkg.sv
../../../rtl/common/ins_rr_arb.sv
../../../rtl/common/ins_ram_2p.sv
../../../rtl/reseq/ins_reseq_ram.sv
../../../rtl/reseq/ins_reseq_table.sv
../../../rtl/reseq/ins_reseq_lists.sv
../../../rtl/reseq/ins_reseq_front.sv
../../../rtl/reseq/ins_reseq_elig.sv
../../../rtl/reseq/ins_reseq_lanes.sv
../../../rtl/reseq/ins_reseq_order.sv
fv_reseq_order.sv
