rtl/ins_pkg.sv
rtl/bal/ins_bal_state.sv
rtl/bal/ins_bal_table.sv
rtl/bal/ins_bal_plan.sv
rtl/bal/ins_bal.sv
dv/units/bal/tb_bal.sv
dv/formal/bal/ins_bal_row_check.sv
dv/formal/bal/ins_bal_table_check.sv
dv/formal/bal/ins_bal_state_check.sv
dv/formal/bal/ins_bal_bind.sv
