UNIT_TOP := tb_tx
UNIT_TESTS := test_tx
