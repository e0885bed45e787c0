UNIT_TOP := tb_seq
UNIT_TESTS := test_seq
