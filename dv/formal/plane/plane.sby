[tasks]
claim
hold
hold4

[options]
claim: mode prove
claim: depth 8
hold: mode bmc
hold: depth 24
hold4: mode bmc
hold4: depth 24
multiclock off

[engines]
claim: abc pdr
hold: abc bmc3
hold4: abc bmc3

[script]
claim: read_slang -D FORMAL -D SYNTHESIS ins_pkg.sv ins_plane_claim.sv fv_plane_claim.sv --top fv_plane_claim
claim: prep -top fv_plane_claim
hold: read_slang -D FORMAL -D SYNTHESIS ins_pkg.sv ins_plane_match.sv ins_plane_claim.sv ins_plane_xbar.sv ins_plane.sv fv_plane_hold.sv --top fv_plane_hold -G NUM_PORTS=2
hold: prep -top fv_plane_hold
hold4: read_slang -D FORMAL -D SYNTHESIS ins_pkg.sv ins_plane_match.sv ins_plane_claim.sv ins_plane_xbar.sv ins_plane.sv fv_plane_hold.sv --top fv_plane_hold -G NUM_PORTS=4
hold4: prep -top fv_plane_hold

[files]
../../../rtl/ins_pkg.sv
../../../rtl/plane/ins_plane_match.sv
../../../rtl/plane/ins_plane_claim.sv
../../../rtl/plane/ins_plane_xbar.sv
../../../rtl/plane/ins_plane.sv
fv_plane_claim.sv
fv_plane_hold.sv
