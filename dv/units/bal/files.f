rtl/ins_pkg.sv
rtl/bal/ins_bal_state.sv
rtl/bal/ins_bal_table.sv
rtl/bal/ins_bal_plan.sv
rtl/bal/ins_bal.sv
dv/units/bal/tb_bal.sv
