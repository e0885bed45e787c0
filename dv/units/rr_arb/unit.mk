UNIT_TOP := ins_rr_arb
UNIT_TESTS := test_rr_arb
UNIT_ARGS := -GN=6
