[tasks]
prove

[options]
mode prove
depth 4
multiclock off

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -D FORMAL -D SYNTHESIS ins_pkg.sv ins_bal_state.sv ins_bal_table.sv ins_bal_row_check.sv fv_bal.sv --top fv_bal
prep -top fv_bal

[files]
../../../rtl/ins_pkg.sv
../../../rtl/bal/ins_bal_state.sv
../../../rtl/bal/ins_bal_table.sv
ins_bal_row_check.sv
fv_bal.sv
