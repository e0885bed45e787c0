rtl/ins_pkg.sv
rtl/plane/ins_plane_match.sv
rtl/plane/ins_plane_claim.sv
rtl/plane/ins_plane_xbar.sv
rtl/plane/ins_plane.sv
dv/units/plane/tb_plane.sv
