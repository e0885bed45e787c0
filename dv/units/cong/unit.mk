UNIT_TOP := tb_cong
UNIT_TESTS := test_cong
