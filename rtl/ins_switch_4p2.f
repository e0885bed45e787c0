-f rtl/ins_switch.f
-GNUM_PORTS=4
-GNUM_PLANES=2
