rtl/ins_pkg.sv
rtl/rx/ins_rx_lane.sv
rtl/rx/ins_rx_credit.sv
rtl/rx/ins_rx_pack.sv
rtl/rx/ins_rx.sv
dv/units/rx/tb_rx.sv
