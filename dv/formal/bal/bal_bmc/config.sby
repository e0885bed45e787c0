[options]
mode bmc
depth 12
multiclock off

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS ins_pkg.sv ins_bal_state.sv ins_bal_table.sv fv_bal.sv --top fv_bal
prep -top fv_bal

[files]
../../../rtl/ins_pkg.sv
../../../rtl/bal/ins_bal_state.sv
../../../rtl/bal/ins_bal_table.sv
fv_bal.sv
