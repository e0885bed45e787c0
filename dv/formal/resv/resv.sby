[tasks]
pool

[options]
mode bmc
depth 8
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS ins_pkg.sv ins_reseq_resv_claim.sv ins_reseq_resv.sv fv_resv.sv --top fv_resv
prep -top fv_resv

[files]
../../../rtl/ins_pkg.sv
../../../rtl/reseq/ins_reseq_resv_claim.sv
../../../rtl/reseq/ins_reseq_resv.sv
fv_resv.sv
