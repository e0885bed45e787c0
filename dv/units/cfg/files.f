rtl/ins_pkg.sv
rtl/common/ins_rr_arb.sv
rtl/cfg/ins_cfg_bridge.sv
rtl/cfg/ins_cfg_err.sv
rtl/cfg/ins_cfg_arb.sv
rtl/cfg/ins_cfg_out.sv
rtl/cfg/ins_cfg.sv
dv/units/cfg/tb_cfg.sv
