UNIT_TOP := tb_cellbuf
UNIT_TESTS := test_cellbuf
