UNIT_TOP := tb_cfg
UNIT_TESTS := test_cfg
