UNIT_TOP := tb_ibuf
UNIT_TESTS := test_ibuf
