UNIT_TOP := tb_cellbuf_wait
UNIT_TESTS := test_cellbuf_wait
