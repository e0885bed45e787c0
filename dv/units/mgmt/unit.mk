UNIT_TOP := tb_mgmt
UNIT_TESTS := test_mgmt
