UNIT_TOP := tb_rx
UNIT_TESTS := test_rx
UNIT_ARGS :=
