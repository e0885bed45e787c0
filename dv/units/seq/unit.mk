UNIT_TOP := tb_seq
UNIT_TESTS := test_seq test_seq_table
UNIT_SPLIT := 1
