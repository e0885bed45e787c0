# running in bal_bmc/src/
read_slang -D FORMAL -D SYNTHESIS ins_pkg.sv ins_bal_state.sv ins_bal_table.sv fv_bal.sv --top fv_bal
prep -top fv_bal

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
