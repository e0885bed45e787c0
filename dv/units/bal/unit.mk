UNIT_TOP := tb_bal
UNIT_TESTS := test_bal
